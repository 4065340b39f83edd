// Traceback read stream
`include "uv_assert.svh"

// Turns read commands into bursts of up to 16 beats and hands the beats out in
// stream order. Landing space for a whole burst is reserved before its request
// goes out, so returning data is always taken. A downward stream issues its
// bursts from the top and reads each landed burst back to front.
module uv_traceback_reader
  import uv_pkg::*;
#(
    parameter  int unsigned Depth    = 32,
    // Longest burst in beats, and entries for bursts landing or being read
    parameter  int unsigned Burst    = BurstMax,
    parameter  int unsigned Bursts   = 0,
    // Beats are lanes of LaneBits, and only the low KeepBits of a lane land
    parameter  int unsigned LaneBits = DataW,
    parameter  int unsigned KeepBits = LaneBits,
    parameter  int unsigned BeatsW   = TbBeatCountW,
    localparam int unsigned PtrW     = $clog2(Depth),
    localparam int unsigned CntW     = PtrW + 1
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
  localparam int unsigned PageOffW = $clog2(PageBytes);
  localparam int unsigned PageW = AddrW - PageOffW;
  localparam int unsigned BurstW = BurstLenW + 1;
  localparam int unsigned CompareW = (BeatsW > BurstW) ? BeatsW : BurstW;
  localparam int unsigned Lanes = DataW / LaneBits;
  localparam int unsigned LandW = Lanes * KeepBits;

  // Bursts are mostly 16 beats, and shorter ones come one or two to a command,
  // so unless Bursts is given, an entry for every eight beats of landing
  // space, and at least four, lets the ring fill
  localparam int unsigned BurstDepth = (Bursts != 0) ? Bursts :
      (Depth / 8 > MaxReadsOutstanding) ? MaxReadsOutstanding : (Depth / 8 < 4) ? 4 : Depth / 8;

  typedef struct packed {
    logic [BurstLenW-1:0] len;
    logic                 down;
  } burst_t;

  // Command being cut into bursts. The beat where the command continues is
  // kept as an index into the page of the burst on offer, from 0 to the page
  // size, and a burst that starts past either end steps the page by one.
  logic                              cmd_active_q;
  logic   [               PageW-1:0] page_q;
  logic   [               PageW-1:0] page_toggle;
  logic   [             PageBeatW:0] next_q;
  logic   [              BeatsW-1:0] remaining_q;
  logic                              down_q;

  // Burst on offer
  logic                              burst_valid_q;
  logic                              offer_q;
  logic   [           PageBeatW-1:0] burst_beat_q;
  logic   [              BurstW-1:0] burst_beats_q;
  logic   [           BurstLenW-1:0] burst_len_q;

  // Landing ring, all counters modulo twice the depth. Beats of a flushed
  // burst still land and are dropped, and while they do the landing count
  // is behind the head's first beat.
  logic   [                CntW-1:0] reserve_q;
  logic   [                CntW-1:0] landed_q;
  logic   [                CntW-1:0] head_start_q;
  logic                              dropping_q;
  logic   [                CntW-1:0] reserve_next;
  logic   [                CntW-1:0] landed_next;
  logic   [                CntW-1:0] used;
  logic                              burst_room;
  logic                              stale_q;
  logic   [$clog2(BurstDepth+1)-1:0] burst_count;
  logic   [           BurstLenW-1:0] taken_q;
  logic                              out_valid_q;

  logic                              step_page;
  logic   [             PageBeatW:0] edge_beat;
  logic   [             PageBeatW:0] page_room;
  logic   [              BurstW-1:0] cut_beats;
  logic   [             PageBeatW:0] cut_low;
  logic                              cut;
  logic                              room;
  logic   [               PageW-1:0] limit_page;
  logic                              limit_ok;
  logic                              offer_ok;
  logic                              req_take;

  burst_t                            burst_in;
  burst_t                            head;
  logic                              head_valid;
  logic                              head_landed;
  logic                              read_beat;
  logic                              head_done;
  logic   [                CntW-1:0] read_pos;
  logic   [               LandW-1:0] land_kept;
  logic   [               LandW-1:0] beat_kept;

  if (Burst < 1 || Burst > BurstMax) begin : g_burst_check
    $error("uv_traceback_reader: Burst must be from 1 to BurstMax");
  end

  assign cmd_ready_o = !cmd_active_q && !burst_valid_q && !stale_q && !flush_i;

  // Next burst: the command's rest, 16 beats, and the 4 KB page
  always_comb begin
    step_page = down_q ? (next_q == '0) : next_q[PageBeatW];
    edge_beat = next_q;
    if (step_page) begin
      edge_beat = down_q ? (PageBeatW + 1)'(PageBeats) : '0;
    end
    page_room = down_q ? edge_beat : (PageBeatW + 1)'(PageBeats) - edge_beat;
    cut_beats = BurstW'(Burst);
    if (CompareW'(remaining_q) < CompareW'(cut_beats)) begin
      cut_beats = BurstW'(remaining_q);
    end
    if (page_room < (PageBeatW + 1)'(cut_beats)) begin
      cut_beats = BurstW'(page_room);
    end
    cut_low = down_q ? edge_beat - (PageBeatW + 1)'(cut_beats) : edge_beat;
  end

  assign cut = cmd_active_q && (!burst_valid_q || req_take) && !flush_i && !stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_active_q <= 1'b0;
      next_q       <= '0;
      remaining_q  <= '0;
      down_q       <= 1'b0;
    end else if (flush_i || stale_q) begin
      cmd_active_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_active_q <= (cmd_i.beats != '0);
      next_q       <= {1'b0, cmd_i.addr[PageOffW-1:BeatOffW]};
      remaining_q  <= BeatsW'(cmd_i.beats);
      down_q       <= cmd_i.down;
    end else if (cut) begin
      next_q       <= down_q ? cut_low : edge_beat + (PageBeatW + 1)'(cut_beats);
      remaining_q  <= remaining_q - BeatsW'(cut_beats);
      cmd_active_q <= (remaining_q != BeatsW'(cut_beats));
    end
  end

  // Page step, up or down by one. We write it as the bits that toggle, which
  // maps to about two thirds of the area of an incrementer and a decrementer.
  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int unsigned bit_index = 0; bit_index < PageW; bit_index++) begin
      page_toggle[bit_index] = carry;
      carry = carry && (page_q[bit_index] ^ down_q);
    end
  end

  // The page register holds the page of the burst on offer, so it moves only
  // when a burst is cut
  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      page_q <= cmd_i.addr[AddrW-1:PageOffW];
    end else if (cut && step_page) begin
      page_q <= page_q ^ page_toggle;
    end
    if (cut) begin
      burst_beat_q  <= cut_low[PageBeatW-1:0];
      burst_beats_q <= cut_beats;
      burst_len_q   <= BurstLenW'(cut_beats - 1'b1);
    end
  end

  // The request and its valid come straight from registers. The checks are
  // made a cycle ahead, which is safe because landing room, queue room and
  // the limit can only grow while a burst waits. An upward burst ends where
  // the command continues, at beat next_q of its page.
  assign limit_page = limit_i[AddrW-1:PageOffW];
  assign used = reserve_q - (dropping_q ? landed_q : head_start_q);
  assign room = (CntW'(Depth) - used) >= CntW'(burst_beats_q);
  assign limit_ok = down_q || !limit_en_i || (page_q < limit_page) ||
      ((page_q == limit_page) && (next_q <= {1'b0, limit_i[PageOffW-1:BeatOffW]}));
  assign offer_ok = burst_valid_q && room && limit_ok && burst_room && !flush_i;

  // A request on offer at the read client stays until taken, also through a
  // flush, because a client may not withdraw a request. After the flush it is
  // the only burst left of its command, and its beats are dropped when they
  // land. A request that lost arbitration is withdrawn.
  assign req_valid_o = offer_q && (stale_q || !flush_i || req_held_i);
  assign req_o.addr = {page_q, burst_beat_q, BeatOffW'(0)};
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

  // Issued bursts in landing order. Bursts lie back to back in the ring, so
  // the head's first beat is counted here rather than queued.
  assign burst_in = '{len: burst_len_q, down: down_q};

  uv_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstDepth)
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
  assign head_landed = head_valid && !dropping_q && ((landed_q - head_start_q) > CntW'(head.len));
  assign read_beat = head_landed && !flush_i && (!out_valid_q || beat_ready_i);
  assign head_done = read_beat && (taken_q == head.len);
  assign read_pos = head.down ? head_start_q + CntW'(head.len) - CntW'(taken_q) :
      head_start_q + CntW'(taken_q);

  assign reserve_next = reserve_q + (req_take ? CntW'(burst_beats_q) : '0);
  assign landed_next = landed_q + CntW'(land_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q    <= '0;
      landed_q     <= '0;
      head_start_q <= '0;
      dropping_q   <= 1'b0;
      stale_q      <= 1'b0;
      taken_q      <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      if (flush_i || stale_q) begin
        stale_q <= req_valid_o && !req_ready_i;
      end
      landed_q  <= landed_next;
      reserve_q <= reserve_next;

      // Bursts issued after a flush start where the reserved space ends.
      // Beats still to land keep their space until they land, everything
      // landed is dropped. A burst read back to front frees its space only
      // once it is all read.
      if (flush_i || stale_q) begin
        head_start_q <= reserve_next;
        dropping_q   <= (reserve_next != landed_next);
      end else begin
        if (head_done) begin
          head_start_q <= head_start_q + CntW'(head.len) + 1'b1;
        end
        if (landed_next == head_start_q) begin
          dropping_q <= 1'b0;
        end
      end

      if (flush_i) begin
        taken_q     <= '0;
        out_valid_q <= 1'b0;
      end else begin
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

  // Landing ring, with the unused top bits of every lane left out
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign land_kept[lane*KeepBits+:KeepBits] = land_data_i[lane*LaneBits+:KeepBits];
    assign beat_o[lane*LaneBits+:LaneBits] = LaneBits'(beat_kept[lane*KeepBits+:KeepBits]);
    if (KeepBits < LaneBits) begin : g_unused
      logic unused_lane;
      assign unused_lane = ^land_data_i[lane*LaneBits+KeepBits+:LaneBits-KeepBits];
    end
  end

  uv_ram_1r1w #(
      .Width(LandW),
      .Depth(Depth)
  ) u_landing (
      .clk_i    (clk_i),
      .wr_en_i  (land_valid_i),
      .wr_addr_i(landed_q[PtrW-1:0]),
      .wr_data_i(land_kept),
      .rd_en_i  (read_beat),
      .rd_addr_i(read_pos[PtrW-1:0]),
      .rd_data_o(beat_kept)
  );

  assign beat_valid_o = out_valid_q;
  assign idle_o = !cmd_active_q && !burst_valid_q && !stale_q && (reserve_q == landed_q);

  logic unused;
  assign unused = ^{burst_count, read_pos[PtrW], limit_i[BeatOffW-1:0], cmd_i.addr[BeatOffW-1:0],
                    cmd_i.beats};

  // A flush may withdraw a request that the read client did not offer
  `UV_ASSERT_HANDSHAKE_STOP(ReqHandshake, req_valid_o, req_ready_i, req_o,
                            flush_i && !stale_q && !req_held_i)
  `UV_ASSERT(OfferKept, flush_i && req_held_i |-> req_valid_o)
  `UV_ASSERT(OfferHasBurst, offer_q |-> burst_valid_q)
  `UV_ASSERT(LandExpected, land_valid_i |-> (reserve_q != landed_q))
  `UV_ASSERT(UsedBound, used <= CntW'(Depth))
  `UV_ASSERT(
      DropOnlyBehind,
      dropping_q |-> (head_start_q != landed_q) && ((head_start_q - landed_q) <= CntW'(Depth)))
  `UV_ASSERT(HeadLandsInOrder, !dropping_q |-> (landed_q - head_start_q) <= CntW'(Depth))
  `UV_ASSERT(BurstQueueRoom, req_take |-> !$isunknown(burst_in))
  `UV_ASSERT(CutInCommand,
             cut |-> (cut_beats != '0) && (CompareW'(cut_beats) <= CompareW'(remaining_q)))
  `UV_ASSERT(CmdBeatsFit, cmd_valid_i && cmd_ready_o |-> (32'(cmd_i.beats) >> BeatsW) == 0)
  `UV_ASSERT(InFlightBound, (reserve_q - landed_q) <= CntW'(Depth))
  `UV_ASSERT(BurstInPage, burst_valid_q |-> (32'(burst_beat_q) + 32'(burst_beats_q) <= PageBeats))

endmodule
