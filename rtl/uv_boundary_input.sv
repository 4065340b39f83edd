// Input side of the boundary manager. For the stream whose turn is next it
// says whether a slot can be formed, and when the advance is decided it takes
// the residue (with the sequence info on a first residue) into the slot
// register that feeds element 0. Only inside a sequence does a missing residue
// hold the array. A stream at a sequence boundary gets an idle slot when it has
// ended, when its side store is full, or when the streamer has nothing for it.
`include "uv_assert.svh"

module uv_boundary_input
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_stop_i,
    input logic pass_start_i,
    input logic in_pass_i,

    // Turn and decision from the advance control
    input  logic stream_i,
    input  logic advance_i,
    output logic slot_ready_o,

    // Streamer
    input  logic         [1:0] seq_valid_i,
    output logic         [1:0] seq_ready_o,
    input  uv_seq_info_t [1:0] seq_i,
    input  logic         [1:0] res_valid_i,
    output logic         [1:0] res_ready_o,
    input  uv_res_t      [1:0] res_i,
    input  logic         [1:0] stream_end_i,

    // Side store
    input  logic         [1:0] store_full_i,
    output logic               push_o,
    output logic               push_stream_o,
    output uv_seq_info_t       push_data_o,

    // Element 0
    output uv_slot_in_t slot_o
);

  logic [     1:0] in_seq_q;
  logic            slot_valid_q;
  logic            slot_first_q;
  logic [ResW-1:0] slot_code_q;

  logic [     1:0] hold_back;
  logic [     1:0] residue_ok;
  logic [     1:0] use_residue;
  logic [     1:0] ready;
  logic [     1:0] take;

  // Slot availability per stream
  for (genvar s = 0; s < 2; s++) begin : gen_ready
    assign hold_back[s] = !in_seq_q[s] && store_full_i[s];
    assign residue_ok[s] = res_valid_i[s] && (!res_i[s].first || seq_valid_i[s]);
    assign use_residue[s] = !stream_end_i[s] && !hold_back[s] && residue_ok[s];
    assign ready[s] = !in_seq_q[s] || residue_ok[s];
    assign take[s] = advance_i && in_pass_i && !job_stop_i && (stream_i == 1'(s)) && use_residue[s];
    assign res_ready_o[s] = take[s];
    assign seq_ready_o[s] = take[s] && res_i[s].first;
  end

  assign slot_ready_o = ready[stream_i];

  // Store entry of a new sequence
  assign push_o = |seq_ready_o;
  assign push_stream_o = stream_i;
  assign push_data_o = seq_i[stream_i];

  // Sequence tracking
  for (genvar s = 0; s < 2; s++) begin : gen_track
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_seq_q[s] <= 1'b0;
      end else if (job_stop_i || pass_start_i) begin
        in_seq_q[s] <= 1'b0;
      end else if (take[s]) begin
        in_seq_q[s] <= !res_i[s].last;
      end
    end
  end

  // Slot register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_first_q <= 1'b0;
    end else if (advance_i) begin
      slot_valid_q <= |take;
      slot_first_q <= |seq_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      slot_code_q <= res_i[stream_i].code;
    end
  end

  assign slot_o.valid = slot_valid_q;
  assign slot_o.first = slot_first_q;
  assign slot_o.code  = slot_code_q;
  assign slot_o.h     = '0;
  assign slot_o.f     = '0;

  // Streamer protocol
  for (genvar s = 0; s < 2; s++) begin : gen_check
    `UV_ASSERT(FirstAtBoundary, in_pass_i && res_valid_i[s] |-> (res_i[s].first == !in_seq_q[s]))
    `UV_ASSERT(SeqWithFirst, in_pass_i && res_valid_i[s] && res_i[s].first |-> seq_valid_i[s])
    `UV_ASSERT(NoResidueAfterEnd, in_pass_i && stream_end_i[s] |-> !res_valid_i[s])
    `UV_ASSERT(EndOnlyAtBoundary, in_pass_i && stream_end_i[s] |-> !in_seq_q[s])
    `UV_ASSERT_HANDSHAKE(ResHandshake, res_valid_i[s], res_ready_o[s], res_i[s], clk_i,
                         rst_ni && !job_stop_i)
    `UV_ASSERT_HANDSHAKE(SeqHandshake, seq_valid_i[s], seq_ready_o[s], seq_i[s], clk_i,
                         rst_ni && !job_stop_i)
    `UV_COVER(StarvedAtBoundary,
              advance_i && in_pass_i && (stream_i == 1'(s)) && !in_seq_q[s] &&
              !stream_end_i[s] && !store_full_i[s] && !residue_ok[s])
  end

  `UV_ASSERT(OneTakePerCycle, $onehot0(take))
  `UV_ASSERT(IdleOnlyAtBoundary,
             advance_i && in_pass_i && !job_stop_i && !(|take) |-> !in_seq_q[stream_i])
  `UV_ASSERT_KNOWN(TakeKnown, take)

endmodule
