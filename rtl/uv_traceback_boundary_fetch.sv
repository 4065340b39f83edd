// Traceback boundary stream
`include "uv_assert.svh"

// Reads the top rows of the strips from the scratch area, ahead of the
// element chain, on a strip counter of its own. A strip reads the columns
// past its first TbRowBeats beats from the boundary area, or from its
// checkpoint slot if it is a checkpoint strip, and the first strip of a rerun
// reads its whole top row from its slot. Strips that need none of this are
// stepped over. A read of a row written in this pass follows the
// acknowledged writes, because AXI gives no order between reads and writes.
module uv_traceback_boundary_fetch
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                start_i,
    input logic [TbStripW-1:0] start_strip_i,
    input logic [ TbWordW-1:0] start_word_i,
    input logic                pass_new_i,

    // Strip plan shared with the chain, which takes it while plan_busy_i is high
    input  logic                        plan_busy_i,
    output logic         [TbStripW-1:0] plan_strip_o,
    output logic         [ TbWordW-1:0] plan_word_o,
    input  uv_tb_strip_t                geo_i,
    input  logic         [      ColW:0] cols_i,
    input  logic                        ckpt_i,

    input logic                working_i,
    input logic [TbStripW-1:0] strips_i,
    input logic [   AddrW-1:0] scratch_base_i,

    // Checkpoint slots from their page-aligned base, and the pages past it of
    // the pass's first slot, settled a cycle after the start
    input logic [                AddrW-1:0] ckpt_base_i,
    input logic [TbStripW+TbCkptPagesW-1:0] first_slot_i,
    input logic [         TbCkptPagesW-1:0] ckpt_pages_i,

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

  localparam int unsigned Drain = 2 * TbPes + TbFeedStages;
  localparam int unsigned PageOffW = $clog2(PageBytes);
  localparam int unsigned SlotOffW = TbStripW + TbCkptPagesW;
  localparam int unsigned BeatW = TbRowBeatW + 1;

  typedef enum logic [1:0] {
    ReadNone,
    ReadArea,
    ReadSlot,
    ReadStart
  } read_e;

  logic            [TbStripW-1:0] strip_q;
  logic            [ TbWordW-1:0] word_q;
  logic            [SlotOffW-1:0] slot_q;
  logic                           slot_started_q;
  logic            [TbStripW-1:0] count_q;
  logic            [TbStripW-1:0] reading_q;
  logic            [   AddrW-1:0] reading_base_q;
  logic            [         1:0] settle_q;

  uv_tb_strip_t                   geo;
  logic            [      ColW:0] cols;
  logic                           ckpt;
  logic            [SlotOffW-1:0] slot;
  logic            [    ColW-1:0] last;
  logic            [   BeatW-1:0] first_beat;
  logic            [   BeatW-1:0] split_beat;
  logic            [   BeatW-1:0] last_beat;
  logic            [   BeatW-1:0] read_beat;
  logic            [   AddrW-1:0] read_base;
  read_e                          kind;
  uv_tb_read_cmd_t                cmd;

  read_e                          kind_q;
  logic                           ckpt_q;
  uv_tb_read_cmd_t                cmd_q;
  logic            [      ColW:0] cols_q;
  logic            [   AddrW-1:0] read_base_q;
  logic            [SlotOffW-1:0] slot_used_q;

  logic                           ahead;
  logic                           step;
  logic                           push;
  logic                           cmd_ready;
  logic                           limit_en_q;
  logic            [   AddrW-1:0] limit_q;
  logic                           idle;

  assign plan_strip_o = strip_q;
  assign plan_word_o = word_q;
  assign geo = geo_i;
  assign cols = cols_i;
  assign ckpt = ckpt_i;

  // Which part of the top row comes from memory. The first strip of a pass
  // starts from the anchor or the floor, and the first strip of a rerun from
  // the checkpoint it starts at.
  assign slot = slot_started_q ? slot_q : first_slot_i;
  assign last = (geo.last_col < geo.prev_last_col) ? geo.last_col : geo.prev_last_col;
  assign first_beat = BeatW'(geo.first_col[ColW-1:2]);
  assign split_beat = first_beat + BeatW'(TbRowBeats);
  assign last_beat = BeatW'(last[ColW-1:2]);

  always_comb begin
    kind = ReadNone;
    if (geo.first) begin
      kind = ReadNone;
    end else if ((strip_q == start_strip_i) && (start_strip_i != '0)) begin
      kind = ReadStart;
    end else if (last_beat >= split_beat) begin
      kind = ckpt ? ReadSlot : ReadArea;
    end
  end

  assign read_beat = (kind == ReadStart) ? first_beat : split_beat;
  assign read_base = (kind == ReadArea) ? scratch_base_i :
      {ckpt_base_i[AddrW-1:PageOffW] + (AddrW - PageOffW)'(slot), PageOffW'(0)};
  always_comb begin
    cmd.down  = 1'b0;
    cmd.addr  = read_base + (AddrW'(read_beat) << BeatOffW);
    cmd.beats = TbBeatCountW'(last_beat) - TbBeatCountW'(read_beat) + 1'b1;
  end

  // The command is formed over two cycles, the strip plan in the first and
  // the command in the second, so the stream moves on at most every third
  // cycle. A strip without reads is stepped over in that cycle. A cycle in
  // which the chain takes the plan starts the count again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= ReadNone;
      ckpt_q <= 1'b0;
    end else begin
      kind_q <= kind;
      ckpt_q <= ckpt;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_q       <= cmd;
    cols_q      <= cols;
    read_base_q <= read_base;
    slot_used_q <= slot;
  end

  assign ahead = working_i && !pass_new_i && (strip_q < strips_i) && settle_q[1];
  assign push  = ahead && (kind_q != ReadNone) && cmd_ready;
  assign step  = push || (ahead && (kind_q == ReadNone));

  // Reads of a strip follow the acknowledged writes of the strip above, and
  // the rows written in this pass are counted in the order they are read.
  // The limit is registered, and lagging a cycle is safe because it only
  // rises while a command is read and the reader checks a command's first
  // burst two cycles after taking it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_en_q <= 1'b0;
      limit_q    <= '0;
    end else begin
      limit_en_q <= (strips_done_i < reading_q);
      limit_q    <= (strips_done_i + 1'b1 == reading_q) ?
          reading_base_q + (AddrW'(acked_end_i) << BeatOffW) : reading_base_q;
    end
  end

  // The ring holds the part of a 1000-column row past the row buffer (123
  // beats), so the next strip's reads land while the chain still works from
  // the buffer. A ring of 64 refills 16 beats at a time, which keeps only 48
  // beats ahead of a chain that takes one every fourth cycle, too few for a
  // 200-cycle read. Two 128 x 64 macros take only a little more area than two
  // 64 x 64, and eight bursts of 16 beats fill the ring.
  uv_traceback_reader #(
      .Depth (128),
      .Bursts(8)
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

  // Strip counter with the strip's first word and the next checkpoint slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strip_q        <= '0;
      word_q         <= '0;
      slot_started_q <= 1'b0;
      count_q        <= '0;
      reading_q      <= '0;
      settle_q       <= '0;
    end else begin
      settle_q <= (start_i || step || plan_busy_i) ? 2'b00 : {settle_q[0], 1'b1};
      if (start_i) begin
        strip_q        <= start_strip_i;
        word_q         <= start_word_i;
        slot_started_q <= 1'b0;
        count_q        <= '0;
        reading_q      <= '0;
      end else if (step) begin
        strip_q <= strip_q + 1'b1;
        word_q  <= word_q + TbWordW'(cols_q) + TbWordW'(Drain);
        if (ckpt_q) begin
          slot_started_q <= 1'b1;
        end
        // Every checkpoint strip counts, since the strip above writes its
        // slot, but only a strip that reads moves the limit on
        if ((ckpt_q && kind_q != ReadStart) || kind_q == ReadArea) begin
          count_q <= count_q + 1'b1;
        end
        if (kind_q == ReadSlot || kind_q == ReadArea) begin
          reading_q <= count_q + 1'b1;
        end else if (kind_q == ReadStart) begin
          reading_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step && ckpt_q) begin
      slot_q <= slot_used_q + SlotOffW'(ckpt_pages_i);
    end
    if (push) begin
      reading_base_q <= read_base_q;
    end
  end

  assign idle_o = idle;

  logic unused;
  assign unused = ^{last[1:0], geo.base_row, geo.rows, geo.last, ckpt_base_i[PageOffW-1:0]};

  // A read of a row written in this pass never passes its acknowledged writes
  logic             req_take;
  logic             row_unacked;
  logic             row_acking;
  logic [AddrW-1:0] req_end;
  logic [AddrW-1:0] acked_addr;

  assign req_take = rd_req_valid_o && rd_req_ready_i;
  assign row_unacked = (strips_done_i < reading_q);
  assign row_acking = (strips_done_i + 1'b1 == reading_q);
  assign req_end = rd_req_o.addr + ((AddrW'(rd_req_o.len) + 1'b1) << BeatOffW);
  assign acked_addr = reading_base_q + (AddrW'(acked_end_i) << BeatOffW);

  `UV_ASSERT(ReadsAfterWrites, req_take && row_unacked |-> row_acking && (req_end <= acked_addr))
  `UV_ASSERT(WritesBehindReads, push && (kind_q != ReadStart) |-> (strips_done_i <= count_q + 1'b1))
  `UV_ASSERT(RerunStartsAtStart,
             pass_new_i |-> (strip_q == start_strip_i) && (word_q == start_word_i))
  `UV_ASSERT(RerunStartsAtCheckpoint, step && (kind_q == ReadStart) |-> ckpt_q)
  `UV_ASSERT(SlotAligned, push && (kind_q != ReadArea) |-> (ckpt_base_i[PageOffW-1:0] == '0))

endmodule
