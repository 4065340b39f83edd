// Two-port fakeregfile macro model for netlist simulation
`include "uv_assert.svh"

module uv_fakeregfile_model #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrW = 6
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [Width-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in
);
  logic [Width-1:0] mem[Depth];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Controls known at every edge, as the RAM wrapper checks on the RTL
  always @(posedge wclk) begin
    `UV_ASSERT_I(WriteEnableKnown, !$isunknown(wen_in))
    if (wen_in === 1'b1) begin
      `UV_ASSERT_I(WriteAddrKnown, !$isunknown(waddr_in))
    end
  end

  always @(posedge rclk) begin
    `UV_ASSERT_I(ReadEnableKnown, !$isunknown(ren_in))
    if (ren_in === 1'b1) begin
      `UV_ASSERT_I(ReadAddrKnown, !$isunknown(raddr_in))
    end
  end
endmodule
