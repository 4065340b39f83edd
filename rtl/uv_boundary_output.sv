// Output side of the boundary manager. Each advance of a pass the slot leaving
// element P-1 is captured, and a cycle later its tags are read: an idle slot is
// skipped, and a valid one is the next column of its stream's oldest stored
// sequence, the first tag opening it. Per sequence we keep the best column
// maximum and the first column that reached it, and after the column numbered
// seq_len the result goes to the hit filter through a small FIFO and the store
// entry is popped.
`include "uv_assert.svh"

module uv_boundary_output
  import uv_pkg::*;
#(
    parameter int unsigned ResultDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_stop_i,
    input logic in_pass_i,

    // Element P-1, sampled on every advance
    input logic         capture_i,
    input logic         stream_i,
    input uv_slot_out_t slot_i,

    // Side store
    input  logic         [1:0] head_valid_i,
    input  uv_seq_info_t [1:0] head_i,
    output logic         [1:0] pop_o,

    // Hit filter
    output logic       result_valid_o,
    input  logic       result_ready_i,
    output uv_result_t result_o,

    // Room for the results of every advance decided so far and one more
    output logic room_o,
    output logic busy_o,
    output logic seq_done_o
);

  localparam int unsigned FifoCountW = $clog2(ResultDepth + 1);

  logic                                      cap_valid_q;
  logic                                      cap_stream_q;
  logic                                      cap_tag_valid_q;
  logic                                      cap_tag_first_q;
  logic         [    ScoreW-1:0]             cap_col_max_q;

  logic         [           1:0][  ColW-1:0] col_q;
  logic         [           1:0][ScoreW-1:0] best_q;
  logic         [           1:0][  ColW-1:0] best_col_q;
  logic                                      seq_done_q;

  uv_seq_info_t                              info;
  logic                                      head_valid;
  logic                                      open;
  logic                                      active;
  logic                                      is_col;
  logic         [      ColW-1:0]             col;
  logic                                      is_last;
  logic                                      better;
  logic         [    ScoreW-1:0]             best_new;
  logic         [      ColW-1:0]             best_col_new;

  uv_result_t                                result;
  logic                                      push;
  logic                                      push_ready;
  logic                                      fifo_valid;
  logic         [FifoCountW-1:0]             fifo_count;

  // Capture. Slots leaving outside a pass are the reset flush's or a job
  // stop's and are dropped here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q  <= 1'b0;
      cap_stream_q <= 1'b0;
    end else begin
      cap_valid_q  <= capture_i && in_pass_i && !job_stop_i;
      cap_stream_q <= stream_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      cap_tag_valid_q <= slot_i.valid;
      cap_tag_first_q <= slot_i.first;
      cap_col_max_q   <= slot_i.col_max;
    end
  end

  // Column of the stream's open sequence, which is always its store head
  assign head_valid = head_valid_i[cap_stream_q];
  assign info = head_i[cap_stream_q];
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

  // Result of a finished sequence
  assign push             = is_last;
  assign result.db_index  = info.db_index;
  assign result.strand    = info.strand;
  assign result.score     = best_new;
  assign result.saturated = (best_new == ScoreMax);
  assign result.end_col   = best_col_new;
  assign result.seq_len   = info.seq_len;
  assign result.seq_addr  = info.seq_addr;

  uv_fifo #(
      .Width($bits(uv_result_t)),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_stop_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (result),
      .out_valid_o(fifo_valid),
      .out_ready_i(result_ready_i),
      .out_data_o (result_o),
      .count_o    (fifo_count)
  );

  assign result_valid_o = fifo_valid && !job_stop_i;

  // Results still to land: the slot processed now, the one captured now, and
  // the advance being decided.
  assign room_o = (FifoCountW'(fifo_count) + FifoCountW'(cap_valid_q) + FifoCountW'(capture_i)) <
      FifoCountW'(ResultDepth);
  assign busy_o = cap_valid_q || (fifo_count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_done_q <= 1'b0;
    end else begin
      seq_done_q <= push;
    end
  end

  assign seq_done_o = seq_done_q;

  // Lint: last-row H and F and the spill address are not read in a single strip
  logic unused;
  assign unused = ^{slot_i.h, slot_i.f, info.spill_addr};

  // Tags against the store. A sequence opens on a valid first tag, takes valid
  // slots only until its column seq_len, and an idle slot comes only between
  // sequences.
  `UV_ASSERT(FirstOpensStored, is_col && cap_tag_first_q |-> head_valid && !open)
  `UV_ASSERT(ColumnOfOpenSequence, is_col && !cap_tag_first_q |-> head_valid && open)
  `UV_ASSERT(IdleBetweenSequences, active && !cap_tag_valid_q |-> !open)
  `UV_ASSERT(NoColumnPastEnd, is_col |-> col <= info.seq_len)
  `UV_ASSERT(ResultRoom, push |-> push_ready)
  `UV_ASSERT_KNOWN(TagValidKnown, active ? cap_tag_valid_q : 1'b0)
  `UV_ASSERT_KNOWN(TagFirstKnown, is_col ? cap_tag_first_q : 1'b0)
  `UV_ASSERT_KNOWN(PopKnown, pop_o)
  `UV_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `UV_ASSERT_HANDSHAKE(ResultHandshake, result_valid_o, result_ready_i, result_o, clk_i,
                       rst_ni && !job_stop_i)

endmodule
