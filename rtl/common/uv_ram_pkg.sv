// Macro selection shared by the RAM wrappers
package uv_ram_pkg;

  // Macro shape, footprint with a 2 um placement halo in units of 0.001 um2
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } uv_ram_shape_t;

  // Flop array estimate per bit (flop, write enable and read mux)
  localparam longint unsigned FlopBitArea = 350;

  // Arrays above this size must not stay flops
  localparam longint unsigned MaxFlopBits = 4096;

  // Area of a width x depth array tiled over one shape
  function automatic longint unsigned tiled_area(uv_ram_shape_t tile, int unsigned width,
                                                 int unsigned depth);
    int unsigned cols = (width + tile.width - 1) / tile.width;
    int unsigned rows = (depth + tile.depth - 1) / tile.depth;
    return longint'(cols) * longint'(rows) * longint'(tile.area);
  endfunction

  // Macros when the array is too large for flops or they take less area
  function automatic bit use_macro(longint unsigned macro_area, int unsigned width,
                                   int unsigned depth);
    longint unsigned bits = longint'(width) * longint'(depth);
    return (bits > MaxFlopBits) || (macro_area < bits * FlopBitArea);
  endfunction

endpackage
