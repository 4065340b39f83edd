// DMA unit testbench
`include "uv_assert.svh"

module tb_dma;
  import uv_pkg::*;

  localparam longint unsigned CycleLimit = 4_000_000;
  localparam int unsigned PhaseLimit = 600_000;

  // Memory map of the test
  localparam logic [AddrW-1:0] RdBase = 48'h0000_1000_0000;
  localparam int unsigned RdBeats = 8192;
  localparam logic [AddrW-1:0] WrBase = 48'h0000_2000_0000;
  localparam logic [AddrW-1:0] WrClientSpan = 48'h10_0000;

  // Read clients that take every beat at once, as their units do
  localparam logic [NumRdClients-1:0] RdTakesAll =
      (NumRdClients'(1) << RdCmd) | (NumRdClients'(1) << RdTraceback);

  // Read clients that may ask for a burst highest address first
  localparam logic [NumRdClients-1:0] RdDown =
      (NumRdClients'(1) << RdStreamA) | (NumRdClients'(1) << RdStreamB);
  localparam int unsigned PageBeats = PageBytes / BeatBytes;

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] data_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    bit          down;
    bit          ar_seen;
    bit          burst_err;
  } rd_burst_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
  } rd_plan_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
    data_t       data[BurstMax];
    bit          aw_seen;
    bit          burst_err;
  } wr_burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  // DUT ports
  logic          [NumRdClients-1:0] rd_req_valid;
  logic          [NumRdClients-1:0] rd_req_ready;
  uv_dma_req_t   [NumRdClients-1:0] rd_req;
  logic          [NumRdClients-1:0] rd_req_down;
  logic          [NumRdClients-1:0] rd_data_valid;
  logic          [NumRdClients-1:0] rd_data_ready;
  uv_dma_rdata_t [NumRdClients-1:0] rd_data;
  logic          [NumWrClients-1:0] wr_req_valid;
  logic          [NumWrClients-1:0] wr_req_ready;
  uv_dma_req_t   [NumWrClients-1:0] wr_req;
  logic          [NumWrClients-1:0] wr_data_valid;
  logic          [NumWrClients-1:0] wr_data_ready;
  uv_dma_wdata_t [NumWrClients-1:0] wr_data;
  logic          [NumWrClients-1:0] wr_resp_valid;
  logic          [NumWrClients-1:0] wr_resp_ready;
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
  logic                             awready;
  logic          [       DataW-1:0] wdata;
  logic          [       StrbW-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             wready;
  logic          [      AxiIdW-1:0] bid;
  logic          [             1:0] bresp;
  logic                             bvalid;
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
  logic                             arready;
  logic          [      AxiIdW-1:0] rid;
  logic          [       DataW-1:0] rdata;
  logic          [             1:0] rresp;
  logic                             rlast;
  logic                             rvalid;
  logic                             rready;

  uv_dma u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_req_down_i  (rd_req_down),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .rd_data_o      (rd_data),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_ready_i(wr_resp_ready),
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
      .axi_awready_i  (awready),
      .axi_wdata_o    (wdata),
      .axi_wstrb_o    (wstrb),
      .axi_wlast_o    (wlast),
      .axi_wvalid_o   (wvalid),
      .axi_wready_i   (wready),
      .axi_bid_i      (bid),
      .axi_bresp_i    (bresp),
      .axi_bvalid_i   (bvalid),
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
      .axi_arready_i  (arready),
      .axi_rid_i      (rid),
      .axi_rdata_i    (rdata),
      .axi_rresp_i    (rresp),
      .axi_rlast_i    (rlast),
      .axi_rvalid_i   (rvalid),
      .axi_rready_o   (rready)
  );

  uv_axi_mem #(
      .IdW      (AxiIdW),
      .AddrW    (AddrW),
      .DataW    (DataW),
      .MaxReads (MaxReadsOutstanding),
      .MaxWrites(MaxWritesOutstanding)
  ) u_mem (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axi_awid_i   (awid),
      .axi_awaddr_i (awaddr),
      .axi_awlen_i  (awlen),
      .axi_awsize_i (awsize),
      .axi_awburst_i(awburst),
      .axi_awlock_i (awlock),
      .axi_awcache_i(awcache),
      .axi_awprot_i (awprot),
      .axi_awqos_i  (awqos),
      .axi_awvalid_i(awvalid),
      .axi_awready_o(awready),
      .axi_wdata_i  (wdata),
      .axi_wstrb_i  (wstrb),
      .axi_wlast_i  (wlast),
      .axi_wvalid_i (wvalid),
      .axi_wready_o (wready),
      .axi_bid_o    (bid),
      .axi_bresp_o  (bresp),
      .axi_bvalid_o (bvalid),
      .axi_bready_i (bready),
      .axi_arid_i   (arid),
      .axi_araddr_i (araddr),
      .axi_arlen_i  (arlen),
      .axi_arsize_i (arsize),
      .axi_arburst_i(arburst),
      .axi_arlock_i (arlock),
      .axi_arcache_i(arcache),
      .axi_arprot_i (arprot),
      .axi_arqos_i  (arqos),
      .axi_arvalid_i(arvalid),
      .axi_arready_o(arready),
      .axi_rid_o    (rid),
      .axi_rdata_o  (rdata),
      .axi_rresp_o  (rresp),
      .axi_rlast_o  (rlast),
      .axi_rvalid_o (rvalid),
      .axi_rready_i (rready)
  );

  // Test settings, written by the sequence at the bottom
  int unsigned rd_left               [NumRdClients];
  int unsigned rd_req_pct            [NumRdClients];
  int unsigned rd_ready_pct          [NumRdClients];
  int unsigned rd_len_max            [NumRdClients];
  bit          rd_stream             [NumRdClients];
  bit          rd_stream_down        [NumRdClients];
  bit          rd_sequences          [NumRdClients];
  int unsigned rd_down_pct           [NumRdClients];
  bit          rd_hold               [NumRdClients];
  int unsigned wr_left               [NumWrClients];
  int unsigned wr_data_pct           [NumWrClients];
  int unsigned wr_req_pct            [NumWrClients];
  int unsigned wr_resp_pct           [NumWrClients];
  bit          wr_hold_req           [NumWrClients];
  bit          wr_hold_resp          [NumWrClients];
  bit          wr_full_bursts        [NumWrClients];

  // Error injection as the scoreboard sees it
  addr_t       err_lo                [           $];
  addr_t       err_hi                [           $];
  bit          err_write             [           $];
  bit          rd_err_number         [int unsigned];
  bit          wr_err_number         [int unsigned];

  // Scoreboard state
  rd_burst_t   rd_exp                [NumRdClients] [$];
  rd_plan_t    rd_plan               [NumRdClients] [$];
  addr_t       rd_order              [NumRdClients] [$];
  int unsigned seq_count = 0;
  int unsigned seq_one_beat = 0;
  int unsigned seq_straddle = 0;
  int unsigned seq_multi_burst = 0;
  wr_burst_t   wr_gen                [NumWrClients];
  bit          wr_gen_busy           [NumWrClients];
  bit          wr_gen_queued         [NumWrClients];
  int unsigned wr_gen_beat           [NumWrClients];
  wr_burst_t   wr_pending            [NumWrClients] [$];
  wr_burst_t   wr_exp                [NumWrClients] [$];
  wr_burst_t   w_order               [           $];
  int unsigned w_beat;
  addr_t       wr_ptr                [NumWrClients];
  int unsigned rd_stream_next        [NumRdClients];

  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;
  int unsigned rd_beats_seen         [NumRdClients];
  int unsigned aw_seen               [NumWrClients];
  int unsigned rd_err_beats_seen = 0;
  int unsigned wr_resps_seen         [NumWrClients];
  int unsigned wr_err_resps_seen = 0;
  int unsigned reads_out = 0;
  int unsigned writes_out = 0;
  int unsigned reads_out_max = 0;
  int unsigned writes_out_max = 0;
  int unsigned wr_staged             [NumWrClients];
  bit          rready_seen;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] FAIL: %s", cycle, msg);
    end
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Known contents of the read area
  function automatic data_t pattern(addr_t addr);
    return {addr ^ 48'hA5A5_5A5A_C3C3, 16'hBEEF ^ addr[19:4], ~addr, addr[15:0] ^ 16'h1234};
  endfunction

  function automatic data_t random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic bit in_error_range(bit write, addr_t lo, addr_t hi);
    foreach (err_lo[i]) begin
      if (err_write[i] == write && lo < err_hi[i] && err_lo[i] < hi) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Read clients: random bursts inside the read area, or a stream of 4-beat bursts
  for (genvar k = 0; k < NumRdClients; k++) begin : gen_rd_client
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_req_valid[k]  <= 1'b0;
        rd_req[k]        <= '0;
        rd_req_down[k]   <= 1'b0;
        rd_data_ready[k] <= 1'b0;
        rd_exp[k].delete();
        rd_plan[k].delete();
        rd_order[k].delete();
      end else begin
        if (rd_req_valid[k] && rd_req_ready[k]) begin
          rd_exp[k].push_back('{addr: rd_req[k].addr, len: int'(rd_req[k].len), beat: 0,
                              down: rd_req_down[k], ar_seen: 0, burst_err: 0});
        end
        if (rd_sequences[k] && rd_plan[k].size() == 0 && rd_left[k] != 0) begin
          plan_sequence(k);
          rd_left[k]--;
        end
        if (!rd_req_valid[k] || rd_req_ready[k]) begin
          if (rd_sequences[k]) begin
            if (rd_plan[k].size() != 0 && chance(rd_req_pct[k])) begin
              rd_plan_t b;
              b = rd_plan[k].pop_front();
              rd_req_valid[k] <= 1'b1;
              rd_req[k] <= '{addr: b.addr, len: BurstLenW'(b.len)};
              rd_req_down[k] <= 1'b1;
            end else begin
              rd_req_valid[k] <= 1'b0;
            end
          end else if (rd_left[k] != 0 && chance(rd_req_pct[k])) begin
            int unsigned start;
            int unsigned len;
            if (rd_stream[k] && rd_stream_down[k]) begin
              start = (rd_stream_next[k] + RdBeats - 4) % RdBeats;
              len = 3;
              rd_stream_next[k] = start;
            end else if (rd_stream[k]) begin
              start = rd_stream_next[k];
              len = 3;
              rd_stream_next[k] = (start + 4) % RdBeats;
            end else begin
              start = $urandom_range(RdBeats - 1);
              len   = $urandom_range(rd_len_max[k] - 1);
              if (start % 256 + len > 255) begin
                len = 255 - start % 256;
              end
            end
            rd_req_valid[k] <= 1'b1;
            rd_req[k] <= '{addr: RdBase + addr_t'(start) * BeatBytes, len: BurstLenW'(len)};
            rd_req_down[k] <= rd_stream_down[k] || (RdDown[k] && chance(rd_down_pct[k]));
            rd_left[k]--;
          end else begin
            rd_req_valid[k] <= 1'b0;
          end
        end

        if (rd_data_valid[k] && rd_data_ready[k]) begin
          check_read_beat(k, rd_data[k]);
        end
        rd_data_ready[k] <= RdTakesAll[k] || (!rd_hold[k] && chance(rd_ready_pct[k]));
      end
    end
  end

  // A sequence read backward, as a reverse-strand reader reads it: split into
  // bursts from its last beat down, each within a 4 KB page. Its beats must
  // arrive from the last beat down, whatever the split.
  function automatic void plan_sequence(int unsigned k);
    int unsigned first;
    int unsigned beats;
    int unsigned top;
    int unsigned bursts = 0;
    int unsigned kind = $urandom_range(3);
    if (kind == 0) begin
      beats = 1;
      first = $urandom_range(RdBeats - 1);
    end else if (kind == 1) begin
      // Straddles a page boundary by at least one beat on each side
      beats = $urandom_range(40, 2);
      first = PageBeats * $urandom_range(RdBeats / PageBeats - 1, 1) - $urandom_range(beats - 1, 1);
    end else begin
      beats = $urandom_range(48, 1);
      first = $urandom_range(RdBeats - beats);
    end
    seq_count++;
    seq_one_beat += (beats == 1);
    seq_straddle += (first / PageBeats != (first + beats - 1) / PageBeats);
    for (int i = int'(first + beats) - 1; i >= int'(first); i--) begin
      rd_order[k].push_back(RdBase + addr_t'(i) * BeatBytes);
    end
    top = first + beats - 1;
    while (1) begin
      int unsigned size = $urandom_range(BurstMax, 1);
      if (size > top - first + 1) begin
        size = top - first + 1;
      end
      if (size > top % PageBeats + 1) begin
        size = top % PageBeats + 1;
      end
      rd_plan[k].push_back('{addr: RdBase + addr_t'(top - size + 1) * BeatBytes, len: size - 1});
      bursts++;
      if (top - size + 1 == first) begin
        break;
      end
      top -= size;
    end
    seq_multi_burst += (bursts > 1);
  endfunction

  function automatic void check_read_beat(int unsigned k, uv_dma_rdata_t beat);
    addr_t addr;
    bit    err;
    rd_beats_seen[k]++;
    if (rd_exp[k].size() == 0) begin
      fail($sformatf("read client %0d got a beat with nothing outstanding", k));
      return;
    end
    if (!rd_exp[k][0].ar_seen) begin
      fail($sformatf("read client %0d got a beat before its AR", k));
    end
    if (rd_exp[k][0].down) begin
      addr = rd_exp[k][0].addr + addr_t'(rd_exp[k][0].len - rd_exp[k][0].beat) * BeatBytes;
    end else begin
      addr = rd_exp[k][0].addr + addr_t'(rd_exp[k][0].beat) * BeatBytes;
    end
    if (rd_sequences[k]) begin
      if (rd_order[k].size() == 0) begin
        fail($sformatf("read client %0d got a beat past its sequences", k));
      end else begin
        addr_t want = rd_order[k].pop_front();
        if (addr != want) begin
          fail($sformatf("read client %0d: beat of %h where the sequence has %h", k, addr, want));
        end
        addr = want;
      end
    end
    err = rd_exp[k][0].burst_err || in_error_range(1'b0, addr, addr + addr_t'(BeatBytes));
    if (beat.err != err) begin
      fail($sformatf("read client %0d at %h: err %0d, expected %0d", k, addr, beat.err, err));
    end
    if (!err && beat.data != pattern(addr)) begin
      fail($sformatf(
           "read client %0d at %h: data %h, expected %h", k, addr, beat.data, pattern(addr)));
    end
    if (beat.last != (rd_exp[k][0].beat == rd_exp[k][0].len)) begin
      fail($sformatf(
           "read client %0d at %h: last %0d on beat %0d of %0d",
           k,
           addr,
           beat.last,
           rd_exp[k][0].beat,
           rd_exp[k][0].len + 1
           ));
    end
    if (err) begin
      rd_err_beats_seen++;
    end
    if (rd_exp[k][0].beat == rd_exp[k][0].len) begin
      void'(rd_exp[k].pop_front());
    end else begin
      rd_exp[k][0].beat++;
    end
  endfunction

  // Write clients: data first, the request with the last beat or later
  function automatic wr_burst_t new_write(int unsigned k);
    wr_burst_t   b;
    int unsigned len = wr_full_bursts[k] ? BurstMax - 1 : $urandom_range(BurstMax - 1);
    addr_t       addr = wr_ptr[k] + addr_t'($urandom_range(2)) * BeatBytes;
    if (int'(addr[11:4]) + len > 255) begin
      addr = {addr[AddrW-1:12], 12'h000} + 48'h1000;
    end
    b.addr = addr;
    b.len = len;
    b.aw_seen = 1'b0;
    b.burst_err = 1'b0;
    for (int unsigned i = 0; i < BurstMax; i++) begin
      b.data[i] = random_word();
    end
    wr_ptr[k] = addr + (addr_t'(len) + 1'b1) * addr_t'(BeatBytes);
    return b;
  endfunction

  for (genvar k = 0; k < NumWrClients; k++) begin : gen_wr_client
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_data_valid[k] <= 1'b0;
        wr_data[k]       <= '0;
        wr_req_valid[k]  <= 1'b0;
        wr_req[k]        <= '0;
        wr_resp_ready[k] <= 1'b0;
        wr_gen_busy[k] = 1'b0;
        wr_staged[k]   = 0;
        wr_pending[k].delete();
        wr_exp[k].delete();
      end else begin
        // Data
        if (wr_data_valid[k] && wr_data_ready[k]) begin
          wr_staged[k]++;
          if (wr_gen_beat[k] == wr_gen[k].len) begin
            if (!wr_gen_queued[k]) begin
              wr_pending[k].push_back(wr_gen[k]);
            end
            wr_gen_busy[k] = 1'b0;
          end else begin
            wr_gen_beat[k]++;
          end
        end
        if (!wr_data_valid[k] || wr_data_ready[k]) begin
          if (!wr_gen_busy[k] && wr_left[k] != 0) begin
            wr_gen[k] = new_write(k);
            wr_gen_busy[k] = 1'b1;
            wr_gen_queued[k] = 1'b0;
            wr_gen_beat[k] = 0;
            wr_left[k]--;
          end
          if (wr_gen_busy[k] && chance(wr_data_pct[k])) begin
            wr_data_valid[k] <= 1'b1;
            wr_data[k] <= '{
                data: wr_gen[k].data[wr_gen_beat[k]],
                last: wr_gen_beat[k] == wr_gen[k].len
            };
            // Sometimes the request goes out with the last beat
            if (wr_gen_beat[k] == wr_gen[k].len && chance(50)) begin
              wr_pending[k].push_back(wr_gen[k]);
              wr_gen_queued[k] = 1'b1;
            end
          end else begin
            wr_data_valid[k] <= 1'b0;
          end
        end

        // Requests
        if (wr_req_valid[k] && wr_req_ready[k]) begin
          wr_staged[k] -= wr_pending[k][0].len + 1;
          wr_exp[k].push_back(wr_pending[k].pop_front());
        end
        if (!wr_req_valid[k] || wr_req_ready[k]) begin
          if (wr_pending[k].size() != 0 && !wr_hold_req[k] && chance(wr_req_pct[k])) begin
            wr_req_valid[k] <= 1'b1;
            wr_req[k] <= '{addr: wr_pending[k][0].addr, len: BurstLenW'(wr_pending[k][0].len)};
          end else begin
            wr_req_valid[k] <= 1'b0;
          end
        end

        // Responses
        if (wr_resp_valid[k] && wr_resp_ready[k]) begin
          check_write_resp(k, wr_resp[k]);
        end
        wr_resp_ready[k] <= !wr_hold_resp[k] && chance(wr_resp_pct[k]);
      end
    end
  end

  function automatic void check_write_resp(int unsigned k, uv_dma_wresp_t resp);
    wr_burst_t b;
    bit        err;
    wr_resps_seen[k]++;
    if (wr_exp[k].size() == 0) begin
      fail($sformatf("write client %0d got a response with nothing outstanding", k));
      return;
    end
    b = wr_exp[k].pop_front();
    if (!b.aw_seen) begin
      fail($sformatf("write client %0d got a response before its AW", k));
    end
    err = b.burst_err ||
        in_error_range(1'b1, b.addr, b.addr + (addr_t'(b.len) + 1'b1) * addr_t'(BeatBytes));
    if (resp.err != err) begin
      fail($sformatf("write client %0d at %h: err %0d, expected %0d", k, b.addr, resp.err, err));
    end
    if (err) begin
      wr_err_resps_seen++;
    end
    // An errored burst must leave memory untouched
    for (int unsigned i = 0; i <= b.len; i++) begin
      addr_t a = b.addr + addr_t'(i) * BeatBytes;
      if (err) begin
        for (int unsigned j = 0; j < BeatBytes; j++) begin
          if (u_mem.is_written(a + addr_t'(j))) begin
            fail($sformatf("write client %0d: errored burst wrote %h", k, a + addr_t'(j)));
          end
        end
      end else if (u_mem.read_word(a) != b.data[i]) begin
        fail($sformatf(
             "write client %0d at %h: memory %h, expected %h", k, a, u_mem.read_word(a), b.data[i]
             ));
      end
    end
  endfunction

  // AXI monitor: address phases against client requests, W data, outstanding counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_order.delete();
      w_beat = 0;
      rready_seen = 1'b0;
      reads_out = 0;
      writes_out = 0;
    end else begin
      cycle_checks();
      if (arvalid && arready) begin
        monitor_ar();
      end
      if (awvalid && awready) begin
        monitor_aw();
      end
      if (wvalid && wready) begin
        monitor_w();
      end
      if (rvalid && rready && rlast) begin
        reads_out--;
      end
      if (bvalid && bready) begin
        writes_out--;
      end
      if (arvalid && arready) begin
        reads_out++;
      end
      if (awvalid && awready) begin
        writes_out++;
      end
      if (reads_out > MaxReadsOutstanding) begin
        fail($sformatf("%0d reads outstanding", reads_out));
      end
      if (writes_out > MaxWritesOutstanding) begin
        fail($sformatf("%0d writes outstanding", writes_out));
      end
      if (reads_out > reads_out_max) begin
        reads_out_max = reads_out;
      end
      if (writes_out > writes_out_max) begin
        writes_out_max = writes_out;
      end
    end
  end

  function automatic void cycle_checks();
    // RREADY and BREADY stay high from the second cycle after reset
    if (rready_seen && (!rready || !bready)) begin
      fail("RREADY or BREADY dropped");
    end
    rready_seen = rready && bready;
    // A burst's W beats follow each other without a gap
    if (w_beat != 0 && !wvalid) begin
      fail("W valid dropped inside a burst");
    end
  endfunction

  function automatic void monitor_ar();
    int unsigned k = int'(arid);
    ar_count++;
    if (k >= NumRdClients) begin
      fail($sformatf("AR with ID %0d", k));
      return;
    end
    if (arsize != 3'd4 || arburst != 2'b01 || arcache != 4'b0011 || arlock || arprot != 0 ||
        arqos != 0) begin
      fail("AR attributes");
    end
    for (int i = 0; i < rd_exp[k].size(); i++) begin
      if (!rd_exp[k][i].ar_seen) begin
        if (rd_exp[k][i].addr != araddr || rd_exp[k][i].len != int'(arlen)) begin
          fail($sformatf(
               "AR for client %0d: %h/%0d, expected %h/%0d",
               k,
               araddr,
               arlen,
               rd_exp[k][i].addr,
               rd_exp[k][i].len
               ));
        end
        rd_exp[k][i].ar_seen   = 1'b1;
        rd_exp[k][i].burst_err = rd_err_number.exists(ar_count - 1);
        return;
      end
    end
    fail($sformatf("AR for client %0d without a request", k));
  endfunction

  function automatic void monitor_aw();
    int unsigned k = int'(awid);
    aw_count++;
    if (k >= NumWrClients) begin
      fail($sformatf("AW with ID %0d", k));
      return;
    end
    aw_seen[k]++;
    if (awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011 || awlock || awprot != 0 ||
        awqos != 0) begin
      fail("AW attributes");
    end
    for (int i = 0; i < wr_exp[k].size(); i++) begin
      if (!wr_exp[k][i].aw_seen) begin
        if (wr_exp[k][i].addr != awaddr || wr_exp[k][i].len != int'(awlen)) begin
          fail($sformatf(
               "AW for client %0d: %h/%0d, expected %h/%0d",
               k,
               awaddr,
               awlen,
               wr_exp[k][i].addr,
               wr_exp[k][i].len
               ));
        end
        wr_exp[k][i].aw_seen   = 1'b1;
        wr_exp[k][i].burst_err = wr_err_number.exists(aw_count - 1);
        w_order.push_back(wr_exp[k][i]);
        return;
      end
    end
    fail($sformatf("AW for client %0d without a request", k));
  endfunction

  function automatic void monitor_w();
    if (w_order.size() == 0) begin
      fail("W beat before its AW");
      return;
    end
    if (wstrb != '1) begin
      fail("WSTRB not all ones");
    end
    if (wdata != w_order[0].data[w_beat]) begin
      fail($sformatf(
           "W beat %0d of burst at %h: %h, expected %h",
           w_beat,
           w_order[0].addr,
           wdata,
           w_order[0].data[w_beat]
           ));
    end
    if (wlast != (w_beat == w_order[0].len)) begin
      fail($sformatf("WLAST %0d on beat %0d of %0d", wlast, w_beat, w_order[0].len + 1));
    end
    if (w_beat == w_order[0].len) begin
      void'(w_order.pop_front());
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endfunction

  // Idle means nothing owed to any client and nothing staged. Checked between
  // edges, when the scoreboard has seen every handshake of the last edge.
  always @(negedge clk) begin
    if (rst_n && idle) begin
      for (int unsigned k = 0; k < NumRdClients; k++) begin
        if (rd_exp[k].size() != 0) begin
          fail($sformatf("idle with read client %0d owed data", k));
        end
      end
      for (int unsigned k = 0; k < NumWrClients; k++) begin
        if (wr_exp[k].size() != 0 || wr_staged[k] != 0) begin
          fail($sformatf("idle with write client %0d staged or owed a response", k));
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) begin
      $display("dma: watchdog at cycle %0d", cycle);
      $fatal(1, "dma: cycle limit reached");
    end
  end

  // Phase helpers
  function automatic void set_clients(int unsigned rd_bursts, int unsigned wr_bursts,
                                      int unsigned req_pct, int unsigned ready_pct);
    for (int unsigned k = 0; k < NumRdClients; k++) begin
      rd_left[k] = rd_bursts;
      rd_req_pct[k] = req_pct;
      rd_ready_pct[k] = ready_pct;
      rd_len_max[k] = BurstMax;
      rd_stream[k] = 1'b0;
      rd_stream_down[k] = 1'b0;
      rd_sequences[k] = 1'b0;
      rd_down_pct[k] = 50;
      rd_hold[k] = 1'b0;
    end
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      wr_left[k] = wr_bursts;
      wr_data_pct[k] = ready_pct;
      wr_req_pct[k] = req_pct;
      wr_resp_pct[k] = ready_pct;
      wr_hold_req[k] = 1'b0;
      wr_hold_resp[k] = 1'b0;
      wr_full_bursts[k] = 1'b0;
    end
  endfunction

  function automatic bit all_done();
    bit done = idle && (u_mem.reads_in_flight() == 0) && (u_mem.writes_in_flight() == 0);
    for (int unsigned k = 0; k < NumRdClients; k++) begin
      done &= (rd_left[k] == 0) && !rd_req_valid[k] && (rd_exp[k].size() == 0) &&
          (rd_plan[k].size() == 0) && (rd_order[k].size() == 0);
    end
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      done &= (wr_left[k] == 0) && !wr_gen_busy[k] && (wr_pending[k].size() == 0) &&
          (wr_exp[k].size() == 0);
    end
    return done;
  endfunction

  // Error ranges and numbered error bursts for the phases that inject errors
  function automatic void inject_errors();
    u_mem.clear_errors();
    err_lo.delete();
    err_hi.delete();
    err_write.delete();
    rd_err_number.delete();
    wr_err_number.delete();
    add_range(1'b0, RdBase + 48'h3000, RdBase + 48'h3100, RespSlverr);
    add_range(1'b0, RdBase + 48'h9800, RdBase + 48'h9a00, RespDecerr);
    add_range(1'b0, RdBase + 48'h1_4010, RdBase + 48'h1_4020, RespSlverr);
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      addr_t base = WrBase + addr_t'(k) * WrClientSpan;
      add_range(1'b1, base + 48'h1800, base + 48'h1900, RespSlverr);
      add_range(1'b1, base + 48'h5000, base + 48'h5040, RespDecerr);
    end
    for (int unsigned i = 0; i < 40; i++) begin
      int unsigned rd_number = u_mem.rd_bursts + 7 + 61 * i;
      int unsigned wr_number = u_mem.wr_bursts + 5 + 37 * i;
      logic [1:0] resp = (i % 2 != 0) ? RespDecerr : RespSlverr;
      u_mem.add_error_burst(1'b0, rd_number, resp);
      u_mem.add_error_burst(1'b1, wr_number, resp);
      rd_err_number[rd_number] = 1'b1;
      wr_err_number[wr_number] = 1'b1;
    end
  endfunction

  function automatic void add_range(bit write, addr_t lo, addr_t hi, logic [1:0] resp);
    u_mem.add_error_range(write, lo, hi, resp);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
    err_write.push_back(write);
  endfunction

  function automatic void no_errors();
    u_mem.clear_errors();
    err_lo.delete();
    err_hi.delete();
    err_write.delete();
    rd_err_number.delete();
    wr_err_number.delete();
  endfunction

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_done(string name, output bit timed_out);
    int unsigned waited = 0;
    timed_out = 1'b0;
    while (!all_done()) begin
      @(posedge clk);
      waited++;
      if (waited > PhaseLimit) begin
        fail($sformatf("%s: not finished after %0d cycles", name, PhaseLimit));
        timed_out = 1'b1;
        return;
      end
    end
  endtask

  task automatic finish_phase(string name, int unsigned errors_before);
    if (ar_count != u_mem.rd_bursts || aw_count != u_mem.wr_bursts) begin
      fail($sformatf("%s: burst counts differ from the memory's", name));
    end
    if (errors == errors_before) begin
      passed++;
      $display("%s: pass (reads outstanding max %0d, writes outstanding max %0d)", name,
               reads_out_max, writes_out_max);
    end else begin
      failed++;
      $display("%s: FAIL (%0d errors)", name, errors - errors_before);
    end
  endtask

  function automatic int unsigned read_beats_total();
    int unsigned total = 0;
    for (int unsigned k = 0; k < NumRdClients; k++) begin
      total += rd_beats_seen[k];
    end
    return total;
  endfunction

  function automatic int unsigned write_resps_total();
    int unsigned total = 0;
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      total += wr_resps_seen[k];
    end
    return total;
  endfunction

  task automatic run_random(string name, int unsigned rd_bursts, int unsigned wr_bursts,
                            int unsigned req_pct, int unsigned ready_pct, bit with_errors,
                            bit expect_limits);
    int unsigned errors_before = errors;
    int unsigned overtakes_before = u_mem.rd_overtakes + u_mem.b_overtakes;
    int unsigned interleaves_before = u_mem.rd_interleaves;
    int unsigned rd_beats_before = read_beats_total();
    int unsigned wr_resps_before = write_resps_total();
    int unsigned rd_err_before = rd_err_beats_seen;
    int unsigned wr_err_before = wr_err_resps_seen;
    int unsigned wr_resps;
    bit timed_out;
    reads_out_max  = 0;
    writes_out_max = 0;
    if (with_errors) begin
      inject_errors();
    end else begin
      no_errors();
    end
    set_clients(rd_bursts, wr_bursts, req_pct, ready_pct);
    wait_done(name, timed_out);
    wr_resps = write_resps_total() - wr_resps_before;
    if (wr_resps != NumWrClients * wr_bursts) begin
      fail($sformatf(
           "%s: %0d write responses, expected %0d", name, wr_resps, NumWrClients * wr_bursts));
    end
    // The run must have reached the limits and delivered injected errors
    if (expect_limits &&
        (reads_out_max != MaxReadsOutstanding || writes_out_max != MaxWritesOutstanding)) begin
      fail($sformatf("%s: outstanding limits not reached", name));
    end
    if (with_errors && (rd_err_beats_seen == rd_err_before || wr_err_resps_seen == wr_err_before))
    begin
      fail($sformatf("%s: no injected error reached a client", name));
    end
    if (u_mem.reorder && u_mem.rd_lat_max > 10 &&
        (u_mem.rd_overtakes + u_mem.b_overtakes == overtakes_before ||
         u_mem.rd_interleaves == interleaves_before)) begin
      fail($sformatf("%s: the memory neither reordered nor interleaved", name));
    end
    $display("%s: %0d read beats, %0d write bursts, %0d read error beats, %0d write errors", name,
             read_beats_total() - rd_beats_before, wr_resps, rd_err_beats_seen - rd_err_before,
             wr_err_resps_seen - wr_err_before);
    $display("%s: %0d overtakes, %0d interleaved beats", name,
             u_mem.rd_overtakes + u_mem.b_overtakes - overtakes_before,
             u_mem.rd_interleaves - interleaves_before);
    finish_phase(name, errors_before);
  endtask

  // One client streaming 4-beat bursts against a fixed latency
  task automatic run_throughput(string name, int unsigned client, int unsigned bursts, bit down,
                                real min_rate);
    int unsigned errors_before = errors;
    longint unsigned start_cycle = 0;
    longint unsigned end_cycle = 0;
    int unsigned first_beats;
    int unsigned skip = 64;
    real rate;
    bit timed_out;
    reads_out_max  = 0;
    writes_out_max = 0;
    no_errors();
    u_mem.set_read_latency(200, 200);
    u_mem.set_stalls(0, 0, 0, 0, 0);
    set_clients(0, 0, 100, 100);
    rd_stream[client] = 1'b1;
    rd_stream_down[client] = down;
    rd_left[client] = bursts;
    first_beats = rd_beats_seen[client];
    while (rd_beats_seen[client] < first_beats + skip) begin
      @(posedge clk);
    end
    start_cycle = cycle;
    while (rd_beats_seen[client] < first_beats + 4 * bursts - skip) begin
      @(posedge clk);
    end
    end_cycle = cycle;
    rate = real'(4 * bursts - 2 * skip) / real'(end_cycle - start_cycle);
    wait_done(name, timed_out);
    $display("%s: %0.3f beats per cycle with 200 cycles of read latency", name, rate);
    if (rate < min_rate) begin
      fail($sformatf("%s: %0.3f beats per cycle, need %0.3f", name, rate, min_rate));
    end
    finish_phase(name, errors_before);
  endtask

  // Streams A and B read sequences backward in descending bursts while the
  // other clients run random traffic. Every kind of sequence must have come up.
  task automatic run_sequences(string name, int unsigned sequences, int unsigned ready_pct,
                               bit with_errors);
    int unsigned errors_before = errors;
    int unsigned count_before = seq_count;
    int unsigned one_beat_before = seq_one_beat;
    int unsigned straddle_before = seq_straddle;
    int unsigned multi_before = seq_multi_burst;
    bit timed_out;
    reads_out_max  = 0;
    writes_out_max = 0;
    if (with_errors) begin
      inject_errors();
    end else begin
      no_errors();
    end
    set_clients(60, 40, 70, ready_pct);
    rd_sequences[RdStreamA] = 1'b1;
    rd_sequences[RdStreamB] = 1'b1;
    rd_left[RdStreamA] = sequences;
    rd_left[RdStreamB] = sequences;
    wait_done(name, timed_out);
    $display(
        "%s: %0d sequences, %0d of one beat, %0d across a 4 KB boundary, %0d of several bursts",
        name, seq_count - count_before, seq_one_beat - one_beat_before,
        seq_straddle - straddle_before, seq_multi_burst - multi_before);
    if (seq_one_beat == one_beat_before || seq_straddle == straddle_before ||
        seq_multi_burst == multi_before) begin
      fail($sformatf("%s: a kind of sequence never came up", name));
    end
    set_clients(0, 0, 0, 0);
    finish_phase(name, errors_before);
  endtask

  // Staging of each write client, in beats, as the architecture sizes it
  function automatic int unsigned staging_beats(int unsigned k);
    return (k == WrSpill) ? 2 * BurstMax : BurstMax;
  endfunction

  // Every write client offers more full bursts than its staging holds while
  // its requests are held back. Each must stage exactly its own share, with
  // no AW issued, and after the release every burst must reach memory whole
  // under its own ID.
  task automatic run_staging(string name);
    int unsigned errors_before = errors;
    int unsigned aw_before[NumWrClients];
    int unsigned resps_before[NumWrClients];
    int unsigned bursts[NumWrClients];
    bit timed_out;
    reads_out_max  = 0;
    writes_out_max = 0;
    no_errors();
    u_mem.set_write_latency(0, 20);
    u_mem.set_stalls(0, 0, 0, 0, 0);
    set_clients(0, 0, 100, 100);
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      aw_before[k] = aw_seen[k];
      resps_before[k] = wr_resps_seen[k];
      bursts[k] = staging_beats(k) / BurstMax + 1;
      wr_full_bursts[k] = 1'b1;
      wr_hold_req[k] = 1'b1;
      wr_left[k] = bursts[k];
    end
    repeat (400) @(posedge clk);
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      if (wr_staged[k] != staging_beats(k)) begin
        fail($sformatf(
             "%s: write client %0d staged %0d beats, expected %0d",
             name,
             k,
             wr_staged[k],
             staging_beats(
                 k
             )
             ));
      end
      if (aw_seen[k] != aw_before[k]) begin
        fail($sformatf("%s: write client %0d issued AW with its requests held", name, k));
      end
    end
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      wr_hold_req[k] = 1'b0;
    end
    wait_done(name, timed_out);
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      if (aw_seen[k] - aw_before[k] != bursts[k] || wr_resps_seen[k] - resps_before[k] != bursts[k])
      begin
        fail($sformatf(
             "%s: write client %0d got %0d AW and %0d responses for %0d bursts",
             name,
             k,
             aw_seen[k] - aw_before[k],
             wr_resps_seen[k] - resps_before[k],
             bursts[k]
             ));
      end
      wr_full_bursts[k] = 1'b0;
    end
    finish_phase(name, errors_before);
  endtask

  initial begin
    bit timed_out;
    for (int unsigned k = 0; k < NumRdClients; k++) begin
      rd_left[k] = 0;
      rd_stream[k] = 1'b0;
      rd_hold[k] = 1'b0;
      rd_stream_next[k] = 0;
      rd_beats_seen[k] = 0;
    end
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      wr_left[k] = 0;
      wr_ptr[k] = WrBase + addr_t'(k) * WrClientSpan;
      wr_resps_seen[k] = 0;
      wr_staged[k] = 0;
      aw_seen[k] = 0;
      wr_full_bursts[k] = 1'b0;
    end
    rready_seen = 1'b0;
    for (int unsigned i = 0; i < RdBeats; i++) begin
      automatic addr_t a = RdBase + addr_t'(i) * BeatBytes;
      u_mem.write_word(a, pattern(a));
    end
    reset_block();

    // Everything random, latency up to 200 cycles, errors on
    u_mem.set_read_latency(0, 200);
    u_mem.set_write_latency(0, 100);
    u_mem.set_stalls(30, 30, 30, 20, 20);
    u_mem.set_ordering(1'b1, 1'b1);
    run_random("random_traffic", 300, 200, 60, 70, 1'b1, 1'b1);

    // Short latency and no stalls, so the data paths run at full rate
    u_mem.set_read_latency(0, 3);
    u_mem.set_write_latency(0, 3);
    u_mem.set_stalls(0, 0, 0, 0, 0);
    run_random("fast_memory", 300, 300, 100, 100, 1'b1, 1'b0);

    // Heavy backpressure everywhere, bursts kept whole and in order
    u_mem.set_read_latency(0, 60);
    u_mem.set_write_latency(0, 60);
    u_mem.set_stalls(70, 70, 70, 60, 60);
    u_mem.set_ordering(1'b0, 1'b0);
    run_random("heavy_backpressure", 120, 80, 40, 25, 1'b1, 1'b0);

    // One client stops taking data; R must keep flowing to the others
    begin
      automatic int unsigned errors_before = errors;
      automatic int unsigned others_before = 0;
      automatic int unsigned others_after = 0;
      reads_out_max  = 0;
      writes_out_max = 0;
      no_errors();
      u_mem.set_read_latency(0, 100);
      u_mem.set_stalls(10, 10, 10, 10, 10);
      u_mem.set_ordering(1'b1, 1'b1);
      set_clients(200, 50, 80, 80);
      rd_hold[RdStreamA] = 1'b1;
      repeat (200) @(posedge clk);
      for (int unsigned k = 0; k < NumRdClients; k++) begin
        others_before += (k == RdStreamA) ? 0 : rd_beats_seen[k];
      end
      repeat (4000) @(posedge clk);
      for (int unsigned k = 0; k < NumRdClients; k++) begin
        others_after += (k == RdStreamA) ? 0 : rd_beats_seen[k];
      end
      if (others_after - others_before < 1000) begin
        fail($sformatf(
             "slow_client: only %0d beats to the other clients", others_after - others_before));
      end
      rd_hold[RdStreamA] = 1'b0;
      wait_done("slow_client", timed_out);
      finish_phase("slow_client", errors_before);
    end

    // A client that holds its responses gets no more bursts than its response
    // FIFO holds, and staged data without its request keeps the DMA busy
    begin
      automatic int unsigned errors_before = errors;
      automatic int unsigned aw_before = aw_seen[WrSpill];
      reads_out_max  = 0;
      writes_out_max = 0;
      no_errors();
      u_mem.set_read_latency(0, 20);
      u_mem.set_write_latency(0, 20);
      u_mem.set_stalls(0, 0, 0, 0, 0);
      set_clients(0, 0, 100, 100);
      wr_left[WrSpill] = 24;
      wr_hold_resp[WrSpill] = 1'b1;
      repeat (2000) @(posedge clk);
      if (aw_seen[WrSpill] - aw_before != MaxWritesOutstanding) begin
        fail($sformatf(
             "write_holds: %0d bursts issued with responses held", aw_seen[WrSpill] - aw_before));
      end
      wr_hold_resp[WrSpill] = 1'b0;
      wait_done("write_holds", timed_out);
      wr_left[WrResult] = 1;
      wr_hold_req[WrResult] = 1'b1;
      repeat (300) @(posedge clk);
      if (wr_staged[WrResult] == 0 || idle) begin
        fail("write_holds: staged data without its request left the DMA idle");
      end
      wr_hold_req[WrResult] = 1'b0;
      wait_done("write_holds", timed_out);
      finish_phase("write_holds", errors_before);
    end

    // Reset with bursts in flight on every channel, then traffic again
    begin
      automatic int unsigned errors_before = errors;
      reads_out_max  = 0;
      writes_out_max = 0;
      u_mem.set_read_latency(0, 200);
      u_mem.set_write_latency(0, 100);
      u_mem.set_stalls(20, 20, 20, 20, 20);
      inject_errors();
      set_clients(1000, 1000, 80, 80);
      repeat (3000) @(posedge clk);
      if (u_mem.reads_in_flight() == 0 || u_mem.writes_in_flight() == 0) begin
        fail("reset_in_flight: nothing in flight before the reset");
      end
      set_clients(0, 0, 0, 0);
      reset_block();
      if (!idle || u_mem.reads_in_flight() != 0 || u_mem.writes_in_flight() != 0) begin
        fail("reset_in_flight: not idle after reset");
      end
      finish_phase("reset_in_flight", errors_before);
    end
    u_mem.set_read_latency(0, 200);
    u_mem.set_stalls(20, 20, 20, 20, 20);
    run_random("after_reset", 100, 60, 60, 70, 1'b1, 1'b1);

    // Sequences read backward, against slow and fast memory
    u_mem.set_read_latency(0, 200);
    u_mem.set_stalls(20, 20, 20, 20, 20);
    u_mem.set_ordering(1'b1, 1'b1);
    run_sequences("reverse_sequences", 200, 70, 1'b1);
    u_mem.set_read_latency(0, 3);
    u_mem.set_stalls(0, 0, 0, 0, 0);
    run_sequences("reverse_sequences_fast", 200, 100, 1'b0);

    // Staging filled to its size on every write client
    run_staging("write_staging");

    // Streaming rates against 200 cycles of read latency
    run_throughput("stream_throughput", RdStreamA, 400, 1'b0, 0.125);
    run_throughput("stream_down_throughput", RdStreamB, 400, 1'b1, 0.125);
    run_throughput("refill_throughput", RdRefill, 600, 1'b0, 0.25);

    $display("dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "dma: %0d failed", failed);
    end
    $finish;
  end

endmodule
