// Traceback strip plan
`include "uv_assert.svh"

// Registers the geometry of one strip of a pass and tells whether it is a
// checkpoint strip of the banded pass, that is whether one of its direction
// words is a multiple of the direction RAM depth. The strip takes its fed
// columns plus the drain in words, starting at the word given with it.
module uv_traceback_plan
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input uv_tb_pass_t                pass_i,
    input logic        [TbStripW-1:0] strip_i,
    input logic        [ TbWordW-1:0] word_i,

    output uv_tb_strip_t          geo_o,
    output logic         [ColW:0] cols_o,
    output logic                  ckpt_o
);

  localparam int unsigned DirAddrW = $clog2(TbDirDepth);
  localparam int unsigned Drain = 2 * TbPes + TbFeedStages;
  localparam int unsigned SpanW = ColW + 2;

  uv_tb_strip_t               geo_q;
  logic         [TbWordW-1:0] word_q;
  logic         [  SpanW-1:0] span;

  always_ff @(posedge clk_i) begin
    geo_q  <= tb_strip(pass_i, strip_i);
    word_q <= word_i;
  end

  // Words past the last multiple of the depth, up to the strip's end
  assign cols_o = (ColW + 1)'(geo_q.last_col) - (ColW + 1)'(geo_q.first_col) + 1'b1;
  assign span = SpanW'(word_q[DirAddrW-1:0]) + SpanW'(cols_o) + SpanW'(Drain);
  assign ckpt_o = pass_i.band_en && pass_i.dir_en && !geo_q.first &&
      ((word_q[DirAddrW-1:0] == '0) || (span > SpanW'(TbDirDepth)));
  assign geo_o = geo_q;

  // The same rule from the windows of the words before and at the end of the strip
  logic [TbWordW:0] last_word;
  logic [TbWordW:0] before_word;
  logic             crosses;

  assign last_word = (TbWordW + 1)'(word_q) + (TbWordW + 1)'(cols_o) + (TbWordW + 1)'(Drain - 1);
  assign before_word = (TbWordW + 1)'(word_q) - 1'b1;
  assign crosses = (last_word[TbWordW:DirAddrW] != before_word[TbWordW:DirAddrW]);

  logic unused;
  assign unused = ^{last_word[DirAddrW-1:0], before_word[DirAddrW-1:0]};

  `UV_ASSERT(
      CheckpointByWindow,
      pass_i.band_en && pass_i.dir_en && !geo_q.first && (word_q != '0) |-> (ckpt_o == crosses))

endmodule
