// Traceback boundary stream
`include "uv_assert.svh"

// Reads the top rows of the strips after the first from the scratch area,
// ahead of the element chain, on a strip counter of its own. A strip's reads
// follow the acknowledged writes of the strip above, because AXI gives no
// order between reads and writes.
module uv_traceback_boundary_fetch
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                       start_i,
    input logic                       pass_new_i,
    input uv_tb_pass_t                pass_i,
    input logic                       working_i,
    input logic        [TbStripW-1:0] strips_i,
    input logic                       row_on_chip_i,
    input logic                       row_split_i,
    input logic        [   AddrW-1:0] scratch_base_i,

    // Progress of the boundary writes
    input logic [TbStripW-1:0] strips_done_i,
    input logic [    ColW-3:0] acked_end_i,

    output logic                    rd_req_valid_o,
    input  logic                    rd_req_ready_i,
    input  logic                    rd_req_held_i,
    output uv_dma_req_t             rd_req_o,
    input  logic                    land_valid_i,
    input  logic        [DataW-1:0] land_data_i,

    output logic             beat_valid_o,
    input  logic             beat_ready_i,
    output logic [DataW-1:0] beat_o,

    output logic idle_o
);

  logic            [  TbStripW-1:0] strip_q;
  logic            [  TbStripW-1:0] reading_q;
  logic            [           1:0] settle_q;
  uv_tb_strip_t                     geo_q;
  uv_tb_read_cmd_t                  cmd_q;
  logic            [      ColW-1:0] last;
  logic            [TbRowBeatW-1:0] first;
  logic                             ahead;
  logic                             push;
  uv_tb_read_cmd_t                  cmd;
  logic                             cmd_ready;
  logic                             limit_en_q;
  logic            [     AddrW-1:0] limit_q;
  logic                             idle;

  assign first = row_split_i ? TbRowBeatW'(TbRowBeats) : geo_q.first_col[ColW-1:2];
  assign last  = (geo_q.last_col < geo_q.prev_last_col) ? geo_q.last_col : geo_q.prev_last_col;
  always_comb begin
    cmd.down  = 1'b0;
    cmd.addr  = scratch_base_i + (AddrW'(first) << BeatOffW);
    cmd.beats = TbBeatCountW'(last[ColW-1:2]) - TbBeatCountW'(first) + 1'b1;
  end
  assign ahead = working_i && !row_on_chip_i && !pass_new_i && (strip_q < strips_i) && settle_q[1];
  assign push  = ahead && cmd_ready;

  // The command is formed over two cycles, the strip geometry in the first
  // and the command in the second, so the stream may push only two cycles
  // after its strip counter or the pass changed. The split mode is
  // registered a cycle after the start, so it is settled before the command
  // that reads it.
  always_ff @(posedge clk_i) begin
    geo_q <= tb_strip(pass_i, strip_q);
    cmd_q <= cmd;
  end

  // Reads of a strip follow the acknowledged writes of the strip above. The
  // limit is registered, and lagging a cycle is safe because it only rises
  // while a command is read and the reader checks a command's first burst
  // two cycles after taking it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_en_q <= 1'b0;
      limit_q    <= '0;
    end else begin
      limit_en_q <= (strips_done_i < reading_q);
      limit_q    <= (strips_done_i + 1'b1 == reading_q) ?
          scratch_base_i + (AddrW'(acked_end_i) << BeatOffW) : scratch_base_i;
    end
  end

  uv_traceback_reader #(
      .Depth(64)
  ) u_reader (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cmd_valid_i (push),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd_q),
      .limit_en_i  (limit_en_q),
      .limit_i     (limit_q),
      .req_valid_o (rd_req_valid_o),
      .req_ready_i (rd_req_ready_i),
      .req_held_i  (rd_req_held_i),
      .req_o       (rd_req_o),
      .land_valid_i(land_valid_i),
      .land_data_i (land_data_i),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_o      (beat_o),
      .idle_o      (idle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strip_q   <= '0;
      reading_q <= '0;
      settle_q  <= '0;
    end else begin
      settle_q <= (start_i || push) ? 2'b00 : {settle_q[0], 1'b1};
      if (start_i) begin
        strip_q   <= TbStripW'(1);
        reading_q <= '0;
      end else if (push) begin
        strip_q   <= strip_q + 1'b1;
        reading_q <= strip_q;
      end
    end
  end

  assign idle_o = idle;

  logic unused;
  assign unused = ^{geo_q, last[1:0]};

  `UV_ASSERT(OneBoundaryPath, !(row_on_chip_i && (push || !idle) && !pass_new_i))
  `UV_ASSERT(WritesBehindReads, push |-> (strips_done_i < strip_q))

endmodule
