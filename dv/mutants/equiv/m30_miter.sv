// Miter of the traceback walk and its mutant m30
module m30_miter
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                      start_i,
    input logic                      emit_i,
    input logic                      fresh_i,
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
      .emit_i      (emit_i),
      .fresh_i     (fresh_i),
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
      .emit_i      (emit_i),
      .fresh_i     (fresh_i),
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

  `include "equiv_miter.svh"

  // Walk registers with reset
  `SAME(state, state_q)
  `SAME(cell_state, cell_q)
  `SAME(emit, emit_q)
  `SAME(forced, forced_q)
  `SAME(pass, pass_q)
  `SAME(strip, strip_q)
  `SAME(geo, geo_q)
  `SAME(prev_geo, prev_geo_q)
  `SAME(word_base, word_base_q)
  `SAME(col, col_q)
  `SAME(win_lo, win_lo_q)
  `SAME(word, word_q)
  `SAME(run_op, run_op_q)
  `SAME(run_len, run_len_q)
  `SAME(run_open, run_open_q)
  `SAME(runs, runs_q)
  `SAME(slot, slot_q)
  `SAME(send, send_q)
  `SAME(kept, kept_q)
  `SAME(replay, replay_q)

  // Record being filled
  `START(ops, ops_q)

  // The run RAM's ports are equal in both copies, and both copies use the
  // same RAM module with equal power-up contents, so its read data is equal
  // too. We assume that read data rather than compare all 512 words, because
  // a hierarchical reference to the words turns the array into flops with a
  // quadratic write decoder that the solver does not finish. This is sound.
  // Up to the first cycle in which any assertion fails, the RAM inputs of the
  // two copies have been equal in every earlier cycle, so two real RAMs give
  // equal read data there and the failing trace satisfies the assumption.
  `SAME(run_write, u_runs.wr_en_i)
  `SAME(run_write_address, u_runs.wr_addr_i)
  `SAME(run_write_data, u_runs.wr_data_i)
  `SAME(run_read, u_runs.rd_en_i)
  `SAME(run_read_address, u_runs.rd_addr_i)

  always_comb begin
    assume (u_original.u_runs.rd_data_o == u_mutant.u_runs.rd_data_o);
  end

  `undef SAME
  `undef START

  // The mutated register may differ only while the walk is idle and has kept
  // no run count yet. kept_q resets to all ones, so the first start is never
  // a replay and loads row_q in both copies, and nothing reads row_q in
  // StIdle.
  logic row_same;
  logic idle_no_count;

  assign row_same = (u_original.row_q == u_mutant.row_q);
  assign idle_no_count = u_original.idle_o && (u_original.kept_q == '1);

  always_comb begin
    row : assert (row_same || idle_no_count);
  end

endmodule
