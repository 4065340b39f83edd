// Miter of the strip walk and its mutant m41
module m41_miter
  import uv_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           flush_i,
    input logic                           start_i,
    input logic                           find_i,
    input uv_tb_pass_t                    pass_i,
    input logic        [     TbWordW-1:0] target_i,
    input logic        [TbCkptPagesW-1:0] pages_i
);

  typedef struct packed {
    logic                             done;
    logic                             busy;
    logic [TbStripW+TbCkptPagesW-1:0] ckpt_pages;
    logic [TbStripW-1:0]              strip;
    logic [TbWordW-1:0]               word;
  } ports_t;

  ports_t                original;
  ports_t                mutant;
  logic   [TbStripW-1:0] original_ckpts;
  logic   [TbStripW-1:0] mutant_ckpts;

  uv_traceback_seek u_original (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (start_i),
      .find_i      (find_i),
      .pass_i      (pass_i),
      .target_i    (target_i),
      .pages_i     (pages_i),
      .done_o      (original.done),
      .busy_o      (original.busy),
      .ckpts_o     (original_ckpts),
      .ckpt_pages_o(original.ckpt_pages),
      .strip_o     (original.strip),
      .word_o      (original.word)
  );

  uv_traceback_seek_m41 u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (start_i),
      .find_i      (find_i),
      .pass_i      (pass_i),
      .target_i    (target_i),
      .pages_i     (pages_i),
      .done_o      (mutant.done),
      .busy_o      (mutant.busy),
      .ckpts_o     (mutant_ckpts),
      .ckpt_pages_o(mutant.ckpt_pages),
      .strip_o     (mutant.strip),
      .word_o      (mutant.word)
  );

  uv_formal_clock u_clock (.clk_i(clk_i));

  `include "equiv_miter.svh"

  // Walk registers with reset
  `SAME(busy, busy_q)
  `SAME(find, find_q)
  `SAME(issue, issue_q)
  `SAME(geo_valid, geo_valid_q)
  `SAME(span_valid, span_valid_q)
  `SAME(strip, strip_q)
  `SAME(done, done_q)

  // Registers without reset
  `START(target, target_q)
  `START(pages, pages_q)
  `START(word, word_q)
  `START(ckpt_pages, ckpt_pages_q)
  `START(geo_first_col, geo_first_col_q)
  `START(geo_last_col, geo_last_col_q)
  `START(geo_last, geo_last_q)
  `START(span, span_q)
  `START(span_last, span_last_q)

  `undef SAME
  `undef START

  // The checkpoint count is a port, so it differs from reset until the first
  // start that the walk takes, which clears it in both copies. The engine reads
  // it only for a rerun's sweep, once the walk has been started and is done.
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i && !flush_i) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    ckpts : assert ((original_ckpts == mutant_ckpts) || !started_q);
  end

endmodule
