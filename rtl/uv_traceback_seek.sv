// Strip walk over the direction words of the banded pass
`include "uv_assert.svh"

// Walks the strips of the banded pass one per cycle and adds up their
// direction words (fed columns plus the drain) from the strip geometry, with
// no RAM. In count mode it runs to the last strip and sums the checkpoint
// strips and their pages. In find mode it stops at the strip that holds the
// target word and gives that strip, its first word and the checkpoint strips
// before it.
module uv_traceback_seek
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // The pass holds from start to done
    input  logic                           start_i,
    input  logic                           find_i,
    input  uv_tb_pass_t                    pass_i,
    input  logic        [     TbWordW-1:0] target_i,
    input  logic        [TbCkptPagesW-1:0] pages_i,
    output logic                           done_o,
    output logic                           busy_o,

    output logic [             TbStripW-1:0] ckpts_o,
    output logic [TbStripW+TbCkptPagesW-1:0] ckpt_pages_o,
    output logic [             TbStripW-1:0] strip_o,
    output logic [              TbWordW-1:0] word_o
);

  localparam int unsigned Drain = 2 * TbPes + TbFeedStages;
  localparam int unsigned DirAddrW = $clog2(TbDirDepth);
  localparam int unsigned SpanW = ColW + 1;
  localparam int unsigned PagesW = TbStripW + TbCkptPagesW;
  localparam int unsigned WindowW = TbWordW - DirAddrW;

  // Walk control
  logic                            busy_q;
  logic                            find_q;
  logic         [     WindowW-1:0] target_q;
  logic         [TbCkptPagesW-1:0] pages_q;
  logic         [    TbStripW-1:0] issue_q;
  logic                            finish;

  // Geometry of the issued strip
  uv_tb_strip_t                    geometry;
  logic                            geo_valid_q;
  logic         [        ColW-1:0] geo_first_col_q;
  logic         [        ColW-1:0] geo_last_col_q;
  logic                            geo_last_q;

  // Words of the strip, as the offset of its last word. The strip of the
  // span stage is two behind the one issued.
  logic                            span_valid_q;
  logic         [    TbStripW-1:0] span_strip;
  logic         [       SpanW-1:0] span_q;
  logic                            span_last_q;

  // Sums up to the strip in the span stage
  logic         [     TbWordW-1:0] word_q;
  logic         [     TbWordW-1:0] stop_word;
  logic                            holds_multiple;
  logic                            checkpoint;
  logic                            found;
  logic         [    TbStripW-1:0] ckpts_q;
  logic         [      PagesW-1:0] ckpt_pages_q;
  logic         [    TbStripW-1:0] strip_q;
  logic                            done_q;

  assign geometry = tb_strip(pass_i, issue_q);
  assign span_strip = issue_q - TbStripW'(2);

  // Strip s holds a multiple of the RAM depth among its words when its first
  // word is one, or when its last word lies in a later window
  assign stop_word = word_q + TbWordW'(span_q);
  assign holds_multiple = (word_q[DirAddrW-1:0] == '0) ||
      (stop_word[TbWordW-1:DirAddrW] != word_q[TbWordW-1:DirAddrW]);
  assign checkpoint = holds_multiple && (span_strip != '0);
  assign found = find_q && (target_q <= stop_word[TbWordW-1:DirAddrW]);
  assign finish = span_valid_q && (found || span_last_q);

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      find_q       <= 1'b0;
      issue_q      <= '0;
      geo_valid_q  <= 1'b0;
      span_valid_q <= 1'b0;
      ckpts_q      <= '0;
      strip_q      <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (flush_i) begin
        busy_q       <= 1'b0;
        geo_valid_q  <= 1'b0;
        span_valid_q <= 1'b0;
      end else if (start_i) begin
        busy_q       <= 1'b1;
        find_q       <= find_i;
        issue_q      <= '0;
        geo_valid_q  <= 1'b0;
        span_valid_q <= 1'b0;
        ckpts_q      <= '0;
      end else if (busy_q) begin
        issue_q      <= issue_q + 1'b1;
        geo_valid_q  <= !finish;
        span_valid_q <= geo_valid_q && !finish;

        // Sums
        if (span_valid_q && !found && checkpoint) begin
          ckpts_q <= ckpts_q + 1'b1;
        end
        if (finish) begin
          busy_q  <= 1'b0;
          strip_q <= span_strip;
          done_q  <= 1'b1;
        end
      end
    end
  end

  // Target, first words and pages, set by every start
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      target_q     <= target_i[TbWordW-1:DirAddrW];
      pages_q      <= pages_i;
      word_q       <= '0;
      ckpt_pages_q <= '0;
    end else if (busy_q && span_valid_q && !found) begin
      word_q <= word_q + TbWordW'(span_q) + 1'b1;
      if (checkpoint) begin
        ckpt_pages_q <= ckpt_pages_q + PagesW'(pages_q);
      end
    end
  end

  // Geometry and span stages
  always_ff @(posedge clk_i) begin
    geo_first_col_q <= geometry.first_col;
    geo_last_col_q  <= geometry.last_col;
    geo_last_q      <= geometry.last;

    span_q          <= SpanW'(geo_last_col_q) - SpanW'(geo_first_col_q) + SpanW'(Drain);
    span_last_q     <= geo_last_q;
  end

  assign done_o       = done_q;
  assign busy_o       = busy_q;
  assign ckpts_o      = ckpts_q;
  assign ckpt_pages_o = ckpt_pages_q;
  assign strip_o      = strip_q;
  assign word_o       = word_q;

  logic unused;
  assign unused = ^{geometry.base_row, geometry.rows, geometry.prev_last_col, geometry.first};

  `UV_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `UV_ASSERT(PassHeld, busy_q |-> $stable(pass_i))
  `UV_ASSERT(AlignedTarget, start_i && find_i |-> (target_i[DirAddrW-1:0] == '0))
  `UV_ASSERT(NoWordOverflow, span_valid_q |-> (stop_word >= word_q))
  // A target past the last word would leave the sweep nothing to rerun
  `UV_ASSERT(TargetInPass, span_valid_q && find_q && span_last_q |-> found)
  // The strip that holds an aligned word is strip 0 or a checkpoint strip
  `UV_ASSERT(FoundAtCheckpoint, span_valid_q && found |-> (span_strip == '0) || checkpoint)
  `UV_ASSERT(FoundFromBelow, span_valid_q && found |-> ({target_q, DirAddrW'(0)} >= word_q))
  `UV_ASSERT(DoneAfterBusy, done_q |-> !busy_q)

endmodule
