// Single-port fakeram macro model for netlist simulation
`include "uv_assert.svh"

module uv_fakeram_model #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrW = 6
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);
  logic [Width-1:0] mem[Depth];

  // The read data is undefined after a write, as the RAM wrapper promises
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // Controls known at every edge, as the RAM wrapper checks on the RTL
  always @(posedge clk) begin
    `UV_ASSERT_I(EnableKnown, !$isunknown(ce_in))
    if (ce_in === 1'b1) begin
      `UV_ASSERT_I(WriteKnown, !$isunknown(we_in))
      `UV_ASSERT_I(AddrKnown, !$isunknown(addr_in))
    end
  end
endmodule
