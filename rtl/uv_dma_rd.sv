// Read side of the DMA. A client request is taken only when the client has
// landing room for the whole burst, so R is always accepted: each beat lands in
// the client's region of a shared RAM straight from the bus, and the regions
// drain one beat per cycle into a small output buffer per client. Room comes
// back when a beat is granted its RAM read. Client valids and lengths are
// registered before the room check and the round-robin, and the winner sees a
// registered ready a cycle later, so no client input reaches the room
// arithmetic. A stream client may ask for a burst to be handed over highest
// address first: its beats then land from the top of the burst's room down,
// and the burst drains only once its last beat has landed.
`include "uv_assert.svh"

module uv_dma_rd
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read clients
    input  logic          [NumRdClients-1:0] rd_req_valid_i,
    output logic          [NumRdClients-1:0] rd_req_ready_o,
    input  uv_dma_req_t   [NumRdClients-1:0] rd_req_i,
    input  logic          [NumRdClients-1:0] rd_req_down_i,
    output logic          [NumRdClients-1:0] rd_data_valid_o,
    input  logic          [NumRdClients-1:0] rd_data_ready_i,
    output uv_dma_rdata_t [NumRdClients-1:0] rd_data_o,

    // AXI4 read address
    output logic [ AxiIdW-1:0] axi_arid_o,
    output logic [  AddrW-1:0] axi_araddr_o,
    output logic [AxiLenW-1:0] axi_arlen_o,
    output logic [        2:0] axi_arsize_o,
    output logic [        1:0] axi_arburst_o,
    output logic               axi_arlock_o,
    output logic [        3:0] axi_arcache_o,
    output logic [        2:0] axi_arprot_o,
    output logic [        3:0] axi_arqos_o,
    output logic               axi_arvalid_o,
    input  logic               axi_arready_i,

    // AXI4 read data
    input  logic [AxiIdW-1:0] axi_rid_i,
    input  logic [ DataW-1:0] axi_rdata_i,
    input  logic [       1:0] axi_rresp_i,
    input  logic              axi_rlast_i,
    input  logic              axi_rvalid_i,
    output logic              axi_rready_o,

    output logic idle_o
);

  localparam int unsigned ClientW = $clog2(NumRdClients);
  localparam int unsigned PendW = $clog2(MaxReadsOutstanding + 1);
  localparam int unsigned LandTagW = 2;

  // Landing region of each client, in beats. Room is held from the offer until
  // the beat leaves the RAM, so a streaming client needs its rate times about
  // 210 cycles plus one 16-beat burst. That is 52 + 16 for the refill client
  // (1/4 beat per cycle) and 17 + 16 for the stream headers (whole records,
  // 0.08 beat per cycle at length 100). Streams A and B need 7 + 16 but keep
  // 32 for the unit bench's 1/8 beat per cycle, and the profile loader keeps
  // two matrix bursts in flight. The sum passes one row of 128 x 64 macros,
  // so the second row holds the command client's 16 and the traceback's 48.
  function automatic int unsigned land_depth(int unsigned client);
    case (client)
      RdCmd: return 16;
      RdProfile: return ProfileLandingBeats;
      RdRefill: return 64;
      RdTraceback: return 48;
      default: return 32;
    endcase
  endfunction

  // Every region starts at a multiple of its size rounded up to a power of
  // two, so a pointer is an offset and the region's base is only wiring
  function automatic int unsigned land_base(int unsigned client);
    case (client)
      RdRefill: return 0;
      RdProfile: return 64;
      RdStreamHd: return 96;
      RdStreamA: return 128;
      RdStreamB: return 160;
      RdTraceback: return 192;
      default: return 240;
    endcase
  endfunction

  // The refill client needs more than a quarter of a beat per cycle
  function automatic int unsigned out_depth(int unsigned client);
    return (client == RdRefill) ? 2 : 1;
  endfunction

  // The command processor and the traceback engine take every beat in the
  // cycle it is offered, so they read the RAM output directly and have no
  // output buffer. An assertion holds them to it. The profile loader keeps
  // its buffer, because it holds a query beat while it builds rows from it.
  localparam logic [NumRdClients-1:0] AlwaysReady =
      (NumRdClients'(1) << RdCmd) | (NumRdClients'(1) << RdTraceback);

  // Clients that may ask for descending bursts, and how many bursts each keeps
  // in flight. Their regions must be a power of two, so a burst's room wraps
  // with its offset bits.
  localparam logic [NumRdClients-1:0] DownCapable =
      (NumRdClients'(1) << RdStreamA) | (NumRdClients'(1) << RdStreamB);
  localparam int unsigned DownBursts = 8;

  localparam int unsigned LandDepth = 256;
  localparam int unsigned LandAddrW = $clog2(LandDepth);

  // Request side
  logic          [NumRdClients-1:0]                want_q;
  logic          [NumRdClients-1:0][BurstLenW-1:0] want_len_q;
  logic          [NumRdClients-1:0]                req_fits;
  logic          [NumRdClients-1:0]                ar_gnt;
  logic          [     ClientW-1:0]                ar_gnt_idx;
  logic                                            ar_gnt_valid;
  logic                                            offer_ok;
  logic                                            offer_take;
  logic          [NumRdClients-1:0]                offer_q;
  logic          [     ClientW-1:0]                offer_idx_q;
  logic                                            ar_take;
  logic          [       PendW-1:0]                pend_q;

  logic                                            ar_valid_q;
  logic          [     ClientW-1:0]                ar_id_q;
  logic          [       AddrW-1:0]                ar_addr_q;
  logic          [   BurstLenW-1:0]                ar_len_q;

  // Landing side
  logic                                            rready_q;
  logic                                            r_take;
  logic                                            r_err;
  logic          [NumRdClients-1:0]                r_hit;

  logic          [NumRdClients-1:0][LandAddrW-1:0] wr_addr;
  logic          [NumRdClients-1:0][LandAddrW-1:0] rd_addr;
  logic          [NumRdClients-1:0]                region_free;

  logic          [NumRdClients-1:0]                land_last;

  logic                                            land_wr_en;
  logic          [   LandAddrW-1:0]                land_wr_addr;
  logic                                            land_wr_last;
  logic                                            land_rd_en;
  logic          [   LandAddrW-1:0]                land_rd_addr;
  logic          [       DataW-1:0]                land_rd_data;
  logic          [    LandTagW-1:0]                land_rd_tag;
  logic          [    LandTagW-1:0]                land_tag_q     [LandDepth];
  logic                                            tag_wr_q;
  logic          [   LandAddrW-1:0]                tag_addr_q;
  logic          [    LandTagW-1:0]                tag_data_q;

  // Drain side
  logic          [NumRdClients-1:0]                drain_req;
  logic          [NumRdClients-1:0]                drain_gnt;
  logic          [     ClientW-1:0]                drain_idx;
  logic                                            drain_valid;
  logic                                            read_valid_q;
  logic          [     ClientW-1:0]                read_client_q;
  logic          [   LandAddrW-1:0]                read_addr_q;
  logic                                            fetch_valid_q;
  logic          [     ClientW-1:0]                fetch_client_q;
  logic          [    LandTagW-1:0]                fetch_tag_q;
  logic          [NumRdClients-1:0]                out_empty;
  uv_dma_rdata_t                                   fetch_data;

  // Registered requests
  logic          [NumRdClients-1:0][BurstLenW-1:0] req_len;

  for (genvar k = 0; k < NumRdClients; k++) begin : gen_req_len
    assign req_len[k] = rd_req_i[k].len;
  end

  uv_request_reg #(
      .N   (NumRdClients),
      .LenW(BurstLenW)
  ) u_want (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (rd_req_valid_i),
      .len_i     (req_len),
      .offer_i   (offer_q),
      .want_o    (want_q),
      .want_len_o(want_len_q)
  );

  // Offer ready for the next cycle only when the AR register will be free
  // then and no request is taken now. A registered request is still on offer
  // and unchanged, because the client has not seen ready since, so the offer
  // is always taken. At most one AR goes out every two cycles.
  assign offer_ok = (!ar_valid_q || axi_arready_i) && !ar_take &&
      (pend_q < PendW'(MaxReadsOutstanding));
  assign offer_take = offer_ok && ar_gnt_valid;

  uv_arbiter #(
      .N(NumRdClients)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_fits),
      .take_i     (offer_take),
      .gnt_o      (ar_gnt),
      .gnt_idx_o  (ar_gnt_idx),
      .gnt_valid_o(ar_gnt_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q     <= '0;
      offer_idx_q <= '0;
    end else begin
      offer_q     <= offer_ok ? ar_gnt : '0;
      offer_idx_q <= ar_gnt_idx;
    end
  end

  assign ar_take = |offer_q;
  assign rd_req_ready_o = offer_q;

  // AR register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_len_q   <= '0;
    end else if (ar_take) begin
      ar_valid_q <= 1'b1;
      ar_id_q    <= offer_idx_q;
      ar_len_q   <= want_len_q[offer_idx_q];
    end else if (axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  logic ar_addr_clk;

  uv_clock_gate u_ar_addr_gate (
      .clk_i    (clk_i),
      .en_i     (ar_take),
      .test_en_i(1'b0),
      .clk_o    (ar_addr_clk)
  );

  always_ff @(posedge ar_addr_clk) begin
    ar_addr_q <= rd_req_i[offer_idx_q].addr;
  end

  assign axi_arid_o    = AxiIdW'(ar_id_q);
  assign axi_araddr_o  = ar_addr_q;
  assign axi_arlen_o   = AxiLenW'(ar_len_q);
  assign axi_arsize_o  = 3'(BeatOffW);
  assign axi_arburst_o = 2'b01;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = 4'b0011;
  assign axi_arprot_o  = 3'b000;
  assign axi_arqos_o   = 4'b0000;
  assign axi_arvalid_o = ar_valid_q;

  // Bursts granted and not yet ended by RLAST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_q + PendW'(ar_take) - PendW'(r_take && axi_rlast_i);
    end
  end

  // R lands in the cycle it is taken. RREADY is low in reset only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign axi_rready_o = rready_q;
  assign r_take = axi_rvalid_i && rready_q;
  assign r_err = (axi_rresp_i != 2'b00);

  always_comb begin
    land_wr_addr = '0;
    land_wr_last = 1'b0;
    for (int unsigned k = 0; k < NumRdClients; k++) begin
      r_hit[k] = r_take && (axi_rid_i == AxiIdW'(k));
      if (r_hit[k]) begin
        land_wr_addr = wr_addr[k];
        land_wr_last = land_last[k];
      end
    end
  end

  assign land_wr_en = |r_hit;

  // Landing RAM
  uv_ram_1r1w #(
      .Width(DataW),
      .Depth(LandDepth)
  ) u_land_data (
      .clk_i    (clk_i),
      .wr_en_i  (land_wr_en),
      .wr_addr_i(land_wr_addr),
      .wr_data_i(axi_rdata_i),
      .rd_en_i  (land_rd_en),
      .rd_addr_i(land_rd_addr),
      .rd_data_o(land_rd_data)
  );

  // The last and err tags stay in flops. They are read beside the data RAM
  // from the same registered address and held in a register of their own, so
  // their 256-to-1 read mux starts from a register. The last tag marks the
  // beat that drains last, which in a descending burst is the first to land.
  // A tag is written a cycle after its beat lands, because the landing
  // address of a descending burst and the write decode of 256 entries missed
  // setup in one cycle. The drain reads a tag two cycles after the landing at
  // the earliest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q <= 1'b0;
    end else begin
      tag_wr_q <= land_wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_wr_en) begin
      tag_addr_q <= land_wr_addr;
      tag_data_q <= {land_wr_last, r_err};
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_wr_q) begin
      land_tag_q[tag_addr_q] <= tag_data_q;
    end
  end

  assign land_rd_tag = fetch_tag_q;

  // Drain: one landed beat per cycle to a client whose output buffer has room
  uv_arbiter #(
      .N(NumRdClients)
  ) u_drain_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (drain_req),
      .take_i     (drain_valid),
      .gnt_o      (drain_gnt),
      .gnt_idx_o  (drain_idx),
      .gnt_valid_o(drain_valid)
  );

  // The RAM read goes out a cycle after the grant from a registered address,
  // because the grant and pointer mux would otherwise drive the macro address
  // pins in the same cycle. Counters and credits move with the grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_client_q  <= '0;
      fetch_valid_q  <= 1'b0;
      fetch_client_q <= '0;
    end else begin
      read_valid_q   <= drain_valid;
      read_client_q  <= drain_idx;
      fetch_valid_q  <= read_valid_q;
      fetch_client_q <= read_client_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_valid) begin
      read_addr_q <= rd_addr[drain_idx];
    end
    if (read_valid_q) begin
      fetch_tag_q <= land_tag_q[read_addr_q];
    end
  end

  assign land_rd_en   = read_valid_q;
  assign land_rd_addr = read_addr_q;

  assign fetch_data   = '{data: land_rd_data, last: land_rd_tag[1], err: land_rd_tag[0]};

  // Per-client counters, pointers and output buffers
  for (genvar k = 0; k < NumRdClients; k++) begin : gen_client
    localparam int unsigned Base = land_base(k);
    localparam int unsigned Size = land_depth(k);
    localparam int unsigned OffW = $clog2(Size);
    localparam int unsigned RoomW = $clog2(Size + 1);
    localparam int unsigned OutDepth = out_depth(k);

    logic [RoomW-1:0] room_q;
    logic [ OffW-1:0] wr_off_q;
    logic [ OffW-1:0] rd_off_q;
    logic             wr_lap_q;
    logic             rd_lap_q;
    logic             landed_any;
    logic [RoomW-1:0] take_beats;
    logic             has_credit;

    assign take_beats = offer_q[k] ? RoomW'(want_len_q[k]) + 1'b1 : '0;

    // Each pointer flips a lap bit as it wraps, so equal pointers on the same
    // lap mean that no landed beat waits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        room_q   <= RoomW'(Size);
        rd_off_q <= '0;
        rd_lap_q <= 1'b0;
      end else begin
        room_q <= room_q - take_beats + RoomW'(drain_gnt[k]);
        if (drain_gnt[k]) begin
          rd_off_q <= (rd_off_q == OffW'(Size - 1)) ? '0 : rd_off_q + 1'b1;
          rd_lap_q <= rd_lap_q ^ (rd_off_q == OffW'(Size - 1));
        end
      end
    end

    if (DownCapable[k]) begin : gen_down
      typedef struct packed {
        logic                 down;
        logic [BurstLenW-1:0] len;
      } burst_t;

      localparam int unsigned CountW = $clog2(DownBursts + 1);

      burst_t                 head;
      logic                   head_valid;
      logic                   burst_room;
      logic   [   CountW-1:0] burst_count;
      logic   [BurstLenW-1:0] beat_q;
      logic                   burst_end;
      logic   [       OffW:0] step;
      logic   [       OffW:0] wr_next;
      logic   [     OffW-1:0] land_off;

      // Bursts in flight in request order. The head is the burst whose beats
      // arrive now, because a client's data comes back in order.
      uv_fifo #(
          .Width($bits(burst_t)),
          .Depth(DownBursts)
      ) u_bursts (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (offer_q[k]),
          .in_ready_o (burst_room),
          .in_data_i  (burst_t'{down: rd_req_down_i[k], len: want_len_q[k]}),
          .out_valid_o(head_valid),
          .out_ready_i(r_hit[k] && axi_rlast_i),
          .out_data_o (head),
          .count_o    (burst_count)
      );

      // A descending burst fills its room from the top, and the landed pointer
      // jumps over the whole burst with its last beat
      assign burst_end = r_hit[k] && axi_rlast_i;
      assign step = !head.down ? (OffW + 1)'(1) : burst_end ? (OffW + 1)'(head.len) + 1'b1 : '0;
      assign wr_next = {1'b0, wr_off_q} + step;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_off_q <= '0;
          wr_lap_q <= 1'b0;
          beat_q   <= '0;
        end else if (r_hit[k]) begin
          wr_off_q <= wr_next[OffW-1:0];
          wr_lap_q <= wr_lap_q ^ wr_next[OffW];
          if (head.down) begin
            beat_q <= axi_rlast_i ? '0 : beat_q + 1'b1;
          end
        end
      end

      assign land_off = head.down ? wr_off_q + OffW'(head.len - beat_q) : wr_off_q;
      assign wr_addr[k] = LandAddrW'(Base) | LandAddrW'(land_off);
      assign land_last[k] = head.down ? (beat_q == '0) : axi_rlast_i;
      assign req_fits[k] = want_q[k] && (room_q > RoomW'(want_len_q[k])) && burst_room;

      if ((1 << OffW) != Size) begin : gen_bad_down
        $error("descending client %0d needs a power-of-two region", k);
      end

      `UV_ASSERT(BurstQueued, r_hit[k] |-> head_valid)
      `UV_ASSERT(DownBeatInBurst, r_hit[k] && head.down |-> (beat_q <= head.len))
      `UV_ASSERT(DownLastOnLen, r_hit[k] && head.down |-> (axi_rlast_i == (beat_q == head.len)))
      `UV_ASSERT(DownBeatIdle, !head_valid || !head.down |-> (beat_q == '0))
      `UV_ASSERT(FreeNoBursts, region_free[k] |-> (burst_count == '0))
    end else begin : gen_up
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_off_q <= '0;
          wr_lap_q <= 1'b0;
        end else if (r_hit[k]) begin
          wr_off_q <= (wr_off_q == OffW'(Size - 1)) ? '0 : wr_off_q + 1'b1;
          wr_lap_q <= wr_lap_q ^ (wr_off_q == OffW'(Size - 1));
        end
      end

      assign wr_addr[k]   = LandAddrW'(Base) | LandAddrW'(wr_off_q);
      assign land_last[k] = axi_rlast_i;
      assign req_fits[k]  = want_q[k] && (room_q > RoomW'(want_len_q[k]));

      logic unused_down;
      assign unused_down = rd_req_down_i[k];

      `UV_ASSERT(AscendingOnly, rd_req_valid_i[k] |-> !rd_req_down_i[k])
    end

    assign landed_any = (wr_off_q != rd_off_q) || (wr_lap_q != rd_lap_q);
    assign rd_addr[k] = LandAddrW'(Base) | LandAddrW'(rd_off_q);
    assign drain_req[k] = landed_any && has_credit;
    assign region_free[k] = (room_q == RoomW'(Size));

    if ((Base % (1 << OffW)) != 0 || Base + Size > LandDepth) begin : gen_misplaced
      $error("landing region of client %0d is misplaced", k);
    end

`ifndef SYNTHESIS
    // Landed beats from the pointers, for the checks only
    int unsigned landed;

    assign landed = int'(wr_off_q) - int'(rd_off_q) + ((wr_lap_q != rd_lap_q) ? Size : 0);
`endif

    if (AlwaysReady[k]) begin : gen_direct
      assign has_credit = 1'b1;
      assign rd_data_valid_o[k] = fetch_valid_q && (fetch_client_q == ClientW'(k));
      assign rd_data_o[k] = fetch_data;
      assign out_empty[k] = 1'b1;

      `UV_ASSERT(TakesEveryBeat, rd_data_valid_o[k] |-> rd_data_ready_i[k])
    end else begin : gen_buffered
      logic [1:0] credit_q;
      logic       out_pop;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          credit_q <= 2'(OutDepth);
        end else begin
          credit_q <= credit_q + 2'(out_pop) - 2'(drain_gnt[k]);
        end
      end

      assign has_credit = (credit_q != '0);

      uv_dma_outbuf #(
          .Width($bits(uv_dma_rdata_t)),
          .Depth(OutDepth)
      ) u_out (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (fetch_valid_q && (fetch_client_q == ClientW'(k))),
          .in_data_i  (fetch_data),
          .out_valid_o(rd_data_valid_o[k]),
          .out_ready_i(rd_data_ready_i[k]),
          .out_data_o (rd_data_o[k]),
          .empty_o    (out_empty[k])
      );

      assign out_pop = rd_data_valid_o[k] && rd_data_ready_i[k];

      `UV_ASSERT(CreditInRange, credit_q <= 2'(OutDepth))
    end

    `UV_ASSERT_HANDSHAKE(ReqHandshake, rd_req_valid_i[k], rd_req_ready_o[k], {
                         rd_req_down_i[k], rd_req_i[k]})
    `UV_ASSERT(ReqAligned, rd_req_valid_i[k] |-> (rd_req_i[k].addr[BeatOffW-1:0] == '0))
    `UV_ASSERT(ReqNoPageCross,
               rd_req_valid_i[k] |->
        ({1'b0, rd_req_i[k].addr[11:BeatOffW]} + 9'(rd_req_i[k].len) < 9'(PageBytes / BeatBytes)))
    `UV_ASSERT_HANDSHAKE(DataHandshake, rd_data_valid_o[k], rd_data_ready_i[k], rd_data_o[k])
    `UV_ASSERT(OfferTaken, offer_q[k] |-> rd_req_valid_i[k])
    `UV_ASSERT(OfferFits, offer_q[k] |-> (room_q > RoomW'(rd_req_i[k].len)))
    `UV_ASSERT(ReqWithinRegion, rd_req_valid_i[k] |-> (32'(rd_req_i[k].len) < Size))
    `UV_ASSERT(OfferLenSeen, offer_q[k] |-> (want_len_q[k] == rd_req_i[k].len))
    `UV_ASSERT(RoomInRange, room_q <= RoomW'(Size))
    `UV_ASSERT(LandedInRoom, landed <= Size - 32'(room_q))
    `UV_ASSERT_KNOWN(ReqValidKnown, rd_req_valid_i[k])
    `UV_ASSERT_KNOWN(DataReadyKnown, rd_data_ready_i[k])
  end

  // Idle once every landing region has its full room back and no beat is on
  // its way to a client. Room is held from the grant until the beat leaves the
  // RAM, so this also covers the AR register and every burst in flight.
  assign idle_o = !read_valid_q && !fetch_valid_q && (&out_empty) && (offer_q == '0) &&
      (&region_free);

`ifndef SYNTHESIS
  // Beats the memory still owes each client, from the AR handshake
  logic [NumRdClients-1:0][7:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumRdClients; k++) begin
        owed_q[k] <= owed_q[k] - 8'(r_hit[k]) +
            ((axi_arvalid_o && axi_arready_i && (ar_id_q == ClientW'(k))) ? 8'(ar_len_q) + 1'b1 : '0);
      end
    end
  end
`endif

  `UV_ASSERT_HANDSHAKE(ArHandshake, axi_arvalid_o, axi_arready_i, {axi_arid_o, axi_araddr_o,
                                                                   axi_arlen_o})
  `UV_ASSERT(
      ArNoPageCross,
      axi_arvalid_o |-> ({1'b0, axi_araddr_o[11:BeatOffW]} + 9'(axi_arlen_o) < 9'(PageBytes / BeatBytes)))
  `UV_ASSERT(ReadsInLimit, pend_q <= PendW'(MaxReadsOutstanding))
  `UV_ASSERT(RReadyHigh, 1'b1 |=> axi_rready_o)
  `UV_ASSERT(RForKnownId, r_take |-> (axi_rid_i < AxiIdW'(NumRdClients)))
  `UV_ASSERT(ROwed, r_take && (axi_rid_i < AxiIdW'(NumRdClients)) |-> (owed_q[axi_rid_i] != '0))
  `UV_ASSERT(OneGrant, $onehot0(offer_q))
  `UV_ASSERT(ArFreeForTake, ar_take |-> !ar_valid_q)
  `UV_ASSERT(NoWriteOverRead, land_wr_en && read_valid_q |-> (land_wr_addr != read_addr_q))
  `UV_ASSERT(TagWrittenBeforeRead, tag_wr_q && read_valid_q |-> (tag_addr_q != read_addr_q))
  `UV_ASSERT(IdleQuiet, idle_o |-> !ar_valid_q && (pend_q == '0))
  `UV_ASSERT_KNOWN(ArValidKnown, axi_arvalid_o)
  `UV_ASSERT_KNOWN(RValidKnown, axi_rvalid_i)

endmodule
