// Traceback element chain
`include "uv_assert.svh"

module uv_traceback_array
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN,
    parameter int unsigned Pes = TbPes,
    localparam int unsigned RowBits = row_bits(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic clear_i,

    // Nucleotide rows enter at the last element and reach element 0 after Pes shifts
    input logic               row_shift_i,
    input logic [RowBits-1:0] row_i,

    // Protein rows stay in the array, which returns the score of each
    // element's next column. Element 0's code comes from the feed register.
    input  logic        [TbPeIdxW:0]           rows_i,
    input  logic        [  ResW-1:0]           feed_code_i,
    output logic        [   Pes-1:0][ResW-1:0] sel_code_o,
    input  logic signed [   Pes-1:0][SubW-1:0] sub_i,

    input logic            anchored_i,
    input logic [GapW-1:0] gap_open_i,
    input logic [GapW-1:0] gap_ext_i,
    input logic [SubW-1:0] match_i,
    input logic [SubW-1:0] mismatch_i,
    input logic [SubW-1:0] n_score_i,

    input  uv_tb_slot_t           slot_i,
    output uv_tb_slot_t           slot_o,
    output uv_tb_dir_t  [Pes-1:0] dir_o
);

  logic row_clk;

  if (Build == BUILD_NUCLEOTIDE) begin : g_row_gate
    uv_clock_gate u_row_gate (
        .clk_i    (clk_i),
        .en_i     (row_shift_i),
        .test_en_i(1'b0),
        .clk_o    (row_clk)
    );
  end else begin : g_no_row
    assign row_clk = 1'b0;

    logic unused_row;
    assign unused_row = ^{row_shift_i, row_i};
  end

  uv_tb_slot_t [Pes:0] slot;
  logic [Pes:0][RowBits-1:0] row;
  logic [Pes-1:0][ResW-1:0] next_code;

  assign slot[0]  = slot_i;
  assign row[Pes] = row_i;

  for (genvar e = 0; e < Pes; e++) begin : g_pe
    uv_tb_pe #(
        .Build(Build),
        .Index(e)
    ) u_pe (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .advance_i (advance_i),
        .clear_i   (clear_i),
        .row_clk_i (row_clk),
        .row_i     (row[e+1]),
        .row_o     (row[e]),
        .sub_i     (sub_i[e]),
        .rows_i    (rows_i),
        .sel_code_o(next_code[e]),
        .anchored_i(anchored_i),
        .gap_open_i(gap_open_i),
        .gap_ext_i (gap_ext_i),
        .match_i   (match_i),
        .mismatch_i(mismatch_i),
        .n_score_i (n_score_i),
        .slot_i    (slot[e]),
        .slot_o    (slot[e+1]),
        .dir_o     (dir_o[e])
    );
  end

  // Element e selects by the code in step one of element e - 1
  always_comb begin
    sel_code_o[0] = feed_code_i;
    for (int e = 1; e < Pes; e++) begin
      sel_code_o[e] = next_code[e-1];
    end
  end

  assign slot_o = slot[Pes];

  logic unused;
  assign unused = ^{row[0], next_code[Pes-1]};

  // Rows never shift while columns move
  `UV_ASSERT(NoShiftWhileAdvance, !(row_shift_i && advance_i))
  `UV_ASSERT(RowsInRange, rows_i <= (TbPeIdxW + 1)'(TbPes))

endmodule
