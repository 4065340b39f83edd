// Formal harness of uv_fifo and uv_fifo_ram against an occupancy model
module uv_fifo_formal #(
    parameter  bit          Ram    = 1'b0,
    parameter  int unsigned Width  = 4,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             mark_i
);

  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic [CountW-1:0] count;

  if (Ram) begin : g_ram
    uv_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : g_flops
    uv_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Occupancy model and one tracked entry
  logic push;
  logic pop;
  logic [CountW-1:0] model_count_q;
  logic tracked_q;
  logic [CountW-1:0] ahead_q;
  logic [Width-1:0] tracked_data_q;
  logic hidden_q;
  logic streaming_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      tracked_q <= 1'b0;
      ahead_q <= '0;
      tracked_data_q <= '0;
      hidden_q <= 1'b0;
      streaming_q <= 1'b0;
    end else if (flush_i) begin
      model_count_q <= '0;
      tracked_q <= 1'b0;
      hidden_q <= 1'b0;
      streaming_q <= 1'b0;
    end else begin
      model_count_q <= model_count_q + CountW'(push) - CountW'(pop);
      hidden_q <= (model_count_q != '0) && !out_valid;
      streaming_q <= pop && (model_count_q > CountW'(1));
      if (tracked_q && pop) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!tracked_q && push && mark_i) begin
        tracked_q <= 1'b1;
        ahead_q <= model_count_q - CountW'(pop);
        tracked_data_q <= in_data_i;
      end
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (count == model_count_q);
      assert (in_ready == (model_count_q != CountW'(Depth)));
      assert (!out_valid || model_count_q != '0);
      assert (!tracked_q || ahead_q < model_count_q);
      assert (!(tracked_q && pop && ahead_q == '0) || out_data == tracked_data_q);
      if (Ram) begin
        assert (!(hidden_q && model_count_q != '0 && !out_valid));
        assert (!streaming_q || out_valid);
      end else begin
        assert (out_valid == (model_count_q != '0));
      end
      cover (tracked_q && pop && ahead_q == '0 && model_count_q == CountW'(Depth));
      cover (tracked_q && pop && ahead_q == CountW'(Depth - 1));
    end
  end

endmodule
