// Alignment array element
`include "uv_assert.svh"

// One query row of the alignment array. Step one takes the slot from the row
// above and forms E, F, the diagonal term and the column maximum, and step two
// takes H as the largest of E, F and the diagonal term. Streams A and B swap
// steps on every advance, so E and the diagonal H of each stream pass through
// two registers in turn, and the outgoing H is the left H of the stream that
// comes back to step one. Every datapath register loads on every advance, so
// no register needs a select by stream or an enable.
module uv_array_pe
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN,
    parameter bit Last = 1'b0,
    parameter bit RowInverted = 1'b0,
    localparam int unsigned RowBits = row_bits(Build),
    localparam int unsigned CodeW = (Build == BUILD_NUCLEOTIDE) ? NucResW : ResW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic row_clk_i,

    // Query row chain
    input  logic [RowBits-1:0] row_i,
    output logic [RowBits-1:0] row_o,
    output logic               active_o,

    // Job constants
    input logic [GapW-1:0] gap_open_i,
    input logic [GapW-1:0] gap_ext_i,
    input logic [SubW-1:0] match_i,
    input logic [SubW-1:0] mismatch_i,
    input logic [SubW-1:0] n_score_i,

    // Slot from the row above, h_open being H minus gap open with the top bit
    // set when that is below zero
    input logic              valid_i,
    input logic              first_i,
    input logic [ CodeW-1:0] code_i,
    input logic [ScoreW-1:0] h_i,
    input logic [  ScoreW:0] h_open_i,
    input logic [ScoreW-1:0] f_i,
    input logic [ScoreW-1:0] col_max_i,
    input logic              above_active_i,

    // Slot to the row below
    output logic              valid_o,
    output logic              first_o,
    output logic [ CodeW-1:0] code_o,
    output logic [ScoreW-1:0] h_o,
    output logic [  ScoreW:0] h_open_o,
    output logic [ScoreW-1:0] f_o,
    output logic [ScoreW-1:0] col_max_o
);

  // Ripple compare, a > b. It maps to less area than the default comparator and
  // still fits either step with ample slack.
  function automatic logic greater(logic [ScoreW-1:0] a, logic [ScoreW-1:0] b);
    logic carry;
    carry = 1'b0;
    for (int i = 0; i < ScoreW; i++) begin
      carry = (a[i] && !b[i]) || ((a[i] || !b[i]) && carry);
    end
    return carry;
  endfunction

  // Ripple add and subtract, the top bit being the carry or the borrow. The
  // flow maps the + and - operators to a Kogge-Stone carry tree, which costs
  // area and buys nothing at this clock, so the chain is written out.
  function automatic logic [ScoreW:0] ripple_add(logic [ScoreW-1:0] a, logic [ScoreW-1:0] b);
    logic [ScoreW:0] sum;
    logic carry;
    carry = 1'b0;
    for (int i = 0; i < ScoreW; i++) begin
      sum[i] = a[i] ^ b[i] ^ carry;
      carry  = (a[i] && b[i]) || ((a[i] || b[i]) && carry);
    end
    sum[ScoreW] = carry;
    return sum;
  endfunction

  function automatic logic [ScoreW:0] ripple_sub(logic [ScoreW-1:0] a, logic [GapW-1:0] b);
    logic [ScoreW-1:0] subtrahend;
    logic [ScoreW:0] difference;
    logic borrow;
    subtrahend = ScoreW'(b);
    borrow = 1'b0;
    for (int i = 0; i < ScoreW; i++) begin
      difference[i] = a[i] ^ subtrahend[i] ^ borrow;
      borrow = (!a[i] && subtrahend[i]) || ((!a[i] || subtrahend[i]) && borrow);
    end
    difference[ScoreW] = borrow;
    return difference;
  endfunction

  // Advance clock
  logic clk_adv;

  uv_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (advance_i),
      .test_en_i(1'b0),
      .clk_o    (clk_adv)
  );

  // The library flop has only an inverted output, so a register that feeds a
  // port or another register directly stores the complement of its value.
  // That removes an inverter on nearly every bit. The row chain flips
  // polarity at every element for the same reason.

  // Query row
  logic [RowBits-1:0] row_q;
  logic [RowBits-1:0] row_value;

  always_ff @(posedge row_clk_i) begin
    row_q <= row_i;
  end

  assign row_o = ~row_q;
  assign row_value = RowInverted ? ~row_q : row_q;

  // Substitution score
  logic [SubW-1:0] score;

  if (Build == BUILD_NUCLEOTIDE) begin : g_nucleotide
    uv_nuc_row_t row;
    logic either_n;
    logic same;

    assign row = uv_nuc_row_t'(row_value);
    assign active_o = row.active;

    // Codes 5 to 7 never reach the array, so bit 2 alone marks N. The one-hot
    // and-or form maps to about half the area of a priority select.
    assign either_n = code_i[2] || row.code[2];
    assign same = code_i[1:0] == row.code[1:0];
    assign score = ({SubW{either_n}} & n_score_i)
                 | ({SubW{!either_n && same}} & match_i)
                 | ({SubW{!either_n && !same}} & mismatch_i);
  end else begin : g_protein
    uv_prot_row_t row;
    logic unused_scores;

    assign row = uv_prot_row_t'(row_value);
    assign active_o = row.active;
    assign score = row.scores[code_i];
    assign unused_scores = ^{match_i, mismatch_i, n_score_i};
  end

  // Registers, the ones named inv holding complements
  logic [ScoreW-1:0] e_q;
  logic [ScoreW-1:0] e_left_inv_q;
  logic [ScoreW-1:0] diag_q;
  logic [ScoreW-1:0] diag_left_inv_q;
  logic [ScoreW-1:0] stage_f_q;
  logic [ScoreW-1:0] stage_diag_q;
  logic [ScoreW-1:0] stage_max_q;
  logic [ CodeW-1:0] stage_code_q;
  logic              stage_first_q;
  logic              stage_valid_q;
  logic [ScoreW-1:0] h_inv_q;
  logic [ScoreW-1:0] f_inv_q;
  logic [ScoreW-1:0] col_max_inv_q;
  logic [ CodeW-1:0] code_inv_q;
  logic              first_inv_q;
  logic              valid_inv_q;
  logic [ScoreW-1:0] e_left;
  logic [ScoreW-1:0] diag_left;
  logic [ScoreW-1:0] h_link;

  assign e_left = ~e_left_inv_q;
  assign diag_left = ~diag_left_inv_q;
  assign h_link = ~h_inv_q;

  // Step one
  logic [  ScoreW:0] e_ext;
  logic              e_h_greater;
  logic              e_take_h;
  logic              e_take_ext;
  logic [ScoreW-1:0] e_new;
  logic [  ScoreW:0] f_ext;
  logic              f_h_greater;
  logic              f_take_h;
  logic              f_take_ext;
  logic [ScoreW-1:0] f_new;
  logic [ScoreW-1:0] diag_base;
  logic [  ScoreW:0] diag_sum;
  logic              diag_up;
  logic [ScoreW-1:0] diag_new;
  logic [ScoreW-1:0] col_max_new;

  // The differences keep their borrow in the top bit. A negative term never
  // wins, and when both are negative the select lines are both low, which
  // gives the floor at zero without gates on the data bits. The first tag
  // clears both select lines of E the same way, so left H and left E count as
  // zero while the subtract on H stays shared with the next row.
  assign e_ext = ripple_sub(e_left, gap_ext_i);
  assign e_h_greater = greater(h_open_o[ScoreW-1:0], e_ext[ScoreW-1:0]);
  assign e_take_h = !h_open_o[ScoreW] && (e_ext[ScoreW] || e_h_greater);
  assign e_take_ext = !e_ext[ScoreW] && !e_take_h;
  assign e_new = ({ScoreW{e_take_h && !first_i}} & h_open_o[ScoreW-1:0])
               | ({ScoreW{e_take_ext && !first_i}} & e_ext[ScoreW-1:0]);

  assign f_ext = ripple_sub(f_i, gap_ext_i);
  assign f_h_greater = greater(h_open_i[ScoreW-1:0], f_ext[ScoreW-1:0]);
  assign f_take_h = !h_open_i[ScoreW] && (f_ext[ScoreW] || f_h_greater);
  assign f_take_ext = !f_ext[ScoreW] && !f_take_h;
  assign f_new = ({ScoreW{f_take_h}} & h_open_i[ScoreW-1:0])
               | ({ScoreW{f_take_ext}} & f_ext[ScoreW-1:0]);

  // Diagonal. With a positive score a carry out means the sum passed the top,
  // with a negative one a missing carry means it went below zero, so one
  // majority gate per bit does both the clamp and the floor.
  assign diag_base = diag_left & {ScoreW{!first_i}};
  assign diag_sum = ripple_add(diag_base, {{(ScoreW - SubW) {score[SubW-1]}}, score});
  assign diag_up = !score[SubW-1];
  assign diag_new = (diag_sum[ScoreW-1:0] & {ScoreW{diag_sum[ScoreW]}})
                  | (diag_sum[ScoreW-1:0] & {ScoreW{diag_up}})
                  | {ScoreW{diag_sum[ScoreW] && diag_up}};

  assign col_max_new = (above_active_i && greater(h_i, col_max_i)) ? h_i : col_max_i;

  // Step two
  logic              take_e;
  logic [ScoreW-1:0] e_or_f;
  logic              take_diag;
  logic [ScoreW-1:0] h_new;
  logic [ScoreW-1:0] col_max_out;

  assign take_e = greater(e_q, stage_f_q);
  assign e_or_f = take_e ? e_q : stage_f_q;
  assign take_diag = greater(stage_diag_q, e_or_f);
  assign h_new = take_diag ? stage_diag_q : e_or_f;

  if (Last) begin : g_merge_own
    assign col_max_out = (active_o && greater(h_new, stage_max_q)) ? h_new : stage_max_q;
  end else begin : g_pass_max
    assign col_max_out = stage_max_q;
  end

  always_ff @(posedge clk_adv) begin
    e_q             <= e_new;
    e_left_inv_q    <= ~e_q;
    diag_q          <= h_i;
    diag_left_inv_q <= ~diag_q;
    stage_f_q       <= f_new;
    stage_diag_q    <= diag_new;
    stage_max_q     <= col_max_new;
    stage_code_q    <= code_i;
    stage_first_q   <= first_i;
    h_inv_q         <= ~h_new;
    f_inv_q         <= ~stage_f_q;
    col_max_inv_q   <= ~col_max_out;
    code_inv_q      <= ~stage_code_q;
    first_inv_q     <= ~stage_first_q;
  end

  always_ff @(posedge clk_adv or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      valid_inv_q   <= 1'b1;
    end else begin
      stage_valid_q <= valid_i;
      valid_inv_q   <= !stage_valid_q;
    end
  end

  // Slot out
  assign valid_o = !valid_inv_q;
  assign first_o = !first_inv_q;
  assign code_o = ~code_inv_q;
  assign h_o = h_link;
  assign h_open_o = ripple_sub(h_link, gap_open_i);
  assign f_o = ~f_inv_q;
  assign col_max_o = ~col_max_inv_q;

`ifndef SYNTHESIS
  // Stream parity, kept for the checks only. The register pairs keep the
  // streams apart, so no logic needs it.
  logic parity_q;

  always_ff @(posedge clk_adv or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= !parity_q;
    end
  end
`endif

  `UV_ASSERT_KNOWN(ValidKnown, valid_o)
  `UV_ASSERT(FirstKnown, valid_o |-> !$isunknown(first_o))

endmodule
