// APB4 signals of the block's register port, with the testbench reset and cycle count
interface uv_apb_if (
    input logic clk_i
);
  logic               rst_n;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  logic               irq;
  int unsigned        cycle;
endinterface
