// Traceback element
`include "uv_assert.svh"

// One query row of the traceback engine with 16-bit signed scores. Step one
// takes the slot from the row above and forms F, the diagonal term and their
// maximum, and step two closes the E and H loop of the row. Each step is one
// register stage, so a column spends two advances in the element and step one
// of the next column runs beside step two of this one. In the protein build
// the row lives in the array element of the same index, which selects the
// score by the code of the next column, and we register it here.
module uv_tb_pe
  import uv_pkg::*;
#(
    parameter  uv_build_e   Build   = BUILD_PROTEIN,
    parameter  int unsigned Index   = 0,
    localparam int unsigned RowBits = row_bits(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic clear_i,

    // Nucleotide query row chain, clocked only when rows shift
    input  logic               row_clk_i,
    input  logic [RowBits-1:0] row_i,
    output logic [RowBits-1:0] row_o,

    // Protein score of the next column from the array, and the strip's rows
    input  logic signed [  SubW-1:0] sub_i,
    input  logic        [TbPeIdxW:0] rows_i,
    output logic        [  ResW-1:0] sel_code_o,

    // Pass constants
    // Anchored passes floor unreachable cells at TbFloor, the forward pass at zero
    input logic            anchored_i,
    input logic [GapW-1:0] gap_open_i,
    input logic [GapW-1:0] gap_ext_i,
    input logic [SubW-1:0] match_i,
    input logic [SubW-1:0] mismatch_i,
    input logic [SubW-1:0] n_score_i,

    input  uv_tb_slot_t slot_i,
    output uv_tb_slot_t slot_o,
    output uv_tb_dir_t  dir_o
);

  typedef logic signed [TbScoreW-1:0] score_t;

  localparam logic [TbPeIdxW:0] Position = (TbPeIdxW + 1)'(Index);

  logic        [ RowBits-1:0] row_q;
  logic                       active;
  logic signed [    SubW-1:0] sub;
  logic        [    ResW-1:0] code;

  score_t                     floor_value;
  score_t                     open_cost;
  score_t                     ext_cost;
  score_t                     diag_q;

  // Step one
  score_t                     f_ext;
  score_t                     f_open;
  score_t                     f_new;
  logic signed [  TbScoreW:0] d_wide;
  score_t                     d_new;
  logic                       live_cell;
  logic                       take_best;

  logic                       s1_valid_q;
  logic        [    ResW-1:0] s1_code_q;
  logic                       s1_border_q;
  score_t                     s1_best_q;
  logic        [TbPeIdxW-1:0] s1_best_row_q;
  logic                       s1_cell_q;
  score_t                     s1_f_q;
  score_t                     s1_t_q;
  logic                       s1_f_extend_q;
  logic                       s1_take_f_q;

  // Step two
  score_t                     e_q;
  score_t                     h_q;
  score_t                     e_ext;
  score_t                     h_open;
  logic                       ext_ge_open;
  logic                       ext_ge_floor;
  logic                       open_ge_floor;
  logic                       ext_gt_t;
  logic                       open_gt_t;
  logic                       take_e;
  score_t                     e_new;
  score_t                     h_new;
  logic                       out_valid_q;
  logic        [    ResW-1:0] out_code_q;
  logic                       out_border_q;
  score_t                     out_best_q;
  logic        [TbPeIdxW-1:0] out_best_row_q;
  score_t                     out_f_q;
  uv_tb_dir_t                 dir_q;

  // A floor of two constants lets every compare with it shrink to a few gates
  assign floor_value = anchored_i ? TbFloor : '0;
  assign open_cost = score_t'({1'b0, gap_open_i});
  assign ext_cost = score_t'({1'b0, gap_ext_i});

  // Advance clock
  logic clk_adv;

  uv_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (advance_i),
      .test_en_i(1'b0),
      .clk_o    (clk_adv)
  );

  // Query row and substitution score
  if (Build == BUILD_NUCLEOTIDE) begin : g_nuc
    uv_nuc_row_t               row;
    logic        [NucResW-1:0] db_code;

    always_ff @(posedge row_clk_i) begin
      row_q <= row_i;
    end

    assign row_o = row_q;

    assign row = uv_nuc_row_t'(row_q);
    assign db_code = slot_i.code[NucResW-1:0];
    assign active = row.active;

    always_comb begin
      if (row.code == NucN || db_code == NucN) begin
        sub = n_score_i;
      end else if (row.code == db_code) begin
        sub = match_i;
      end else begin
        sub = mismatch_i;
      end
    end

    // The upper code bits are passed on as zero, so their registers drop out
    assign code = ResW'(db_code);

    logic unused;
    assign unused = ^{sub_i, rows_i};
  end else begin : g_prot
    logic signed [SubW-1:0] sub_q;

    // Loaded as the column moves into the slot ahead of this element
    always_ff @(posedge clk_adv) begin
      sub_q <= sub_i;
    end

    assign row_q = '0;
    assign row_o = '0;
    assign active = (Position < rows_i);
    assign sub = sub_q;
    assign code = slot_i.code;

    logic unused;
    assign unused = ^{match_i, mismatch_i, n_score_i, row_i, row_clk_i, row_q};
  end

  // Step one: F, the diagonal term and their maximum
  assign f_ext  = slot_i.f - ext_cost;
  assign f_open = slot_i.h - open_cost;

  always_comb begin
    f_new = floor_value;
    if (f_ext >= f_open && f_ext > floor_value) begin
      f_new = f_ext;
    end else if (f_open > f_ext && f_open > floor_value) begin
      f_new = f_open;
    end
  end

  assign d_wide = (TbScoreW + 1)'(diag_q) + (TbScoreW + 1)'(sub);
  assign d_new = (d_wide > (TbScoreW + 1)'(TbScoreLimit)) ? TbScoreLimit : score_t'(d_wide);

  assign live_cell = active && !slot_i.border;
  assign take_best = live_cell && (d_new > slot_i.best);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
    end else if (advance_i) begin
      s1_valid_q <= slot_i.valid;
    end
  end

  always_ff @(posedge clk_adv) begin
    s1_code_q     <= code;
    s1_border_q   <= slot_i.border;
    s1_best_q     <= take_best ? d_new : slot_i.best;
    s1_best_row_q <= take_best ? TbPeIdxW'(Index) : slot_i.best_row;
    s1_cell_q     <= live_cell;
    s1_f_q        <= live_cell ? f_new : floor_value;
    s1_t_q        <= !live_cell ? floor_value : (f_new > d_new) ? f_new : d_new;
    s1_f_extend_q <= f_ext >= f_open;
    s1_take_f_q   <= f_new > d_new;
    if (slot_i.valid) begin
      diag_q <= slot_i.h;
    end
  end

  // Step two: the E and H loop, all compares in parallel
  assign e_ext = e_q - ext_cost;
  assign h_open = h_q - open_cost;
  assign ext_ge_open = e_ext >= h_open;
  assign ext_ge_floor = e_ext >= floor_value;
  assign open_ge_floor = h_open >= floor_value;
  assign ext_gt_t = e_ext > s1_t_q;
  assign open_gt_t = h_open > s1_t_q;
  assign take_e = (ext_ge_open && ext_ge_floor && ext_gt_t) ||
      (!ext_ge_open && open_ge_floor && open_gt_t);

  always_comb begin
    e_new = floor_value;
    h_new = s1_t_q;
    if (ext_ge_open && ext_ge_floor) begin
      e_new = e_ext;
    end else if (!ext_ge_open && open_ge_floor) begin
      e_new = h_open;
    end
    if (take_e) begin
      h_new = ext_ge_open ? e_ext : h_open;
    end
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
  // which the next element never uses.
  always_ff @(posedge clk_adv) begin
    if (s1_valid_q) begin
      e_q <= e_new;
      h_q <= h_new;
    end
    out_code_q     <= s1_code_q;
    out_border_q   <= s1_border_q;
    out_best_q     <= s1_best_q;
    out_best_row_q <= s1_best_row_q;
    out_f_q        <= s1_f_q;
    dir_q.e_extend <= ext_ge_open;
    dir_q.f_extend <= s1_f_extend_q;
    if (s1_cell_q && take_e) begin
      dir_q.h_src <= TB_SRC_E;
    end else begin
      dir_q.h_src <= s1_take_f_q ? TB_SRC_F : TB_SRC_DIAG;
    end
  end

  always_comb begin
    slot_o.valid    = out_valid_q;
    slot_o.code     = out_code_q;
    slot_o.border   = out_border_q;
    slot_o.h        = h_q;
    slot_o.f        = out_f_q;
    slot_o.best     = out_best_q;
    slot_o.best_row = out_best_row_q;
  end

  assign dir_o = dir_q;
  assign sel_code_o = s1_code_q;

  `UV_ASSERT_KNOWN(ValidKnown, {s1_valid_q, out_valid_q})
  `UV_ASSERT(FloorHeld, (s1_valid_q && s1_cell_q) |-> (s1_t_q >= floor_value))

endmodule
