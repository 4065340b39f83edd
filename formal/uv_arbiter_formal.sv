// Formal harness of uv_arbiter
module uv_arbiter_formal #(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            take_i,
    input logic [IdxW-1:0] watch_i
);

  logic [N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic gnt_valid;

  uv_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .take_i     (take_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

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

  // Users take a grant only when there is one
  always_comb begin
    assume (!take_i || gnt_valid);
  end

  // One watched requester, fixed for the whole run
  logic [IdxW-1:0] watch_q;
  logic [  IdxW:0] passed_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_comb begin
    assume (int'(watch_i) < N);
    if (!first_q) begin
      assume (watch_i == watch_q);
    end
  end

  // Grants taken by others while the watched requester waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (!req_i[watch_i] || (take_i && gnt_idx == watch_i)) begin
      passed_q <= '0;
    end else if (take_i) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert ((gnt & (gnt - N'(1))) == '0);
      assert ((gnt & ~req_i) == '0);
      assert (gnt_valid == (req_i != '0));
      assert (!gnt_valid || gnt == (N'(1) << gnt_idx));
      assert (passed_q < (IdxW + 1)'(N));
      cover (passed_q == (IdxW + 1)'(N - 1) && take_i && gnt_idx == watch_i);
    end
  end

endmodule
