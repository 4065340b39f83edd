// Single-port RAM wrapper with one cycle of read latency.
// The read data appears the cycle after a read request and holds until the
// next request. A write leaves the read data undefined. With UV_ASAP7_MACROS
// defined the array is tiled over the cheapest ASAP7 fakeram shape whenever it
// is too large for flops or the macros take less area; otherwise the
// behavioral array below is both the model and the implementation.
`include "uv_assert.svh"

module uv_ram_1p #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef UV_ASAP7_MACROS
  import uv_ram_pkg::*;

  // Macro shapes, footprint with a 2 um placement halo in units of 0.001 um2

  localparam int unsigned NumShapes = 15;

  function automatic uv_ram_shape_t shape(int unsigned index);
    case (index)
      0: return '{depth: 64, width: 21, area: 144552};  // fakeram7_64x21
      1: return '{depth: 64, width: 25, area: 171100};  // fakeram7_64x25
      2: return '{depth: 64, width: 28, area: 186300};  // fakeram7_64x28
      3: return '{depth: 64, width: 256, area: 1892300};  // fakeram7_64x256
      4: return '{depth: 128, width: 64, area: 530432};  // fakeram7_128x64
      5: return '{depth: 256, width: 32, area: 568560};  // fakeram7_256x32
      6: return '{depth: 256, width: 34, area: 594780};  // fakeram7_256x34
      7: return '{depth: 256, width: 256, area: 3278000};  // fakeram7_256x256
      8: return '{depth: 2048, width: 39, area: 4150698};  // fakeram7_2048x39
      9: return '{depth: 32, width: 46, area: 153216};  // fakeram_32x46
      10: return '{depth: 64, width: 20, area: 141664};  // fakeram_64x20
      11: return '{depth: 64, width: 22, area: 150328};  // fakeram_64x22
      12: return '{depth: 256, width: 64, area: 953120};  // fakeram_256x64
      13: return '{depth: 256, width: 128, area: 1823360};  // fakeram_256x128
      default: return '{depth: 512, width: 8, area: 376280};  // fakeram_512x8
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

    logic [Cols*TileW-1:0] wdata_pad;
    logic [TileAddrW-1:0] tile_addr;
    logic [RowW-1:0] row_sel;
    logic [RowW-1:0] rd_row_q;
    logic [Rows-1:0][Cols*TileW-1:0] row_rdata;

    assign wdata_pad = (Cols * TileW)'(wdata_i);

    // Depth tiles take the low address bits, the rest picks the tile row
    if (Rows > 1) begin : g_rows
      assign tile_addr = addr_i[TileAddrW-1:0];
      assign row_sel   = RowW'(addr_i >> TileAddrW);
    end else begin : g_one_row
      assign tile_addr = TileAddrW'(addr_i);
      assign row_sel   = '0;
    end

    // Read row kept for the output mux until the next read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rd_row_q <= row_sel;
      end
    end

    assign rdata_o = row_rdata[rd_row_q][Width-1:0];

    `define UV_RAM_1P_TILE(cell) \
          cell u_macro ( \
            .clk    (clk_i), \
            .ce_in  (tile_ce), \
            .we_in  (we_i), \
            .addr_in(tile_addr), \
            .wd_in  (wdata_pad[c*TileW+:TileW]), \
            .rd_out (row_rdata[r][c*TileW+:TileW]) \
          );

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic tile_ce;

        assign tile_ce = req_i && (row_sel == RowW'(r));

        case (Shape)
          0: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_64x21)
          end
          1: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_64x25)
          end
          2: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_64x28)
          end
          3: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_64x256)
          end
          4: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_128x64)
          end
          5: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_256x32)
          end
          6: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_256x34)
          end
          7: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_256x256)
          end
          8: begin : g_cell
            `UV_RAM_1P_TILE(fakeram7_2048x39)
          end
          9: begin : g_cell
            `UV_RAM_1P_TILE(fakeram_32x46)
          end
          10: begin : g_cell
            `UV_RAM_1P_TILE(fakeram_64x20)
          end
          11: begin : g_cell
            `UV_RAM_1P_TILE(fakeram_64x22)
          end
          12: begin : g_cell
            `UV_RAM_1P_TILE(fakeram_256x64)
          end
          13: begin : g_cell
            `UV_RAM_1P_TILE(fakeram_256x128)
          end
          14: begin : g_cell
            `UV_RAM_1P_TILE(fakeram_512x8)
          end
        endcase
      end
    end

    `undef UV_RAM_1P_TILE
`endif
  end else begin : g_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
      end
    end

    // Undefined after a write so that no user relies on the macro's behavior
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        rdata_q <= we_i ? 'x : mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // The RAM has no reset, so the checks run from the first edge
  `UV_ASSERT_KNOWN(ReqKnown, req_i, clk_i, 1'b1)
  `UV_ASSERT(ControlKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

  if (Depth < (1 << AddrW)) begin : g_addr_check
    `UV_ASSERT(AddrInRange, req_i |-> (addr_i < AddrW'(Depth)), clk_i, 1'b1)
  end

endmodule
