// Collector of a packed pass. It takes one exit tap result per cycle, round
// robin over the taps that hold one, and reads and counts the result's side
// store entry in the same cycle. A cycle later the entry leaves the RAM and
// completes the result on its way into the result FIFO. A result is taken only
// when the FIFO has room for it and for the one still in the pipeline.
`include "uv_assert.svh"

module uv_boundary_collect
  import uv_pkg::*;
#(
    parameter  int unsigned Taps        = QueryGroups,
    parameter  int unsigned ResultDepth = 32,
    localparam int unsigned FifoCountW  = $clog2(ResultDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_stop_i,

    // Exit taps
    input  logic           [Taps-1:0] tap_valid_i,
    output logic           [Taps-1:0] tap_ready_o,
    input  uv_tap_result_t [Taps-1:0] tap_i,

    // Side store, read and counted at the take
    output logic                        collect_o,
    output logic                        collect_stream_o,
    output logic          [SeqPosW-1:0] collect_pos_o,
    output uv_query_idx_t               collect_query_o,
    input  uv_bnd_entry_t               entry_i,

    // Result FIFO
    input  logic       [FifoCountW-1:0] fifo_count_i,
    output logic                        push_o,
    output uv_result_t                  result_o,
    output logic                        busy_o
);

  localparam int unsigned TapIdxW = (Taps > 1) ? $clog2(Taps) : 1;

  logic           [   Taps-1:0] grant;
  logic           [TapIdxW-1:0] grant_idx;
  logic                         grant_valid;
  logic                         room;
  logic                         take;
  uv_tap_result_t               picked;

  logic                         push_q;
  uv_query_idx_t                push_query_q;
  logic           [ ScoreW-1:0] push_score_q;
  logic           [   ColW-1:0] push_col_q;

  // Pick a tap
  assign room = (FifoCountW + 1)'(fifo_count_i) + (FifoCountW + 1)'(push_q) <
      (FifoCountW + 1)'(ResultDepth);
  assign take = grant_valid && room && !job_stop_i;

  uv_arbiter #(
      .N(Taps)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tap_valid_i),
      .take_i     (take),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign tap_ready_o = take ? grant : '0;
  assign picked = tap_i[grant_idx];

  // Store read and count
  assign collect_o = take;
  assign collect_stream_o = picked.stream;
  assign collect_pos_o = picked.seq_pos;
  assign collect_query_o = picked.query;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      push_query_q <= picked.query;
      push_score_q <= picked.score;
      push_col_q   <= picked.end_col;
    end
  end

  // Completed result
  assign push_o = push_q;
  assign result_o = '{
          query: push_query_q,
          db_index: entry_i.db_index,
          strand: entry_i.strand,
          score: push_score_q,
          saturated: (push_score_q == ScoreMax),
          end_col: push_col_q,
          seq_len: entry_i.seq_len,
          seq_addr: entry_i.seq_addr
      };

  assign busy_o = push_q;

  logic unused;
  assign unused = ^entry_i.spill_off;

  for (genvar g = 0; g < Taps; g++) begin : gen_check
    `UV_ASSERT_HANDSHAKE_STOP(TapHandshake, tap_valid_i[g], tap_ready_o[g], tap_i[g], job_stop_i)
  end

  `UV_ASSERT(ReadyOnlyToValid, (tap_ready_o & ~tap_valid_i) == '0)
  `UV_ASSERT(OneTakePerCycle, $onehot0(tap_ready_o))
  `UV_ASSERT(PushWithRoom, push_o |-> fifo_count_i < FifoCountW'(ResultDepth))
  `UV_ASSERT(NoTakeAtStop, job_stop_i |-> tap_ready_o == '0)
  `UV_ASSERT_KNOWN(TakeKnown, tap_ready_o)
  `UV_ASSERT_KNOWN(PushKnown, push_o)
  `UV_ASSERT(ResultKnown, push_o |-> !$isunknown(result_o))

endmodule
