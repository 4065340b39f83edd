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
    // One advance enable for every element, or one copy per group
    parameter int unsigned AdvanceCopies = 1,
    localparam int unsigned RowBits = row_bits(Build),
    localparam int unsigned CodeW = (Build == BUILD_NUCLEOTIDE) ? NucResW : ResW
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic         [AdvanceCopies-1:0] advance_i,
    input  uv_slot_in_t                      slot_i,
    output uv_slot_out_t                     slot_o,
    input  logic                             row_shift_i,
    input  logic         [      RowBits-1:0] row_i,
    input  logic         [         GapW-1:0] gap_open_i,
    input  logic         [         GapW-1:0] gap_ext_i,
    input  logic         [         SubW-1:0] match_i,
    input  logic         [         SubW-1:0] mismatch_i,
    input  logic         [         SubW-1:0] n_score_i,

    // Traceback score look-ups in elements 0 to 31 (protein)
    input  logic                       tb_sel_i,
    input  logic [TbPes-1:0][ResW-1:0] tb_sel_code_i,
    output logic [TbPes-1:0][SubW-1:0] tb_sub_o,

    // Packed passes: group bits and one exit tap per group
    input  uv_group_cfg_t  [QueryGroups-1:0] group_cfg_i,
    input  logic                             tap_on_i,
    input  logic                             tap_stream_i,
    output logic           [QueryGroups-1:0] tap_valid_o,
    input  logic           [QueryGroups-1:0] tap_ready_i,
    output uv_tap_result_t [QueryGroups-1:0] tap_o,
    output logic                             tap_room_o
);

  // Row clock
  logic row_clk;

  uv_clock_gate u_row_gate (
      .clk_i    (clk_i),
      .en_i     (row_shift_i),
      .test_en_i(1'b0),
      .clk_o    (row_clk)
  );

  // Scores on the links keep alternate bits inverted, the way the elements'
  // adder and majority cells use them
  localparam logic [ScoreW-1:0] OddBits = ScoreW'(10'b10_1010_1010);
  localparam logic [ScoreW-1:0] EvenBits = ~OddBits;
  localparam int unsigned LinkRowBits = (Build == BUILD_NUCLEOTIDE) ? NucResW : RowBits;

  // Links, index k enters element k
  logic [LinkRowBits-1:0] row       [Pes+1];
  logic                   active    [Pes+1];
  logic                   valid     [Pes+1];
  logic                   first     [Pes+1];
  logic [      CodeW-1:0] code      [Pes+1];
  logic [     ScoreW-1:0] h         [Pes+1];
  logic [       ScoreW:0] h_open    [Pes+1];
  logic [     ScoreW-1:0] h_open_inv[Pes+1];
  logic [     ScoreW-1:0] f         [Pes+1];
  logic [     ScoreW-1:0] col_max   [Pes+1];

  // Job constants. Each group of elements gets its own copy through two
  // register levels, because a single net to every element is far too slow
  // before buffering. The job's configuration changes only between jobs, long
  // before the first advance of a pass, so the two cycles of delay never show.
  // The copies carry keep so that synthesis does not merge them again.
  localparam int unsigned GroupPes = ArrayGroupPes;
  localparam int unsigned NumGroups = array_groups(Pes);
  localparam int unsigned GroupsPerBranch = 8;
  localparam int unsigned NumBranches = (NumGroups + GroupsPerBranch - 1) / GroupsPerBranch;

  typedef struct packed {
    logic [GapW-1:0] gap_open;
    logic [GapW-1:0] gap_ext;
    logic [SubW-1:0] match;
    logic [SubW-1:0] mismatch;
    logic [SubW-1:0] n_score;
  } job_const_t;

  job_const_t job_const;

  assign job_const.gap_open = gap_open_i ^ OddBits[GapW-1:0];
  assign job_const.gap_ext = gap_ext_i ^ OddBits[GapW-1:0];
  assign job_const.match = match_i ^ OddBits[SubW-1:0];
  assign job_const.mismatch = mismatch_i ^ OddBits[SubW-1:0];
  assign job_const.n_score = n_score_i ^ OddBits[SubW-1:0];

  for (genvar b = 0; b < NumBranches; b++) begin : g_branch
    (* keep *) job_const_t const_q;

    (* keep *)
    always_ff @(posedge clk_i) begin
      const_q <= job_const;
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    (* keep *) job_const_t const_q;

    (* keep *)
    always_ff @(posedge clk_i) begin
      const_q <= g_branch[g/GroupsPerBranch].const_q;
    end
  end

  // Boundary slot into element 0
  logic [ScoreW:0] h_open_in;

  assign h_open_in = {1'b0, slot_i.h} - (ScoreW + 1)'(gap_open_i);
  assign active[0] = 1'b0;
  assign first[0] = slot_i.first;
  assign h[0] = slot_i.h ^ EvenBits;
  assign h_open[0] = {h_open_in[ScoreW], h_open_in[ScoreW-1:0] ^ OddBits};
  assign h_open_inv[0] = h_open_in[ScoreW-1:0] ^ EvenBits;
  assign f[0] = slot_i.f ^ EvenBits;
  assign col_max[0] = OddBits;

  // A nucleotide row past the end of the query enters as code 7, and an idle
  // nucleotide slot carries code 7 in place of a valid tag
  if (Build == BUILD_NUCLEOTIDE) begin : g_nucleotide_in
    uv_nuc_row_t row_in;

    assign row_in   = uv_nuc_row_t'(row_i);
    assign row[0]   = row_in.active ? row_in.code : '1;
    assign valid[0] = 1'b0;
    assign code[0]  = slot_i.valid ? slot_i.code[CodeW-1:0] : '1;
  end else begin : g_protein_in
    uv_prot_row_t row_in;
    uv_prot_row_t row_coded;

    assign row_in = uv_prot_row_t'(row_i);
    assign row_coded.active = row_in.active;
    for (genvar d = 0; d < AlphaMax; d++) begin : g_code_scores
      assign row_coded.scores[d] = row_in.scores[d] ^ OddBits[SubW-1:0];
    end
    assign row[0]   = row_coded;
    assign valid[0] = slot_i.valid;
    assign code[0]  = slot_i.code[CodeW-1:0];
  end

  // Advance copy of each group
  logic [NumGroups-1:0] group_advance;

  if (AdvanceCopies < 1 || AdvanceCopies > NumGroups) begin : g_copies_check
    $error("uv_array: AdvanceCopies must be from 1 to the number of groups");
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group_advance
    assign group_advance[g] = advance_i[g*AdvanceCopies/NumGroups];
  end

  // Traceback select of each element, tied off past element 31
  localparam int unsigned TbSelectPes = (Build == BUILD_PROTEIN) ? TbPes : 0;

  logic [ResW-1:0] pe_tb_sel_code[Pes];
  logic [SubW-1:0] pe_tb_sub     [Pes];

  for (genvar k = 0; k < Pes; k++) begin : g_pe_tb_code
    if (k < TbSelectPes) begin : g_select
      assign pe_tb_sel_code[k] = tb_sel_code_i[k];
    end else begin : g_tie
      assign pe_tb_sel_code[k] = '0;
    end
  end

  // Query groups of a packed pass. A chain shorter than eight elements is
  // only built for timing and has no groups.
  localparam int unsigned QueryPes = Pes / QueryGroups;
  localparam bit HasGroups = (QueryPes != 0) && (Pes % QueryGroups == 0);

  // Entry gates. The first element of a group that starts a query sees from
  // above what element 0 sees in strip 0: H, F and the column maximum at
  // zero, h_open at minus the gap open, and an inactive row.
  logic [ScoreW-1:0] pe_h           [Pes];
  logic [  ScoreW:0] pe_h_open      [Pes];
  logic [ScoreW-1:0] pe_h_open_inv  [Pes];
  logic [ScoreW-1:0] pe_f           [Pes];
  logic [ScoreW-1:0] pe_col_max     [Pes];
  logic              pe_above_active[Pes];

  for (genvar k = 0; k < Pes; k++) begin : g_link
    if (HasGroups && k != 0 && k % QueryPes == 0) begin : g_gate
      logic            gate_on_q;
      logic [GapW-1:0] gap_open;
      logic [ScoreW:0] zero_open;
      logic [ScoreW:0] zero_open_q;

      // Both registers load long before slots of the pass reach the group
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          gate_on_q <= 1'b0;
        end else begin
          gate_on_q <= group_cfg_i[k/QueryPes].start;
        end
      end

      assign gap_open  = g_group[k/GroupPes].const_q.gap_open ^ OddBits[GapW-1:0];
      assign zero_open = (ScoreW + 1)'(0) - (ScoreW + 1)'(gap_open);

      always_ff @(posedge clk_i) begin
        zero_open_q <= {zero_open[ScoreW], zero_open[ScoreW-1:0] ^ OddBits};
      end

      assign pe_h[k] = gate_on_q ? EvenBits : h[k];
      assign pe_h_open[k] = gate_on_q ? zero_open_q : h_open[k];
      assign pe_h_open_inv[k] = gate_on_q ? ~zero_open_q[ScoreW-1:0] : h_open_inv[k];
      assign pe_f[k] = gate_on_q ? EvenBits : f[k];
      assign pe_col_max[k] = gate_on_q ? OddBits : col_max[k];
      assign pe_above_active[k] = active[k] && !gate_on_q;
    end else begin : g_through
      assign pe_h[k] = h[k];
      assign pe_h_open[k] = h_open[k];
      assign pe_h_open_inv[k] = h_open_inv[k];
      assign pe_f[k] = f[k];
      assign pe_col_max[k] = col_max[k];
      assign pe_above_active[k] = active[k];
    end
  end

  // Elements
  for (genvar k = 0; k < Pes; k++) begin : g_pe
    uv_array_pe #(
        .Build      (Build),
        .Last       (k == Pes - 1),
        .RowInverted(k % 2 == 1),
        .TbSelect   (k < TbSelectPes)
    ) u_pe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .advance_i     (group_advance[k/GroupPes]),
        .row_clk_i     (row_clk),
        .row_i         (row[k]),
        .row_o         (row[k+1]),
        .active_o      (active[k+1]),
        .gap_open_i    (g_group[k/GroupPes].const_q.gap_open),
        .gap_ext_i     (g_group[k/GroupPes].const_q.gap_ext),
        .match_i       (g_group[k/GroupPes].const_q.match),
        .mismatch_i    (g_group[k/GroupPes].const_q.mismatch),
        .n_score_i     (g_group[k/GroupPes].const_q.n_score),
        .valid_i       (valid[k]),
        .first_i       (first[k]),
        .code_i        (code[k]),
        .h_i           (pe_h[k]),
        .h_open_i      (pe_h_open[k]),
        .h_open_inv_i  (pe_h_open_inv[k]),
        .f_i           (pe_f[k]),
        .col_max_i     (pe_col_max[k]),
        .above_active_i(pe_above_active[k]),
        .valid_o       (valid[k+1]),
        .first_o       (first[k+1]),
        .code_o        (code[k+1]),
        .h_o           (h[k+1]),
        .h_open_o      (h_open[k+1]),
        .h_open_inv_o  (h_open_inv[k+1]),
        .f_o           (f[k+1]),
        .col_max_o     (col_max[k+1]),
        .tb_sel_i      (tb_sel_i),
        .tb_sel_code_i (pe_tb_sel_code[k]),
        .tb_sub_o      (pe_tb_sub[k])
    );
  end

  // Traceback scores, plain signed, and zero from an inactive row
  for (genvar e = 0; e < TbPes; e++) begin : g_tb_sub
    if (e < TbSelectPes && e < Pes) begin : g_entry
      assign tb_sub_o[e] = active[e+1] ? (pe_tb_sub[e] ^ OddBits[SubW-1:0]) : '0;
    end else begin : g_zero
      assign tb_sub_o[e] = '0;
    end
  end

  // Element P-1 out
  assign slot_o.first = first[Pes];
  assign slot_o.h = h[Pes] ^ EvenBits;
  assign slot_o.f = f[Pes] ^ EvenBits;
  assign slot_o.col_max = col_max[Pes] ^ OddBits;

  logic unused_tail;
  assign unused_tail = ^{row[Pes], active[Pes], code[Pes], h_open[Pes], h_open_inv[Pes], slot_i.code};

  if (TbSelectPes == 0) begin : g_no_tb
    logic unused_tb;
    assign unused_tb = ^{tb_sel_i, tb_sel_code_i, pe_tb_sub[0]};
  end else if (TbSelectPes > Pes) begin : g_short_tb
    logic unused_tb;
    assign unused_tb = ^tb_sel_code_i;
  end

  if (Build == BUILD_NUCLEOTIDE) begin : g_nucleotide_out
    // A slot leaves exactly 2P advances after it entered, so once 2P advances
    // have passed since reset the slot out is one that entered after reset.
    // Until then it is idle, whatever its code.
    localparam int unsigned FillW = $clog2(2 * Pes + 1);
    localparam logic [FillW-1:0] FillAdvances = FillW'(2 * Pes);

    logic [FillW-1:0] fill_count_q;
    logic             filled;
    logic             unused_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_count_q <= '0;
      end else if (group_advance[NumGroups-1] && !filled) begin
        fill_count_q <= fill_count_q + FillW'(1);
      end
    end

    assign filled = fill_count_q == FillAdvances;
    assign slot_o.valid = filled && !(code[Pes][2] && code[Pes][1]);
    assign unused_valid = valid[Pes];
  end else begin : g_protein_out
    assign slot_o.valid = valid[Pes];
  end

  // Exit taps, on the link below the last element of each group. The slot
  // there on an advance is of the stream that element 0 takes on it.
  if (HasGroups) begin : g_taps
    logic [QueryGroups-1:0] tap_room;

    for (genvar g = 0; g < QueryGroups; g++) begin : g_tap
      localparam int unsigned Link = (g + 1) * QueryPes;

      logic slot_valid;

      if (Build == BUILD_NUCLEOTIDE) begin : g_nucleotide_valid
        assign slot_valid = !(code[Link][2] && code[Link][1]);
      end else begin : g_protein_valid
        assign slot_valid = valid[Link];
      end

      uv_array_tap #(
          .MergeLast(g != QueryGroups - 1)
      ) u_tap (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .advance_i     (group_advance[(Link-1)/GroupPes]),
          .tap_on_i      (tap_on_i),
          .group_cfg_i   (group_cfg_i[g]),
          .stream_i      (tap_stream_i),
          .slot_valid_i  (slot_valid),
          .slot_first_i  (first[Link]),
          .h_i           (h[Link] ^ EvenBits),
          .col_max_i     (col_max[Link] ^ OddBits),
          .result_valid_o(tap_valid_o[g]),
          .result_ready_i(tap_ready_i[g]),
          .result_o      (tap_o[g]),
          .room_o        (tap_room[g])
      );
    end

    assign tap_room_o = &tap_room;
  end else begin : g_no_taps
    logic unused_taps;

    assign tap_valid_o = '0;
    assign tap_o = '0;
    assign tap_room_o = 1'b1;
    assign unused_taps = ^{group_cfg_i, tap_on_i, tap_stream_i, tap_ready_i};
  end

  // Checks
  logic advance;
  assign advance = advance_i[0];

  `UV_ASSERT_KNOWN(AdvanceKnown, advance_i)
  `UV_ASSERT(AdvanceCopiesAgree, advance_i == '0 || advance_i == '1)
  `UV_ASSERT_KNOWN(RowShiftKnown, row_shift_i)
  `UV_ASSERT_MUTEX(AdvanceRowShiftMutex, advance, row_shift_i)
  `UV_ASSERT(InTagsKnown, advance |-> !$isunknown({slot_i.valid, slot_i.first}))
  `UV_ASSERT_KNOWN(OutValidKnown, slot_o.valid)
  `UV_ASSERT(OutFirstKnown, slot_o.valid |-> !$isunknown(slot_o.first))
  if (Build == BUILD_NUCLEOTIDE) begin : g_code_checks
    // The elements take bit 2 of a code as N, which holds for codes 0 to 4 only
    uv_nuc_row_t row_in;
    assign row_in = uv_nuc_row_t'(row_i);
    `UV_ASSERT(NucCodeRange, advance && slot_i.valid |-> slot_i.code <= ResW'(NucN))
    `UV_ASSERT(NucRowCodeRange, row_shift_i && row_in.active |-> row_in.code <= NucN)
  end
  `UV_ASSERT_KNOWN(TbSelKnown, tb_sel_i)
  `UV_ASSERT(TbSelIdle, tb_sel_i |-> !advance)
  if (TbSelectPes == 0) begin : g_tb_sel_check
    `UV_ASSERT(TbSelUnused, !tb_sel_i)
  end
  `UV_COVER(OddStall, !advance && $past(advance) ##1 advance)
  `UV_COVER(EvenStall, !advance && $past(advance) ##1 !advance ##1 advance)
  `UV_COVER(FirstOut, slot_o.valid && slot_o.first && advance)

`ifndef SYNTHESIS
  // Every element's parity toggle follows the count of advances
  logic parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
    end else if (advance) begin
      parity_q <= !parity_q;
    end
  end

  for (genvar k = 0; k < Pes; k++) begin : g_parity_check
    `UV_ASSERT(ParityMatch, g_pe[k].u_pe.parity_q == parity_q)
  end
`endif

endmodule
