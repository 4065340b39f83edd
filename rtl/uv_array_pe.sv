// Alignment array element
`include "uv_assert.svh"

// One query row of the alignment array. Step one takes the slot from the row
// above and forms E, F, the diagonal term and the column maximum, and step two
// takes H as the largest of E, F and the diagonal term. Streams A and B swap
// steps on every advance, so every per-stream value passes through two
// registers in turn and no register needs a stream select or an enable.
module uv_array_pe
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN,
    parameter bit Last = 1'b0,
    parameter bit RowInverted = 1'b0,
    // Protein elements 0 to 31 also serve the traceback's score look-ups
    parameter bit TbSelect = 1'b0,
    localparam int unsigned RowBits = (Build == BUILD_NUCLEOTIDE) ? NucResW : row_bits(Build),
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

    // Job constants, odd bits inverted
    input logic [GapW-1:0] gap_open_i,
    input logic [GapW-1:0] gap_ext_i,
    input logic [SubW-1:0] match_i,
    input logic [SubW-1:0] mismatch_i,
    input logic [SubW-1:0] n_score_i,

    // Slot from the row above. H and F have their even bits inverted and the
    // column maximum its odd bits. H minus gap open comes in both codings, so
    // that each compare and select can take the one it needs without
    // inverters, and the top bit of h_open is the borrow.
    input logic              valid_i,
    input logic              first_i,
    input logic [ CodeW-1:0] code_i,
    input logic [ScoreW-1:0] h_i,
    input logic [  ScoreW:0] h_open_i,
    input logic [ScoreW-1:0] h_open_inv_i,
    input logic [ScoreW-1:0] f_i,
    input logic [ScoreW-1:0] col_max_i,
    input logic              above_active_i,

    // Slot to the row below, coded the same way
    output logic              valid_o,
    output logic              first_o,
    output logic [ CodeW-1:0] code_o,
    output logic [ScoreW-1:0] h_o,
    output logic [  ScoreW:0] h_open_o,
    output logic [ScoreW-1:0] h_open_inv_o,
    output logic [ScoreW-1:0] f_o,
    output logic [ScoreW-1:0] col_max_o,

    // Traceback score look-up, odd bits inverted like the row
    input  logic            tb_sel_i,
    input  logic [ResW-1:0] tb_sel_code_i,
    output logic [SubW-1:0] tb_sub_o
);

  // The adder and majority cells invert their outputs, so every score that
  // meets a cell is kept with alternate bits inverted. The library flop has
  // only an inverted output as well, and each register below holds whichever
  // coding puts the cell's pin straight on that output.
  localparam logic [ScoreW-1:0] OddBits = ScoreW'(10'b10_1010_1010);
  localparam logic [ScoreW-1:0] EvenBits = ~OddBits;

  // Advance clock
  logic clk_adv;

  uv_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (advance_i),
      .test_en_i(1'b0),
      .clk_o    (clk_adv)
  );

  // Query row, flipped at every element
  logic [RowBits-1:0] row_q;
  logic [RowBits-1:0] row_value;

  always_ff @(posedge row_clk_i) begin
    row_q <= row_i;
  end

  assign row_o = ~row_q;
  assign row_value = RowInverted ? ~row_q : row_q;

  // Substitution score, odd bits inverted
  logic [SubW-1:0] score;

  if (Build == BUILD_NUCLEOTIDE) begin : g_nucleotide
    logic either_n;
    logic same;

    // An inactive row holds code 7. Codes 5 to 7 never reach the array in a
    // valid slot, so bit 2 alone marks N.
    assign active_o = !(row_value[2] && row_value[1]);
    assign either_n = code_i[2] || row_value[2];
    assign same = code_i[1:0] == row_value[1:0];
    assign score = ({SubW{either_n}} & n_score_i)
                 | ({SubW{!either_n && same}} & match_i)
                 | ({SubW{!either_n && !same}} & mismatch_i);

    logic unused_tb;

    assign tb_sub_o  = '0;
    assign unused_tb = ^{tb_sel_i, tb_sel_code_i};
  end else begin : g_protein
    uv_prot_row_t row;
    logic unused_scores;

    assign row = uv_prot_row_t'(row_value);
    assign active_o = row.active;
    assign unused_scores = ^{match_i, mismatch_i, n_score_i};

    // While the traceback owns the selects the array is idle, so the one
    // row select serves both
    if (TbSelect) begin : g_tb_select
      logic [ResW-1:0] select_code;

      assign select_code = tb_sel_i ? tb_sel_code_i : code_i;
      assign score = row.scores[select_code];
      assign tb_sub_o = score;
    end else begin : g_no_tb_select
      logic unused_tb;

      assign score = row.scores[code_i];
      assign tb_sub_o = '0;
      assign unused_tb = ^{tb_sel_i, tb_sel_code_i};
    end
  end

  // Registers
  logic [ScoreW-1:0] e_q;
  logic [ScoreW-1:0] e_left_q;
  logic [ScoreW-1:0] diag_q;
  logic [ScoreW-1:0] diag_left_q;
  logic [ScoreW-1:0] stage_f_q;
  logic [ScoreW-1:0] stage_diag_q;
  logic [ScoreW-1:0] stage_max_q;
  logic [ CodeW-1:0] stage_code_q;
  logic              stage_first_q;
  logic [ScoreW-1:0] h_q;
  logic [ScoreW-1:0] f_q;
  logic [ScoreW-1:0] col_max_q;
  logic [ CodeW-1:0] code_q;
  logic              first_q;

  // Step one: E
  logic [ScoreW-1:0] h_link;
  logic [ScoreW-1:0] e_ext;
  logic              e_borrow;
  logic              e_ext_at_least;
  logic              e_take_h;
  logic              e_take_ext;
  logic [ScoreW-1:0] e_new;

  assign h_link = ~h_q;
  assign h_open_inv_o = ~h_open_o[ScoreW-1:0];

  uv_ripple_subtract #(
      .Width      (ScoreW),
      .SubtrahendW(GapW)
  ) u_h_open (
      .minuend_i   (h_link),
      .subtrahend_i(gap_open_i),
      .difference_o(h_open_o[ScoreW-1:0]),
      .borrow_o    (h_open_o[ScoreW])
  );

  uv_ripple_subtract #(
      .Width      (ScoreW),
      .SubtrahendW(GapW)
  ) u_e_ext (
      .minuend_i   (~e_left_q),
      .subtrahend_i(gap_ext_i),
      .difference_o(e_ext),
      .borrow_o    (e_borrow)
  );

  uv_ripple_compare #(
      .Width  (ScoreW),
      .OrEqual(1'b1)
  ) u_e_compare (
      .a_i      (e_ext),
      .b_i      (h_open_inv_o),
      .greater_o(e_ext_at_least)
  );

  // A negative difference never wins, and with both negative both select
  // lines are low, which floors E at zero. The first tag clears both lines,
  // so left H and left E count as zero while h_open stays shared with the
  // row below.
  assign e_take_h = !h_open_o[ScoreW] && (e_borrow || !e_ext_at_least);
  assign e_take_ext = !e_borrow && !e_take_h;
  assign e_new = ({ScoreW{e_take_h && !first_i}} & (h_open_o[ScoreW-1:0] ^ OddBits))
               | ({ScoreW{e_take_ext && !first_i}} & (e_ext ^ OddBits));

  // Step one: F
  logic [ScoreW-1:0] f_ext;
  logic              f_borrow;
  logic              f_ext_at_least;
  logic              f_take_h;
  logic              f_take_ext;
  logic [ScoreW-1:0] f_new;

  uv_ripple_subtract #(
      .Width      (ScoreW),
      .SubtrahendW(GapW)
  ) u_f_ext (
      .minuend_i   (f_i),
      .subtrahend_i(gap_ext_i),
      .difference_o(f_ext),
      .borrow_o    (f_borrow)
  );

  uv_ripple_compare #(
      .Width  (ScoreW),
      .OrEqual(1'b1)
  ) u_f_compare (
      .a_i      (f_ext),
      .b_i      (h_open_inv_i),
      .greater_o(f_ext_at_least)
  );

  assign f_take_h = !h_open_i[ScoreW] && (f_borrow || !f_ext_at_least);
  assign f_take_ext = !f_borrow && !f_take_h;
  assign f_new = ({ScoreW{f_take_h}} & (h_open_i[ScoreW-1:0] ^ OddBits))
               | ({ScoreW{f_take_ext}} & (f_ext ^ OddBits));

  // Step one: diagonal
  logic [ScoreW-1:0] diag_base;
  logic [ScoreW-1:0] diag_addend;
  logic [  ScoreW:1] diag_carry;
  logic [ScoreW-1:0] diag_sum;
  logic              diag_up;
  logic [ScoreW-1:0] diag_new;

  // Zero with odd bits inverted is OddBits itself
  assign diag_base = first_i ? OddBits : diag_left_q;
  assign diag_up = score[SubW-1];
  assign diag_addend = {{(ScoreW - SubW) / 2{score[SubW-1], !score[SubW-1]}}, score};

  for (genvar k = 0; k < ScoreW; k++) begin : g_diag_add
    if (k == 0) begin : g_half
      uv_half_adder u_cell (
          .a_i     (diag_base[0]),
          .b_i     (diag_addend[0]),
          .carry_no(diag_carry[1]),
          .sum_no  (diag_sum[0])
      );
    end else begin : g_full
      uv_full_adder u_cell (
          .a_i     (diag_base[k]),
          .b_i     (diag_addend[k]),
          .carry_i (diag_carry[k]),
          .carry_no(diag_carry[k+1]),
          .sum_no  (diag_sum[k])
      );
    end
  end

  // The sum comes out with even bits inverted. With a positive score a carry
  // out means the sum passed the top, with a negative one a missing carry
  // means it went below zero, so one majority per bit clamps and floors.
  logic [ScoreW-1:0] diag_plain;

  assign diag_plain = diag_sum ^ EvenBits;
  assign diag_new = (diag_plain & {ScoreW{diag_carry[ScoreW]}})
                  | (diag_plain & {ScoreW{diag_up}})
                  | {ScoreW{diag_carry[ScoreW] && diag_up}};

  // Step one: column maximum
  logic              max_keep;
  logic [ScoreW-1:0] col_max_new;

  uv_ripple_compare #(
      .Width  (ScoreW),
      .OrEqual(1'b1)
  ) u_max_compare (
      .a_i      (col_max_i),
      .b_i      (h_i),
      .greater_o(max_keep)
  );

  assign col_max_new = (above_active_i && !max_keep) ? (h_i ^ EvenBits) : (col_max_i ^ OddBits);

  // Step two
  logic              take_e;
  logic [ScoreW-1:0] e_or_f;
  logic              take_diag;
  logic [ScoreW-1:0] h_new;
  logic [ScoreW-1:0] col_max_out;

  uv_ripple_compare #(
      .Width  (ScoreW),
      .OrEqual(1'b0)
  ) u_e_f_compare (
      .a_i      (~e_q),
      .b_i      (stage_f_q),
      .greater_o(take_e)
  );

  assign e_or_f = take_e ? (e_q ^ EvenBits) : (stage_f_q ^ EvenBits);

  uv_ripple_compare #(
      .Width  (ScoreW),
      .OrEqual(1'b0)
  ) u_diag_compare (
      .a_i      (~stage_diag_q),
      .b_i      (e_or_f ^ EvenBits),
      .greater_o(take_diag)
  );

  assign h_new = take_diag ? (stage_diag_q ^ EvenBits) : e_or_f;

  if (Last) begin : g_merge_own
    assign col_max_out = (active_o && h_new > (stage_max_q ^ OddBits)) ? h_new
                       : (stage_max_q ^ OddBits);
  end else begin : g_pass_max
    assign col_max_out = stage_max_q ^ OddBits;
  end

  // Datapath registers
  always_ff @(posedge clk_adv) begin
    e_q           <= e_new ^ EvenBits;
    e_left_q      <= ~e_q;
    diag_q        <= h_i;
    diag_left_q   <= ~diag_q;
    stage_f_q     <= f_new ^ EvenBits;
    stage_diag_q  <= diag_new ^ EvenBits;
    stage_max_q   <= col_max_new ^ OddBits;
    stage_code_q  <= code_i;
    stage_first_q <= first_i;
    h_q           <= h_new ^ OddBits;
    f_q           <= ~stage_f_q;
    col_max_q     <= col_max_out ^ EvenBits;
    code_q        <= ~stage_code_q;
    first_q       <= !stage_first_q;
  end

  // Valid tags. The nucleotide build marks an idle slot with a code instead,
  // so its elements carry no tag.
  if (Build == BUILD_PROTEIN) begin : g_valid
    logic stage_valid_q;
    logic valid_inv_q;

    always_ff @(posedge clk_adv or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q <= 1'b0;
        valid_inv_q   <= 1'b1;
      end else begin
        stage_valid_q <= valid_i;
        valid_inv_q   <= !stage_valid_q;
      end
    end

    assign valid_o = !valid_inv_q;
  end else begin : g_no_valid
    logic unused_valid;

    assign unused_valid = valid_i;
    assign valid_o = 1'b0;
  end

  // Slot out
  assign first_o = !first_q;
  assign code_o = ~code_q;
  assign h_o = ~h_q;
  assign f_o = ~f_q;
  assign col_max_o = ~col_max_q;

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

  if (Build == BUILD_PROTEIN) begin : g_valid_checks
    `UV_ASSERT_KNOWN(ValidKnown, valid_o)
    `UV_ASSERT(FirstKnown, valid_o |-> !$isunknown(first_o))
  end

  if (TbSelect && Build != BUILD_PROTEIN) begin : g_tb_build_check
    $error("uv_array_pe: only protein elements take the traceback selects");
  end

endmodule
