// Exit tap of one query group
`include "uv_assert.svh"

// Watches the link below the last element of a group that ends a query, and
// keeps per stream the best score of the open sequence and the first column
// that reached it. The streams take turns on the link, one per advance, so the
// two track registers swap places on every advance and one set of compares
// serves both. A sequence ends when its stream's next slot is idle or opens a
// new sequence, and its result goes into a three-entry FIFO.
module uv_array_tap
  import uv_pkg::*;
#(
    // Merge the H of the group's last element into the column maximum. The
    // last element of the array merges its own H, so its tap does not.
    parameter bit MergeLast = 1'b1,
    localparam int unsigned Depth = 3,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          advance_i,
    input logic          tap_on_i,
    input uv_group_cfg_t group_cfg_i,
    input logic          stream_i,

    // Link below the group's last element, plain scores
    input logic              slot_valid_i,
    input logic              slot_first_i,
    input logic [ScoreW-1:0] h_i,
    input logic [ScoreW-1:0] col_max_i,

    output logic           result_valid_o,
    input  logic           result_ready_i,
    output uv_tap_result_t result_o,
    output logic           room_o
);

  typedef struct packed {
    logic               open;
    logic [ColW-1:0]    cols;
    logic [ScoreW-1:0]  best;
    logic [ColW-1:0]    best_col;
    logic [SeqPosW-1:0] seq_pos;
  } track_t;

  // Group bits, static for the pass and far from the profile loader, so
  // registered here. Slots of the pass reach the tap many advances after
  // they are set.
  uv_group_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= group_cfg_i;
    end
  end

  logic on;
  assign on = tap_on_i && cfg_q.finish;

  // Column maximum with the last row
  logic              merge_h;
  logic [ScoreW-1:0] score;

  if (MergeLast) begin : g_merge
    assign merge_h = cfg_q.last_active && (h_i > col_max_i);
  end else begin : g_no_merge
    logic unused_h;
    assign unused_h = ^{h_i, cfg_q.last_active};
    assign merge_h  = 1'b0;
  end

  assign score = merge_h ? h_i : col_max_i;

  // Track of the stream on the link now, and of the other stream
  track_t current_q;
  track_t waiting_q;
  logic [ColW-1:0] base_cols;
  logic [ScoreW-1:0] base_best;
  logic [ColW-1:0] base_best_col;
  track_t next;
  logic ends;
  logic opens;
  logic better;
  logic push;

  assign ends = current_q.open && (!slot_valid_i || slot_first_i);
  assign opens = slot_valid_i && (slot_first_i || current_q.open);

  // A first-tagged slot counts from zero
  assign base_cols = slot_first_i ? '0 : current_q.cols;
  assign base_best = slot_first_i ? '0 : current_q.best;
  assign base_best_col = slot_first_i ? '0 : current_q.best_col;
  assign better = score > base_best;

  always_comb begin
    next = '0;
    next.seq_pos = current_q.seq_pos + SeqPosW'(ends);
    if (opens) begin
      next.open     = 1'b1;
      next.cols     = base_cols + ColW'(1);
      next.best     = better ? score : base_best;
      next.best_col = better ? next.cols : base_best_col;
    end
  end

  assign push = advance_i && on && ends;

  // The track registers load on an advance of the pass, and once more after
  // the pass to clear
  logic live_q;
  logic track_load;
  logic track_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (!on) begin
      live_q <= 1'b0;
    end else if (advance_i) begin
      live_q <= 1'b1;
    end
  end

  assign track_load = on ? advance_i : live_q;

  uv_clock_gate u_track_gate (
      .clk_i    (clk_i),
      .en_i     (track_load),
      .test_en_i(1'b0),
      .clk_o    (track_clk)
  );

  always_ff @(posedge track_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      waiting_q <= '0;
    end else if (!on) begin
      current_q <= '0;
      waiting_q <= '0;
    end else begin
      current_q <= waiting_q;
      waiting_q <= next;
    end
  end

  // Result FIFO
  uv_tap_result_t              result;
  logic                        push_ready;
  logic                        fifo_valid;
  logic           [CountW-1:0] count;

  assign result.query   = cfg_q.query;
  assign result.stream  = stream_i;
  assign result.seq_pos = current_q.seq_pos;
  assign result.score   = current_q.best;
  assign result.end_col = current_q.best_col;

  uv_fifo #(
      .Width     ($bits(uv_tap_result_t)),
      .Depth     (Depth),
      .GatedLoads(1'b1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (!on),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (result),
      .out_valid_o(fifo_valid),
      .out_ready_i(result_ready_i),
      .out_data_o (result_o),
      .count_o    (count)
  );

  assign result_valid_o = fifo_valid && on;

  // Room is decoded from the count register alone, to keep this cycle's
  // advance and push off the boundary's decision across the array. Room at t
  // means at most one entry at t. A push already launched at t brings that to
  // two, and the advance decided at t pushes at most once more, at t+1, into
  // the third entry.
  assign room_o = count <= CountW'(Depth - 2);

  // Checks
  `UV_ASSERT(NoOverflow, push |-> push_ready)
  `UV_ASSERT(RoomLeavesSpace, room_o |=> push_ready)
  `UV_ASSERT(OffQuiet, !on |-> !result_valid_o && !push)
  `UV_ASSERT(OffCleared, !on && !live_q |-> current_q == '0 && waiting_q == '0)
  `UV_ASSERT_HANDSHAKE_STOP(ResultHandshake, result_valid_o, result_ready_i, result_o, !on)
  `UV_ASSERT_KNOWN(CfgKnown, cfg_q)
  `UV_ASSERT_KNOWN(TapOnKnown, tap_on_i)
  `UV_ASSERT(TrackKnown, on |-> !$isunknown({current_q, waiting_q, count}))
  `UV_ASSERT(SlotTagsKnown, on && advance_i |-> !$isunknown(slot_valid_i)
                            && (!slot_valid_i || !$isunknown({slot_first_i, score, stream_i})))
  // A pass starts on an idle array, so every column belongs to an open sequence
  `UV_ASSERT(ColumnOfOpenSequence,
             on && advance_i && slot_valid_i && !slot_first_i |-> current_q.open)
  `UV_COVER(FifoFull, on && count == CountW'(Depth))
  `UV_COVER(PushOnFirst, push && slot_valid_i && slot_first_i)
  `UV_COVER(PushOnIdle, push && !slot_valid_i)

endmodule
