// Write side of the DMA. Clients push beats into their own region of a shared
// staging RAM, and a request is taken only once its whole burst is staged. A
// request may also come after the beats of later bursts, and takes the oldest.
// Bursts queue for W in AW order, and the RAM's read register drives W, so W
// never waits on a client. Each client
// has a small response FIFO with room reserved when its AW is issued, so BREADY
// stays high. Data beats and requests win the round-robin a cycle ahead, so
// every ready a client sees comes straight from a register, and requests are
// registered before the staged-beat check.
`include "uv_assert.svh"

module uv_dma_wr
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write clients
    input  logic          [NumWrClients-1:0] wr_req_valid_i,
    output logic          [NumWrClients-1:0] wr_req_ready_o,
    input  uv_dma_req_t   [NumWrClients-1:0] wr_req_i,
    input  logic          [NumWrClients-1:0] wr_data_valid_i,
    output logic          [NumWrClients-1:0] wr_data_ready_o,
    input  uv_dma_wdata_t [NumWrClients-1:0] wr_data_i,
    output logic          [NumWrClients-1:0] wr_resp_valid_o,
    input  logic          [NumWrClients-1:0] wr_resp_ready_i,
    output uv_dma_wresp_t [NumWrClients-1:0] wr_resp_o,

    // AXI4 write address
    output logic [ AxiIdW-1:0] axi_awid_o,
    output logic [  AddrW-1:0] axi_awaddr_o,
    output logic [AxiLenW-1:0] axi_awlen_o,
    output logic [        2:0] axi_awsize_o,
    output logic [        1:0] axi_awburst_o,
    output logic               axi_awlock_o,
    output logic [        3:0] axi_awcache_o,
    output logic [        2:0] axi_awprot_o,
    output logic [        3:0] axi_awqos_o,
    output logic               axi_awvalid_o,
    input  logic               axi_awready_i,

    // AXI4 write data
    output logic [DataW-1:0] axi_wdata_o,
    output logic [StrbW-1:0] axi_wstrb_o,
    output logic             axi_wlast_o,
    output logic             axi_wvalid_o,
    input  logic             axi_wready_i,

    // AXI4 write response
    input  logic [AxiIdW-1:0] axi_bid_i,
    input  logic [       1:0] axi_bresp_i,
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,

    output logic idle_o
);

  localparam int unsigned ClientW = $clog2(NumWrClients);
  localparam int unsigned PendW = $clog2(MaxWritesOutstanding + 1);

  // Staging region of each client, in beats. Each region starts at a multiple
  // of its size, so a pointer is an offset and the base is only wiring.
  function automatic int unsigned stage_depth(int unsigned client);
    return (client == WrSpill) ? 32 : 16;
  endfunction

  function automatic int unsigned stage_base(int unsigned client);
    case (client)
      WrSpill:   return 0;
      WrScratch: return 32;
      default:   return 48;
    endcase
  endfunction

  localparam int unsigned StageDepth = 64;
  localparam int unsigned StageAddrW = $clog2(StageDepth);

  typedef struct packed {
    logic [ClientW-1:0]   id;
    logic [BurstLenW-1:0] len;
  } w_burst_t;

  // Staging
  logic     [NumWrClients-1:0]                 push_req;
  logic     [NumWrClients-1:0]                 push_gnt;
  logic     [     ClientW-1:0]                 push_idx;
  logic                                        push_valid;
  logic     [NumWrClients-1:0]                 push_offer_q;
  logic     [     ClientW-1:0]                 push_idx_q;
  logic     [NumWrClients-1:0]                 push;
  logic                                        push_any;

  logic     [NumWrClients-1:0][StageAddrW-1:0] wr_addr;
  logic     [NumWrClients-1:0][StageAddrW-1:0] rd_addr;
  logic     [NumWrClients-1:0]                 staged_whole;
  logic     [NumWrClients-1:0]                 resp_room;
  logic     [NumWrClients-1:0]                 region_free;
  logic     [NumWrClients-1:0]                 resp_none;

  // AW
  logic     [NumWrClients-1:0]                 req_ready;
  logic     [NumWrClients-1:0]                 aw_gnt;
  logic     [     ClientW-1:0]                 aw_gnt_idx;
  logic                                        aw_gnt_valid;
  logic                                        aw_offer_ok;
  logic                                        aw_offer_take;
  logic     [NumWrClients-1:0]                 aw_offer_q;
  logic     [     ClientW-1:0]                 aw_offer_idx_q;
  logic                                        aw_take;
  logic     [NumWrClients-1:0]                 accept;
  logic     [NumWrClients-1:0]                 want_q;
  logic     [NumWrClients-1:0][ BurstLenW-1:0] want_len_q;
  logic     [       PendW-1:0]                 pend_q;

  logic                                        aw_valid_q;
  logic     [     ClientW-1:0]                 aw_id_q;
  logic     [       AddrW-1:0]                 aw_addr_q;
  logic     [   BurstLenW-1:0]                 aw_len_q;
  logic                                        aw_done;

  // W
  logic                                        wq_ready;
  logic                                        wq_valid;
  logic     [       PendW-1:0]                 wq_count;
  w_burst_t                                    wq_head;
  logic     [   BurstLenW-1:0]                 w_beat_q;
  logic                                        w_issue;
  logic                                        w_last;
  logic                                        w_valid_q;
  logic                                        w_last_q;

  // B
  logic                                        bready_q;
  logic                                        b_valid_q;
  logic     [      AxiIdW-1:0]                 b_id_q;
  logic                                        b_err_q;
  logic     [NumWrClients-1:0]                 b_hit;
  logic     [NumWrClients-1:0]                 resp_pop;
  logic     [NumWrClients-1:0]                 resp_push_ready;

  // Data pushes, one client per cycle. A client with a beat waiting and room
  // for one more beat after this cycle's push is offered ready for the next
  // cycle. A client pushing now stays a candidate, so a lone client streams
  // one beat per cycle, and an offer it does not use costs one cycle.
  assign push = push_offer_q & wr_data_valid_i;
  assign push_any = |push;

  uv_arbiter #(
      .N(NumWrClients)
  ) u_push_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (push_req),
      .take_i     (push_valid),
      .gnt_o      (push_gnt),
      .gnt_idx_o  (push_idx),
      .gnt_valid_o(push_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_offer_q <= '0;
      push_idx_q   <= '0;
    end else begin
      push_offer_q <= push_gnt;
      push_idx_q   <= push_idx;
    end
  end

  assign wr_data_ready_o = push_offer_q;

  // A pushed beat is written into the RAM a cycle later from a register of
  // its own, because the client data select missed setup into the macro's
  // write data pins. The beat is counted as staged at the push, and W reads
  // it four cycles later at the earliest.
  logic                  stage_wr_q;
  logic [StageAddrW-1:0] stage_addr_q;
  logic [     DataW-1:0] stage_data_q;
  logic                  stage_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_wr_q <= 1'b0;
    end else begin
      stage_wr_q <= push_any;
    end
  end

  uv_clock_gate u_stage_gate (
      .clk_i    (clk_i),
      .en_i     (push_any),
      .test_en_i(1'b0),
      .clk_o    (stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    stage_addr_q <= wr_addr[push_idx_q];
    stage_data_q <= wr_data_i[push_idx_q].data;
  end

  uv_ram_1r1w #(
      .Width(DataW),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i    (clk_i),
      .wr_en_i  (stage_wr_q),
      .wr_addr_i(stage_addr_q),
      .wr_data_i(stage_data_q),
      .rd_en_i  (w_issue),
      .rd_addr_i(rd_addr[wq_head.id]),
      .rd_data_o(axi_wdata_o)
  );

  // Registered requests
  logic [NumWrClients-1:0][BurstLenW-1:0] req_len;

  for (genvar k = 0; k < NumWrClients; k++) begin : gen_req_len
    assign req_len[k] = wr_req_i[k].len;
  end

  uv_request_reg #(
      .N   (NumWrClients),
      .LenW(BurstLenW)
  ) u_want (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (wr_req_valid_i),
      .len_i     (req_len),
      .offer_i   (aw_offer_q),
      .want_o    (want_q),
      .want_len_o(want_len_q)
  );

  // Requests whose beats are all staged and whose response has room
  assign req_ready = want_q & staged_whole & resp_room;

  // Offer ready for the next cycle only when the AW register will be free
  // then and no request is taken now. Staged beats and response room cannot
  // shrink before the client's own request is taken, and an offered request
  // stays valid and unchanged, so the offer is always taken.
  assign aw_offer_ok = (!aw_valid_q || axi_awready_i) && !aw_take &&
      (pend_q < PendW'(MaxWritesOutstanding));
  assign aw_offer_take = aw_offer_ok && aw_gnt_valid;

  uv_arbiter #(
      .N(NumWrClients)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_ready),
      .take_i     (aw_offer_take),
      .gnt_o      (aw_gnt),
      .gnt_idx_o  (aw_gnt_idx),
      .gnt_valid_o(aw_gnt_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_offer_q     <= '0;
      aw_offer_idx_q <= '0;
    end else begin
      aw_offer_q     <= aw_offer_ok ? aw_gnt : '0;
      aw_offer_idx_q <= aw_gnt_idx;
    end
  end

  assign accept = aw_offer_q;
  assign aw_take = |accept;
  assign wr_req_ready_o = aw_offer_q;

  // AW register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_len_q   <= '0;
    end else if (aw_take) begin
      aw_valid_q <= 1'b1;
      aw_id_q    <= aw_offer_idx_q;
      aw_len_q   <= want_len_q[aw_offer_idx_q];
    end else if (axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  logic aw_addr_clk;

  uv_clock_gate u_aw_addr_gate (
      .clk_i    (clk_i),
      .en_i     (aw_take),
      .test_en_i(1'b0),
      .clk_o    (aw_addr_clk)
  );

  always_ff @(posedge aw_addr_clk) begin
    aw_addr_q <= wr_req_i[aw_offer_idx_q].addr;
  end

  assign axi_awid_o    = AxiIdW'(aw_id_q);
  assign axi_awaddr_o  = aw_addr_q;
  assign axi_awlen_o   = AxiLenW'(aw_len_q);
  assign axi_awsize_o  = 3'(BeatOffW);
  assign axi_awburst_o = 2'b01;
  assign axi_awlock_o  = 1'b0;
  assign axi_awcache_o = 4'b0011;
  assign axi_awprot_o  = 3'b000;
  assign axi_awqos_o   = 4'b0000;
  assign axi_awvalid_o = aw_valid_q;
  assign aw_done = aw_valid_q && axi_awready_i;

  // Bursts granted and not yet answered by B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_q + PendW'(aw_take) - PendW'(b_valid_q);
    end
  end

  // Bursts whose AW has been taken, in AW order, so W never runs ahead of AW
  uv_fifo #(
      .Width($bits(w_burst_t)),
      .Depth(MaxWritesOutstanding)
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_done),
      .in_ready_o (wq_ready),
      .in_data_i  (w_burst_t'{id: aw_id_q, len: aw_len_q}),
      .out_valid_o(wq_valid),
      .out_ready_i(w_issue && w_last),
      .out_data_o (wq_head),
      .count_o    (wq_count)
  );

  // W engine: the RAM's read register is the W output stage and holds its
  // beat until the next read. A beat is read whenever W is empty or being
  // taken, so WREADY reaches the RAM read enable in the same cycle and W
  // streams one beat per cycle.
  assign w_issue = wq_valid && (!w_valid_q || axi_wready_i);
  assign w_last  = (w_beat_q == wq_head.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q  <= '0;
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else begin
      if (w_issue) begin
        w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
        w_last_q <= w_last;
      end
      if (w_issue) begin
        w_valid_q <= 1'b1;
      end else if (axi_wready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign axi_wvalid_o = w_valid_q;
  assign axi_wlast_o  = w_last_q;
  assign axi_wstrb_o  = '1;

  // B is registered, then goes to the client's response FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= axi_bvalid_i && bready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_bvalid_i && bready_q) begin
      b_id_q  <= axi_bid_i;
      b_err_q <= (axi_bresp_i != 2'b00);
    end
  end

  assign axi_bready_o = bready_q;

  // Per-client counters, pointers and response FIFOs
  for (genvar k = 0; k < NumWrClients; k++) begin : gen_client
    localparam int unsigned Base = stage_base(k);
    localparam int unsigned Size = stage_depth(k);
    localparam int unsigned OffW = $clog2(Size);
    localparam int unsigned CountW = $clog2(Size + 1);

    logic              fetch;
    logic [CountW-1:0] claim_beats;
    logic [ PendW-1:0] resp_count;
    logic [CountW-1:0] stage_room_q;
    logic [CountW-1:0] staged_q;
    logic [  OffW-1:0] wr_off_q;
    logic [  OffW-1:0] rd_off_q;
    logic [ PendW-1:0] resp_used_q;

    assign fetch = w_issue && (wq_head.id == ClientW'(k));
    assign claim_beats = accept[k] ? CountW'(want_len_q[k]) + 1'b1 : '0;
    assign b_hit[k] = b_valid_q && (b_id_q == AxiIdW'(k));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_room_q <= CountW'(Size);
        staged_q     <= '0;
        wr_off_q     <= '0;
        rd_off_q     <= '0;
        resp_used_q  <= '0;
      end else begin
        stage_room_q <= stage_room_q - CountW'(push[k]) + CountW'(fetch);
        staged_q     <= staged_q + CountW'(push[k]) - claim_beats;
        resp_used_q  <= resp_used_q + PendW'(accept[k]) - PendW'(resp_pop[k]);
        if (push[k]) begin
          wr_off_q <= (wr_off_q == OffW'(Size - 1)) ? '0 : wr_off_q + 1'b1;
        end
        if (fetch) begin
          rd_off_q <= (rd_off_q == OffW'(Size - 1)) ? '0 : rd_off_q + 1'b1;
        end
      end
    end

    assign wr_addr[k] = StageAddrW'(Base) | StageAddrW'(wr_off_q);
    assign rd_addr[k] = StageAddrW'(Base) | StageAddrW'(rd_off_q);
    assign push_req[k] = wr_data_valid_i[k] && (stage_room_q > CountW'(push[k]));
    assign staged_whole[k] = (staged_q > CountW'(want_len_q[k]));
    assign resp_room[k] = (resp_used_q != PendW'(MaxWritesOutstanding));
    assign region_free[k] = (stage_room_q == CountW'(Size));
    assign resp_none[k] = (resp_used_q == '0);

    if ((Base % (1 << OffW)) != 0 || Base + Size > StageDepth) begin : gen_misplaced
      $error("staging region of client %0d is misplaced", k);
    end

    uv_fifo #(
        .Width($bits(uv_dma_wresp_t)),
        .Depth(MaxWritesOutstanding)
    ) u_resp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (b_hit[k]),
        .in_ready_o (resp_push_ready[k]),
        .in_data_i  (b_err_q),
        .out_valid_o(wr_resp_valid_o[k]),
        .out_ready_i(wr_resp_ready_i[k]),
        .out_data_o (wr_resp_o[k]),
        .count_o    (resp_count)
    );

    assign resp_pop[k] = wr_resp_valid_o[k] && wr_resp_ready_i[k];

    `UV_ASSERT_HANDSHAKE(ReqHandshake, wr_req_valid_i[k], wr_req_ready_o[k], wr_req_i[k])
    `UV_ASSERT_HANDSHAKE(DataHandshake, wr_data_valid_i[k], wr_data_ready_o[k], wr_data_i[k])
    `UV_ASSERT_HANDSHAKE(RespHandshake, wr_resp_valid_o[k], wr_resp_ready_i[k], wr_resp_o[k])
    `UV_ASSERT(ReqAligned, wr_req_valid_i[k] |-> (wr_req_i[k].addr[BeatOffW-1:0] == '0))
    `UV_ASSERT(ReqNoPageCross,
               wr_req_valid_i[k] |->
        ({1'b0, wr_req_i[k].addr[11:BeatOffW]} + 9'(wr_req_i[k].len) < 9'(PageBytes / BeatBytes)))
    `UV_ASSERT(OfferTaken, aw_offer_q[k] |-> wr_req_valid_i[k])
    `UV_ASSERT(OfferLenSeen, aw_offer_q[k] |-> (want_len_q[k] == wr_req_i[k].len))
    `UV_ASSERT(PushHasRoom, push[k] |-> (stage_room_q != '0))
    `UV_ASSERT(StageInRange, stage_room_q <= CountW'(Size))
    `UV_ASSERT(StagedInRange, staged_q <= CountW'(Size) - stage_room_q)
    `UV_ASSERT(RespNoOverflow, b_hit[k] |-> resp_push_ready[k])
    `UV_ASSERT(RespInLimit, resp_used_q <= PendW'(MaxWritesOutstanding))
    `UV_ASSERT(RespWithinUsed, resp_count <= resp_used_q)
    `UV_ASSERT_KNOWN(ReqValidKnown, wr_req_valid_i[k])
    `UV_ASSERT_KNOWN(DataValidKnown, wr_data_valid_i[k])
    `UV_ASSERT_KNOWN(RespReadyKnown, wr_resp_ready_i[k])
  end

  // Idle once nothing is staged and every client has taken every response.
  // A granted burst holds its response room until the client takes the
  // response, which covers AW, W and B of every burst in flight.
  assign idle_o = (&region_free) && (&resp_none);

`ifndef SYNTHESIS
  // Responses the memory still owes each client, from the AW handshake
  logic [NumWrClients-1:0][PendW-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumWrClients; k++) begin
        owed_q[k] <= owed_q[k] - PendW'(b_hit[k]) + PendW'(aw_done && (aw_id_q == ClientW'(k)));
      end
    end
  end

  // Burst lengths as the last flags cut the pushed beats, against the
  // requests. A late-length client marks no last, and its request must find
  // enough of its beats pushed and not yet taken.
  int unsigned pushed_beats [NumWrClients];
  int unsigned pushed_bursts[NumWrClients] [$];

  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumWrClients; k++) begin
        pushed_beats[k] = 0;
        pushed_bursts[k].delete();
      end
    end else begin
      for (int unsigned k = 0; k < NumWrClients; k++) begin
        if (accept[k] && WrLateLength[k]) begin
          `UV_ASSERT_I(ReqWithinPushed, pushed_beats[k] > int'(wr_req_i[k].len))
          pushed_beats[k] = pushed_beats[k] - int'(wr_req_i[k].len) - 1;
        end else if (accept[k]) begin
          `UV_ASSERT_I(
              ReqMatchesLast,
              (pushed_bursts[k].size() != 0) && (pushed_bursts[k][0] == int'(wr_req_i[k].len) + 1))
          if (pushed_bursts[k].size() != 0) begin
            void'(pushed_bursts[k].pop_front());
          end
        end
        if (push[k]) begin
          pushed_beats[k]++;
          if (wr_data_i[k].last && !WrLateLength[k]) begin
            pushed_bursts[k].push_back(pushed_beats[k]);
            pushed_beats[k] = 0;
          end
        end
      end
    end
  end
  // verilator lint_on BLKSEQ
`endif

  `UV_ASSERT_HANDSHAKE(AwHandshake, axi_awvalid_o, axi_awready_i, {axi_awid_o, axi_awaddr_o,
                                                                   axi_awlen_o})
  `UV_ASSERT_HANDSHAKE(WHandshake, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wlast_o})
  `UV_ASSERT(
      AwNoPageCross,
      axi_awvalid_o |-> ({1'b0, axi_awaddr_o[11:BeatOffW]} + 9'(axi_awlen_o) < 9'(PageBytes / BeatBytes)))
  `UV_ASSERT(WritesInLimit, pend_q <= PendW'(MaxWritesOutstanding))
  `UV_ASSERT(WOrderNoOverflow, aw_done |-> wq_ready)
  `UV_ASSERT(WOrderWithinPending, wq_count <= pend_q)
  `UV_ASSERT(BReadyHigh, 1'b1 |=> axi_bready_o)
  `UV_ASSERT(BForKnownId, b_valid_q |-> (b_id_q < AxiIdW'(NumWrClients)))
  `UV_ASSERT(BOwed, b_valid_q && (b_id_q < AxiIdW'(NumWrClients)) |-> (owed_q[b_id_q] != '0))
  `UV_ASSERT(OneGrant, $onehot0(aw_offer_q))
  `UV_ASSERT(OnePush, $onehot0(push_offer_q))
  `UV_ASSERT(AwFreeForTake, aw_take |-> !aw_valid_q)
  `UV_ASSERT(StagedBeforeRead, stage_wr_q && w_issue |-> (stage_addr_q != rd_addr[wq_head.id]))
  `UV_ASSERT(IdleQuiet,
             idle_o |-> !aw_valid_q && (pend_q == '0) && !wq_valid && !w_valid_q && !b_valid_q)
  `UV_ASSERT_KNOWN(AwValidKnown, axi_awvalid_o)
  `UV_ASSERT_KNOWN(WValidKnown, axi_wvalid_o)
  `UV_ASSERT_KNOWN(BValidKnown, axi_bvalid_i)

endmodule
