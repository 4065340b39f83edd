// Spill writer of the boundary manager. Columns leaving the array are packed
// four to a beat per stream, and the best record follows as the region's last
// beat. Beats wait in a RAM per stream and are cut into bursts at 16 beats, at
// 4 KB pages and at the region end, and each burst is copied whole into the
// DMA's staging before its request.
`include "uv_assert.svh"

module uv_boundary_spill
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_stop_i,
    input logic [AddrW-1:0] spill_base_i,

    // Columns of a spill strip from the output side
    input logic                 col_valid_i,
    input logic                 col_stream_i,
    input logic                 col_first_i,
    input logic                 col_last_i,
    input logic [          1:0] col_word_i,
    input logic [   ScoreW-1:0] col_h_i,
    input logic [   ScoreW-1:0] col_f_i,
    input logic [SpillOffW-1:0] col_region_i,
    input logic [   ScoreW-1:0] best_score_i,
    input logic [     ColW-1:0] best_col_i,

    // DMA write client
    output logic          req_valid_o,
    input  logic          req_ready_i,
    output uv_dma_req_t   req_o,
    output logic          data_valid_o,
    input  logic          data_ready_i,
    output uv_dma_wdata_t data_o,
    input  logic          resp_valid_i,
    output logic          resp_ready_o,
    input  uv_dma_wresp_t resp_i,

    output logic room_o,
    output logic busy_o,
    output logic bus_err_o,
    output logic idle_o
);

  localparam int unsigned PageBeatW = $clog2(PageBytes / BeatBytes);
  localparam int unsigned WordW = 32;
  localparam int unsigned BufDepth = 32;
  localparam int unsigned BufPtrW = $clog2(BufDepth);
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);
  // A burst has at least one beat in the buffer until it starts, so a list as
  // deep as the buffer never runs full. At 1 kbit per stream it sits on a macro.
  localparam int unsigned BurstDepth = BufDepth;
  localparam int unsigned BurstCountW = $clog2(BurstDepth + 1);
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned PendW = $clog2(MaxWritesOutstanding + 1);
  localparam int unsigned SizeW = BurstLenW + 1;
  localparam int unsigned ColOffset = 16;

  // Stored beats keep only the used bits: the first word in 26 bits, wide
  // enough for the record's end column, and the other three in 20 bits each
  localparam int unsigned PairW = 2 * ScoreW;
  localparam int unsigned FirstW = ColW + ScoreW;
  localparam int unsigned StoredW = FirstW + 3 * PairW;

  // Beats that may still arrive for a stream after room_o is sampled: two
  // slots in flight and the one being decided, each a column beat and a record
  localparam int unsigned BufMargin = 8;

  typedef struct packed {
    logic [SpillOffW-1:0] addr;
    logic [BurstLenW-1:0] len;
  } burst_t;

  // Mover state
  logic                                  move_q;
  logic                                  move_stream_q;
  logic   [  SizeW-1:0]                  move_left_q;
  logic                                  move_pick_q;
  logic                                  out_valid_q;
  logic                                  out_stream_q;
  logic                                  out_last_q;
  logic   [        1:0]                  burst_valid;
  burst_t [        1:0]                  burst_head;
  logic   [        1:0]                  burst_pop;
  logic   [        1:0][BurstCountW-1:0] burst_count;
  logic   [        1:0][  BufCountW-1:0] buf_count_q;
  logic   [        1:0][    BufPtrW-1:0] buf_rd_ptr_q;
  logic   [        1:0][    StoredW-1:0] buf_rd_data;
  logic   [        1:0]                  best_pending_q;
  logic   [        1:0][    BurstLenW:0] open_len_q;
  logic                                  start;
  logic                                  start_stream;
  logic                                  fetch;
  logic                                  req_ready;
  logic                                  req_fifo_valid;
  burst_t                                req_head;
  logic   [StoredW-1:0]                  out_stored;
  logic   [  PendW-1:0]                  pending_q;
  logic                                  req_take;
  logic   [        2:0]                  req_count;

  // Assembly, buffer and burst cutting per stream
  for (genvar s = 0; s < 2; s++) begin : gen_stream
    logic                            column;
    logic                            beat_column;
    logic                            write;
    logic [          3:0][PairW-1:0] words;
    logic [  StoredW-1:0]            beat;
    logic [          2:0][PairW-1:0] pack_q;
    logic [SpillOffW-1:0]            next_addr_q;
    logic [SpillOffW-1:0]            beat_addr;
    logic [SpillOffW-1:0]            open_addr_q;
    logic [SpillOffW-1:0]            burst_addr;
    logic [  BurstLenW:0]            burst_len;
    logic                            cut;
    logic [  BufPtrW-1:0]            wr_ptr_q;
    logic                            burst_ready;
    logic                            read;

    assign read = fetch && (move_stream_q == 1'(s));

    assign column = col_valid_i && (col_stream_i == 1'(s)) && !job_stop_i;
    assign beat_column = column && (col_last_i || (col_word_i == 2'd3));
    assign write = beat_column || (best_pending_q[s] && !job_stop_i);

    // Column words, F above H. Unused words of the last beat stay zero.
    always_comb begin
      words = '0;
      if (col_word_i != 2'd0) begin
        words[2:0] = pack_q;
      end
      words[col_word_i] = {col_f_i, col_h_i};
    end

    // The record waits a cycle in the packing register, which the stream's
    // next sequence only reads from its second column on
    assign beat = beat_column ? {words[3:1], (FirstW - PairW)'(0), words[0]} :
        StoredW'(FirstW'(pack_q));

    always_ff @(posedge clk_i) begin
      if (column) begin
        pack_q <= col_last_i ? (3 * PairW)'({best_col_i, best_score_i}) : words[2:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        best_pending_q[s] <= 1'b0;
      end else begin
        best_pending_q[s] <= column && col_last_i;
      end
    end

    // Beat addresses run on from the region start
    assign beat_addr = (column && col_first_i) ? col_region_i : next_addr_q;

    always_ff @(posedge clk_i) begin
      if (write) begin
        next_addr_q <= beat_addr + 1'b1;
      end else if (column && col_first_i) begin
        next_addr_q <= beat_addr;
      end
    end

    // Bursts end at 16 beats, before a page boundary and after the record
    assign burst_addr = (open_len_q[s] == '0) ? beat_addr : open_addr_q;
    assign burst_len = open_len_q[s] + 1'b1;
    assign cut = write && ((burst_len == (BurstLenW + 1)'(BurstMax)) ||
                           (beat_addr[PageBeatW-1:0] == '1) || !beat_column);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_len_q[s] <= '0;
      end else if (job_stop_i) begin
        open_len_q[s] <= '0;
      end else if (write) begin
        open_len_q[s] <= cut ? '0 : burst_len;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write && open_len_q[s] == '0) begin
        open_addr_q <= beat_addr;
      end
    end

    uv_fifo_ram #(
        .Width($bits(burst_t)),
        .Depth(BurstDepth)
    ) u_bursts (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (job_stop_i),
        .in_valid_i (cut),
        .in_ready_o (burst_ready),
        .in_data_i  (burst_t'{addr: burst_addr, len: BurstLenW'(burst_len - 1'b1)}),
        .out_valid_o(burst_valid[s]),
        .out_ready_i(burst_pop[s]),
        .out_data_o (burst_head[s]),
        .count_o    (burst_count[s])
    );

    // Beat buffer. A job stop drops what the mover has not started.
    uv_ram_1r1w #(
        .Width(StoredW),
        .Depth(BufDepth)
    ) u_buf (
        .clk_i    (clk_i),
        .wr_en_i  (write),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(beat),
        .rd_en_i  (read),
        .rd_addr_i(buf_rd_ptr_q[s]),
        .rd_data_o(buf_rd_data[s])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        buf_rd_ptr_q[s] <= '0;
        buf_count_q[s] <= '0;
      end else if (job_stop_i) begin
        wr_ptr_q <= '0;
        buf_rd_ptr_q[s] <= '0;
        buf_count_q[s] <= '0;
      end else begin
        if (write) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (read) begin
          buf_rd_ptr_q[s] <= buf_rd_ptr_q[s] + 1'b1;
        end
        buf_count_q[s] <= buf_count_q[s] + BufCountW'(write) - BufCountW'(read);
      end
    end

    `UV_ASSERT(BurstRoom, cut |-> burst_ready)
    `UV_ASSERT(BurstsInBuffer, BufCountW'(burst_count[s]) <= buf_count_q[s])
    `UV_ASSERT(BufferRoom, write |-> buf_count_q[s] != BufCountW'(BufDepth))
    `UV_ASSERT(RecordAfterColumn, best_pending_q[s] |-> !column)
    `UV_ASSERT(FirstAtWordZero, column && col_first_i |-> col_word_i == 2'd0)
    `UV_ASSERT(NoOpenBurstAtFirst, column && col_first_i |-> open_len_q[s] == '0)
  end

  // Mover: one burst at a time, a stream with a waiting burst in turn. Its
  // request is queued when the burst starts, and the DMA takes the request once
  // every beat is staged. A started burst is always finished, even after a
  // job stop, because the DMA's staging is not flushed. The buffer's read
  // register is the output stage, so a beat is read only when the last one
  // is taken.
  assign start_stream = burst_valid[1] && (!burst_valid[0] || !move_pick_q);
  assign start = !move_q && (|burst_valid) && req_ready && !job_stop_i;
  assign burst_pop[0] = start && !start_stream;
  assign burst_pop[1] = start && start_stream;
  assign fetch = move_q && (!out_valid_q || data_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q <= 1'b0;
      move_pick_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (fetch) begin
        out_valid_q <= 1'b1;
      end else if (data_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (start) begin
        move_q <= 1'b1;
        move_pick_q <= !start_stream;
      end else if (fetch && move_left_q == SizeW'(1)) begin
        move_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      move_stream_q <= start_stream;
      move_left_q   <= SizeW'(burst_head[start_stream].len) + 1'b1;
    end else if (fetch) begin
      move_left_q <= move_left_q - 1'b1;
    end
    if (fetch) begin
      out_stream_q <= move_stream_q;
      out_last_q   <= (move_left_q == SizeW'(1));
    end
  end

  // Write data, zeros in the unused bits of each word
  assign out_stored = buf_rd_data[out_stream_q];

  always_comb begin
    data_o = '0;
    data_o.data[ScoreW-1:0] = out_stored[ScoreW-1:0];
    data_o.data[ColOffset+:ColW] = out_stored[ScoreW+:ColW];
    for (int k = 1; k < 4; k++) begin
      data_o.data[k*WordW+:ScoreW] = out_stored[FirstW+(k-1)*PairW+:ScoreW];
      data_o.data[k*WordW+ColOffset+:ScoreW] = out_stored[FirstW+(k-1)*PairW+ScoreW+:ScoreW];
    end
    data_o.last = out_last_q;
  end

  assign data_valid_o = out_valid_q;

  uv_fifo #(
      .Width($bits(burst_t)),
      .Depth(ReqDepth)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (start),
      .in_ready_o (req_ready),
      .in_data_i  (burst_head[start_stream]),
      .out_valid_o(req_fifo_valid),
      .out_ready_i(req_ready_i),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  assign req_valid_o = req_fifo_valid;
  assign req_o.addr = spill_base_i + AddrW'({req_head.addr, BeatOffW'(0)});
  assign req_o.len = req_head.len;
  assign req_take = req_valid_o && req_ready_i;

  // Bursts issued and waiting for B
  assign resp_ready_o = 1'b1;
  assign bus_err_o = resp_valid_i && resp_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendW'(req_take) - PendW'(resp_valid_i);
    end
  end

  // Room for everything the array may still deliver
  assign room_o = (buf_count_q[0] <= BufCountW'(BufDepth - BufMargin)) &&
      (buf_count_q[1] <= BufCountW'(BufDepth - BufMargin));
  assign busy_o = |best_pending_q;
  assign idle_o = !move_q && !out_valid_q && !req_fifo_valid && (pending_q == '0) &&
      (burst_count == '0) && !(|best_pending_q) && (open_len_q == '0) && (buf_count_q == '0);

  `UV_ASSERT(ReqInLimit, req_count <= 3'(ReqDepth))
  `UV_ASSERT(ResponseExpected, resp_valid_i |-> pending_q != '0)
  `UV_ASSERT(PendingInLimit, pending_q <= PendW'(MaxWritesOutstanding))
  `UV_ASSERT(MoveInBuffer,
             start |-> buf_count_q[start_stream] > BufCountW'(burst_head[start_stream].len))
  `UV_ASSERT(FetchFromBuffer, fetch && !job_stop_i |-> buf_count_q[move_stream_q] != '0)
  `UV_ASSERT_HANDSHAKE(ReqHandshake, req_valid_o, req_ready_i, req_o)
  `UV_ASSERT_HANDSHAKE(DataHandshake, data_valid_o, data_ready_i, data_o)
  `UV_ASSERT(
      ReqNoPageCross,
      req_valid_o |-> ({1'b0, req_o.addr[PageBeatW+BeatOffW-1:BeatOffW]} + (PageBeatW + 1)'(req_o.len)) < (PageBeatW + 1)'(1 << PageBeatW))
  `UV_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `UV_ASSERT_KNOWN(DataValidKnown, data_valid_o)
  `UV_ASSERT_KNOWN(IdleKnown, idle_o)

endmodule
