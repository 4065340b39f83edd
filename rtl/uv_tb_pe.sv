// Traceback element
`include "uv_assert.svh"

// One query row of the traceback engine with 16-bit signed scores. Step one
// takes the slot from the row above and forms F, the diagonal term and their
// maximum, and step two closes the E and H loop of the row. Each step is one
// register stage, so a column spends two advances in the element and step one
// of the next column runs beside step two of this one. The pair score is
// registered an advance ahead, as the column moves into the slot ahead of this
// element, so step one starts from a register in both builds. The arithmetic
// runs on the library's adder and majority cells with scores kept in offset
// binary and alternate bits inverted, as in the array element.
module uv_tb_pe
  import uv_pkg::*;
#(
    parameter  uv_build_e   Build       = BUILD_PROTEIN,
    parameter  int unsigned Index       = 0,
    // Nucleotide rows are inverted at every element of the row chain
    parameter  bit          RowInverted = 1'b0,
    localparam int unsigned RowBits     = row_bits(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic clear_i,

    // Nucleotide query row chain, clocked only when rows shift
    input  logic               row_clk_i,
    input  logic [RowBits-1:0] row_i,
    output logic [RowBits-1:0] row_o,

    // Code of the next column, protein score of that column from the array,
    // and the strip's rows
    input  logic        [  ResW-1:0] sel_code_i,
    input  logic signed [  SubW-1:0] sub_i,
    input  logic        [TbPeIdxW:0] rows_i,
    output logic        [  ResW-1:0] sel_code_o,

    // Pass constants, gap costs and nucleotide scores with odd bits inverted.
    // Anchored passes floor unreachable cells at TbFloor, the forward pass at zero.
    input logic            anchored_i,
    input logic [GapW-1:0] gap_open_i,
    input logic [GapW-1:0] gap_ext_i,
    input logic [SubW-1:0] match_i,
    input logic [SubW-1:0] mismatch_i,
    input logic [SubW-1:0] n_score_i,

    // Slot from the row above. Scores are offset binary (sign bit inverted),
    // H and F with their even bits inverted, the best term with its odd bits.
    // H minus gap open comes in both codings and the code is inverted.
    input logic                valid_i,
    input logic [    ResW-1:0] code_i,
    input logic                border_i,
    input logic [TbScoreW-1:0] h_i,
    input logic [TbScoreW-1:0] h_open_i,
    input logic [TbScoreW-1:0] h_open_inv_i,
    input logic [TbScoreW-1:0] f_i,
    input logic [TbScoreW-1:0] best_i,
    input logic [TbPeIdxW-1:0] best_row_i,

    // Slot to the row below, coded the same way
    output logic                valid_o,
    output logic [    ResW-1:0] code_o,
    output logic                border_o,
    output logic [TbScoreW-1:0] h_o,
    output logic [TbScoreW-1:0] h_open_o,
    output logic [TbScoreW-1:0] h_open_inv_o,
    output logic [TbScoreW-1:0] f_o,
    output logic [TbScoreW-1:0] best_o,
    output logic [TbPeIdxW-1:0] best_row_o,

    output uv_tb_dir_t dir_o
);

  // The cells invert their outputs and the library flop has only an inverted
  // output, so each register below holds the coding opposite to the one its
  // readers take, and they read it as ~x_q.
  localparam logic [TbScoreW-1:0] OddBits = {(TbScoreW / 2) {2'b10}};
  localparam logic [TbScoreW-1:0] EvenBits = ~OddBits;
  localparam logic [SubW-1:0] SubEvenBits = EvenBits[SubW-1:0];
  localparam logic [TbPeIdxW:0] Position = (TbPeIdxW + 1)'(Index);

  // Floors in offset binary are 0x8000 and 0x4000, so a compare with the
  // floor looks at the top two bits only
  logic [TbScoreW-1:0] floor_value;

  assign floor_value = {!anchored_i, anchored_i, {(TbScoreW - 2) {1'b0}}};

  function automatic logic reaches_floor(input logic [TbScoreW-1:0] value, input logic anchored);
    return value[TbScoreW-1] || (anchored && value[TbScoreW-2]);
  endfunction

  // Clocks: every advance, advances with a valid slot coming in, and advances
  // with a valid column in step two
  logic clk_adv;
  logic clk_diag;
  logic clk_state;
  logic s1_valid_q;

  uv_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (advance_i),
      .test_en_i(1'b0),
      .clk_o    (clk_adv)
  );

  uv_clock_gate u_diag_gate (
      .clk_i    (clk_i),
      .en_i     (advance_i && valid_i),
      .test_en_i(1'b0),
      .clk_o    (clk_diag)
  );

  uv_clock_gate u_state_gate (
      .clk_i    (clk_i),
      .en_i     (advance_i && s1_valid_q),
      .test_en_i(1'b0),
      .clk_o    (clk_state)
  );

  // Query row and substitution score, odd bits inverted
  logic            active;
  logic [SubW-1:0] sub;
  logic [ResW-1:0] code_in;

  if (Build == BUILD_NUCLEOTIDE) begin : g_nuc
    logic        [RowBits-1:0] row_q;
    uv_nuc_row_t               row;
    logic        [NucResW-1:0] next_code;
    logic        [   SubW-1:0] next_sub;
    logic        [   SubW-1:0] sub_q;

    always_ff @(posedge row_clk_i) begin
      row_q <= row_i;
    end

    assign row_o = ~row_q;
    assign row = uv_nuc_row_t'(RowInverted ? ~row_q : row_q);
    assign next_code = sel_code_i[NucResW-1:0];
    assign active = row.active;

    always_comb begin
      if (row.code == NucN || next_code == NucN) begin
        next_sub = n_score_i;
      end else if (row.code == next_code) begin
        next_sub = match_i;
      end else begin
        next_sub = mismatch_i;
      end
    end

    // Rows shift only between strips, after the last column has left, so the
    // score loaded here always pairs the row of the column it meets
    always_ff @(posedge clk_adv) begin
      sub_q <= ~next_sub;
    end

    assign sub = ~sub_q;

    // The upper code bits are passed on as zero, so their registers drop out
    assign code_in = {{(ResW - NucResW) {1'b1}}, code_i[NucResW-1:0]};

    logic unused;
    assign unused = ^{sub_i, rows_i, code_i[ResW-1:NucResW], sel_code_i[ResW-1:NucResW]};
  end else begin : g_prot
    logic [SubW-1:0] sub_q;

    // Loaded as the column moves into the slot ahead of this element
    always_ff @(posedge clk_adv) begin
      sub_q <= sub_i ^ SubEvenBits;
    end

    assign row_o  = '0;
    assign active = (Position < rows_i);
    assign sub    = ~sub_q;
    assign code_in = code_i;

    logic unused;
    assign unused = ^{match_i, mismatch_i, n_score_i, row_i, row_clk_i, sel_code_i};
  end

  // Registers
  logic       [TbScoreW-1:0] diag_q;
  logic       [    ResW-1:0] s1_code_q;
  logic                      s1_border_q;
  logic       [TbScoreW-1:0] s1_best_q;
  logic       [TbPeIdxW-1:0] s1_best_row_q;
  logic                      s1_cell_q;
  logic       [TbScoreW-1:0] s1_f_q;
  logic       [TbScoreW-1:0] s1_t_q;
  logic                      s1_f_extend_q;
  logic                      s1_take_f_q;
  logic       [TbScoreW-1:0] e_q;
  logic       [TbScoreW-1:0] h_q;
  logic                      out_valid_q;
  logic       [    ResW-1:0] out_code_q;
  logic                      out_border_q;
  logic       [TbScoreW-1:0] out_best_q;
  logic       [TbPeIdxW-1:0] out_best_row_q;
  logic       [TbScoreW-1:0] out_f_q;
  uv_tb_dir_t                dir_q;

  // The differences wrap as in 16-bit arithmetic, so no borrow is read
  logic       [         2:0] unused_borrow;

  // Step one: F
  logic       [TbScoreW-1:0] f_ext;
  logic                      f_ext_at_least;
  logic                      f_take_ext;
  logic                      f_take_open;
  logic       [TbScoreW-1:0] f_new;

  uv_ripple_subtract #(
      .Width      (TbScoreW),
      .SubtrahendW(GapW)
  ) u_f_ext (
      .minuend_i   (f_i),
      .subtrahend_i(gap_ext_i),
      .difference_o(f_ext),
      .borrow_o    (unused_borrow[0])
  );

  uv_ripple_compare #(
      .Width  (TbScoreW),
      .OrEqual(1'b1)
  ) u_f_compare (
      .a_i      (f_ext),
      .b_i      (h_open_inv_i),
      .greater_o(f_ext_at_least)
  );

  // Neither select means the floor
  assign f_take_ext  = f_ext_at_least && reaches_floor(f_ext ^ OddBits, anchored_i);
  assign f_take_open = !f_ext_at_least && reaches_floor(h_open_i ^ OddBits, anchored_i);

  always_comb begin
    f_new = floor_value;
    if (f_take_ext) begin
      f_new = f_ext ^ OddBits;
    end else if (f_take_open) begin
      f_new = h_open_i ^ OddBits;
    end
  end

  // Step one: diagonal. The score's six bits go through adder cells, and
  // above them the sum is the term plus one, minus one or unchanged. Both
  // neighbours are prepared from the register while the low bits ripple, so
  // the upper bits of the sum come out together.
  localparam int unsigned HighW = TbScoreW - SubW;

  logic [      SubW:1] diag_carry;
  logic [TbScoreW-1:0] diag_sum;
  logic [   HighW-1:0] diag_high;
  logic [     HighW:0] ones_below;
  logic [   HighW-1:0] zeros_below;
  logic                sub_negative;
  logic                diag_up;
  logic                diag_down;
  logic                diag_over;

  for (genvar k = 0; k < SubW; k++) begin : g_diag_add
    if (k == 0) begin : g_half
      uv_half_adder u_cell (
          .a_i     (~diag_q[0]),
          .b_i     (sub[0]),
          .carry_no(diag_carry[1]),
          .sum_no  (diag_sum[0])
      );
    end else begin : g_full
      uv_full_adder u_cell (
          .a_i     (~diag_q[k]),
          .b_i     (sub[k]),
          .carry_i (diag_carry[k]),
          .carry_no(diag_carry[k+1]),
          .sum_no  (diag_sum[k])
      );
    end
  end

  // The carry out of bit 5 is plain, and so is bit 5 of the coded score
  assign sub_negative = !sub[SubW-1];
  assign diag_up = diag_carry[SubW] && !sub_negative;
  assign diag_down = !diag_carry[SubW] && sub_negative;
  assign diag_high = ~diag_q[TbScoreW-1:SubW] ^ OddBits[TbScoreW-1:SubW];
  assign ones_below[0] = 1'b1;
  assign zeros_below[0] = 1'b1;

  for (genvar k = 0; k < HighW; k++) begin : g_diag_high
    assign ones_below[k+1] = ones_below[k] && diag_high[k];
    if (k + 1 < HighW) begin : g_zeros
      assign zeros_below[k+1] = zeros_below[k] && !diag_high[k];
    end
    assign diag_sum[SubW+k] = diag_high[k] ^ (diag_up && ones_below[k])
                            ^ (diag_down && zeros_below[k]) ^ EvenBits[SubW+k];
  end

  // The sum has its even bits inverted. Stepping up from 32767 saturates,
  // and a negative score never does.
  assign diag_over = diag_up && ones_below[HighW];

  // Step one: compares with the diagonal term, all beside each other on the
  // unsaturated sum, which a saturated sum overrides
  logic ext_over_diag;
  logic open_over_diag;
  logic floor_over_diag;
  logic best_at_least;
  logic best_top;

  uv_ripple_compare #(
      .Width  (TbScoreW),
      .OrEqual(1'b0)
  ) u_ext_diag_compare (
      .a_i      (f_ext),
      .b_i      (diag_sum),
      .greater_o(ext_over_diag)
  );

  uv_ripple_compare #(
      .Width  (TbScoreW),
      .OrEqual(1'b0)
  ) u_open_diag_compare (
      .a_i      (h_open_i),
      .b_i      (diag_sum),
      .greater_o(open_over_diag)
  );

  uv_ripple_compare #(
      .Width  (TbScoreW),
      .OrEqual(1'b1)
  ) u_best_compare (
      .a_i      (best_i),
      .b_i      (diag_sum),
      .greater_o(best_at_least)
  );

  assign floor_over_diag = !reaches_floor(diag_sum ^ EvenBits, anchored_i);
  assign best_top = &(best_i ^ OddBits);

  // Step one: selects
  logic                live_cell;
  logic                take_f;
  logic                take_best;
  logic [TbScoreW-1:0] diag_new;
  logic [TbScoreW-1:0] t_new;

  assign live_cell = active && !border_i;
  assign take_f = !diag_over && (f_take_ext ? ext_over_diag :
                                 f_take_open ? open_over_diag : floor_over_diag);
  assign take_best = live_cell && (diag_over ? !best_top : !best_at_least);
  assign diag_new = (diag_sum ^ EvenBits) | {TbScoreW{diag_over}};
  assign t_new = !live_cell ? floor_value : take_f ? f_new : diag_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
    end else if (advance_i) begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_adv) begin
    s1_code_q     <= code_in;
    s1_border_q   <= border_i;
    s1_best_q     <= (take_best ? diag_new : best_i ^ OddBits) ^ OddBits;
    s1_best_row_q <= take_best ? TbPeIdxW'(Index) : best_row_i;
    s1_cell_q     <= live_cell;
    s1_f_q        <= (live_cell ? f_new : floor_value) ^ EvenBits;
    s1_t_q        <= t_new ^ OddBits;
    s1_f_extend_q <= f_ext_at_least;
    s1_take_f_q   <= take_f;
  end

  always_ff @(posedge clk_diag) begin
    diag_q <= h_i;
  end

  // Step two: E, and H minus gap open for this element and the next
  logic [TbScoreW-1:0] e_ext;
  logic                e_ext_at_least;
  logic                ext_over_t;
  logic                open_over_t;
  logic                e_take_ext;
  logic                e_take_open;
  logic                take_e;
  logic [TbScoreW-1:0] e_new;
  logic [TbScoreW-1:0] h_new;

  uv_ripple_subtract #(
      .Width      (TbScoreW),
      .SubtrahendW(GapW)
  ) u_h_open (
      .minuend_i   (~h_q),
      .subtrahend_i(gap_open_i),
      .difference_o(h_open_o),
      .borrow_o    (unused_borrow[1])
  );

  assign h_open_inv_o = ~h_open_o;

  uv_ripple_subtract #(
      .Width      (TbScoreW),
      .SubtrahendW(GapW)
  ) u_e_ext (
      .minuend_i   (~e_q),
      .subtrahend_i(gap_ext_i),
      .difference_o(e_ext),
      .borrow_o    (unused_borrow[2])
  );

  uv_ripple_compare #(
      .Width  (TbScoreW),
      .OrEqual(1'b1)
  ) u_e_compare (
      .a_i      (e_ext),
      .b_i      (h_open_inv_o),
      .greater_o(e_ext_at_least)
  );

  // Both E candidates are compared with the step-one maximum beside the E
  // compare, which keeps two compares out of the loop through H
  uv_ripple_compare #(
      .Width  (TbScoreW),
      .OrEqual(1'b0)
  ) u_ext_t_compare (
      .a_i      (e_ext),
      .b_i      (~s1_t_q),
      .greater_o(ext_over_t)
  );

  uv_ripple_compare #(
      .Width  (TbScoreW),
      .OrEqual(1'b0)
  ) u_open_t_compare (
      .a_i      (h_open_o),
      .b_i      (~s1_t_q),
      .greater_o(open_over_t)
  );

  assign e_take_ext = e_ext_at_least && reaches_floor(e_ext ^ OddBits, anchored_i);
  assign e_take_open = !e_ext_at_least && reaches_floor(h_open_o ^ OddBits, anchored_i);
  assign take_e = (e_take_ext && ext_over_t) || (e_take_open && open_over_t);

  always_comb begin
    e_new = floor_value;
    if (e_take_ext) begin
      e_new = e_ext ^ OddBits;
    end else if (e_take_open) begin
      e_new = h_open_o ^ OddBits;
    end
    h_new = take_e ? e_new : ~s1_t_q ^ EvenBits;
    if (!s1_cell_q) begin
      e_new = floor_value;
      h_new = floor_value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
    end else if (advance_i) begin
      out_valid_q <= s1_valid_q;
    end
  end

  // An empty slot leaves with the H of the last column instead of its own,
  // which the next element never uses
  always_ff @(posedge clk_state) begin
    e_q <= e_new ^ OddBits;
    h_q <= h_new ^ OddBits;
  end

  always_ff @(posedge clk_adv) begin
    out_code_q     <= ~s1_code_q;
    out_border_q   <= !s1_border_q;
    out_best_q     <= ~s1_best_q;
    out_best_row_q <= ~s1_best_row_q;
    out_f_q        <= ~s1_f_q;
    dir_q.e_extend <= e_ext_at_least;
    dir_q.f_extend <= s1_f_extend_q;
    if (s1_cell_q && take_e) begin
      dir_q.h_src <= TB_SRC_E;
    end else begin
      dir_q.h_src <= s1_take_f_q ? TB_SRC_F : TB_SRC_DIAG;
    end
  end

  // Slot out
  assign valid_o = out_valid_q;
  assign code_o = ~out_code_q;
  assign border_o = !out_border_q;
  assign h_o = ~h_q;
  assign f_o = ~out_f_q;
  assign best_o = ~out_best_q;
  assign best_row_o = ~out_best_row_q;
  assign dir_o = dir_q;
  assign sel_code_o = ~s1_code_q;

  `UV_ASSERT_KNOWN(ValidKnown, {s1_valid_q, out_valid_q})
  `UV_ASSERT(FloorHeld, (s1_valid_q && s1_cell_q) |-> ((~s1_t_q ^ EvenBits) >= floor_value))
  `UV_ASSERT(FloorHeldE, out_valid_q |-> (~e_q ^ EvenBits) >= floor_value)

endmodule
