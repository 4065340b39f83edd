// Traceback strip boundary writes
`include "uv_assert.svh"

// Packs the bottom row H and F of each column, four columns to a beat, into
// the scratch area at 4 bytes per column from the strip's base, and writes it
// in bursts that end on 256-byte lines. The B responses come back in order,
// so the acknowledged end of the current strip tells the boundary reader how
// far the next strip may read. The DMA takes a request only once all its beats are staged and pairs
// beats with requests in order, so only the burst at the head of the request
// queue sends beats. A flush then keeps that burst, which is on offer, and
// drops the bursts behind it with their beats.
module uv_traceback_spill
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic pass_start_i,

    // Page-aligned base of the strip's writes, held while base_valid_i is
    // high. Between strips base_valid_i is low.
    input logic             base_valid_i,
    input logic [AddrW-1:0] base_i,

    // One column per cycle while ready
    input  logic                       col_valid_i,
    output logic                       col_ready_o,
    input  logic        [    ColW-1:0] col_i,
    input  logic                       col_last_i,
    input  logic signed [TbScoreW-1:0] h_i,
    input  logic signed [TbScoreW-1:0] f_i,

    // Strips whose writes all have their B response, and how far the next one is acknowledged
    output logic [TbStripW-1:0] strips_done_o,
    output logic [    ColW-3:0] acked_end_o,

    output logic          wr_req_valid_o,
    input  logic          wr_req_ready_i,
    output uv_dma_req_t   wr_req_o,
    output logic          wr_data_valid_o,
    input  logic          wr_data_ready_i,
    output uv_dma_wdata_t wr_data_o,
    input  logic          wr_resp_valid_i,
    output logic          wr_resp_ready_o,
    input  uv_dma_wresp_t wr_resp_i,

    output logic err_o,
    output logic idle_o
);

  localparam int unsigned StageDepth = 32;
  localparam int unsigned BeatIdxW = ColW - 2;
  localparam int unsigned LineBeats = BurstMax;
  localparam int unsigned ClosedW = $clog2(StageDepth + 1);
  localparam int unsigned LaneW = 2 * TbScoreW;
  localparam int unsigned PackW = DataW - LaneW;

  localparam int unsigned LineW = BeatIdxW - BurstLenW;

  typedef struct packed {
    logic [BeatIdxW-1:0]  first;
    logic [BurstLenW-1:0] len;
    logic                 last;
  } burst_t;

  // Every burst but a strip's last ends on a line, so its end is kept in lines
  typedef struct packed {
    logic [LineW-1:0] end_line;
    logic             last;
  } ack_t;

  // Beat being packed. The last lane closes the beat, so it is never kept.
  logic   [                         PackW-1:0] pack_q;
  logic                                        open_q;
  logic   [                      BeatIdxW-1:0] open_first_q;
  logic   [                       BurstLenW:0] open_beats_q;

  logic   [                      BeatIdxW-1:0] beat_idx;
  logic   [                               1:0] lane;
  logic                                        beat_close;
  logic                                        burst_close;
  logic   [                         DataW-1:0] beat_data;
  logic                                        col_take;
  logic                                        base_ok_q;

  logic                                        stage_ready;
  logic                                        stage_valid;
  logic   [                         DataW-1:0] stage_data;
  logic                                        stage_last;
  logic   [          $clog2(StageDepth+1)-1:0] stage_count;

  logic                                        burst_ready;
  logic                                        req_pending;
  burst_t                                      req_burst;
  burst_t                                      burst_in;
  logic                                        req_take;
  logic                                        data_take;
  logic                                        resp_take;
  logic   [                       ClosedW-1:0] closed_q;
  logic                                        offered_q;
  logic                                        drop;
  logic   [                       BurstLenW:0] head_sent_q;

  logic                                        resp_valid;
  logic                                        resp_room;
  logic   [                               2:0] req_count;
  logic   [$clog2(MaxWritesOutstanding+1)-1:0] resp_count;
  ack_t                                        req_ack;
  ack_t                                        resp_ack;
  logic   [                      BeatIdxW-1:0] req_end;
  logic   [                      TbStripW-1:0] strips_done_q;
  logic   [                      BeatIdxW-1:0] acked_end_q;
  logic                                        err_q;

  assign beat_idx = col_i[ColW-1:2];
  assign lane = col_i[1:0];
  assign beat_close = (lane == 2'd3) || col_last_i;
  assign burst_close = beat_close && ((beat_idx[$clog2(LineBeats)-1:0] == '1) || col_last_i);

  assign col_ready_o = !flush_i && (stage_count < ($clog2(
      StageDepth + 1
  ))'(StageDepth - 1)) && burst_ready && base_ok_q;
  assign col_take = col_valid_i && col_ready_o;

  always_comb begin
    beat_data = {{f_i, h_i}, pack_q};
    beat_data[lane*LaneW+:LaneW] = {f_i, h_i};
  end

  always_ff @(posedge clk_i) begin
    if (col_take) begin
      pack_q <= beat_data[PackW-1:0];
    end
  end

  // Open burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_first_q <= '0;
      open_beats_q <= '0;
    end else if (flush_i) begin
      open_q <= 1'b0;
    end else if (col_take && beat_close) begin
      if (burst_close) begin
        open_q <= 1'b0;
      end else begin
        open_q       <= 1'b1;
        open_first_q <= open_q ? open_first_q : beat_idx;
        open_beats_q <= open_q ? open_beats_q + 1'b1 : (BurstLenW + 1)'(1);
      end
    end
  end

  uv_fifo_ram #(
      .Width(DataW + 1),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (drop),
      .in_valid_i (col_take && beat_close),
      .in_ready_o (stage_ready),
      .in_data_i  ({beat_data, burst_close}),
      .out_valid_o(stage_valid),
      .out_ready_i(data_take),
      .out_data_o ({stage_data, stage_last}),
      .count_o    (stage_count)
  );

  always_comb begin
    burst_in.first = open_q ? open_first_q : beat_idx;
    burst_in.len   = open_q ? BurstLenW'(open_beats_q) : '0;
    burst_in.last  = col_last_i;
  end

  uv_fifo #(
      .Width($bits(burst_t)),
      .Depth(4)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (drop),
      .in_valid_i (col_take && burst_close),
      .in_ready_o (burst_ready),
      .in_data_i  (burst_in),
      .out_valid_o(req_pending),
      .out_ready_i(req_take),
      .out_data_o (req_burst),
      .count_o    (req_count)
  );

  // Write address. The base is page aligned, so only the page bits that the
  // beat index reaches are added per request, and a carry out of them takes
  // the base's upper bits plus one from a register. Strips can have other
  // bases (a checkpoint slot or the boundary area), so the base is taken
  // with both registers before a strip's first column, once every request
  // of the strip before has gone out.
  localparam int unsigned PageOffW = $clog2(PageBytes);
  localparam int unsigned LowW = BeatIdxW + BeatOffW;
  localparam int unsigned PageAddW = LowW - PageOffW;

  logic                      base_load;
  logic [AddrW-PageOffW-1:0] base_q;
  logic [    AddrW-LowW-1:0] base_high_next_q;
  logic [          LowW-1:0] offset;
  logic [        PageAddW:0] page_sum;

  assign base_load = base_valid_i && !base_ok_q && !open_q && !req_pending && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_ok_q <= 1'b0;
    end else if (flush_i || !base_valid_i) begin
      base_ok_q <= 1'b0;
    end else if (base_load) begin
      base_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (base_load) begin
      base_q           <= base_i[AddrW-1:PageOffW];
      base_high_next_q <= base_i[AddrW-1:LowW] + 1'b1;
    end
  end

  assign offset = {req_burst.first, BeatOffW'(0)};
  assign page_sum = (PageAddW + 1)'(base_q[LowW-PageOffW-1:0]) +
      (PageAddW + 1)'(offset[LowW-1:PageOffW]);

  // Under a flush only a request already on offer stays, and once it is taken
  // everything still queued is dropped
  assign wr_req_valid_o = req_pending && (!flush_i || offered_q);
  assign drop = flush_i && !offered_q;
  assign wr_req_o.addr = {
    page_sum[PageAddW] ? base_high_next_q : base_q[AddrW-PageOffW-1:LowW-PageOffW],
    page_sum[PageAddW-1:0],
    offset[PageOffW-1:0]
  };
  assign wr_req_o.len = req_burst.len;
  assign req_take = wr_req_valid_o && wr_req_ready_i;

  // Beats of the head burst, also during a flush
  assign wr_data_valid_o = stage_valid && wr_req_valid_o &&
      (head_sent_q <= (BurstLenW + 1)'(req_burst.len));
  assign wr_data_o.data = stage_data;
  assign wr_data_o.last = stage_last;
  assign data_take = wr_data_valid_o && wr_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q    <= '0;
      offered_q   <= 1'b0;
      head_sent_q <= '0;
    end else begin
      offered_q <= wr_req_valid_o && !wr_req_ready_i;
      if (drop) begin
        closed_q    <= '0;
        head_sent_q <= '0;
      end else begin
        closed_q <= closed_q + ((col_take && burst_close) ? ClosedW'(burst_in.len) + 1'b1 : '0) -
            ClosedW'(data_take);
        head_sent_q <= req_take ? '0 : head_sent_q + (BurstLenW + 1)'(data_take);
      end
    end
  end

  // Responses in request order
  assign req_end = req_burst.first + BeatIdxW'(req_burst.len) + 1'b1;
  assign req_ack.end_line = req_end[BeatIdxW-1:BurstLenW];
  assign req_ack.last = req_burst.last;

  uv_fifo #(
      .Width($bits(ack_t)),
      .Depth(MaxWritesOutstanding)
  ) u_responses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_take),
      .in_ready_o (resp_room),
      .in_data_i  (req_ack),
      .out_valid_o(resp_valid),
      .out_ready_i(resp_take),
      .out_data_o (resp_ack),
      .count_o    (resp_count)
  );

  assign wr_resp_ready_o = 1'b1;
  assign resp_take = wr_resp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strips_done_q <= '0;
      acked_end_q   <= '0;
      err_q         <= 1'b0;
    end else begin
      if (pass_start_i) begin
        strips_done_q <= '0;
        acked_end_q   <= '0;
      end else if (resp_take) begin
        if (resp_ack.last) begin
          strips_done_q <= strips_done_q + 1'b1;
          acked_end_q   <= '0;
        end else begin
          acked_end_q <= {resp_ack.end_line, BurstLenW'(0)};
        end
      end
      err_q <= resp_take && wr_resp_i.err;
    end
  end

  assign strips_done_o = strips_done_q;
  assign acked_end_o = acked_end_q;
  assign err_o = err_q;
  assign idle_o = !open_q && !req_pending && (closed_q == '0) && !resp_valid;

  logic unused;
  assign unused = ^{stage_ready, req_count, resp_count, req_end[BurstLenW-1:0]};

`ifndef SYNTHESIS
  // Beats sent against the closed bursts, in order
  int unsigned sent_beats;
  int unsigned closed_lens[$];

  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_beats = 0;
      closed_lens.delete();
    end else begin
      if (drop) begin
        closed_lens.delete();
        sent_beats = 0;
      end
      if (col_take && burst_close) begin
        closed_lens.push_back(int'(burst_in.len) + 1);
      end
      if (data_take) begin
        sent_beats++;
        `UV_ASSERT_I(BeatOfClosedBurst, closed_lens.size() != 0)
        if (closed_lens.size() != 0) begin
          `UV_ASSERT_I(LastMatchesBurst, wr_data_o.last == (sent_beats == closed_lens[0]))
          if (sent_beats == closed_lens[0]) begin
            void'(closed_lens.pop_front());
            sent_beats = 0;
          end
        end
      end
    end
  end
  // verilator lint_on BLKSEQ
`endif

  `UV_ASSERT(BasePageAligned, base_load |-> (base_i[PageOffW-1:0] == '0))
  `UV_ASSERT(BaseSettled,
             wr_req_valid_o |-> (base_high_next_q == base_q[AddrW-PageOffW-1:LowW-PageOffW] + 1'b1))
  `UV_ASSERT(BaseHeldForStrip, col_take |-> (base_i[AddrW-1:PageOffW] == base_q))
  `UV_ASSERT(RespExpected, wr_resp_valid_i |-> resp_valid)
  // The DMA takes a request only with all its beats staged
  `UV_ASSERT(HeadBeatsSent, req_take |-> (head_sent_q == (BurstLenW + 1)'(req_burst.len) + 1'b1))
  `UV_ASSERT(NoCloseInFlush, flush_i |-> !col_take)
  `UV_ASSERT(RespRoom, req_take |-> resp_room)
  `UV_ASSERT(BurstEndsOnLine, req_take && !req_burst.last |-> (req_end[BurstLenW-1:0] == '0))
  `UV_ASSERT(StageRoom, col_take && beat_close |-> stage_ready)
  `UV_ASSERT_HANDSHAKE(ReqHandshake, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `UV_ASSERT_HANDSHAKE(DataHandshake, wr_data_valid_o, wr_data_ready_i, wr_data_o)

endmodule
