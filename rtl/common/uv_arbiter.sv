// Round-robin arbiter. The grant is combinational from the requests; the
// priority pointer moves past the winner only when the grant is taken.
`include "uv_assert.svh"

module uv_arbiter #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            take_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_from;
  logic [IdxW-1:0] winner;

  assign masked_req = req_i & mask_q;
  assign pick_from  = (masked_req != '0) ? masked_req : req_i;

  // Lowest index among the candidates
  always_comb begin
    winner = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        winner = IdxW'(i);
      end
    end
  end

  assign gnt_valid_o = (req_i != '0);
  assign gnt_idx_o = winner;
  assign gnt_o = gnt_valid_o ? (N'(1) << winner) : '0;

  // Requests above the last winner go first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (take_i && gnt_valid_o) begin
      mask_q <= ~((N'(2) << winner) - N'(1));
    end
  end

  `UV_ASSERT(TakeNeedsRequest, take_i |-> gnt_valid_o)
  `UV_ASSERT(GrantOneHot, $onehot0(gnt_o))

endmodule
