// Reset synchronizer, asynchronous assert and synchronous release
`include "uv_assert.svh"

module uv_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

`ifdef SYNTHESIS
  assign rst_no = sync_q[Stages-1];
`else
  // Simulators reset an asynchronous flop only on the falling edge of its
  // reset. From a random initial state the output can already be low when the
  // input reset arrives, and a flop whose clock is gated off would then keep
  // its random value, which hardware would not. The model therefore holds its
  // output high until it has seen the input reset low.
  bit seen_reset_q = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_reset_q <= 1'b1;
    end
  end

  assign rst_no = seen_reset_q ? sync_q[Stages-1] : 1'b1;
`endif

  `UV_ASSERT(ReleaseAfterInput, rst_no |-> rst_ni, clk_i, 1'b1)

endmodule
