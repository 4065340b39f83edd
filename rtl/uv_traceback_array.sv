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

    // Every element scores its next column by that column's code, element
    // 0's from the feed register. Protein rows stay in the array, which
    // returns the scores, and nucleotide elements score against their own rows.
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

  // Links, index e enters element e. Scores are offset binary with alternate
  // bits inverted and the code is inverted, the way the elements use them.
  localparam logic [TbScoreW-1:0] OddBits = {(TbScoreW / 2) {2'b10}};
  localparam logic [TbScoreW-1:0] EvenBits = ~OddBits;
  localparam logic [TbScoreW-1:0] SignBit = {1'b1, {(TbScoreW - 1) {1'b0}}};

  logic                             valid     [Pes+1];
  logic [    ResW-1:0]              code      [Pes+1];
  logic                             border    [Pes+1];
  logic [TbScoreW-1:0]              h         [Pes+1];
  logic [TbScoreW-1:0]              h_open    [Pes+1];
  logic [TbScoreW-1:0]              h_open_inv[Pes+1];
  logic [TbScoreW-1:0]              f         [Pes+1];
  logic [TbScoreW-1:0]              best      [Pes+1];
  logic [TbPeIdxW-1:0]              best_row  [Pes+1];

  logic [       Pes:0][RowBits-1:0] row;
  logic [     Pes-1:0][   ResW-1:0] next_code;

  assign row[Pes] = row_i;

  // Pass constants, odd bits inverted. Each group of elements gets its own
  // copy, because one register driving all 32 elements took about 800 ps
  // before buffering. The constants hold for the whole pass, and the rows load
  // for at least 33 cycles before its first column, so the cycle of delay never
  // shows. The copies carry keep so that synthesis does not merge them again.
  // They are the only registers between the job configuration and the chain,
  // so the slot into element 0 takes the gap open cost from the first copy.
  localparam int unsigned GroupPes = 4;
  localparam int unsigned Groups = (Pes + GroupPes - 1) / GroupPes;

  typedef struct packed {
    logic            anchored;
    logic [GapW-1:0] gap_open;
    logic [GapW-1:0] gap_ext;
  } gap_const_t;

  typedef struct packed {
    logic [SubW-1:0] match;
    logic [SubW-1:0] mismatch;
    logic [SubW-1:0] n_score;
  } score_const_t;

  gap_const_t   gap_const;
  score_const_t score_const;

  assign gap_const.anchored = anchored_i;
  assign gap_const.gap_open = gap_open_i ^ OddBits[GapW-1:0];
  assign gap_const.gap_ext = gap_ext_i ^ OddBits[GapW-1:0];
  assign score_const.match = match_i ^ OddBits[SubW-1:0];
  assign score_const.mismatch = mismatch_i ^ OddBits[SubW-1:0];
  assign score_const.n_score = n_score_i ^ OddBits[SubW-1:0];

  // Protein elements score from the borrowed rows, so only the nucleotide
  // groups keep copies of the scores
  for (genvar g = 0; g < Groups; g++) begin : g_group
    (* keep *)gap_const_t   gap_q;
    score_const_t scores;

    (* keep *)
    always_ff @(posedge clk_i) begin
      gap_q <= gap_const;
    end

    if (Build == BUILD_NUCLEOTIDE) begin : g_scores
      (* keep *) score_const_t score_q;

      (* keep *)
      always_ff @(posedge clk_i) begin
        score_q <= score_const;
      end

      assign scores = score_q;
    end else begin : g_no_scores
      assign scores = '0;

      logic unused_scores;
      assign unused_scores = ^score_const;
    end
  end

  // Slot into element 0
  logic [    GapW-1:0] gap_open;
  logic [TbScoreW-1:0] h_open_in;

  assign gap_open = g_group[0].gap_q.gap_open ^ OddBits[GapW-1:0];
  assign h_open_in = (slot_i.h ^ SignBit) - TbScoreW'(gap_open);
  assign valid[0] = slot_i.valid;
  assign code[0] = ~slot_i.code;
  assign border[0] = slot_i.border;
  assign h[0] = slot_i.h ^ SignBit ^ EvenBits;
  assign h_open[0] = h_open_in ^ OddBits;
  assign h_open_inv[0] = h_open_in ^ EvenBits;
  assign f[0] = slot_i.f ^ SignBit ^ EvenBits;
  assign best[0] = slot_i.best ^ SignBit ^ OddBits;
  assign best_row[0] = slot_i.best_row;

  for (genvar e = 0; e < Pes; e++) begin : g_pe
    uv_tb_pe #(
        .Build      (Build),
        .Index      (e),
        .RowInverted((Pes - 1 - e) % 2 == 1)
    ) u_pe (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .advance_i   (advance_i),
        .clear_i     (clear_i),
        .row_clk_i   (row_clk),
        .row_i       (row[e+1]),
        .row_o       (row[e]),
        .sel_code_i  (sel_code_o[e]),
        .sub_i       (sub_i[e]),
        .rows_i      (rows_i),
        .sel_code_o  (next_code[e]),
        .anchored_i  (g_group[e/GroupPes].gap_q.anchored),
        .gap_open_i  (g_group[e/GroupPes].gap_q.gap_open),
        .gap_ext_i   (g_group[e/GroupPes].gap_q.gap_ext),
        .match_i     (g_group[e/GroupPes].scores.match),
        .mismatch_i  (g_group[e/GroupPes].scores.mismatch),
        .n_score_i   (g_group[e/GroupPes].scores.n_score),
        .valid_i     (valid[e]),
        .code_i      (code[e]),
        .border_i    (border[e]),
        .h_i         (h[e]),
        .h_open_i    (h_open[e]),
        .h_open_inv_i(h_open_inv[e]),
        .f_i         (f[e]),
        .best_i      (best[e]),
        .best_row_i  (best_row[e]),
        .valid_o     (valid[e+1]),
        .code_o      (code[e+1]),
        .border_o    (border[e+1]),
        .h_o         (h[e+1]),
        .h_open_o    (h_open[e+1]),
        .h_open_inv_o(h_open_inv[e+1]),
        .f_o         (f[e+1]),
        .best_o      (best[e+1]),
        .best_row_o  (best_row[e+1]),
        .dir_o       (dir_o[e])
    );
  end

  // Element e selects by the code in step one of element e - 1
  always_comb begin
    sel_code_o[0] = feed_code_i;
    for (int e = 1; e < Pes; e++) begin
      sel_code_o[e] = next_code[e-1];
    end
  end

  // Slot out of element Pes-1
  assign slot_o.valid = valid[Pes];
  assign slot_o.code = ~code[Pes];
  assign slot_o.border = border[Pes];
  assign slot_o.h = h[Pes] ^ SignBit ^ EvenBits;
  assign slot_o.f = f[Pes] ^ SignBit ^ EvenBits;
  assign slot_o.best = best[Pes] ^ SignBit ^ OddBits;
  assign slot_o.best_row = best_row[Pes];

  logic unused;
  assign unused = ^{row[0], next_code[Pes-1], h_open[Pes], h_open_inv[Pes]};

  // Rows never shift while columns move
  `UV_ASSERT(NoShiftWhileAdvance, !(row_shift_i && advance_i))
  `UV_ASSERT(RowsInRange, rows_i <= (TbPeIdxW + 1)'(TbPes))

  // Each element forms H minus gap open once for itself and the next element
  for (genvar e = 1; e < Pes; e++) begin : g_link_checks
    `UV_ASSERT(HOpenLink,
               valid[e] |-> ((h_open[e] ^ OddBits) ==
                                         (h[e] ^ EvenBits) - TbScoreW'(gap_open)) &&
                                        (h_open_inv[e] == ~h_open[e]))
  end

endmodule
