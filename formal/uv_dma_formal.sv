// Formal harness of the DMA's outstanding limits and burst completion
module uv_dma_formal
  import uv_pkg::*;
#(
    parameter bit          CheckReads  = 1'b1,
    parameter bit          CheckWrites = 1'b1,
    parameter bit          CheckBeats  = 1'b1,
    parameter int unsigned WaitLimit   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [NumRdClients-1:0] rd_req_valid_i,
    input uv_dma_req_t [NumRdClients-1:0] rd_req_i,
    input logic        [NumRdClients-1:0] rd_data_ready_i,

    input logic          [NumWrClients-1:0] wr_req_valid_i,
    input uv_dma_req_t   [NumWrClients-1:0] wr_req_i,
    input logic          [NumWrClients-1:0] wr_data_valid_i,
    input uv_dma_wdata_t [NumWrClients-1:0] wr_data_i,
    input logic          [NumWrClients-1:0] wr_resp_ready_i,

    input logic              axi_awready_i,
    input logic              axi_wready_i,
    input logic [AxiIdW-1:0] axi_bid_i,
    input logic [       1:0] axi_bresp_i,
    input logic              axi_bvalid_i,
    input logic              axi_arready_i,
    input logic [AxiIdW-1:0] axi_rid_i,
    input logic [ DataW-1:0] axi_rdata_i,
    input logic [       1:0] axi_rresp_i,
    input logic              axi_rlast_i,
    input logic              axi_rvalid_i
);

  localparam int unsigned RdPendW = $clog2(MaxReadsOutstanding + 2);
  localparam int unsigned WrPendW = $clog2(MaxWritesOutstanding + 2);
  localparam int unsigned SlotW = $clog2(MaxWritesOutstanding);
  localparam int unsigned WaitW = $clog2(WaitLimit + 1);

  logic          [NumRdClients-1:0] rd_req_ready;
  logic          [NumRdClients-1:0] rd_data_valid;
  uv_dma_rdata_t [NumRdClients-1:0] rd_data;
  logic          [NumWrClients-1:0] wr_req_ready;
  logic          [NumWrClients-1:0] wr_data_ready;
  logic          [NumWrClients-1:0] wr_resp_valid;
  uv_dma_wresp_t [NumWrClients-1:0] wr_resp;
  logic                             idle;

  logic          [      AxiIdW-1:0] awid;
  logic          [       AddrW-1:0] awaddr;
  logic          [     AxiLenW-1:0] awlen;
  logic          [             2:0] awsize;
  logic          [             1:0] awburst;
  logic                             awlock;
  logic          [             3:0] awcache;
  logic          [             2:0] awprot;
  logic          [             3:0] awqos;
  logic                             awvalid;
  logic          [       DataW-1:0] wdata;
  logic          [       StrbW-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             bready;
  logic          [      AxiIdW-1:0] arid;
  logic          [       AddrW-1:0] araddr;
  logic          [     AxiLenW-1:0] arlen;
  logic          [             2:0] arsize;
  logic          [             1:0] arburst;
  logic                             arlock;
  logic          [             3:0] arcache;
  logic          [             2:0] arprot;
  logic          [             3:0] arqos;
  logic                             arvalid;
  logic                             rready;

  uv_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req_i),
      .rd_req_down_i  ('0),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data_i),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_ready_i(wr_resp_ready_i),
      .wr_resp_o      (wr_resp),
      .idle_o         (idle),
      .axi_awid_o     (awid),
      .axi_awaddr_o   (awaddr),
      .axi_awlen_o    (awlen),
      .axi_awsize_o   (awsize),
      .axi_awburst_o  (awburst),
      .axi_awlock_o   (awlock),
      .axi_awcache_o  (awcache),
      .axi_awprot_o   (awprot),
      .axi_awqos_o    (awqos),
      .axi_awvalid_o  (awvalid),
      .axi_awready_i  (axi_awready_i),
      .axi_wdata_o    (wdata),
      .axi_wstrb_o    (wstrb),
      .axi_wlast_o    (wlast),
      .axi_wvalid_o   (wvalid),
      .axi_wready_i   (axi_wready_i),
      .axi_bid_i      (axi_bid_i),
      .axi_bresp_i    (axi_bresp_i),
      .axi_bvalid_i   (axi_bvalid_i),
      .axi_bready_o   (bready),
      .axi_arid_o     (arid),
      .axi_araddr_o   (araddr),
      .axi_arlen_o    (arlen),
      .axi_arsize_o   (arsize),
      .axi_arburst_o  (arburst),
      .axi_arlock_o   (arlock),
      .axi_arcache_o  (arcache),
      .axi_arprot_o   (arprot),
      .axi_arqos_o    (arqos),
      .axi_arvalid_o  (arvalid),
      .axi_arready_i  (axi_arready_i),
      .axi_rid_i      (axi_rid_i),
      .axi_rdata_i    (axi_rdata_i),
      .axi_rresp_i    (axi_rresp_i),
      .axi_rlast_i    (axi_rlast_i),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (rready)
  );

  // Two solver steps per clock cycle, so that the gated clocks are modelled
  uv_formal_clock u_clock (.clk_i(clk_i));

  // Start in reset and stay out of it
  logic first_q = 1'b1;
  logic running_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Handshakes
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;

  assign ar_take = arvalid && axi_arready_i;
  assign r_take  = axi_rvalid_i && rready;
  assign aw_take = awvalid && axi_awready_i;
  assign w_take  = wvalid && axi_wready_i;
  assign b_take  = axi_bvalid_i && bready;

  // Clients hold a request and its length until ready, and a data beat until ready
  logic [NumRdClients-1:0] rd_wait_q;
  logic [NumRdClients-1:0][BurstLenW-1:0] rd_len_q;
  logic [NumWrClients-1:0] wr_wait_q;
  logic [NumWrClients-1:0][BurstLenW-1:0] wr_len_q;
  logic [NumWrClients-1:0] data_wait_q;

  always_ff @(posedge clk_i) begin
    rd_wait_q   <= rd_req_valid_i & ~rd_req_ready;
    wr_wait_q   <= wr_req_valid_i & ~wr_req_ready;
    data_wait_q <= wr_data_valid_i & ~wr_data_ready;
    for (int k = 0; k < NumRdClients; k++) begin
      rd_len_q[k] <= rd_req_i[k].len;
    end
    for (int k = 0; k < NumWrClients; k++) begin
      wr_len_q[k] <= wr_req_i[k].len;
    end
  end

  // The command processor and the traceback engine read straight from the
  // landing RAM and must take every beat they are offered.
  always_comb begin
    assume (rd_data_ready_i[0] && rd_data_ready_i[6]);
  end

  always_comb begin
    if (running_q) begin
      for (int k = 0; k < NumRdClients; k++) begin
        assume (!rd_wait_q[k] || (rd_req_valid_i[k] && rd_req_i[k].len == rd_len_q[k]));
      end
      for (int k = 0; k < NumWrClients; k++) begin
        assume (!wr_wait_q[k] || (wr_req_valid_i[k] && wr_req_i[k].len == wr_len_q[k]));
        assume (!data_wait_q[k] || wr_data_valid_i[k]);
      end
    end
  end

  // Read bursts outstanding. The memory ends only a burst it has taken.
  logic [RdPendW-1:0] rd_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= '0;
    end else begin
      rd_pend_q <= rd_pend_q + RdPendW'(ar_take) - RdPendW'(r_take && axi_rlast_i);
    end
  end

  always_comb begin
    assume (!(r_take && axi_rlast_i) || rd_pend_q != '0);
  end

  // Write bursts in AW order, as W must follow them
  logic [MaxWritesOutstanding-1:0][AxiLenW-1:0] slot_len_q;
  logic [SlotW-1:0] slot_head_q;
  logic [SlotW-1:0] slot_tail_q;
  logic [WrPendW-1:0] slot_count_q;
  logic [AxiLenW-1:0] w_beat_q;
  logic [WrPendW-1:0] b_owed_q;
  logic [WrPendW-1:0] wr_pend_q;
  logic [WaitW-1:0] w_wait_q;
  logic w_done;

  assign w_done = w_take && wlast;

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      slot_len_q[slot_tail_q] <= awlen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_head_q <= '0;
      slot_tail_q <= '0;
      slot_count_q <= '0;
      w_beat_q <= '0;
      b_owed_q <= '0;
      wr_pend_q <= '0;
      w_wait_q <= '0;
    end else begin
      slot_tail_q  <= slot_tail_q + SlotW'(aw_take);
      slot_head_q  <= slot_head_q + SlotW'(w_done);
      slot_count_q <= slot_count_q + WrPendW'(aw_take) - WrPendW'(w_done);
      if (w_take) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
      end
      b_owed_q  <= b_owed_q + WrPendW'(w_done) - WrPendW'(b_take);
      wr_pend_q <= wr_pend_q + WrPendW'(aw_take) - WrPendW'(b_take);
      w_wait_q  <= (slot_count_q != '0 && !wvalid) ? w_wait_q + 1'b1 : '0;
    end
  end

  // The memory answers a write only after its last W beat. The limit alone is
  // also proved with any B for an outstanding burst, which AXI does not allow.
  always_comb begin
    if (CheckBeats) begin
      assume (!b_take || b_owed_q != '0);
    end else begin
      assume (!b_take || wr_pend_q != '0);
    end
  end

  // Manager side of AXI as seen one cycle earlier
  logic ar_wait_q;
  logic [AxiIdW+AxiLenW-1:0] ar_fields_q;
  logic aw_wait_q;
  logic [AxiIdW+AxiLenW-1:0] aw_fields_q;
  logic w_stall_q;
  logic wlast_q;

  always_ff @(posedge clk_i) begin
    ar_wait_q   <= arvalid && !axi_arready_i;
    ar_fields_q <= {arid, arlen};
    aw_wait_q   <= awvalid && !axi_awready_i;
    aw_fields_q <= {awid, awlen};
    w_stall_q   <= wvalid && !axi_wready_i;
    wlast_q     <= wlast;
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (!first_q && CheckReads) begin
      assert (rd_pend_q <= RdPendW'(MaxReadsOutstanding));
      assert (rready || !running_q);
      assert (!ar_wait_q || (arvalid && {arid, arlen} == ar_fields_q));
      assert (int'(arid) < NumRdClients);
      cover (rd_pend_q == RdPendW'(MaxReadsOutstanding));
      cover (r_take && axi_rlast_i && axi_rresp_i != 2'b00 && rd_pend_q > RdPendW'(1));

      // Induction lemma: bursts outstanding at the port against the DMA's own count
      assert (u_dma.u_rd.pend_q <= RdPendW'(MaxReadsOutstanding));
      assert (RdPendW'(u_dma.u_rd.pend_q) == rd_pend_q + RdPendW'(arvalid));
    end
    if (!first_q && CheckWrites) begin
      assert (wr_pend_q <= WrPendW'(MaxWritesOutstanding));
      assert (bready || !running_q);
      assert (!aw_wait_q || (awvalid && {awid, awlen} == aw_fields_q));
      assert (int'(awid) < NumWrClients);
      cover (wr_pend_q == WrPendW'(MaxWritesOutstanding));

      // Induction lemmas: bursts outstanding at the port against the DMA's own count
      assert (u_dma.u_wr.pend_q <= WrPendW'(MaxWritesOutstanding));
      assert (WrPendW'(u_dma.u_wr.pend_q) == wr_pend_q + WrPendW'(awvalid) +
              WrPendW'(u_dma.u_wr.b_valid_q));
    end
    if (!first_q && CheckBeats) begin
      assert (!wvalid || slot_count_q != '0);
      assert (!wvalid || wlast == (w_beat_q == slot_len_q[slot_head_q]));
      assert (w_wait_q < WaitW'(WaitLimit));
      assert (!w_stall_q || (wvalid && wlast == wlast_q));
      cover (wr_pend_q == WrPendW'(MaxWritesOutstanding) && b_take && axi_bresp_i != 2'b00);
    end
  end

  // Induction lemmas of the W stream. The burst order FIFO holds the bursts
  // the port has not finished, less one whose last beat waits in the W
  // register, and the W engine stands one beat ahead of the port while a beat
  // waits there.
  logic [SlotW-1:0] order_slot;
  logic [AxiLenW-1:0] engine_beat;
  logic order_ok;

  always_comb begin
    order_slot  = slot_head_q + SlotW'(wvalid && wlast);
    engine_beat = (wvalid && wlast) ? '0 : w_beat_q + AxiLenW'(wvalid);
    order_ok    = 1'b1;
    for (int i = 0; i < MaxWritesOutstanding; i++) begin
      if (i < int'(u_dma.u_wr.u_w_order.count_q)) begin
        order_ok &= (AxiLenW'(u_dma.u_wr.u_w_order.mem_q[u_dma.u_wr.u_w_order.rd_ptr_q+SlotW'(i)][BurstLenW-1:0])
                     == slot_len_q[order_slot+SlotW'(i)]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_q && CheckBeats) begin
      assert (order_ok);
      assert (slot_tail_q == slot_head_q + SlotW'(slot_count_q));
      assert (slot_count_q == '0 ? w_beat_q == '0 : w_beat_q <= slot_len_q[slot_head_q]);
      assert (slot_count_q == WrPendW'(u_dma.u_wr.u_w_order.count_q) + WrPendW'(wvalid && wlast));
      assert (AxiLenW'(u_dma.u_wr.w_beat_q) == engine_beat);
      assert (u_dma.u_wr.u_w_order.count_q == '0 ? engine_beat == '0 :
              engine_beat <= slot_len_q[order_slot]);
      assert (u_dma.u_wr.u_w_order.count_q <= 4'd8);
      assert (u_dma.u_wr.u_w_order.wr_ptr_q == u_dma.u_wr.u_w_order.rd_ptr_q +
              SlotW'(u_dma.u_wr.u_w_order.count_q));
      assert (wr_pend_q == slot_count_q + b_owed_q);
      assert (wr_pend_q <= WrPendW'(MaxWritesOutstanding) && b_owed_q <= wr_pend_q);
      assert (u_dma.u_wr.pend_q <= WrPendW'(MaxWritesOutstanding));
      assert (WrPendW'(u_dma.u_wr.pend_q) == wr_pend_q + WrPendW'(awvalid) +
              WrPendW'(u_dma.u_wr.b_valid_q));
    end
  end

endmodule
