// Formal harness of the clock gate against a flop with an enable
module uv_clock_gate_formal #(
    parameter int unsigned Width = 4
) (
    input logic             clk_i,
    input logic             en_i,
    input logic             test_en_i,
    input logic [Width-1:0] data_i
);

  uv_formal_clock u_clock (.clk_i(clk_i));

  logic gated_clk;

  uv_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i),
      .clk_o    (gated_clk)
  );

  logic [Width-1:0] gated_q;
  logic [Width-1:0] enabled_q;
  logic first_q = 1'b1;

  always_ff @(posedge gated_clk) begin
    gated_q <= data_i;
  end

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (en_i || test_en_i) begin
      enabled_q <= data_i;
    end
  end

  // Both flops power up with the same unknown value
  always_comb begin
    if (first_q) begin
      assume (gated_q == enabled_q);
    end
  end

  always_ff @(posedge clk_i) begin
    assert (gated_q == enabled_q);
    cover (!first_q && !$past(en_i || test_en_i) && gated_q != data_i);
    cover (!first_q && $past(test_en_i && !en_i) && gated_q == $past(data_i));
  end

endmodule
