// AXI4 protocol checker, instantiated or bound at a manager port
`include "uv_assert.svh"

module uv_axi_checker #(
    parameter int unsigned IdW = 4,
    parameter int unsigned AddrW = 48,
    parameter int unsigned DataW = 128,
    parameter int unsigned MaxReads = 16,
    parameter int unsigned MaxWrites = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  IdW-1:0] axi_awid_i,
    input logic [AddrW-1:0] axi_awaddr_i,
    input logic [      7:0] axi_awlen_i,
    input logic [      2:0] axi_awsize_i,
    input logic [      1:0] axi_awburst_i,
    input logic             axi_awlock_i,
    input logic [      3:0] axi_awcache_i,
    input logic [      2:0] axi_awprot_i,
    input logic [      3:0] axi_awqos_i,
    input logic             axi_awvalid_i,
    input logic             axi_awready_i,

    input logic [  DataW-1:0] axi_wdata_i,
    input logic [DataW/8-1:0] axi_wstrb_i,
    input logic               axi_wlast_i,
    input logic               axi_wvalid_i,
    input logic               axi_wready_i,

    input logic [IdW-1:0] axi_bid_i,
    input logic [    1:0] axi_bresp_i,
    input logic           axi_bvalid_i,
    input logic           axi_bready_i,

    input logic [  IdW-1:0] axi_arid_i,
    input logic [AddrW-1:0] axi_araddr_i,
    input logic [      7:0] axi_arlen_i,
    input logic [      2:0] axi_arsize_i,
    input logic [      1:0] axi_arburst_i,
    input logic             axi_arlock_i,
    input logic [      3:0] axi_arcache_i,
    input logic [      2:0] axi_arprot_i,
    input logic [      3:0] axi_arqos_i,
    input logic             axi_arvalid_i,
    input logic             axi_arready_i,

    input logic [  IdW-1:0] axi_rid_i,
    input logic [DataW-1:0] axi_rdata_i,
    input logic [      1:0] axi_rresp_i,
    input logic             axi_rlast_i,
    input logic             axi_rvalid_i,
    input logic             axi_rready_i
);

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned MaxSize = $clog2(DataW / 8);

  // Outstanding bursts as seen on this port, for a testbench to read
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int unsigned reads_outstanding_max;
  int unsigned writes_outstanding_max;

  // A legal address phase: no reserved burst type, a size within the bus, WRAP
  // lengths of 2, 4, 8 or 16 beats on an aligned address, and no 4 KB crossing
  function automatic bit addr_legal(logic [AddrW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    longint unsigned first;
    longint unsigned last;
    if (burst == 2'b11 || int'(size) > MaxSize) begin
      return 1'b0;
    end
    if (burst == 2'b10) begin
      return (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15) &&
          ((addr & ((AddrW'(1) << size) - 1'b1)) == '0);
    end
    if (burst == 2'b00) begin
      return len < 8'd16;
    end
    first = longint'(addr) & ~((longint'(1) << size) - 1);
    last  = first + (longint'(len) << size) + (longint'(1) << size) - 1;
    return (first >> 12) == (last >> 12) && (longint'(addr) >> 12) == (last >> 12);
  endfunction

  // Handshakes
  `UV_ASSERT_HANDSHAKE(ArHandshake, axi_arvalid_i, axi_arready_i, {
                       axi_arid_i, axi_araddr_i, axi_arlen_i, axi_arsize_i, axi_arburst_i,
                       axi_arlock_i, axi_arcache_i, axi_arprot_i, axi_arqos_i})
  `UV_ASSERT_HANDSHAKE(AwHandshake, axi_awvalid_i, axi_awready_i, {
                       axi_awid_i, axi_awaddr_i, axi_awlen_i, axi_awsize_i, axi_awburst_i,
                       axi_awlock_i, axi_awcache_i, axi_awprot_i, axi_awqos_i})
  `UV_ASSERT_HANDSHAKE(WHandshake, axi_wvalid_i, axi_wready_i, {axi_wdata_i, axi_wstrb_i,
                                                                axi_wlast_i})
  `UV_ASSERT_HANDSHAKE(RHandshake, axi_rvalid_i, axi_rready_i, {axi_rid_i, axi_rdata_i,
                                                                axi_rresp_i, axi_rlast_i})
  `UV_ASSERT_HANDSHAKE(BHandshake, axi_bvalid_i, axi_bready_i, {axi_bid_i, axi_bresp_i})

  // Address phases
  `UV_ASSERT(ArLegal, axi_arvalid_i |-> addr_legal(axi_araddr_i, axi_arlen_i, axi_arsize_i,
                                                   axi_arburst_i))
  `UV_ASSERT(AwLegal, axi_awvalid_i |-> addr_legal(axi_awaddr_i, axi_awlen_i, axi_awsize_i,
                                                   axi_awburst_i))

  `UV_ASSERT_KNOWN(ArValidKnown, axi_arvalid_i)
  `UV_ASSERT_KNOWN(AwValidKnown, axi_awvalid_i)
  `UV_ASSERT_KNOWN(WValidKnown, axi_wvalid_i)
  `UV_ASSERT_KNOWN(RValidKnown, axi_rvalid_i)
  `UV_ASSERT_KNOWN(BValidKnown, axi_bvalid_i)
  `UV_ASSERT_KNOWN(ArReadyKnown, axi_arready_i)
  `UV_ASSERT_KNOWN(AwReadyKnown, axi_awready_i)
  `UV_ASSERT_KNOWN(WReadyKnown, axi_wready_i)
  `UV_ASSERT_KNOWN(RReadyKnown, axi_rready_i)
  `UV_ASSERT_KNOWN(BReadyKnown, axi_bready_i)

  // Burst bookkeeping
  int unsigned rd_len_q[NumIds][$];
  int unsigned rd_beat[NumIds];
  int unsigned aw_len_q[$];
  logic [IdW-1:0] aw_id_q[$];
  int unsigned w_done_q[$];
  int unsigned w_beat;
  int unsigned b_owed[NumIds];

  // Pair finished W bursts with their AW, in order
  function automatic void match_writes();
    while (aw_len_q.size() != 0 && w_done_q.size() != 0) begin
      if (w_done_q[0] != aw_len_q[0] + 1) begin
        $error("%m: W burst of %0d beats for AWLEN %0d", w_done_q[0], aw_len_q[0]);
      end
      b_owed[aw_id_q[0]]++;
      void'(aw_len_q.pop_front());
      void'(aw_id_q.pop_front());
      void'(w_done_q.pop_front());
    end
  endfunction

  // Responses are checked before the address phases of the same cycle, since a
  // response must follow its address handshake
  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        rd_len_q[i].delete();
        rd_beat[i] = 0;
        b_owed[i]  = 0;
      end
      aw_len_q.delete();
      aw_id_q.delete();
      w_done_q.delete();
      w_beat = 0;
      reads_outstanding = 0;
      writes_outstanding = 0;
    end else begin
      if (axi_rvalid_i && axi_rready_i) begin
        if (rd_len_q[axi_rid_i].size() == 0) begin
          $error("%m: R beat for ID %0d with no read outstanding", axi_rid_i);
        end else begin
          if (axi_rlast_i != (rd_beat[axi_rid_i] == rd_len_q[axi_rid_i][0])) begin
            $error("%m: RLAST %0d on beat %0d of a %0d-beat burst, ID %0d", axi_rlast_i,
                   rd_beat[axi_rid_i], rd_len_q[axi_rid_i][0] + 1, axi_rid_i);
          end
          if (axi_rlast_i || rd_beat[axi_rid_i] == rd_len_q[axi_rid_i][0]) begin
            void'(rd_len_q[axi_rid_i].pop_front());
            rd_beat[axi_rid_i] = 0;
            reads_outstanding--;
          end else begin
            rd_beat[axi_rid_i]++;
          end
        end
      end

      if (axi_bvalid_i && axi_bready_i) begin
        if (b_owed[axi_bid_i] == 0) begin
          $error("%m: B for ID %0d with no completed write burst", axi_bid_i);
        end else begin
          b_owed[axi_bid_i]--;
          writes_outstanding--;
        end
      end

      if (axi_arvalid_i && axi_arready_i) begin
        rd_len_q[axi_arid_i].push_back(int'(axi_arlen_i));
        reads_outstanding++;
        if (reads_outstanding > MaxReads) begin
          $error("%m: %0d reads outstanding, limit %0d", reads_outstanding, MaxReads);
        end
      end

      if (axi_wvalid_i && axi_wready_i) begin
        w_beat++;
        // The AW of this burst may already be known
        if (aw_len_q.size() > w_done_q.size()) begin
          if (axi_wlast_i != (w_beat == aw_len_q[w_done_q.size()] + 1)) begin
            $error("%m: WLAST %0d on beat %0d of a %0d-beat burst", axi_wlast_i, w_beat,
                   aw_len_q[w_done_q.size()] + 1);
          end
        end
        if (axi_wlast_i) begin
          w_done_q.push_back(w_beat);
          w_beat = 0;
        end
      end

      if (axi_awvalid_i && axi_awready_i) begin
        aw_len_q.push_back(int'(axi_awlen_i));
        aw_id_q.push_back(axi_awid_i);
        writes_outstanding++;
        if (writes_outstanding > MaxWrites) begin
          $error("%m: %0d writes outstanding, limit %0d", writes_outstanding, MaxWrites);
        end
      end

      match_writes();

      if (reads_outstanding > reads_outstanding_max) begin
        reads_outstanding_max = reads_outstanding;
      end
      if (writes_outstanding > writes_outstanding_max) begin
        writes_outstanding_max = writes_outstanding;
      end
    end
  end
  // verilator lint_on BLKSEQ

  initial begin
    reads_outstanding_max  = 0;
    writes_outstanding_max = 0;
  end

endmodule
