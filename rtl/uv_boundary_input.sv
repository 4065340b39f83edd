// Input side of the boundary manager. Sequence infos are taken from the
// streamer ahead of their residues, go into the side store and, in a refill
// strip, to the refill reader. For each stream we say whether a slot can be
// formed, and when the advance is decided we load the residue and, in a refill
// strip, the column's H and F from the previous strip into the slot register
// that feeds element 0. Only inside a sequence does a missing residue
// or boundary value hold the array.
`include "uv_assert.svh"

module uv_boundary_input
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_stop_i,
    input logic pass_start_i,
    input logic in_pass_i,
    input logic refill_on_i,
    input logic [SpillOffW-1:0] spill_base_i,

    // Advance control. The turn is the stream of the next advance if the
    // array holds now, and the step copy tells whether it advances now.
    input  logic       turn_i,
    input  logic       step_i,
    input  logic       advance_hold_i,
    input  logic       advance_step_i,
    input  logic       advance_i,
    output logic [1:0] ready_o,

    // Streamer
    input  logic         [1:0] seq_valid_i,
    output logic         [1:0] seq_ready_o,
    input  uv_seq_info_t [1:0] seq_i,
    input  logic         [1:0] res_valid_i,
    output logic         [1:0] res_ready_o,
    input  uv_res_t      [1:0] res_i,
    input  logic         [1:0] stream_end_i,

    // Side store, written when a sequence info is taken
    input  logic          [1:0] store_full_i,
    output logic                push_o,
    output logic                push_stream_o,
    output uv_bnd_entry_t       push_data_o,

    // Refill reader: regions to fetch, then column beats and carried records
    input  logic [1:0]            lookup_full_i,
    output logic [1:0]            lookup_push_o,
    input  logic [1:0]            column_valid_i,
    input  logic [1:0][DataW-1:0] column_i,
    output logic [1:0]            column_pop_o,
    input  logic [1:0]            carry_valid_i,
    output logic [1:0]            carry_pop_o,

    // Element 0
    output uv_slot_in_t slot_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned WordsPerBeat = DataW / WordW;
  localparam int unsigned WordIdxW = $clog2(WordsPerBeat);
  localparam int unsigned AheadW = 6;
  localparam int unsigned FOffset = 16;

  logic         [       1:0]               in_seq_q;
  logic         [       1:0][  AheadW-1:0] ahead_q;
  logic         [       1:0][WordIdxW-1:0] word_q;
  logic                                    seq_turn_q;
  logic                                    slot_valid_q;
  logic                                    slot_first_q;
  logic         [  ResW-1:0]               slot_code_q;
  logic         [ScoreW-1:0]               slot_h_q;
  logic         [ScoreW-1:0]               slot_f_q;

  logic                                    stream;
  logic         [       1:0]               go_hold;
  logic         [       1:0]               go_step;
  logic         [       1:0]               seq_take;
  logic         [       1:0]               residue_ok;
  logic         [       1:0]               boundary_ok;
  logic         [       1:0]               use_residue;
  logic         [       1:0]               ready;
  logic         [       1:0]               take;
  logic         [       1:0]               first_take;
  logic         [       1:0][   WordW-1:0] word;
  uv_seq_info_t                            info;

  // Sequence infos, one stream per cycle in turn because the side store has one write port
  for (genvar s = 0; s < 2; s++) begin : gen_seq
    assign seq_take[s] = seq_valid_i[s] && in_pass_i && !job_stop_i && (seq_turn_q == 1'(s)) &&
        !store_full_i[s] && !(refill_on_i && lookup_full_i[s]) && (ahead_q[s] != '1);
    assign seq_ready_o[s] = seq_take[s];
    assign lookup_push_o[s] = seq_take[s] && refill_on_i;
  end

  assign push_o = |seq_take;
  assign push_stream_o = seq_take[1];
  assign info = seq_i[seq_take[1]];

  // Regions lie within 4 GB of the spill base, so the low 32 address bits
  // give the offset
  assign push_data_o = '{
          db_index: info.db_index,
          strand: info.strand,
          seq_len: info.seq_len,
          seq_addr: info.seq_addr,
          spill_off: info.spill_addr[31:BeatOffW] - spill_base_i
      };

  // Stream of the advance being decided
  assign stream = step_i ? !turn_i : turn_i;

  // Slot availability per stream. A first residue needs its info taken, and in
  // a refill strip the column beat and, for a first residue, the carried record.
  // The residue handshake takes the step copy last, as a select between the
  // hold and step outcomes, to keep the streamer's paths short.
  for (genvar s = 0; s < 2; s++) begin : gen_ready
    assign word[s] = column_i[s][word_q[s]*WordW+:WordW];
    assign residue_ok[s] = res_valid_i[s] && (!res_i[s].first || (ahead_q[s] != '0));
    assign boundary_ok[s] = !refill_on_i ||
        (column_valid_i[s] && (!res_i[s].first || carry_valid_i[s]));
    assign use_residue[s] = !stream_end_i[s] && residue_ok[s] && boundary_ok[s];
    assign ready[s] = !in_seq_q[s] || use_residue[s];
    assign go_hold[s] = advance_hold_i && (turn_i == 1'(s));
    assign go_step[s] = advance_step_i && (turn_i != 1'(s));
    assign take[s] = in_pass_i && !job_stop_i && use_residue[s] && (step_i ? go_step[s] : go_hold[s]);
    assign first_take[s] = take[s] && res_i[s].first;
    assign res_ready_o[s] = take[s];
    assign column_pop_o[s] = take[s] && refill_on_i &&
        (res_i[s].last || (word_q[s] == WordIdxW'(WordsPerBeat - 1)));
    assign carry_pop_o[s] = first_take[s] && refill_on_i;
  end

  assign ready_o = ready;

  // Sequence tracking
  for (genvar s = 0; s < 2; s++) begin : gen_track
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_seq_q[s] <= 1'b0;
        ahead_q[s]  <= '0;
        word_q[s]   <= '0;
      end else if (job_stop_i || pass_start_i) begin
        in_seq_q[s] <= 1'b0;
        ahead_q[s]  <= '0;
        word_q[s]   <= '0;
      end else begin
        if (take[s]) begin
          in_seq_q[s] <= !res_i[s].last;
          word_q[s]   <= res_i[s].last ? '0 : word_q[s] + 1'b1;
        end
        ahead_q[s] <= ahead_q[s] + AheadW'(seq_take[s]) - AheadW'(first_take[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_turn_q <= 1'b0;
    end else begin
      seq_turn_q <= !seq_turn_q;
    end
  end

  // Slot register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_first_q <= 1'b0;
    end else if (advance_i) begin
      slot_valid_q <= |take;
      slot_first_q <= |first_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      slot_code_q <= res_i[stream].code;
      slot_h_q <= refill_on_i ? word[stream][ScoreW-1:0] : '0;
      slot_f_q <= refill_on_i ? word[stream][FOffset+:ScoreW] : '0;
    end
  end

  assign slot_o.valid = slot_valid_q;
  assign slot_o.first = slot_first_q;
  assign slot_o.code  = slot_code_q;
  assign slot_o.h     = slot_h_q;
  assign slot_o.f     = slot_f_q;

  // Streamer protocol
  for (genvar s = 0; s < 2; s++) begin : gen_check
    `UV_ASSERT(FirstAtBoundary, in_pass_i && res_valid_i[s] |-> (res_i[s].first == !in_seq_q[s]))
    `UV_ASSERT(NoResidueAfterEnd, in_pass_i && stream_end_i[s] |-> !res_valid_i[s])
    `UV_ASSERT(EndOnlyAtBoundary, in_pass_i && stream_end_i[s] |-> !in_seq_q[s])
    `UV_ASSERT(EndAfterInfos, in_pass_i && stream_end_i[s] |-> ahead_q[s] == '0)
    `UV_ASSERT(FirstHasInfo, first_take[s] |-> ahead_q[s] != '0)
    `UV_ASSERT(RefillBeforeUse, take[s] && refill_on_i |-> column_valid_i[s])
    `UV_ASSERT(CarryBeforeFirst, first_take[s] && refill_on_i |-> carry_valid_i[s])
    `UV_ASSERT_HANDSHAKE_STOP(ResHandshake, res_valid_i[s], res_ready_o[s], res_i[s], job_stop_i)
    `UV_ASSERT_HANDSHAKE_STOP(SeqHandshake, seq_valid_i[s], seq_ready_o[s], seq_i[s],
                              job_stop_i || pass_start_i)
    `UV_COVER(StarvedAtBoundary,
              advance_i && in_pass_i && (stream == 1'(s)) && !in_seq_q[s] &&
              !stream_end_i[s] && !residue_ok[s])
    `UV_COVER(RefillLate,
              advance_i && in_pass_i && refill_on_i && (stream == 1'(s)) && residue_ok[s] &&
              !boundary_ok[s])
  end

  `UV_ASSERT(StepPicksAdvance, (step_i ? advance_step_i : advance_hold_i) == advance_i)
  `UV_ASSERT(OneTakePerCycle, $onehot0(take))
  `UV_ASSERT(OneSeqPerCycle, $onehot0(seq_take))
  `UV_ASSERT(IdleOnlyAtBoundary,
             advance_i && in_pass_i && !job_stop_i && !(|take) |-> !in_seq_q[stream])
  `UV_ASSERT_KNOWN(TakeKnown, take)
  `UV_ASSERT_KNOWN(SeqTakeKnown, seq_take)

endmodule
