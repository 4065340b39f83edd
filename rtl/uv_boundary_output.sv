// Output side of the boundary manager. Each advance of an unpacked pass the
// slot leaving element P-1 is captured, and a cycle later its tags are read: an
// idle slot is skipped, and a valid one is the next column of its stream's
// oldest stored sequence, the first tag opening it. Per sequence we keep the
// strip's best column maximum from zero and the first column that reached it.
// After the column numbered seq_len we merge it with the record carried from
// the earlier strips, and the result goes to the hit filter in the last strip
// and to the spill writer in the others. In a packed pass the tracker is off
// and the result FIFO takes the collector's results instead.
`include "uv_assert.svh"

module uv_boundary_output
  import uv_pkg::*;
#(
    parameter  int unsigned ResultDepth = 4,
    localparam int unsigned FifoCountW  = $clog2(ResultDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_stop_i,
    input logic in_pass_i,
    input logic refill_on_i,
    input logic spill_on_i,
    input logic result_on_i,
    input logic packed_i,

    // Element P-1, sampled on every advance
    input logic         capture_i,
    input logic         stream_i,
    input uv_slot_out_t slot_i,

    // Side store, heads of the captured slot's stream
    input  logic          [            1:0] stored_i,
    input  uv_bnd_entry_t                   head_i,
    output logic          [            1:0] pop_o,
    input  logic          [ColW+ScoreW-1:0] carry_i,

    // Spill writer
    output logic                 spill_valid_o,
    output logic                 spill_stream_o,
    output logic                 spill_first_o,
    output logic                 spill_last_o,
    output logic [          1:0] spill_word_o,
    output logic [   ScoreW-1:0] spill_h_o,
    output logic [   ScoreW-1:0] spill_f_o,
    output logic [SpillOffW-1:0] spill_region_o,
    output logic [   ScoreW-1:0] spill_score_o,
    output logic [     ColW-1:0] spill_col_o,
    input  logic                 spill_room_i,

    // Collector of a packed pass
    input  logic                        collect_push_i,
    input  uv_result_t                  collect_result_i,
    output logic       [FifoCountW-1:0] result_count_o,

    // Hit filter
    output logic       result_valid_o,
    input  logic       result_ready_i,
    output uv_result_t result_o,

    // Room for the results of every advance decided so far and one more,
    // if the array holds now and if it advances now
    output logic room_hold_o,
    output logic room_step_o,
    output logic busy_o,
    output logic seq_done_o
);

  logic                                       cap_valid_q;
  logic                                       cap_stream_q;
  logic                                       cap_tag_valid_q;
  logic                                       cap_tag_first_q;
  logic          [    ScoreW-1:0]             cap_col_max_q;
  logic          [    ScoreW-1:0]             cap_h_q;
  logic          [    ScoreW-1:0]             cap_f_q;

  logic          [           1:0][  ColW-1:0] col_q;
  logic          [           1:0][ScoreW-1:0] best_q;
  logic          [           1:0][  ColW-1:0] best_col_q;
  logic                                       seq_done_q;

  uv_bnd_entry_t                              info;
  logic                                       stored;
  logic                                       open;
  logic                                       active;
  logic                                       is_col;
  logic          [      ColW-1:0]             col;
  logic                                       is_last;
  logic                                       better;
  logic          [    ScoreW-1:0]             best_new;
  logic          [      ColW-1:0]             best_col_new;
  logic          [    ScoreW-1:0]             carry_score;
  logic          [      ColW-1:0]             carry_col;
  logic                                       keep_carry;
  logic          [    ScoreW-1:0]             final_score;
  logic          [      ColW-1:0]             final_col;

  uv_result_t                                 result;
  logic                                       tracker_push;
  logic                                       push;
  logic                                       push_ready;
  logic                                       fifo_valid;
  logic          [FifoCountW-1:0]             fifo_count;

  // Capture. Slots leaving outside a pass are the reset flush's or a job
  // stop's and are dropped here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q  <= 1'b0;
      cap_stream_q <= 1'b0;
    end else begin
      cap_valid_q  <= capture_i && in_pass_i && !job_stop_i && !packed_i;
      cap_stream_q <= stream_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      cap_tag_valid_q <= slot_i.valid;
      cap_tag_first_q <= slot_i.first;
      cap_col_max_q   <= slot_i.col_max;
      cap_h_q         <= slot_i.h;
      cap_f_q         <= slot_i.f;
    end
  end

  // Column of the stream's open sequence, which is always its store head
  assign stored = stored_i[cap_stream_q];
  assign info = head_i;
  assign open = (col_q[cap_stream_q] != '0);
  assign active = cap_valid_q && !job_stop_i;
  assign is_col = active && cap_tag_valid_q;
  assign col = col_q[cap_stream_q] + 1'b1;
  assign is_last = is_col && (col == info.seq_len);

  // Best column, strictly greater keeps the first column that reached it
  assign better = cap_col_max_q > best_q[cap_stream_q];
  assign best_new = better ? cap_col_max_q : best_q[cap_stream_q];
  assign best_col_new = better ? col : best_col_q[cap_stream_q];

  for (genvar s = 0; s < 2; s++) begin : gen_track
    logic mine;

    assign mine = is_col && (cap_stream_q == 1'(s));
    assign pop_o[s] = mine && is_last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        col_q[s]      <= '0;
        best_q[s]     <= '0;
        best_col_q[s] <= '0;
      end else if (job_stop_i || pop_o[s]) begin
        col_q[s]      <= '0;
        best_q[s]     <= '0;
        best_col_q[s] <= '0;
      end else if (mine) begin
        col_q[s]      <= col;
        best_q[s]     <= best_new;
        best_col_q[s] <= best_col_new;
      end
    end
  end

  // Merge with the carried record: higher score, then lower column, so a tie
  // across strips keeps the earlier column as a single pass would. Strip 0
  // carries nothing, and its store is empty.
  assign {carry_col, carry_score} = refill_on_i ? carry_i : '0;
  assign keep_carry = (carry_score > best_new) ||
      ((carry_score == best_new) && (carry_col < best_col_new));
  assign final_score = keep_carry ? carry_score : best_new;
  assign final_col = keep_carry ? carry_col : best_col_new;

  // Boundary row of a spill strip
  assign spill_valid_o = is_col && spill_on_i;
  assign spill_stream_o = cap_stream_q;
  assign spill_first_o = (col == ColW'(1));
  assign spill_last_o = is_last;
  assign spill_word_o = 2'(col - 1'b1);
  assign spill_h_o = cap_h_q;
  assign spill_f_o = cap_f_q;
  assign spill_region_o = info.spill_off;
  assign spill_score_o = final_score;
  assign spill_col_o = final_col;

  // Result of a finished sequence, last strip only
  assign tracker_push = is_last && result_on_i;
  assign result.query = '0;
  assign result.db_index = info.db_index;
  assign result.strand = info.strand;
  assign result.score = final_score;
  assign result.saturated = (final_score == ScoreMax);
  assign result.end_col = final_col;
  assign result.seq_len = info.seq_len;
  assign result.seq_addr = info.seq_addr;

  uv_fifo_ram #(
      .Width($bits(uv_result_t)),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_stop_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (packed_i ? collect_result_i : result),
      .out_valid_o(fifo_valid),
      .out_ready_i(result_ready_i),
      .out_data_o (result_o),
      .count_o    (fifo_count)
  );

  assign push = packed_i ? collect_push_i : tracker_push;
  assign result_valid_o = fifo_valid && !job_stop_i;
  assign result_count_o = fifo_count;

  // Results still to land: the slot processed now, the one captured now, and
  // the advance being decided.
  assign room_hold_o = ((FifoCountW'(fifo_count) + FifoCountW'(cap_valid_q)) <
      FifoCountW'(ResultDepth)) && spill_room_i;
  assign room_step_o = ((FifoCountW'(fifo_count) + FifoCountW'(cap_valid_q) + FifoCountW'(1)) <
      FifoCountW'(ResultDepth)) && spill_room_i;
  assign busy_o = cap_valid_q || (fifo_count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_done_q <= 1'b0;
    end else begin
      seq_done_q <= push;
    end
  end

  assign seq_done_o = seq_done_q;

  // Tags against the store. A sequence opens on a valid first tag, takes valid
  // slots only until its column seq_len, and an idle slot comes only between
  // sequences.
  `UV_ASSERT(FirstOpensStored, is_col && cap_tag_first_q |-> stored && !open)
  `UV_ASSERT(ColumnOfOpenSequence, is_col && !cap_tag_first_q |-> stored && open)
  `UV_ASSERT(IdleBetweenSequences, active && !cap_tag_valid_q |-> !open)
  `UV_ASSERT(NoColumnPastEnd, is_col |-> col <= info.seq_len)
  `UV_ASSERT(ResultRoom, push |-> push_ready)
  `UV_ASSERT(TrackerOffWhenPacked, packed_i |-> !cap_valid_q && pop_o == '0 && !spill_valid_o)
  `UV_ASSERT(CollectOnlyWhenPacked, collect_push_i |-> packed_i)
  `UV_ASSERT_MUTEX(SpillOrResult, spill_on_i && in_pass_i, result_on_i && in_pass_i)
  `UV_ASSERT(CarryBelowStrip, is_last && keep_carry |-> carry_col != '0 || carry_score == '0)
  `UV_ASSERT(SpillKnown, spill_valid_o |-> !$isunknown({cap_h_q, cap_f_q}))
  `UV_ASSERT_KNOWN(TagValidKnown, active ? cap_tag_valid_q : 1'b0)
  `UV_ASSERT_KNOWN(TagFirstKnown, is_col ? cap_tag_first_q : 1'b0)
  `UV_ASSERT_KNOWN(PopKnown, pop_o)
  `UV_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `UV_ASSERT_HANDSHAKE_STOP(ResultHandshake, result_valid_o, result_ready_i, result_o, job_stop_i)

endmodule
