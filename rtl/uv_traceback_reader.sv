// Traceback read stream
`include "uv_assert.svh"

// Turns read commands into bursts of up to 16 beats and hands the beats out in
// stream order. Landing space for a whole burst is reserved before its request
// goes out, so returning data is always taken. A downward stream issues its
// bursts from the top and reads each landed burst back to front.
module uv_traceback_reader
  import uv_pkg::*;
#(
    parameter  int unsigned Depth = 32,
    localparam int unsigned PtrW  = $clog2(Depth),
    localparam int unsigned CntW  = PtrW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  uv_tb_read_cmd_t cmd_i,

    // Upward bursts must end at or below the limit while it is enabled
    input logic             limit_en_i,
    input logic [AddrW-1:0] limit_i,

    output logic        req_valid_o,
    input  logic        req_ready_i,
    output uv_dma_req_t req_o,
    // The request was on offer at the read client last cycle and not taken
    input  logic        req_held_i,

    input logic             land_valid_i,
    input logic [DataW-1:0] land_data_i,

    output logic             beat_valid_o,
    input  logic             beat_ready_i,
    output logic [DataW-1:0] beat_o,

    output logic idle_o
);

  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned BurstW = BurstLenW + 1;

  typedef struct packed {
    logic [CntW-1:0]   start;
    logic [BurstW-1:0] beats;
    logic              down;
  } burst_t;

  // Command being cut into bursts
  logic                                       cmd_active_q;
  logic   [                        AddrW-1:0] next_addr_q;
  logic   [                 TbBeatCountW-1:0] remaining_q;
  logic                                       down_q;

  // Burst on offer
  logic                                       burst_valid_q;
  logic                                       offer_q;
  logic   [                        AddrW-1:0] burst_addr_q;
  logic   [                       BurstW-1:0] burst_beats_q;
  logic   [                    BurstLenW-1:0] burst_len_q;

  // Landing ring, all counters modulo twice the depth
  logic   [                         CntW-1:0] reserve_q;
  logic   [                         CntW-1:0] landed_q;
  logic   [                         CntW-1:0] used_q;
  logic   [                         CntW-1:0] outstanding_q;
  logic   [                         CntW-1:0] drop_q;
  logic                                       burst_room;
  logic                                       land_drop;
  logic                                       stale_q;
  logic   [$clog2(MaxReadsOutstanding+1)-1:0] burst_count;
  logic   [                       BurstW-1:0] taken_q;
  logic                                       out_valid_q;

  logic   [                       BurstW-1:0] cut_beats;
  logic   [                        AddrW-1:0] cut_addr;
  logic   [                      PageBeatW:0] page_room;
  logic                                       cut;
  logic                                       room;
  logic                                       limit_ok;
  logic                                       offer_ok;
  logic                                       req_take;

  burst_t                                     burst_in;
  burst_t                                     head;
  logic                                       head_valid;
  logic                                       head_landed;
  logic                                       read_beat;
  logic                                       head_done;
  logic   [                         CntW-1:0] read_pos;

  assign cmd_ready_o = !cmd_active_q && !burst_valid_q && !stale_q && !flush_i;

  // Next burst: the command's rest, 16 beats, and the 4 KB page
  always_comb begin
    if (down_q) begin
      page_room = (PageBeatW + 1)'(next_addr_q[PageBeatW+BeatOffW-1:BeatOffW]);
      if (page_room == '0) begin
        page_room = (PageBeatW + 1)'(PageBeats);
      end
    end else begin
      page_room = (PageBeatW + 1)'(PageBeats) -
          (PageBeatW + 1)'(next_addr_q[PageBeatW+BeatOffW-1:BeatOffW]);
    end
    cut_beats = BurstW'(BurstMax);
    if (remaining_q < TbBeatCountW'(cut_beats)) begin
      cut_beats = BurstW'(remaining_q);
    end
    if (page_room < (PageBeatW + 1)'(cut_beats)) begin
      cut_beats = BurstW'(page_room);
    end
  end

  assign cut_addr = down_q ? next_addr_q - (AddrW'(cut_beats) << BeatOffW) : next_addr_q;
  assign cut = cmd_active_q && (!burst_valid_q || req_take) && !flush_i && !stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_active_q <= 1'b0;
      next_addr_q  <= '0;
      remaining_q  <= '0;
      down_q       <= 1'b0;
    end else if (flush_i || stale_q) begin
      cmd_active_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_active_q <= (cmd_i.beats != '0);
      next_addr_q  <= cmd_i.addr;
      remaining_q  <= cmd_i.beats;
      down_q       <= cmd_i.down;
    end else if (cut) begin
      next_addr_q  <= down_q ? cut_addr : next_addr_q + (AddrW'(cut_beats) << BeatOffW);
      remaining_q  <= remaining_q - TbBeatCountW'(cut_beats);
      cmd_active_q <= (remaining_q != TbBeatCountW'(cut_beats));
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut) begin
      burst_addr_q  <= cut_addr;
      burst_beats_q <= cut_beats;
      burst_len_q   <= BurstLenW'(cut_beats - 1'b1);
    end
  end

  // The request and its valid come straight from registers. The checks are
  // made a cycle ahead, which is safe because landing room, queue room and
  // the limit can only grow while a burst waits. An upward burst ends where
  // the command continues, at next_addr_q.
  assign room = (CntW'(Depth) - used_q) >= CntW'(burst_beats_q);
  assign limit_ok = down_q || !limit_en_i || (next_addr_q <= limit_i);
  assign offer_ok = burst_valid_q && room && limit_ok && burst_room && !flush_i;

  // A request on offer at the read client stays until taken, also through a
  // flush, because a client may not withdraw a request. After the flush it is
  // the only burst left of its command, and its beats are dropped when they
  // land. A request that lost arbitration is withdrawn.
  assign req_valid_o = offer_q && (stale_q || !flush_i || req_held_i);
  assign req_o.addr = burst_addr_q;
  assign req_o.len = burst_len_q;
  assign req_take = req_valid_o && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      offer_q       <= 1'b0;
    end else if (flush_i || stale_q) begin
      burst_valid_q <= req_valid_o && !req_ready_i;
      offer_q       <= req_valid_o && !req_ready_i;
    end else begin
      if (cut) begin
        burst_valid_q <= 1'b1;
      end else if (req_take) begin
        burst_valid_q <= 1'b0;
      end
      offer_q <= offer_q ? !req_take : offer_ok;
    end
  end

  // Issued bursts in landing order
  assign burst_in = '{start: reserve_q, beats: burst_beats_q, down: down_q};

  uv_fifo #(
      .Width($bits(burst_t)),
      .Depth(MaxReadsOutstanding)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (req_take && !stale_q),
      .in_ready_o (burst_room),
      .in_data_i  (burst_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_done),
      .out_data_o (head),
      .count_o    (burst_count)
  );

  // A burst is read back once all of it has landed
  assign head_landed = head_valid && ((landed_q - head.start) >= CntW'(head.beats)) &&
      ((landed_q - head.start) <= CntW'(Depth));
  assign read_beat = head_landed && !flush_i && (!out_valid_q || beat_ready_i);
  assign head_done = read_beat && (taken_q == head.beats - 1'b1);
  assign read_pos = head.down ? head.start + CntW'(head.beats) - CntW'(1) - CntW'(taken_q) :
      head.start + CntW'(taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q     <= '0;
      landed_q      <= '0;
      used_q        <= '0;
      outstanding_q <= '0;
      drop_q        <= '0;
      stale_q       <= 1'b0;
      taken_q       <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      if (flush_i || stale_q) begin
        stale_q <= req_valid_o && !req_ready_i;
      end
      if (land_valid_i) begin
        landed_q <= landed_q + 1'b1;
      end
      outstanding_q <= outstanding_q + (req_take ? CntW'(burst_beats_q) : '0) - CntW'(land_valid_i);

      if (flush_i) begin
        // Beats still to land keep their space until they land, everything
        // landed is dropped
        if (req_take) begin
          reserve_q <= reserve_q + CntW'(burst_beats_q);
        end
        used_q      <= outstanding_q + (req_take ? CntW'(burst_beats_q) : '0) - CntW'(land_valid_i);
        drop_q      <= outstanding_q + (req_take ? CntW'(burst_beats_q) : '0) - CntW'(land_valid_i);
        taken_q     <= '0;
        out_valid_q <= 1'b0;
      end else begin
        if (req_take) begin
          reserve_q <= reserve_q + CntW'(burst_beats_q);
        end
        drop_q <= drop_q + ((req_take && stale_q) ? CntW'(burst_beats_q) : '0) - CntW'(land_drop);
        // A burst read back to front frees its space only once it is all read
        used_q <= used_q + (req_take ? CntW'(burst_beats_q) : '0) -
            (head_done ? CntW'(head.beats) : '0) - CntW'(land_drop);
        if (read_beat) begin
          taken_q <= head_done ? '0 : taken_q + 1'b1;
        end
        if (read_beat) begin
          out_valid_q <= 1'b1;
        end else if (beat_ready_i) begin
          out_valid_q <= 1'b0;
        end
      end
    end
  end

  uv_ram_1r1w #(
      .Width(DataW),
      .Depth(Depth)
  ) u_landing (
      .clk_i    (clk_i),
      .wr_en_i  (land_valid_i),
      .wr_addr_i(landed_q[PtrW-1:0]),
      .wr_data_i(land_data_i),
      .rd_en_i  (read_beat),
      .rd_addr_i(read_pos[PtrW-1:0]),
      .rd_data_o(beat_o)
  );

  assign land_drop = land_valid_i && (drop_q != '0);
  assign beat_valid_o = out_valid_q;
  assign idle_o = !cmd_active_q && !burst_valid_q && !stale_q && (outstanding_q == '0);

  logic unused;
  assign unused = ^{burst_count, read_pos[PtrW]};

  // A flush may withdraw a request that the read client did not offer
  `UV_ASSERT(ReqHeld, req_valid_o && !req_ready_i |=> req_valid_o || flush_i)
  `UV_ASSERT(ReqStable, req_valid_o && !req_ready_i |=> $stable(req_o) || flush_i)
  `UV_ASSERT(OfferKept, flush_i && req_held_i |-> req_valid_o)
  `UV_ASSERT(OfferHasBurst, offer_q |-> burst_valid_q)
  `UV_ASSERT(LandExpected, land_valid_i |-> (outstanding_q != '0))
  `UV_ASSERT(UsedBound, used_q <= CntW'(Depth))
  `UV_ASSERT(BurstQueueRoom, req_take |-> !$isunknown(burst_in))

endmodule
