// Stream pairing and spill layout of the database streamer.
// Each record from the walker gets its database index and its spill region, and
// goes to stream A or B, whichever has the smaller total of assigned residues
// (A on a tie). With both nucleotide strands, stream A takes the forward strand
// and stream B the reverse complement of every sequence. The record stays in
// the walker's register until both of its infos have been handed out.
`include "uv_assert.svh"

module uv_db_stream_pair
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN,
    localparam int unsigned BeatAddrW = AddrW - BeatOffW,
    localparam int unsigned SpillBeatW = 32 - BeatOffW
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  strand_fwd_i,
    input logic                  strand_rev_i,
    input logic [    StripW-1:0] num_strips_i,
    input logic [ BeatAddrW-1:0] spill_base_i,
    input logic [SpillBeatW-1:0] spill_beats_i,
    input logic                  start_i,
    input logic                  stop_i,

    // Records from the walker
    input  logic                 rec_valid_i,
    output logic                 rec_ready_o,
    input  logic [  SeqLenW-1:0] rec_len_i,
    input  logic [BeatAddrW-1:0] rec_beat_i,
    input  logic                 walk_done_i,

    // Sequence infos to the two readers
    output logic         [1:0] info_valid_o,
    input  logic         [1:0] info_ready_i,
    output uv_seq_info_t [1:0] info_o,
    output logic               list_done_o,

    output logic err_valid_o
);

  localparam bit Nucleotide = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned HalfW = BeatAddrW / 2;
  localparam int unsigned RegionW = SeqLenW - 1;
  localparam int unsigned BalanceW = SeqLenW + 2;

  typedef enum logic [2:0] {
    PAIR_OFF,
    PAIR_INIT,
    PAIR_WAIT,
    PAIR_CHECK,
    PAIR_PUSH,
    PAIR_DONE
  } pair_state_e;

  // Pointer plus half the spill size, the upper part only incremented
  function automatic logic [BeatAddrW-1:0] add_half(logic [BeatAddrW-1:0] a,
                                                    logic [SpillBeatW-1:0] half);
    logic [SpillBeatW:0] low;
    logic [BeatAddrW-SpillBeatW-1:0] high;
    low  = {1'b0, a[SpillBeatW-1:0]} + {1'b0, half};
    high = a[BeatAddrW-1:SpillBeatW];
    if (low[SpillBeatW]) begin
      high = high + 1'b1;
    end
    return {high, low[SpillBeatW-1:0]};
  endfunction

  // Pointer plus a region size, the upper half only incremented
  function automatic logic [BeatAddrW-1:0] add_region(logic [BeatAddrW-1:0] a,
                                                      logic [RegionW-1:0] size);
    logic [HalfW:0] low;
    logic [BeatAddrW-HalfW-1:0] high;
    low  = {1'b0, a[HalfW-1:0]} + (HalfW + 1)'(size);
    high = a[BeatAddrW-1:HalfW];
    if (low[HalfW]) begin
      high = high + 1'b1;
    end
    return {high, low[HalfW-1:0]};
  endfunction

  // A region that does not fit in the beats left
  function automatic logic no_room(logic [SpillBeatW-1:0] room, logic [RegionW-1:0] size);
    return (room[SpillBeatW-1:RegionW] == '0) && (room[RegionW-1:0] < size);
  endfunction

  pair_state_e                  state_q;
  logic                         both;
  logic                         rev_only;
  logic                         spill_check;

  logic        [SpillBeatW-1:0] spill_half;

  logic        [  DbIndexW-1:0] db_index_q;
  logic        [  BalanceW-1:0] balance_q;
  logic                         to_b_q;
  logic        [           1:0] pending_q;
  logic        [   RegionW-1:0] region_q;
  logic                         region_clk;

  // Region pointer and beats left of the forward or only strand. With both
  // strands, a sequence's reverse region lies half the spill size above its
  // forward one and its half has at least as many beats left, so one pointer
  // and one check serve both. The spill size is under 4 GB, so the beats left
  // need no more than 28 bits.
  logic        [ BeatAddrW-1:0] ptr_q;
  logic        [SpillBeatW-1:0] room_q;
  logic                         region_load;
  logic                         pointer_clk;
  logic                         overflow;
  logic                         pushed;
  logic                         take;

  assign both = Nucleotide && strand_fwd_i && strand_rev_i;
  assign rev_only = Nucleotide && strand_rev_i && !strand_fwd_i;
  assign spill_check = (num_strips_i > StripW'(1));

  assign spill_half = {1'b0, spill_beats_i[SpillBeatW-1:1]};

  // The record is looked at in the wait state and taken once it is handed out
  assign take = (state_q == PAIR_WAIT) && rec_valid_i;
  assign rec_ready_o = pushed;

  assign overflow = spill_check && no_room(room_q, region_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= PAIR_OFF;
      pending_q <= '0;
    end else if (stop_i) begin
      state_q   <= PAIR_OFF;
      pending_q <= '0;
    end else if (start_i) begin
      state_q   <= PAIR_INIT;
      pending_q <= '0;
    end else begin
      unique case (state_q)
        PAIR_INIT: state_q <= PAIR_WAIT;
        PAIR_WAIT: begin
          if (take) begin
            state_q <= PAIR_CHECK;
          end else if (walk_done_i) begin
            state_q <= PAIR_DONE;
          end
        end
        PAIR_CHECK: begin
          if (overflow) begin
            state_q <= PAIR_OFF;
          end else begin
            state_q   <= PAIR_PUSH;
            pending_q <= both ? 2'b11 : (to_b_q ? 2'b10 : 2'b01);
          end
        end
        PAIR_PUSH: begin
          pending_q <= pending_q & ~info_ready_i;
          if ((pending_q & ~info_ready_i) == '0) begin
            state_q <= PAIR_WAIT;
          end
        end
        default:   ;
      endcase
    end
  end

  // Stream choice from the difference of assigned totals, A minus B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_index_q <= '0;
      balance_q <= '0;
      to_b_q <= 1'b0;
    end else if (start_i) begin
      db_index_q <= '0;
      balance_q <= '0;
      to_b_q <= 1'b0;
    end else begin
      if (take) begin
        to_b_q <= !balance_q[BalanceW-1] && (balance_q != '0);
        if (!balance_q[BalanceW-1] && (balance_q != '0)) begin
          balance_q <= balance_q - BalanceW'(rec_len_i);
        end else begin
          balance_q <= balance_q + BalanceW'(rec_len_i);
        end
      end
      if (pushed) begin
        db_index_q <= db_index_q + 1'b1;
      end
    end
  end

  // Spill region pointers move on once the sequence has been handed out
  assign pushed = (state_q == PAIR_PUSH) && ((pending_q & ~info_ready_i) == '0);

  assign region_load = (state_q == PAIR_INIT) || pushed;

  uv_clock_gate u_pointer_gate (
      .clk_i    (clk_i),
      .en_i     (region_load),
      .test_en_i(1'b0),
      .clk_o    (pointer_clk)
  );

  always_ff @(posedge pointer_clk) begin
    if (state_q == PAIR_INIT) begin
      ptr_q  <= spill_base_i;
      room_q <= both ? spill_half : spill_beats_i;
    end else begin
      ptr_q  <= add_region(ptr_q, region_q);
      room_q <= room_q - SpillBeatW'(region_q);
    end
  end

  uv_clock_gate u_region_gate (
      .clk_i    (clk_i),
      .en_i     (take),
      .test_en_i(1'b0),
      .clk_o    (region_clk)
  );

  // Column words of four per beat, plus the best-score beat
  always_ff @(posedge region_clk) begin
    region_q <= RegionW'(((SeqLenW + 1)'(rec_len_i) + (SeqLenW + 1)'(7)) >> 2);
  end

  // Stream infos
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      info_o[s].db_index = db_index_q;
      info_o[s].seq_len = rec_len_i;
      info_o[s].seq_addr = {rec_beat_i, BeatOffW'(0)};
      info_o[s].strand = rev_only ? STRAND_REV : STRAND_FWD;
      info_o[s].spill_addr = {ptr_q, BeatOffW'(0)};
    end
    if (both) begin
      info_o[1].strand = STRAND_REV;
      info_o[1].spill_addr = {add_half(ptr_q, spill_half), BeatOffW'(0)};
    end
  end

  assign info_valid_o = (state_q == PAIR_PUSH) ? pending_q : 2'b00;
  assign list_done_o  = (state_q == PAIR_DONE);
  assign err_valid_o  = (state_q == PAIR_CHECK) && overflow;

  `UV_ASSERT(WaitForRecord, walk_done_i && (state_q == PAIR_WAIT) |-> !rec_valid_i)
  `UV_ASSERT(RecordHeld, (state_q inside {PAIR_CHECK, PAIR_PUSH}) |-> rec_valid_i)
  `UV_ASSERT(PendingOnlyInPush, (state_q != PAIR_PUSH) |-> !(|info_valid_o))
  `UV_ASSERT(BalanceInRange, ($signed(balance_q) <= $signed(BalanceW'(1 << SeqLenW))) && ($signed
             (balance_q) >= -$signed(BalanceW'(1 << SeqLenW))))
  for (genvar s = 0; s < 2; s++) begin : gen_check
    `UV_ASSERT_HANDSHAKE_STOP(InfoHandshake, info_valid_o[s], info_ready_i[s], info_o[s],
                              stop_i || start_i)
  end
  `UV_ASSERT_KNOWN(StateKnown, state_q)

endmodule
