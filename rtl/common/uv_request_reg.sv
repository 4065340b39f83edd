// Registered request valids and lengths of a set of DMA clients
`include "uv_assert.svh"

module uv_request_reg #(
    parameter int unsigned N    = 4,
    parameter int unsigned LenW = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [N-1:0]           valid_i,
    input  logic [N-1:0][LenW-1:0] len_i,
    input  logic [N-1:0]           offer_i,
    output logic [N-1:0]           want_o,
    output logic [N-1:0][LenW-1:0] want_len_o
);

  // A client offered ready this cycle is taken now, so its request seen here
  // is not a new one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_o <= '0;
    end else begin
      want_o <= valid_i & ~offer_i;
    end
  end

  always_ff @(posedge clk_i) begin
    want_len_o <= len_i;
  end

  `UV_ASSERT(OfferOnRequest, (offer_i & ~valid_i) == '0)
  `UV_ASSERT_KNOWN(WantKnown, want_o)

endmodule
