// Alignment array
`include "uv_assert.svh"

// A chain of P elements, one query row each. Element 0 takes the boundary's
// slot on every advance and a slot leaves element P-1 exactly 2P advances
// later, with streams A and B on alternate advances. The query rows shift in
// from element 0 on a clock gate of their own.
module uv_array
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN,
    // Shorter chains are only built for timing the elements
    parameter int unsigned Pes = build_pes(Build),
    localparam int unsigned RowBits = row_bits(Build),
    localparam int unsigned CodeW = (Build == BUILD_NUCLEOTIDE) ? NucResW : ResW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       advance_i,
    input  uv_slot_in_t                slot_i,
    output uv_slot_out_t               slot_o,
    input  logic                       row_shift_i,
    input  logic         [RowBits-1:0] row_i,
    input  logic         [   GapW-1:0] gap_open_i,
    input  logic         [   GapW-1:0] gap_ext_i,
    input  logic         [   SubW-1:0] match_i,
    input  logic         [   SubW-1:0] mismatch_i,
    input  logic         [   SubW-1:0] n_score_i
);

  // Row clock
  logic row_clk;

  uv_clock_gate u_row_gate (
      .clk_i    (clk_i),
      .en_i     (row_shift_i),
      .test_en_i(1'b0),
      .clk_o    (row_clk)
  );

  // Links, index k enters element k
  logic [RowBits-1:0] row    [Pes+1];
  logic               active [Pes+1];
  logic               valid  [Pes+1];
  logic               first  [Pes+1];
  logic [  CodeW-1:0] code   [Pes+1];
  logic [ ScoreW-1:0] h      [Pes+1];
  logic [   ScoreW:0] h_open [Pes+1];
  logic [ ScoreW-1:0] f      [Pes+1];
  logic [ ScoreW-1:0] col_max[Pes+1];

  // Boundary slot into element 0
  assign row[0] = row_i;
  assign active[0] = 1'b0;
  assign valid[0] = slot_i.valid;
  assign first[0] = slot_i.first;
  assign code[0] = slot_i.code[CodeW-1:0];
  assign h[0] = slot_i.h;
  assign h_open[0] = {1'b0, slot_i.h} - (ScoreW + 1)'(gap_open_i);
  assign f[0] = slot_i.f;
  assign col_max[0] = '0;

  // Elements
  for (genvar k = 0; k < Pes; k++) begin : g_pe
    uv_array_pe #(
        .Build      (Build),
        .Last       (k == Pes - 1),
        .RowInverted(k % 2 == 1)
    ) u_pe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .advance_i     (advance_i),
        .row_clk_i     (row_clk),
        .row_i         (row[k]),
        .row_o         (row[k+1]),
        .active_o      (active[k+1]),
        .gap_open_i    (gap_open_i),
        .gap_ext_i     (gap_ext_i),
        .match_i       (match_i),
        .mismatch_i    (mismatch_i),
        .n_score_i     (n_score_i),
        .valid_i       (valid[k]),
        .first_i       (first[k]),
        .code_i        (code[k]),
        .h_i           (h[k]),
        .h_open_i      (h_open[k]),
        .f_i           (f[k]),
        .col_max_i     (col_max[k]),
        .above_active_i(active[k]),
        .valid_o       (valid[k+1]),
        .first_o       (first[k+1]),
        .code_o        (code[k+1]),
        .h_o           (h[k+1]),
        .h_open_o      (h_open[k+1]),
        .f_o           (f[k+1]),
        .col_max_o     (col_max[k+1])
    );
  end

  // Element P-1 out
  assign slot_o.valid = valid[Pes];
  assign slot_o.first = first[Pes];
  assign slot_o.h = h[Pes];
  assign slot_o.f = f[Pes];
  assign slot_o.col_max = col_max[Pes];

  logic unused_tail;
  assign unused_tail = ^{row[Pes], active[Pes], code[Pes], h_open[Pes], slot_i.code};

  // Checks
  `UV_ASSERT_KNOWN(AdvanceKnown, advance_i)
  `UV_ASSERT_KNOWN(RowShiftKnown, row_shift_i)
  `UV_ASSERT_MUTEX(AdvanceRowShiftMutex, advance_i, row_shift_i)
  `UV_ASSERT(InTagsKnown, advance_i |-> !$isunknown({slot_i.valid, slot_i.first}))
  `UV_ASSERT_KNOWN(OutValidKnown, slot_o.valid)
  `UV_ASSERT(OutFirstKnown, slot_o.valid |-> !$isunknown(slot_o.first))
  if (Build == BUILD_NUCLEOTIDE) begin : g_code_checks
    // The elements take bit 2 of a code as N, which holds for codes 0 to 4 only
    uv_nuc_row_t row_in;
    assign row_in = uv_nuc_row_t'(row_i);
    `UV_ASSERT(NucCodeRange, advance_i && slot_i.valid |-> slot_i.code <= ResW'(NucN))
    `UV_ASSERT(NucRowCodeRange, row_shift_i && row_in.active |-> row_in.code <= NucN)
  end
  `UV_COVER(OddStall, !advance_i && $past(advance_i) ##1 advance_i)
  `UV_COVER(EvenStall, !advance_i && $past(advance_i) ##1 !advance_i ##1 advance_i)
  `UV_COVER(FirstOut, slot_o.valid && slot_o.first && advance_i)

`ifndef SYNTHESIS
  // Every element's parity toggle follows the count of advances
  logic parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
    end else if (advance_i) begin
      parity_q <= !parity_q;
    end
  end

  for (genvar k = 0; k < Pes; k++) begin : g_parity_check
    `UV_ASSERT(ParityMatch, g_pe[k].u_pe.parity_q == parity_q)
  end
`endif

endmodule
