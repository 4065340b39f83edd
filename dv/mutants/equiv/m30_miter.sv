// Miter of the traceback walk and its mutant m30
module m30_miter
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                      start_i,
    input uv_tb_pass_t               pass_i,
    input logic        [TbWordW-1:0] words_i,
    input logic                      rerun_done_i,
    input uv_tb_dir_t  [  TbPes-1:0] dir_data_i,
    input logic                      rec_ready_i
);

  localparam int unsigned DirAddrW = $clog2(TbDirDepth);

  typedef struct packed {
    logic                done;
    logic [31:0]         runs;
    logic                rerun;
    logic [TbWordW-1:0]  rerun_lo;
    logic [TbWordW-1:0]  rerun_hi;
    logic                dir_re;
    logic [DirAddrW-1:0] dir_addr;
    logic                rec_valid;
    uv_rec_t             rec;
    logic                idle;
  } ports_t;

  ports_t original;
  ports_t mutant;

  uv_traceback_walk u_original (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (start_i),
      .pass_i      (pass_i),
      .words_i     (words_i),
      .done_o      (original.done),
      .runs_o      (original.runs),
      .rerun_o     (original.rerun),
      .rerun_lo_o  (original.rerun_lo),
      .rerun_hi_o  (original.rerun_hi),
      .rerun_done_i(rerun_done_i),
      .dir_re_o    (original.dir_re),
      .dir_addr_o  (original.dir_addr),
      .dir_data_i  (dir_data_i),
      .rec_valid_o (original.rec_valid),
      .rec_ready_i (rec_ready_i),
      .rec_o       (original.rec),
      .idle_o      (original.idle)
  );

  uv_traceback_walk_m30 u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (start_i),
      .pass_i      (pass_i),
      .words_i     (words_i),
      .done_o      (mutant.done),
      .runs_o      (mutant.runs),
      .rerun_o     (mutant.rerun),
      .rerun_lo_o  (mutant.rerun_lo),
      .rerun_hi_o  (mutant.rerun_hi),
      .rerun_done_i(rerun_done_i),
      .dir_re_o    (mutant.dir_re),
      .dir_addr_o  (mutant.dir_addr),
      .dir_data_i  (dir_data_i),
      .rec_valid_o (mutant.rec_valid),
      .rec_ready_i (rec_ready_i),
      .rec_o       (mutant.rec),
      .idle_o      (mutant.idle)
  );

  // Two solver steps per clock cycle, so that the record's gated clock is modelled
  uv_formal_clock u_clock (.clk_i(clk_i));

  `include "equiv_miter.svh"

  // Walk registers with reset
  `SAME(state, state_q)
  `SAME(cell_state, cell_q)
  `SAME(forced, forced_q)
  `SAME(strip, strip_q)
  `SAME(col, col_q)
  `SAME(pe, pe_q)
  `SAME(run_op, run_op_q)
  `SAME(run_len, run_len_q)
  `SAME(run_open, run_open_q)
  `SAME(runs, runs_q)
  `SAME(slot, slot_q)
  `SAME(count, count_q)
  `SAME(send, send_q)

  // Registers without reset
  `START(first_col, first_col_q)
  `START(last_col, last_col_q)
  `START(word_base, word_base_q)
  `START(win_lo, win_lo_q)
  `START(word, word_q)
  `START(corner, corner_q)
  `START(top, top_q)
  `START(run_full, run_full_q)
  `START(dir, dir_q)
  `START(ops, ops_q)

  `undef SAME
  `undef START

  // The mutated register may differ only while the walk is idle, and every
  // start loads it
  logic row_same;

  assign row_same = (u_original.row_q == u_mutant.row_q);

  always_comb begin
    row : assert (row_same || u_original.idle_o);
  end

endmodule
