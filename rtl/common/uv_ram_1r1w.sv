// Two-port RAM wrapper, one read and one write port, one cycle of read latency.
// The read data appears the cycle after rd_en_i and holds until the next read.
// A read of the address written in the same cycle returns the old data. With
// UV_ASAP7_MACROS defined the array is tiled over the cheapest ASAP7
// fakeregfile shape whenever it is too large for flops or the macros take less
// area; otherwise the behavioral array below is both model and implementation.
`include "uv_assert.svh"

module uv_ram_1r1w #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

`ifdef UV_ASAP7_MACROS
  import uv_ram_pkg::*;

  // Macro shapes, footprint with a 2 um placement halo in units of 0.001 um2

  localparam int unsigned NumShapes = 3;

  function automatic uv_ram_shape_t shape(int unsigned index);
    case (index)
      0: return '{depth: 32, width: 46, area: 209664};  // fakeregfile_32x46
      1: return '{depth: 64, width: 64, area: 395520};  // fakeregfile_64x64
      default: return '{depth: 128, width: 64, area: 464736};  // fakeregfile_128x64
    endcase
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned s = 1; s < NumShapes; s++) begin
      if (tiled_area(shape(s), Width, Depth) < tiled_area(shape(best), Width, Depth)) begin
        best = s;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = best_shape();
  localparam bit UseMacro = use_macro(tiled_area(shape(Shape), Width, Depth), Width, Depth);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef UV_ASAP7_MACROS
    localparam uv_ram_shape_t Tile = shape(Shape);
    localparam int unsigned TileW = Tile.width;
    localparam int unsigned TileD = Tile.depth;
    localparam int unsigned TileAddrW = $clog2(TileD);
    localparam int unsigned Cols = (Width + TileW - 1) / TileW;
    localparam int unsigned Rows = (Depth + TileD - 1) / TileD;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*TileW-1:0] wr_data_pad;
    logic [TileAddrW-1:0] wr_tile_addr;
    logic [TileAddrW-1:0] rd_tile_addr;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;
    logic [Rows-1:0][Cols*TileW-1:0] row_rdata;

    assign wr_data_pad = (Cols * TileW)'(wr_data_i);

    // Depth tiles take the low address bits, the rest picks the tile row
    if (Rows > 1) begin : g_rows
      assign wr_tile_addr = wr_addr_i[TileAddrW-1:0];
      assign rd_tile_addr = rd_addr_i[TileAddrW-1:0];
      assign wr_row = RowW'(wr_addr_i >> TileAddrW);
      assign rd_row = RowW'(rd_addr_i >> TileAddrW);
    end else begin : g_one_row
      assign wr_tile_addr = TileAddrW'(wr_addr_i);
      assign rd_tile_addr = TileAddrW'(rd_addr_i);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Read row kept for the output mux until the next read
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = row_rdata[rd_row_q][Width-1:0];

    `define UV_RAM_1R1W_TILE(cell) \
          cell u_macro ( \
            .rclk     (clk_i), \
            .wclk     (clk_i), \
            .ren_in   (tile_ren), \
            .raddr_in (rd_tile_addr), \
            .rdata_out(row_rdata[r][c*TileW+:TileW]), \
            .wen_in   (tile_wen), \
            .waddr_in (wr_tile_addr), \
            .wdata_in (wr_data_pad[c*TileW+:TileW]), \
            .wmask_in ({TileW{1'b1}}) \
          );

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic tile_ren;
        logic tile_wen;

        assign tile_ren = rd_en_i && (rd_row == RowW'(r));
        assign tile_wen = wr_en_i && (wr_row == RowW'(r));

        case (Shape)
          0: begin : g_cell
            `UV_RAM_1R1W_TILE(fakeregfile_32x46)
          end
          1: begin : g_cell
            `UV_RAM_1R1W_TILE(fakeregfile_64x64)
          end
          2: begin : g_cell
            `UV_RAM_1R1W_TILE(fakeregfile_128x64)
          end
        endcase
      end
    end

    `undef UV_RAM_1R1W_TILE
`endif
  end else begin : g_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  // The RAM has no reset, so the checks run from the first edge
  `UV_ASSERT_KNOWN(WrEnKnown, wr_en_i, clk_i, 1'b1)
  `UV_ASSERT_KNOWN(RdEnKnown, rd_en_i, clk_i, 1'b1)
  `UV_ASSERT(WrAddrKnown, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `UV_ASSERT(RdAddrKnown, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)

  if (Depth < (1 << AddrW)) begin : g_addr_check
    `UV_ASSERT(WrAddrInRange, wr_en_i |-> (wr_addr_i < AddrW'(Depth)), clk_i, 1'b1)
    `UV_ASSERT(RdAddrInRange, rd_en_i |-> (rd_addr_i < AddrW'(Depth)), clk_i, 1'b1)
  end

endmodule
