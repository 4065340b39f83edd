// Traceback engine unit testbench, with the DMA and the AXI memory behind it
`include "uv_assert.svh"

module tb_traceback
  import uv_pkg::*;
  import uv_tb_pkg::*;
  import uv_tb_trace_pkg::*;
#(
    parameter int unsigned Nucleotide = 0
);

  localparam uv_build_e Build = Nucleotide ? BUILD_NUCLEOTIDE : BUILD_PROTEIN;
  localparam int Pes = build_pes(Build);
  localparam int TracePes = TbPes;
  localparam int PageSize = 4096;
  localparam int CycleTarget = 100_000;
  localparam int QuietCycles = 100_000;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam int ClientTbRead = 6;
  localparam int ClientTbWrite = 9;

  typedef logic [AddrW-1:0] addr_t;
  typedef byte unsigned byte_queue_t[$];

  // Strip geometry, direction words and scratch need of the banded pass
  import "DPI-C" function int uv_model_band_strips(
    input int start_row,
    input int start_col,
    input int end_row,
    input int end_col
  );
  import "DPI-C" function void uv_model_band_window(
    input  int start_row,
    input  int start_col,
    input  int end_row,
    input  int end_col,
    input  int strip,
    output int top,
    output int bottom,
    output int first_col,
    output int last_col
  );
  import "DPI-C" function int uv_model_band_strip_word(
    input int start_row,
    input int start_col,
    input int end_row,
    input int end_col,
    input int strip
  );
  import "DPI-C" function int uv_model_band_checkpoint(
    input int start_row,
    input int start_col,
    input int end_row,
    input int end_col,
    input int strip
  );
  import "DPI-C" function int uv_model_band_checkpoints(
    input int start_row,
    input int start_col,
    input int end_row,
    input int end_col
  );
  import "DPI-C" function longint uv_model_scratch_bytes(
    input int seq_len,
    input int checkpoints
  );
  import "DPI-C" function longint uv_model_scratch_need(
    input int handle,
    input int k
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Engine ports
  uv_job_cfg_t job_cfg;
  logic job_stop;
  logic start;
  logic done;
  logic [RingSizeW-1:0] rec_count;
  logic rec_idle;
  logic tb_rd_req_valid;
  logic tb_rd_req_ready;
  uv_dma_req_t tb_rd_req;
  logic tb_rd_data_valid;
  logic tb_rd_data_ready;
  uv_dma_rdata_t tb_rd_data;
  logic tb_wr_req_valid;
  logic tb_wr_req_ready;
  uv_dma_req_t tb_wr_req;
  logic tb_wr_data_valid;
  logic tb_wr_data_ready;
  uv_dma_wdata_t tb_wr_data;
  logic tb_wr_resp_valid;
  logic tb_wr_resp_ready;
  uv_dma_wresp_t tb_wr_resp;
  logic rec_valid;
  logic rec_ready;
  logic rec_reserve;
  logic rec_fill;
  uv_rec_t rec;
  logic tb_row_valid;
  logic tb_row_ready;
  logic [ResW-1:0] tb_row_code;
  logic tb_row_active;
  logic tb_row_shifted;
  logic tb_sel;
  logic [TracePes-1:0][ResW-1:0] tb_sel_code;
  logic signed [TracePes-1:0][SubW-1:0] tb_sub;
  uv_unit_err_t err;
  logic idle;
  logic busy;

  uv_traceback #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_cfg_i       (job_cfg),
      .job_stop_i      (job_stop),
      .start_i         (start),
      .done_o          (done),
      .rec_count_i     (rec_count),
      .rec_idle_i      (rec_idle),
      .rd_req_valid_o  (tb_rd_req_valid),
      .rd_req_ready_i  (tb_rd_req_ready),
      .rd_req_o        (tb_rd_req),
      .rd_data_valid_i (tb_rd_data_valid),
      .rd_data_ready_o (tb_rd_data_ready),
      .rd_data_i       (tb_rd_data),
      .wr_req_valid_o  (tb_wr_req_valid),
      .wr_req_ready_i  (tb_wr_req_ready),
      .wr_req_o        (tb_wr_req),
      .wr_data_valid_o (tb_wr_data_valid),
      .wr_data_ready_i (tb_wr_data_ready),
      .wr_data_o       (tb_wr_data),
      .wr_resp_valid_i (tb_wr_resp_valid),
      .wr_resp_ready_o (tb_wr_resp_ready),
      .wr_resp_i       (tb_wr_resp),
      .rec_valid_o     (rec_valid),
      .rec_ready_i     (rec_ready),
      .rec_reserve_o   (rec_reserve),
      .rec_fill_o      (rec_fill),
      .rec_o           (rec),
      .tb_row_valid_o  (tb_row_valid),
      .tb_row_ready_i  (tb_row_ready),
      .tb_row_code_o   (tb_row_code),
      .tb_row_active_o (tb_row_active),
      .tb_row_shifted_i(tb_row_shifted),
      .tb_sel_o        (tb_sel),
      .tb_sel_code_o   (tb_sel_code),
      .tb_sub_i        (tb_sub),
      .err_o           (err),
      .idle_o          (idle),
      .busy_o          (busy)
  );

  // DMA clients: the engine on read 6 and write 1, the result writer stand-in on write 2
  logic          [NumRdClients-1:0] rd_req_valid;
  logic          [NumRdClients-1:0] rd_req_ready;
  uv_dma_req_t   [NumRdClients-1:0] rd_req;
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
  logic                             dma_idle;

  logic                             ring_req_valid;
  uv_dma_req_t                      ring_req;
  logic                             ring_data_valid;
  uv_dma_wdata_t                    ring_data;

  always_comb begin
    rd_req_valid = '0;
    rd_req = '0;
    rd_data_ready = '1;
    rd_req_valid[RdTraceback] = tb_rd_req_valid;
    rd_req[RdTraceback] = tb_rd_req;
    rd_data_ready[RdTraceback] = tb_rd_data_ready;

    wr_req_valid = '0;
    wr_req = '0;
    wr_data_valid = '0;
    wr_data = '0;
    wr_resp_ready = '1;
    wr_req_valid[WrScratch] = tb_wr_req_valid;
    wr_req[WrScratch] = tb_wr_req;
    wr_data_valid[WrScratch] = tb_wr_data_valid;
    wr_data[WrScratch] = tb_wr_data;
    wr_resp_ready[WrScratch] = tb_wr_resp_ready;
    wr_req_valid[WrResult] = ring_req_valid;
    wr_req[WrResult] = ring_req;
    wr_data_valid[WrResult] = ring_data_valid;
    wr_data[WrResult] = ring_data;
  end

  assign tb_rd_req_ready = rd_req_ready[RdTraceback];
  assign tb_rd_data_valid = rd_data_valid[RdTraceback];
  assign tb_rd_data = rd_data[RdTraceback];
  assign tb_wr_req_ready = wr_req_ready[WrScratch];
  assign tb_wr_data_ready = wr_data_ready[WrScratch];
  assign tb_wr_resp_valid = wr_resp_valid[WrScratch];
  assign tb_wr_resp = wr_resp[WrScratch];

  logic [ AxiIdW-1:0] awid;
  logic [  AddrW-1:0] awaddr;
  logic [AxiLenW-1:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic               awlock;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic [        3:0] awqos;
  logic               awvalid;
  logic               awready;
  logic [  DataW-1:0] wdata;
  logic [  StrbW-1:0] wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;
  logic [ AxiIdW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;
  logic [ AxiIdW-1:0] arid;
  logic [  AddrW-1:0] araddr;
  logic [AxiLenW-1:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic               arlock;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic [        3:0] arqos;
  logic               arvalid;
  logic               arready;
  logic [ AxiIdW-1:0] rid;
  logic [  DataW-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;

  uv_dma u_dma (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_req_down_i  ('0),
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
      .idle_o         (dma_idle),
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

  // Job of the current run
  uv_job   current;
  uv_alloc alloc;

  // The stand-ins draw from xorshift generators of their own, seeded from the
  // seed name, for the reason given at the stimulus stream below
  function automatic int unsigned draw(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned draw_range(inout int unsigned state, input int unsigned lo,
                                             input int unsigned hi);
    return lo + draw(state) % (hi - lo + 1);
  endfunction

  // Profile loader and array side of the borrowed rows, from the bench's own
  // copy of the matrix. Accepted rows are looked up and shifted into the
  // array's row chain at element 0 a few cycles later, one a cycle, and array
  // element e returns the entry its row holds for tb_sel_code[e]. The scores
  // are junk while tb_sel is low, and rows past the end give 0.
  typedef struct {
    bit active;
    logic [AlphaMax-1:0][SubW-1:0] scores;
    int unsigned due;
  } array_row_t;

  array_row_t row_pending[$];
  bit array_active[TracePes];
  logic [AlphaMax-1:0][SubW-1:0] array_row[TracePes];
  logic signed [TracePes-1:0][SubW-1:0] sub_junk;
  int rows_accepted;
  int row_ready_pct = 80;
  bit tb_sel_prev;
  int unsigned row_draws;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_row_ready   <= 1'b0;
      tb_row_shifted <= 1'b0;
      row_pending.delete();
      rows_accepted = 0;
    end else begin
      tb_row_shifted <= 1'b0;
      if (tb_row_valid && tb_row_ready) begin
        array_row_t row;
        row.active = tb_row_active;
        for (int d = 0; d < AlphaMax; d++)
        row.scores[d] = (tb_row_active && current != null) ?
              current.matrix[AlphaMax*int'(tb_row_code)+d][SubW-1:0] : SubW'(draw(row_draws));
        row.due = cycle + draw_range(row_draws, 1, 4);
        row_pending.push_back(row);
        rows_accepted++;
        check(!tb_sel, "traceback row sent while tb_sel_o is high");
      end
      if (row_pending.size() != 0 && row_pending[0].due <= cycle) begin
        array_row_t row;
        row = row_pending.pop_front();
        for (int e = TracePes - 1; e > 0; e--) begin
          array_row[e] <= array_row[e-1];
          array_active[e] <= array_active[e-1];
        end
        array_row[0] <= row.scores;
        array_active[0] <= row.active;
        tb_row_shifted <= 1'b1;
      end
      tb_row_ready <= draw_range(row_draws, 0, 99) < row_ready_pct;
      for (int e = 0; e < TracePes; e++) sub_junk[e] <= SubW'(draw(row_draws));
      if (job_stop) begin
        row_pending.delete();
        rows_accepted = 0;
      end
      if (tb_sel && tb_row_shifted) check(0, "array row shifted while tb_sel_o is high");
      if (!Nucleotide && u_dut.u_sweep.advance && !tb_sel)
        check(0, "traceback chain advanced with tb_sel_o low");
      if (tb_sel && !tb_sel_prev && rows_accepted % TracePes != 0)
        check(0, $sformatf(
              "strip started after %0d rows, not a multiple of %0d", rows_accepted, TracePes));
      tb_sel_prev <= tb_sel;
    end
  end

  always_comb begin
    for (int e = 0; e < TracePes; e++) begin
      if (Nucleotide) tb_sub[e] = '0;
      else if (!tb_sel) tb_sub[e] = sub_junk[e];
      else if (!array_active[e]) tb_sub[e] = '0;
      else tb_sub[e] = array_row[e][tb_sel_code[e]];
    end
  end

  // Result writer stand-in: takes records with random ready, places them in the
  // next ring slot and writes them through the DMA. A reservation takes the
  // next slot without a write, and the record that fills it goes there.
  record_t accepted[int unsigned];
  int unsigned next_slot;
  int unsigned reserved_slot;
  bit reserve_held;
  addr_t ring_base;
  int rec_ready_pct = 70;
  int unsigned rec_draws;
  bit work_pending;
  addr_t ring_addr_q[$];
  record_t ring_data_q[$];
  int ring_beat;
  int ring_writes_out;
  int unsigned last_ring_b_cycle;
  bit rec_waiting;
  uv_rec_t rec_prev;
  logic [1:0] rec_flags_prev;

  assign rec_count = RingSizeW'(next_slot - 1);
  assign rec_idle = !work_pending && ring_addr_q.size() == 0 && ring_data_q.size() == 0 &&
      ring_writes_out == 0 && !ring_req_valid && !ring_data_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
      ring_req_valid <= 1'b0;
      ring_req <= '0;
      ring_data_valid <= 1'b0;
      ring_data <= '0;
      ring_addr_q.delete();
      ring_data_q.delete();
      ring_beat = 0;
      ring_writes_out = 0;
      rec_waiting = 1'b0;
    end else begin
      if (rec_waiting && (rec_valid !== 1'b1 || rec !== rec_prev ||
                          {rec_reserve, rec_fill} !== rec_flags_prev))
        check(0, "rec_valid_o dropped or rec_o changed before rec_ready_i");
      if (rec_valid && rec_ready) begin
        if (rec_reserve) begin
          check(!rec_fill && !reserve_held, "reservation with a slot still reserved");
          reserve_held  = 1'b1;
          reserved_slot = next_slot;
          next_slot++;
        end else if (rec_fill) begin
          check(reserve_held, "record for a reserved slot with none reserved");
          check(rec[7:0] == 8'h03, $sformatf("record of type %0h into the reserved slot", rec[7:0]
                ));
          reserve_held = 1'b0;
          accepted[reserved_slot] = record_t'(rec);
          ring_addr_q.push_back(ring_base + addr_t'(SlotBytes) * addr_t'(reserved_slot));
          ring_data_q.push_back(record_t'(rec));
        end else begin
          accepted[next_slot] = record_t'(rec);
          ring_addr_q.push_back(ring_base + addr_t'(SlotBytes) * addr_t'(next_slot));
          ring_data_q.push_back(record_t'(rec));
          next_slot++;
        end
      end
      rec_waiting = rec_valid && !rec_ready;
      rec_prev = rec;
      rec_flags_prev = {rec_reserve, rec_fill};
      rec_ready <= draw_range(rec_draws, 0, 99) < rec_ready_pct;

      if (ring_req_valid && wr_req_ready[WrResult]) ring_writes_out++;
      if (!ring_req_valid || wr_req_ready[WrResult]) begin
        if (ring_addr_q.size() != 0) begin
          ring_req_valid <= 1'b1;
          ring_req <= '{addr: ring_addr_q.pop_front(), len: BurstLenW'(RecBeats - 1)};
        end else begin
          ring_req_valid <= 1'b0;
        end
      end

      if (ring_data_valid && wr_data_ready[WrResult]) begin
        ring_beat++;
        if (ring_beat == RecBeats) begin
          ring_beat = 0;
          void'(ring_data_q.pop_front());
        end
      end
      if (ring_data_q.size() != 0) begin
        ring_data_valid <= 1'b1;
        ring_data <= '{
            data: ring_data_q[0][DataW*ring_beat+:DataW],
            last: ring_beat == RecBeats - 1
        };
      end else begin
        ring_data_valid <= 1'b0;
      end

      if (wr_resp_valid[WrResult]) begin
        ring_writes_out--;
        last_ring_b_cycle = cycle;
        check(!wr_resp[WrResult].err, "ring write got an error response");
      end
    end
  end

  // Monitor of the engine's requests: address ranges, request rules,
  // outstanding bursts against idle_o, and quiet after job_stop_i
  typedef struct {
    addr_t lo;
    addr_t hi;
    string what;
  } range_t;

  int write_lens[$];
  bit write_lasts[$];
  int write_last_errors;
  int write_beat;
  range_t read_ranges[$];
  range_t write_ranges[$];
  range_t ring_range;
  int reads_out;
  int writes_out;
  int write_beats_owed;
  int unsigned stop_cycle;
  bit stop_seen;
  bit [1:0] waiting_at_stop;
  int unsigned first_read_cycle;
  bit first_read_seen;
  int done_pulses;
  int err_reports;
  uv_unit_err_t first_err;
  int unsigned reads_seen;
  int unsigned scratch_writes_seen;
  int unsigned scratch_reads_seen;
  int unsigned strips_on_chip;
  int unsigned scratch_writes_total;
  bit rd_valid_prev;
  uv_dma_req_t rd_req_prev;
  bit wr_valid_prev;
  uv_dma_req_t wr_req_prev;

  function automatic bit inside_range(range_t ranges[$], addr_t lo, addr_t hi, output string what);
    foreach (ranges[r]) begin
      if (lo >= ranges[r].lo && hi <= ranges[r].hi) begin
        what = ranges[r].what;
        return 1'b1;
      end
    end
    what = "";
    return 1'b0;
  endfunction

  function automatic void check_request(bit write, uv_dma_req_t req);
    addr_t lo = req.addr;
    addr_t hi = req.addr + addr_t'(BeatBytes) * (addr_t'(req.len) + 1);
    string what;
    string kind = write ? "write" : "read";
    bit found;
    check(lo[BeatOffW-1:0] == 0, $sformatf("%s request at %h not 16-byte aligned", kind, lo));
    check(lo[AddrW-1:12] == (hi - 1) >> 12, $sformatf(
          "%s request at %h of %0d beats crosses 4 KB", kind, lo, req.len + 1));
    if (write) found = inside_range(write_ranges, lo, hi, what);
    else found = inside_range(read_ranges, lo, hi, what);
    if (!found) begin
      check(0, $sformatf(
            "%s request at %h of %0d beats outside every buffer of the job", kind, lo, req.len + 1
            ));
    end else if (what == "scratch") begin
      if (write) scratch_writes_seen++;
      else scratch_reads_seen++;
    end
    if (!write && lo >= ring_range.lo && hi <= ring_range.hi && work_pending)
      check(0, $sformatf("work list read at %h before the ring writes were in", lo));
    // A request already waiting when job_stop_i rose may still go out
    if (stop_seen && cycle > stop_cycle + 2) begin
      if (write && waiting_at_stop[1]) waiting_at_stop[1] = 1'b0;
      else if (!write && waiting_at_stop[0]) waiting_at_stop[0] = 1'b0;
      else
        check(0, $sformatf(
              "%s request at %h %0d cycles after job_stop_i", kind, lo, cycle - stop_cycle));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out = 0;
      writes_out = 0;
      write_beats_owed = 0;
      write_lens.delete();
      write_lasts.delete();
      write_beat = 0;
      rd_valid_prev = 1'b0;
      wr_valid_prev = 1'b0;
    end else begin
      if (rd_valid_prev && tb_rd_req_valid !== 1'b1)
        check(0, "rd_req_valid_o dropped before rd_req_ready_i");
      if (rd_valid_prev && tb_rd_req_valid && tb_rd_req !== rd_req_prev)
        check(0, "rd_req_o changed before rd_req_ready_i");
      if (wr_valid_prev && tb_wr_req_valid !== 1'b1)
        check(0, "wr_req_valid_o dropped before wr_req_ready_i");
      if (wr_valid_prev && tb_wr_req_valid && tb_wr_req !== wr_req_prev)
        check(0, "wr_req_o changed before wr_req_ready_i");
      rd_valid_prev = tb_rd_req_valid && !tb_rd_req_ready;
      rd_req_prev   = tb_rd_req;
      wr_valid_prev = tb_wr_req_valid && !tb_wr_req_ready;
      wr_req_prev   = tb_wr_req;

      if (tb_rd_req_valid && tb_rd_req_ready) begin
        check_request(1'b0, tb_rd_req);
        reads_out++;
        reads_seen++;
      end
      if (tb_rd_data_valid && tb_rd_data_ready && tb_rd_data.last) reads_out--;
      if (tb_wr_req_valid && tb_wr_req_ready) begin
        check_request(1'b1, tb_wr_req);
        writes_out++;
        write_beats_owed += int'(tb_wr_req.len) + 1;
      end
      if (tb_wr_data_valid && tb_wr_data_ready) begin
        write_beats_owed--;
        write_lasts.push_back(tb_wr_data.last);
      end
      if (tb_wr_req_valid && tb_wr_req_ready) write_lens.push_back(int'(tb_wr_req.len));
      while (write_lens.size() != 0 && write_lasts.size() != 0) begin
        automatic bit last;
        last = write_lasts.pop_front();
        // Counted apart, so a repeated fault does not use up the messages of the run
        if (last != (write_beat == write_lens[0])) begin
          write_last_errors++;
          if (write_last_errors <= 3)
            check(0, $sformatf(
                  "write beat %0d of a %0d-beat scratch burst has last %0d",
                  write_beat,
                  write_lens[0] + 1,
                  last
                  ));
        end
        if (last || write_beat == write_lens[0]) begin
          void'(write_lens.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
      if (tb_wr_resp_valid && tb_wr_resp_ready) writes_out--;
      if (u_dut.u_sweep.row_cmd_valid && u_dut.u_sweep.row_cmd_ready) strips_on_chip++;
      if (tb_wr_req_valid && tb_wr_req_ready) scratch_writes_total++;

      if (idle && (reads_out != 0 || writes_out != 0 || write_beats_owed > 0))
        check(0, $sformatf(
              "idle_o with %0d reads, %0d writes and %0d write beats outstanding",
              reads_out,
              writes_out,
              write_beats_owed
              ));
      if (done) done_pulses++;
      if (done && rec_valid) check(0, "done_o with a record still waiting");
      if (err.valid) begin
        if (err_reports == 0) first_err = err;
        err_reports++;
      end
    end
  end

  // Last handshake on the AXI port, for the progress watchdog
  int unsigned last_axi_cycle;

  always @(posedge clk) begin
    if ((arvalid && arready) || (rvalid && rready) || (awvalid && awready) ||
        (wvalid && wready) || (bvalid && bready))
      last_axi_cycle = cycle;
  end

  // First traceback read after the work list, for the cycle figure
  always @(posedge clk) begin
    if (arvalid && arready && arid == AxiIdW'(RdTraceback) && !first_read_seen &&
        !(araddr >= ring_range.lo && araddr < ring_range.hi)) begin
      first_read_seen  = 1'b1;
      first_read_cycle = cycle;
    end
  end

  // Cycle breakdown of the cycles runs. Every cycle gets a phase from the
  // engine's state and a kind from the sweep's, and the window from the first
  // sequence read to the last ring B is summed at the end.
  typedef enum int {
    PhaseSetup,
    PhaseForward,
    PhaseReverse,
    PhaseBand,
    PhaseRerun,
    PhaseWalk,
    PhaseTranscript,
    PhaseTail,
    PhaseCount
  } phase_e;

  typedef enum int {
    KindOther,
    KindLoad,
    KindColumns,
    KindDrain,
    KindWaitResidue,
    KindWaitBoundary,
    KindWaitSpill,
    KindPassEnd,
    KindCount
  } kind_e;

  typedef struct packed {
    logic [7:0]  phase;
    logic [7:0]  kind;
    logic [15:0] run;
  } cycle_tag_t;

  bit breakdown_on;
  int unsigned ring_in_cycle;
  cycle_tag_t cycle_tags[$];
  int unsigned cycle_tags_first;
  int unsigned band_runs;

  function automatic phase_e engine_phase();
    string top = u_dut.state_q.name();
    if (u_dut.rerun_busy_q) return PhaseRerun;
    case (top)
      "StForward", "StForwardWait": return PhaseForward;
      "StReverse", "StReverseWait": return PhaseReverse;
      "StBand", "StBandWait": return PhaseBand;
      "StReserve", "StWalk", "StWalkWait": return PhaseWalk;
      "StHeader": return PhaseTranscript;
      "StFinish", "StIdle": return PhaseTail;
      default: return PhaseSetup;
    endcase
  endfunction

  function automatic kind_e sweep_kind();
    string sweep = u_dut.u_sweep.state_q.name();
    case (sweep)
      "StLoad": return KindLoad;
      "StFinish": return KindPassEnd;
      "StRun": begin
        if (u_dut.u_sweep.advance) return u_dut.u_sweep.feeding ? KindColumns : KindDrain;
        if (!u_dut.u_sweep.out_ok) return KindWaitSpill;
        if (!u_dut.u_sweep.res_ok) return KindWaitResidue;
        return KindWaitBoundary;
      end
      default: return KindOther;
    endcase
  endfunction

  always @(posedge clk) begin
    if (breakdown_on) begin
      cycle_tag_t tag;
      if (u_dut.sweep_start) band_runs += (u_dut.state_q.name() == "StBand" || u_dut.rerun) ? 1 : 0;
      tag.phase = 8'(engine_phase());
      tag.kind  = 8'(sweep_kind());
      tag.run   = 16'(band_runs);
      if (cycle_tags.size() == 0) cycle_tags_first = cycle;
      cycle_tags.push_back(tag);
    end
  end

  function automatic string phase_name(int phase);
    case (phase)
      PhaseSetup: return "work list and set-up";
      PhaseForward: return "forward pass";
      PhaseReverse: return "reverse pass";
      PhaseBand: return "banded pass";
      PhaseRerun: return "window reruns";
      PhaseWalk: return "walk";
      PhaseTranscript: return "transcript";
      default: return "ring writes";
    endcase
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      KindLoad: return "row load";
      KindColumns: return "columns";
      KindDrain: return "drain";
      KindWaitResidue: return "residue wait";
      KindWaitBoundary: return "boundary wait";
      KindWaitSpill: return "spill wait";
      KindPassEnd: return "pass end";
      default: return "other";
    endcase
  endfunction

  // Sums the tagged cycles from first to last (exclusive) and prints them by
  // phase and sweep kind, and the banded runs one by one
  function automatic void print_breakdown(string name, int unsigned first, int unsigned last);
    int unsigned sums[PhaseCount][KindCount];
    int unsigned run_cycles[int];
    int unsigned total = 0;
    foreach (cycle_tags[k]) begin
      int unsigned at = cycle_tags_first + k;
      if (at >= first && at < last) begin
        sums[cycle_tags[k].phase][cycle_tags[k].kind]++;
        if (cycle_tags[k].phase == PhaseBand || cycle_tags[k].phase == PhaseRerun)
          run_cycles[int'(cycle_tags[k].run)] += 1;
      end
    end
    for (int phase = 0; phase < PhaseCount; phase++) begin
      int unsigned phase_total = 0;
      string parts = "";
      for (int kind = 0; kind < KindCount; kind++) begin
        phase_total += sums[phase][kind];
        if (sums[phase][kind] != 0 && phase != PhaseSetup && phase != PhaseTail &&
            phase != PhaseWalk && phase != PhaseTranscript)
          parts = {parts, $sformatf(", %s %0d", kind_name(kind), sums[phase][kind])};
      end
      total += phase_total;
      note($sformatf("traceback cycles %s: %s %0d%s", name, phase_name(phase), phase_total, parts));
    end
    foreach (run_cycles[run])
    note($sformatf("traceback cycles %s: banded run %0d %0d", name, run, run_cycles[run]));
    note($sformatf("traceback cycles %s: breakdown total %0d", name, total));
  endfunction

  // Direction RAM writes of a run that traces one pair. The first banded run
  // writes word w at address w mod 2,048, in order, and a rerun of window k
  // writes words k x 2,048 and up from address 0. We keep every word of the
  // first run and compare each rerun write with the first run's word of the
  // same cell. The window of a rerun is not announced, so each rerun keeps the
  // windows whose first-run words it has matched so far. A run begins at the
  // engine's sweep start, and a rerun ends with its last write. When the
  // first run writes another number of words than the band has, its words
  // cannot be mapped to cells, so that is reported and the reruns are not
  // compared.
  //
  // Only the lanes that hold cells of the band are compared. Element e of fed
  // column f of a strip (f = 0 is the border column) sits in word f + 2e + 4
  // of the strip (architecture, Traceback engine, Direction bits), so a
  // word's other lanes hold the chain's fill and drain, which a rerun may
  // leave different, and the border column's cells are never walked.
  localparam int DirWindowWords = TbDirDepth;
  localparam int DirMessages = 8;

  typedef logic [TbPes*$bits(uv_tb_dir_t)-1:0] dir_word_t;

  typedef struct {
    int window;
    int candidates;
    int words;
    int cells;
    int mismatches;
    int unsigned start;
    int unsigned first_write;
    int unsigned last_write;
  } rerun_t;

  bit dir_watch;
  bit dir_first_done;
  int dir_first_writes;
  int dir_total;
  int dir_writes;
  int dir_last_addr;
  int dir_order_errors;
  int dir_messages;
  dir_word_t first_words[];
  int dir_strip_word[$];
  int dir_strip_width[$];
  int dir_strip_rows[$];
  rerun_t reruns[$];
  int rerun_windows[$];
  int unsigned last_sweep_start;
  bit sweep_since_write;

  function automatic void dir_reset(expected_t x);
    int strips = x.start_row == 0 ? 0 : uv_model_band_strips(
        x.start_row, x.start_col, x.end_row, x.end_col
    );
    int total = strips == 0 ? 0 : uv_model_band_strip_word(
        x.start_row, x.start_col, x.end_row, x.end_col, strips
    );
    dir_strip_word.delete();
    dir_strip_width.delete();
    dir_strip_rows.delete();
    for (int t = 0; t < strips; t++) begin
      int top;
      int bottom;
      int first_col;
      int last_col;
      uv_model_band_window(x.start_row, x.start_col, x.end_row, x.end_col, t, top, bottom,
                           first_col, last_col);
      dir_strip_word.push_back(uv_model_band_strip_word(
                               x.start_row, x.start_col, x.end_row, x.end_col, t));
      dir_strip_width.push_back(last_col - first_col + 1);
      dir_strip_rows.push_back(bottom - top + 1);
    end
    dir_total = total;
    dir_first_done = 1'b0;
    dir_first_writes = 0;
    dir_writes = 0;
    dir_last_addr = -1;
    dir_order_errors = 0;
    dir_messages = 0;
    first_words = new[total];
    reruns.delete();
    rerun_windows.delete();
    sweep_since_write = 1'b0;
  endfunction

  function automatic void dir_fail(string what);
    dir_messages++;
    if (dir_messages <= DirMessages) check(0, what);
  endfunction

  function automatic void dir_first_end();
    if (dir_first_done) return;
    dir_first_done = 1'b1;
    check(dir_first_writes == dir_total, $sformatf(
          "%s: the first banded run writes %0d direction words, the band has %0d",
          current.name,
          dir_first_writes,
          dir_total
          ));
  endfunction

  // Lanes of word w that hold cells of the band
  function automatic dir_word_t cell_lanes(int word);
    int lo = 0;
    int hi = dir_strip_word.size() - 1;
    int offset;
    dir_word_t mask = '0;
    while (lo < hi) begin
      int mid = (lo + hi + 1) / 2;
      if (dir_strip_word[mid] <= word) lo = mid;
      else hi = mid - 1;
    end
    offset = word - dir_strip_word[lo];
    for (int e = 0; e < TbPes && e < dir_strip_rows[lo]; e++) begin
      int column = offset - 2 * e - 4;
      if (column >= 1 && column <= dir_strip_width[lo])
        mask[e*$bits(uv_tb_dir_t)+:$bits(uv_tb_dir_t)] = '1;
    end
    return mask;
  endfunction

  function automatic bit same_cells(int word, dir_word_t data);
    return ((first_words[word] ^ data) & cell_lanes(word)) == '0;
  endfunction

  function automatic void dir_write(int addr, dir_word_t data);
    int word;
    int windows[$];

    // First run
    if (!dir_first_done) begin
      if (dir_first_writes < dir_total) begin
        if (addr != dir_first_writes % DirWindowWords) begin
          dir_order_errors++;
          dir_fail($sformatf(
                   "first banded run writes word %0d at address %0d, expected %0d",
                   dir_first_writes,
                   addr,
                   dir_first_writes % DirWindowWords
                   ));
        end
        first_words[dir_first_writes] = data;
      end
      dir_first_writes++;
      dir_writes++;
      dir_last_addr = addr;
      sweep_since_write = 1'b0;
      return;
    end
    if (dir_first_writes != dir_total) return;

    // A rerun opens at its first write after a sweep start, from address 0
    if (sweep_since_write || reruns.size() == 0) begin
      rerun_t run;
      run.window = -1;
      run.candidates = 0;
      run.words = 0;
      run.cells = 0;
      run.mismatches = 0;
      run.start = sweep_since_write ? last_sweep_start : cycle;
      run.first_write = cycle;
      reruns.push_back(run);
      rerun_windows.delete();
      if (addr != 0)
        dir_fail($sformatf("rerun %0d begins at address %0d, expected 0", reruns.size(), addr));
      for (int k = 0; k * DirWindowWords + addr < dir_total; k++) rerun_windows.push_back(k);
    end else if (addr == 0 && dir_last_addr == DirWindowWords - 1) begin
      // A rerun that goes on past its window continues with the next one
      foreach (rerun_windows[c]) rerun_windows[c]++;
    end else if (addr != dir_last_addr + 1) begin
      dir_order_errors++;
      dir_fail($sformatf(
               "rerun %0d writes address %0d after %0d", reruns.size(), addr, dir_last_addr));
    end
    dir_writes++;
    dir_last_addr = addr;
    sweep_since_write = 1'b0;
    reruns[$].words++;
    reruns[$].last_write = cycle;

    // Windows whose first-run word at this address is the same
    foreach (rerun_windows[c]) begin
      word = rerun_windows[c] * DirWindowWords + addr;
      if (word < dir_total && same_cells(word, data)) windows.push_back(rerun_windows[c]);
    end
    if (windows.size() != 0) begin
      rerun_windows = windows;
      reruns[$].window = windows[0];
      reruns[$].candidates = windows.size();
      reruns[$].cells += $countones(
          cell_lanes(windows[0] * DirWindowWords + addr)
      ) / $bits(
          uv_tb_dir_t
      );
      return;
    end

    // No window left: keep comparing with the last one that matched
    reruns[$].mismatches++;
    if (rerun_windows.size() == 0) return;
    word = rerun_windows[0] * DirWindowWords + addr;
    if (reruns[$].mismatches <= 2)
      dir_fail($sformatf(
               "rerun %0d (window %0d) writes word %0d as %h, the first run wrote %h, cell lanes %h",
               reruns.size(),
               rerun_windows[0],
               word,
               data,
               word < dir_total ? first_words[word] : 'x,
               word < dir_total ? cell_lanes(
                   word
               ) : '0
               ));
    rerun_windows = '{rerun_windows[0]};
    reruns[$].window = rerun_windows[0];
  endfunction

  always @(posedge clk) begin
    if (dir_watch && rst_n) begin
      if (u_dut.sweep_start) begin
        if (dir_first_writes != 0) dir_first_end();
        last_sweep_start  = cycle;
        sweep_since_write = 1'b1;
      end
      if (u_dut.dir_we) dir_write(int'(u_dut.dir_wr_addr), dir_word_t'(u_dut.dir_wr_data));
    end
  end

  // Cycle bound of the rerun of window k. A rerun starts at the strip that
  // holds the window's first word and stops after its last, so it costs the
  // window and at most one strip more: the words from k x 2,048 to the
  // window's end, plus the words of that first strip, plus 100 cycles for
  // every strip it enters (the strip switch of the architecture), plus the
  // checkpoint read of its first top row (200 cycles of read latency and a
  // beat for every 4 columns of the strip) and 100 cycles to start.
  localparam int RerunStripCycles = 100;
  localparam int RerunStartCycles = 100;
  localparam int MaxReadLatency = 200;

  function automatic int strip_of_word(expected_t x, int word);
    int strips = uv_model_band_strips(x.start_row, x.start_col, x.end_row, x.end_col);
    for (int t = strips - 1; t > 0; t--)
    if (uv_model_band_strip_word(x.start_row, x.start_col, x.end_row, x.end_col, t) <= word)
      return t;
    return 0;
  endfunction

  function automatic longint rerun_bound(expected_t x, int k);
    int first = k * DirWindowWords;
    int last = first + DirWindowWords > dir_total ? dir_total - 1 : first + DirWindowWords - 1;
    int first_strip = strip_of_word(x, first);
    int last_strip = strip_of_word(x, last);
    int strip_words;
    int top;
    int bottom;
    int first_col;
    int last_col;
    strip_words =
        uv_model_band_strip_word(x.start_row, x.start_col, x.end_row, x.end_col, first_strip + 1) -
        uv_model_band_strip_word(x.start_row, x.start_col, x.end_row, x.end_col, first_strip);
    uv_model_band_window(x.start_row, x.start_col, x.end_row, x.end_col, first_strip, top, bottom,
                         first_col, last_col);
    return longint'(last - first + 1) + strip_words +
        RerunStripCycles * (last_strip - first_strip + 1) + MaxReadLatency +
        (last_col - first_col + 5) / 4 + RerunStartCycles;
  endfunction

  // Checks of the direction words and rerun cycles of the one traced pair k
  // after its run. Returns the rerun cycles.
  function automatic longint check_reruns(uv_job job, int k, bit check_cycles);
    expected_t x = model_header(job, k);
    longint spent = 0;
    longint bound_total = 0;
    longint cells = 0;
    int over = 0;
    dir_first_end();
    check(dir_order_errors == 0, $sformatf(
          "%s: %0d direction writes out of order", job.name, dir_order_errors));
    if (dir_first_writes != dir_total) return 0;
    if (dir_total > DirWindowWords)
      check(reruns.size() > 0, $sformatf("%s: %0d direction words and no rerun", job.name, dir_total
            ));
    foreach (reruns[r]) begin
      longint cycles = longint'(reruns[r].last_write - reruns[r].start + 1);
      longint bound = reruns[r].window < 0 ? 0 : rerun_bound(x, reruns[r].window);
      spent += cycles;
      bound_total += bound;
      cells += reruns[r].cells;
      check(reruns[r].mismatches == 0, $sformatf(
            "%s: rerun %0d of window %0d differs from the first run in %0d of %0d words",
            job.name,
            r + 1,
            reruns[r].window,
            reruns[r].mismatches,
            reruns[r].words
            ));
      if (check_cycles && cycles > bound) begin
        over++;
        if (over <= 4)
          check(0, $sformatf(
                "%s: rerun %0d of window %0d takes %0d cycles, bound %0d",
                job.name,
                r + 1,
                reruns[r].window,
                cycles,
                bound
                ));
      end
    end
    if (check_cycles)
      check(over == 0, $sformatf(
            "%s: %0d of %0d reruns above their bound", job.name, over, reruns.size()));
    note($sformatf(
         "%s: %0d direction words in the first run, %0d reruns in %0d cycles, bound %0d, %0d cells compared",
         job.name,
         dir_total,
         reruns.size(),
         spent,
         bound_total,
         cells
         ));
    return spent;
  endfunction

  // Work list and run control
  int unsigned work_count;
  record_t work[$];

  function automatic record_t hit_record(uv_job job, int k, int kind, int rank);
    record_t r = '0;
    r[7:0] = 8'(kind);
    r[8] = job.result_field(k, "strand") != 0;
    r[9] = job.result_field(k, "sat") != 0;
    r[25:16] = 10'(job.result_field(k, "score"));
    r[63:32] = 32'(job.result_field(k, "index"));
    r[79:64] = 16'(job.result_field(k, "end"));
    r[95:80] = 16'(job.seqs[job.result_field(k, "index")].len);
    r[103:96] = 8'(rank);
    r[175:128] = 48'(job.seqs[job.result_field(k, "index")].addr);
    r[223:192] = job.tag;
    return r;
  endfunction

  // Scratch pages of the pair that needs the most, boundary rows and checkpoints
  function automatic int need_pages(uv_job job, int tb_sel);
    int pages = 1;
    uv_trace_check traced = new(job, tb_sel);
    foreach (traced.traced[k]) begin
      longint bytes = uv_model_scratch_need(job.model, k);
      int need = int'((bytes + PageSize - 1) / PageSize);
      check(bytes > 0, $sformatf("%s: no scratch need from the model for result %0d", job.name, k));
      if (need > pages) pages = need;
    end
    return pages;
  endfunction

  // Scratch pages of the boundary rows (B) of the longest traced sequence
  function automatic int boundary_pages(uv_job job, int tb_sel);
    int pages = 1;
    uv_trace_check traced = new(job, tb_sel);
    foreach (traced.traced[k]) begin
      int len = job.seqs[job.result_field(k, "index")].len;
      int need = int'((uv_model_scratch_bytes(len, 0) + PageSize - 1) / PageSize);
      if (need > pages) pages = need;
    end
    return pages;
  endfunction

  function automatic longint cells_traced(uv_job job, int tb_sel);
    longint cells = 0;
    uv_trace_check traced = new(job, tb_sel);
    foreach (traced.traced[k])
    cells += longint'(job.qlen) * job.seqs[job.result_field(k, "index")].len;
    return cells;
  endfunction

  // Cycles of the traced pairs by the engine's cycle rules. Each full pass takes
  // ceil(rows / 32) strips of its columns plus the drain and the row load. The
  // banded pass covers the band's columns in each strip, and a band of more
  // than 2,048 direction words is run again for each window below the top one,
  // every rerun from the first strip, so on average (windows - 1) / 2 passes
  // more. The walk takes three cycles a step. A transcript of more than 512 runs
  // needs another walk, with the banded pass and its reruns again. The runs are
  // only known from the records, so with many_walks set every pair gets the
  // most walks its rows and columns allow.
  localparam int StripSwitch = 66 + 50;
  localparam int DirectionWords = 2048;
  localparam int RunsPerWalk = 512;

  function automatic longint trace_estimate(uv_job job, int tb_sel, bit many_walks);
    longint total = 0;
    uv_trace_check traced = new(job, tb_sel);
    foreach (traced.traced[k]) begin
      expected_t x = model_header(job, k);
      longint len = job.seqs[job.result_field(k, "index")].len;
      longint strips;
      longint rows;
      longint columns;
      longint width;
      longint windows;
      longint banded;
      longint walks;
      strips = (job.qlen + TracePes - 1) / TracePes;
      total += strips * (len + StripSwitch);
      if (x.limit || x.status != 0 || x.score == 0) continue;

      strips = (x.end_row + TracePes - 1) / TracePes;
      total += strips * (x.end_col + StripSwitch);

      rows   = x.end_row - x.start_row + 1;
      strips = (rows + TracePes - 1) / TracePes;
      width  = (x.start_col - x.start_row) - (x.end_col - x.end_row);
      if (width < 0) width = -width;
      columns = width + 2 * BandMargin + 1 + TracePes;
      if (columns > x.end_col - x.start_col + 1) columns = x.end_col - x.start_col + 1;
      banded = strips * (columns + StripSwitch);
      if (x.band) begin
        total += banded;
        continue;
      end

      windows = (strips * (columns + 2 * TracePes + 4) + DirectionWords - 1) / DirectionWords;
      walks   = 1;
      if (many_walks) walks = (rows + x.end_col - x.start_col + RunsPerWalk) / RunsPerWalk;
      total += walks * (banded + banded * (windows - 1) / 2 + 3 * (rows + x.end_col - x.start_col + 1));
    end
    return total;
  endfunction

  // Run limit: three times the estimate with the most walks, which the bench's
  // stalls and latencies stay well inside, and 10,000 cycles a traced pair for
  // the work list, the records and the first reads
  function automatic int unsigned cycle_limit(uv_job job, int tb_sel);
    uv_trace_check traced = new(job, tb_sel);
    longint limit = 3 * trace_estimate(
        job, tb_sel, 1'b1
    ) + 10_000 * (traced.expected_headers() + 2);
    return limit > 64'(32'hF000_0000) ? 32'hF000_0000 : int'(limit);
  endfunction

  // Places the job, runs the model and builds its memory image
  function automatic void prepare(uv_job job);
    int upper = 1;
    job.place(alloc, 1, 1);
    job.run_model();
    for (int k = 0; k < uv_model_num_results(job.model); k++)
    upper += 2 + (job.qlen + job.seqs[job.result_field(k, "index")].len) / RunsPerRecord;
    job.ring_size = job.expected_records() + 1 + upper;
    job.ring_addr = alloc.take(SlotBytes * job.ring_size, 32, 32 * $urandom_range(4, 0));
    job.build_image();
  endfunction

  task automatic load(uv_job job);
    foreach (job.image[c])
      foreach (job.image[c].data[b])
        u_mem.write_byte(addr_t'(job.image[c].addr + b), job.image[c].data[b]);
  endtask

  task automatic set_ranges(uv_job job, addr_t scratch_base, int pages);
    int query_bytes = Nucleotide ? (job.qlen + 1) / 2 : job.qlen;
    read_ranges.delete();
    write_ranges.delete();
    ring_range = '{
        lo: job.ring_addr + SlotBytes,
        hi: job.ring_addr + SlotBytes * (work_count + 1),
        what: "work list"
    };
    read_ranges.push_back(ring_range);
    read_ranges.push_back('{lo: job.query_addr, hi: job.query_addr + (query_bytes + 15) / 16 * 16,
                          what: "query"});
    foreach (job.seqs[s])
      read_ranges.push_back('{lo: job.seqs[s].addr,
                            hi: job.seqs[s].addr + job.seqs[s].record_bytes(Nucleotide),
                            what: "sequence"});
    read_ranges.push_back('{lo: scratch_base, hi: scratch_base + PageSize * pages,
                          what: "scratch"});
    write_ranges.push_back('{lo: scratch_base, hi: scratch_base + PageSize * pages,
                           what: "scratch"});
  endtask

  // Stimulus stream
  // Under Verilator every process draws $urandom from one generator, so draws
  // of the memory and the stand-ins in each cycle would move every later job
  // with the engine's timing, and a coverage build of a seed would run other
  // memory timing. They draw from generators of their own, and the test
  // sequence parks its stream (the seed it will resume from) before it waits,
  // reseeds from it afterwards and draws nothing while it waits.
  int unsigned stimulus_next;

  function automatic void park_stimulus();
    stimulus_next = $urandom;
  endfunction

  function automatic void resume_stimulus();
    // Seed 0 would make Verilator seed from the system
    void'($urandom(stimulus_next == 0 ? 1 : stimulus_next));
  endfunction

  // Hash of everything a run draws, to compare builds and simulator seeds
  function automatic int unsigned stimulus_digest(
      uv_job job, int tb_sel, int pages, addr_t scratch_base, int lead, int delay, int settle);
    int unsigned hash = 32'h811C9DC5;
    int unsigned words[$];
    words = '{
        job.qlen,
        job.gap_open,
        job.gap_ext,
        job.threshold,
        job.match,
        job.mismatch,
        job.nscore,
        job.alpha,
        job.tag,
        tb_sel,
        pages,
        lead,
        delay,
        settle,
        job_cfg.queue,
        job_cfg.desc_index,
        32'(job.query_addr),
        32'(job.ring_addr),
        32'(scratch_base)
    };
    foreach (job.query[k]) words.push_back(job.query[k]);
    if (!Nucleotide) foreach (job.matrix[k]) words.push_back(job.matrix[k]);
    foreach (job.seqs[s]) begin
      words.push_back(job.seqs[s].len);
      words.push_back(32'(job.seqs[s].addr));
      foreach (job.seqs[s].residues[k]) words.push_back(job.seqs[s].residues[k]);
    end
    foreach (words[k]) hash = (hash ^ words[k]) * 32'h01000193;
    return hash;
  endfunction

  // One traceback from start_i to done_o, or to the expected error, or to a stop
  // after stop_after cycles. Returns the cycles from start_i to done_o.
  task automatic run_trace(uv_job job, int tb_sel, int expect_code = -1, int expect_client = -1,
                           int stop_after = 0, int pages = 0, output int unsigned cycles);
    run_trace_waits(job, tb_sel, expect_code, expect_client, stop_after, pages, cycles);
    resume_stimulus();
  endtask

  task automatic run_trace_waits(uv_job job, int tb_sel, int expect_code, int expect_client,
                                 int stop_after, int pages, output int unsigned cycles);
    uv_trace_check transcript_check;
    record_t transcripts[$];
    int unsigned started;
    int unsigned limit;
    int lead;
    int delay;
    int settle;
    int unsigned digest;
    longint estimate;
    bit [RingSizeW-1:0] count;
    addr_t scratch_base;
    string name = job.name;

    current = job;
    transcript_check = new(job, tb_sel);
    cycles = 0;

    // Work list: hit and list records in random order
    work.delete();
    for (int k = 0; k < uv_model_num_results(job.model); k++)
      if (job.result_is_hit(k)) work.push_back(hit_record(job, k, TypeHit, 0));
    for (int rank = 0; rank < uv_model_num_list(job.model); rank++)
      work.push_back(hit_record(job, uv_model_list_result(job.model, rank), TypeList, rank));
    work.shuffle();
    work_count = work.size();

    if (pages == 0) pages = need_pages(job, tb_sel) + ($urandom_range(3) == 0 ? 1 : 0);
    scratch_base = alloc.take(PageSize * pages, PageSize, PageSize * $urandom_range(2));
    set_ranges(job, scratch_base, pages);
    load(job);

    job_cfg = '0;
    job_cfg.queue = QueueW'($urandom);
    job_cfg.desc_index = QueueIdxW'($urandom);
    job_cfg.tag = job.tag;
    job_cfg.tb_sel = uv_tb_sel_e'(tb_sel);
    job_cfg.strand_fwd = job.fwd[0];
    job_cfg.strand_rev = job.rev[0];
    job_cfg.alpha_size = AlphaSizeW'(job.alpha);
    job_cfg.query_len = QueryLenW'(job.qlen);
    job_cfg.num_strips = StripW'((job.qlen + Pes - 1) / Pes);
    job_cfg.gap_open = GapW'(job.gap_open);
    job_cfg.gap_ext = GapW'(job.gap_ext);
    job_cfg.threshold = ScoreW'(job.threshold);
    job_cfg.match = SubW'(job.match);
    job_cfg.mismatch = SubW'(job.mismatch);
    job_cfg.n_score = SubW'(job.nscore);
    job_cfg.query_addr = job.query_addr;
    job_cfg.seg_addr = job.segs_addr;
    job_cfg.seg_count = SegCountW'(job.nsegs);
    job_cfg.matrix_addr = job.matrix_addr;
    job_cfg.ring_base = job.ring_addr;
    job_cfg.ring_size = RingSizeW'(job.ring_size);
    job_cfg.scratch_base = scratch_base;
    job_cfg.scratch_size = AddrW'(PageSize * pages);

    ring_base = job.ring_addr;
    accepted.delete();
    next_slot = work_count + 1;
    reserve_held = 1'b0;
    work_pending = 1'b1;
    done_pulses = 0;
    err_reports = 0;
    stop_seen = 1'b0;
    first_read_seen = 1'b0;
    scratch_reads_seen = 0;
    scratch_writes_seen = 0;

    // Every draw of the run is made before the first wait
    lead = $urandom_range(20, 1);
    delay = $urandom_range(300);
    settle = $urandom_range(20);
    digest = stimulus_digest(job, tb_sel, pages, scratch_base, lead, delay, settle);
    park_stimulus();

    note($sformatf(
         "%s: TB_SEL %0d, query %0d, %0d sequences, %0d work records, %0d traced, scratch %0d pages, stimulus %08h",
         name,
         tb_sel,
         job.qlen,
         job.seqs.size(),
         work_count,
         transcript_check.expected_headers(),
         pages,
         digest
         ));
    repeat (lead) @(posedge clk);
    check(idle === 1'b1, $sformatf("%s: idle_o low before start_i", name));
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    started = cycle;

    // The pass's own ring writes complete some time after start_i
    repeat (delay) @(posedge clk);
    foreach (work[w])
      for (int b = 0; b < SlotBytes; b++)
        u_mem.write_byte(job.ring_addr + addr_t'(SlotBytes * (w + 1) + b), work[w][8*b+:8]);
    work_pending = 1'b0;
    ring_in_cycle = cycle;

    limit = cycle_limit(job, tb_sel);
    if (stop_after > 0) begin
      while (cycle - started < stop_after && done_pulses == 0 && err_reports == 0) @(posedge clk);
      check(done_pulses == 0 && err_reports == 0, $sformatf(
            "%s: finished before the stop at %0d cycles; pick a larger job", name, stop_after));
      job_stop <= 1'b1;
      @(posedge clk);
      stop_seen = 1'b1;
      stop_cycle = cycle;
      waiting_at_stop = {tb_wr_req_valid, tb_rd_req_valid};
      wait_idle(name, limit);
      check(done_pulses == 0, $sformatf("%s: done_o after job_stop_i", name));
      job_stop <= 1'b0;
      @(posedge clk);
      stop_seen = 1'b0;
      return;
    end

    while (done_pulses == 0 && err_reports == 0 && cycle - started < limit &&
           !(busy && cycle - last_axi_cycle > QuietCycles))
      @(posedge clk);
    if (done_pulses == 0 && err_reports == 0 && cycle - started < limit)
      check(0, $sformatf(
            "%s: busy_o with no AXI handshake for %0d cycles, since cycle %0d of the run",
            name,
            QuietCycles,
            int'(last_axi_cycle) - int'(started)
            ));
    if (expect_code >= 0) begin
      check(err_reports != 0, $sformatf(
            "%s: no error reported, expected code %0d", name, expect_code));
      if (err_reports != 0) begin
        check(first_err.code == uv_err_e'(expect_code), $sformatf(
              "%s: error code %0d, expected %0d", name, first_err.code, expect_code));
        if (expect_client >= 0)
          check(first_err.client == uv_client_e'(expect_client), $sformatf(
                "%s: error client %0d, expected %0d", name, first_err.client, expect_client));
      end
      repeat (settle) @(posedge clk);
      job_stop <= 1'b1;
      @(posedge clk);
      stop_seen = 1'b1;
      stop_cycle = cycle;
      waiting_at_stop = {tb_wr_req_valid, tb_rd_req_valid};
      wait_idle(name, limit);
      job_stop <= 1'b0;
      @(posedge clk);
      stop_seen = 1'b0;
      return;
    end

    check(done_pulses == 1, $sformatf(
          "%s: no done_o within %0d cycles, last AXI handshake at cycle %0d of the run",
          name,
          limit,
          int'(last_axi_cycle) - int'(started)
          ));
    check(err_reports == 0, $sformatf(
          "%s: error code %0d client %0d reported", name, first_err.code, first_err.client));
    if (done_pulses == 0) begin
      job_stop <= 1'b1;
      wait_idle(name, QuietCycles);
      job_stop <= 1'b0;
      @(posedge clk);
      return;
    end
    cycles   = cycle - started;
    estimate = trace_estimate(job, tb_sel, 1'b0);
    wait_idle(name, 5000);
    check(done_pulses == 1, $sformatf("%s: %0d done_o pulses", name, done_pulses));
    check(err_reports == 0, $sformatf("%s: error after done_o", name));
    if (job.qlen > TracePes && transcript_check.expected_headers() != 0 && cells_traced(
            job, tb_sel
        ) > 0)
      note(
          $sformatf(
          "%s: %0d scratch writes, %0d scratch reads", name, scratch_writes_seen, scratch_reads_seen
          ));

    // Records in slot order, with no slot left reserved
    check(!reserve_held, $sformatf("%s: slot %0d reserved and never filled", name, reserved_slot));
    foreach (accepted[slot]) begin
      check(slot == work_count + 1 + transcripts.size(), $sformatf(
            "%s: no record in slot %0d", name, work_count + 1 + transcripts.size()));
      transcripts.push_back(accepted[slot]);
    end
    transcript_check.check_records(transcripts, work_count + 1);
    note($sformatf(
         "%s: %0d records checked in %0d cycles, estimate %0d",
         name,
         accepted.size(),
         cycles,
         estimate
         ));
  endtask

  // Engine idle, its bursts complete and the stand-in's ring writes in
  task automatic wait_idle(string name, int unsigned limit);
    int unsigned from = cycle;
    while (!(idle && reads_out == 0 && writes_out == 0 && rec_idle) && cycle - from < limit)
      @(posedge clk);
    check(idle && reads_out == 0 && writes_out == 0, $sformatf(
          "%s: not idle %0d cycles after the end (idle_o %0d, %0d reads, %0d writes out)",
          name,
          limit,
          idle,
          reads_out,
          writes_out
          ));
    repeat (50) begin
      @(posedge clk);
      if (!idle) begin
        check(0, $sformatf("%s: idle_o fell again without start_i", name));
        break;
      end
    end
  endtask

  // Jobs
  function automatic uv_job new_job(string name);
    uv_job job = new(Nucleotide != 0, name);
    job.threshold = 1;
    if (Nucleotide) begin
      job.fwd = 1;
      job.rev = 1;
      job.match = rand_range(1, 6);
      job.mismatch = rand_range(-6, -1);
      job.nscore = rand_range(-3, 1);
    end else begin
      job.alpha = rand_range(1, 32);
      job.blosum_like_matrix();
    end
    job.gap_open = rand_range(1, 14);
    job.gap_ext  = rand_range(0, job.gap_open);
    return job;
  endfunction

  function automatic void random_matrix(uv_job job);
    for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++) job.set_score(q, d, rand_range(-32, 31));
  endfunction

  // Copy of a query stretch with substitutions and gaps
  function automatic uv_sequence mutated_copy(uv_job job, int lead, int from, int count, int trail,
                                              int change_pct, int gap_pct);
    byte unsigned residues[$];
    uv_sequence   seq;
    for (int k = 0; k < lead; k++) residues.push_back(job.random_residue());
    for (int k = from; k < from + count && k < job.qlen; k++) begin
      if ($urandom_range(99) < gap_pct) begin
        if ($urandom_range(1)) continue;
        for (int g = rand_range(1, 6); g > 0; g--) residues.push_back(job.random_residue());
      end
      residues.push_back($urandom_range(99) < change_pct ? job.random_residue() : job.query[k]);
    end
    for (int k = 0; k < trail; k++) residues.push_back(job.random_residue());
    if (residues.size() == 0) residues.push_back(job.random_residue());
    seq = job.add_sequence(residues);
    return seq;
  endfunction

  // Reverse complement in place, so the reverse strand holds the copy
  function automatic void reverse_complement(uv_sequence seq);
    byte unsigned residues[] = new[seq.len];
    foreach (residues[k]) begin
      residues[k] = seq.residues[seq.len-1-k];
      if (residues[k] < 4) residues[k] = 3 - residues[k];
    end
    seq.residues = residues;
  endfunction

  int unsigned cycles_unused;

  task automatic run_random(string name, int qlen_max, int seqs, int len_max, int tb_sel);
    uv_job job = new_job(name);
    if (!Nucleotide && $urandom_range(2) == 0) random_matrix(job);
    job.random_query(rand_range(1, qlen_max));
    for (int s = 0; s < seqs; s++) begin
      int len = rand_range(1, len_max);
      case ($urandom_range(
          3
      ))
        0: void'(job.add_random_sequence(len));
        1: void'(mutated_copy(job, rand_range(0, 40), 0, job.qlen, rand_range(0, 40), 5, 2));
        default: begin
          int from = rand_range(0, job.qlen - 1);
          uv_sequence seq = mutated_copy(
              job, rand_range(0, 60), from, rand_range(1, job.qlen - from), rand_range(0, 60), 15, 4
          );
          if (Nucleotide && $urandom_range(1)) reverse_complement(seq);
        end
      endcase
    end
    job.threshold = rand_range(1, qlen_max < 100 ? 12 : 40);
    prepare(job);
    run_trace(job, tb_sel, -1, -1, 0, 0, cycles_unused);
  endtask

  // ACGG against ATGG and AA against A, with scores +1 and -1
  task automatic run_ties();
    uv_job job = new_job("ties");
    byte unsigned db1[] = '{0, 3, 2, 2};
    byte unsigned db2[] = '{0};
    job.gap_open = 5;
    job.gap_ext = rand_range(0, 5);
    job.alpha = 5;
    if (Nucleotide) begin
      job.match = 1;
      job.mismatch = -1;
      job.nscore = -1;
      job.rev = 0;
    end else begin
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 1 : -1);
    end
    job.query = '{0, 1, 2, 2};
    job.qlen  = 4;
    void'(job.add_sequence(db1));
    prepare(job);
    run_trace(job, 1, -1, -1, 0, 0, cycles_unused);
    begin
      expected_t x = model_header(job, 0);
      check(
          x.score == 2 && x.start_row == 3 && x.start_col == 3 && x.end_row == 4 && x.end_col == 4,
          "ties: model does not give (3, 3) to (4, 4) for ACGG against ATGG");
    end

    job = new_job("two end rows");
    job.gap_open = 5;
    job.gap_ext = 1;
    job.alpha = 5;
    if (Nucleotide) begin
      job.match = 1;
      job.mismatch = -1;
      job.nscore = -1;
      job.rev = 0;
    end else begin
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 1 : -1);
    end
    job.query = '{0, 0};
    job.qlen  = 2;
    void'(job.add_sequence(db2));
    prepare(job);
    run_trace(job, 2, -1, -1, 0, 0, cycles_unused);
    begin
      expected_t x = model_header(job, 0);
      check(
          x.score == 1 && x.start_row == 1 && x.start_col == 1 && x.end_row == 1 && x.end_col == 1,
          "ties: model does not give (1, 1) for AA against A");
    end
  endtask

  // Alignments that leave the band: a deletion and an insertion of 16 to 120
  // around a strong middle stretch, next to pairs with one long gap
  task automatic run_band();
    uv_job job = new_job("band exits");
    byte unsigned query[$];
    job.gap_open = rand_range(2, 8);
    job.gap_ext  = rand_range(0, 1);
    if (Nucleotide) begin
      job.match = 5;
      job.mismatch = -4;
      job.nscore = -2;
    end else begin
      job.alpha = 20;
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 6 : -4);
    end
    for (int variant = 0; variant < 6; variant++) begin
      int shift = variant < 4 ? 16 + variant * 6 : rand_range(40, 120);
      byte unsigned residues[$];
      byte unsigned stretch;
      for (int k = 0; k < 140 + shift; k++) begin
        stretch = job.random_residue();
        if (k < 40 || k >= 40 + shift) query.push_back(stretch);
        if (k >= 40 && k < 40 + shift) residues.push_back(job.random_residue());
        else residues.push_back(stretch);
        // The insertion that brings the path back to its first diagonal
        if (k == 99 + shift && variant % 2 == 0)
          for (int g = 0; g < shift; g++) query.push_back(job.random_residue());
      end
      void'(job.add_sequence(residues));
    end
    job.query = new[query.size()];
    foreach (query[k]) job.query[k] = query[k];
    job.qlen = query.size();
    job.threshold = 100;
    prepare(job);
    run_trace(job, 1, -1, -1, 0, 0, cycles_unused);
  endtask

  // Pairs built for the cases that the end of the test asks for, with fixed
  // scores and gap costs so that no draw can lose them:
  //   0: 40 matches, a deletion of 40, 60 matches, an insertion of 40 and 40
  //      matches, which leaves the band, as the 60 middle matches (300 or more)
  //      outweigh its two gaps of 49
  //   1: 40 matches, a deletion of 30 and 100 matches, inside the band
  //   2: 140 matches after 530 random residues, for the scratch area
  //   3: in the nucleotide build, the reverse complement of 120 matches
  // Copies hold no N, because N against N scores below a mismatch.
  task automatic run_built();
    uv_job job = new_job("built pairs");
    byte_queue_t query;
    byte_queue_t residues;
    byte_queue_t stretch;
    job.gap_open = 10;
    job.gap_ext  = 1;
    if (Nucleotide) begin
      job.match = 5;
      job.mismatch = -4;
      job.nscore = -2;
    end else begin
      job.alpha = 20;
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 6 : -4);
    end

    // Band exit
    stretch = plain_residues(job, 140);
    append(query, stretch, 0, 100);
    append_random(query, job, 40);
    append(query, stretch, 100, 40);
    residues.delete();
    append(residues, stretch, 0, 40);
    append_random(residues, job, 40);
    append(residues, stretch, 40, 100);
    void'(job.add_sequence(residues));

    // One deletion inside the band
    stretch = plain_residues(job, 140);
    append(query, stretch, 0, 140);
    residues.delete();
    append(residues, stretch, 0, 40);
    append_random(residues, job, 30);
    append(residues, stretch, 40, 100);
    void'(job.add_sequence(residues));

    // Long lead
    stretch = plain_residues(job, 140);
    append(query, stretch, 0, 140);
    residues.delete();
    append_random(residues, job, 530);
    append(residues, stretch, 0, 140);
    void'(job.add_sequence(residues));

    // Reverse strand
    if (Nucleotide) begin
      stretch = plain_residues(job, 120);
      append(query, stretch, 0, 120);
      residues.delete();
      append_random(residues, job, 20);
      append(residues, stretch, 0, 120);
      append_random(residues, job, 20);
      reverse_complement(job.add_sequence(residues));
    end

    job.query = new[query.size()];
    foreach (query[k]) job.query[k] = query[k];
    job.qlen = query.size();
    job.threshold = 100;
    prepare(job);
    check_built(job);
    run_trace(job, 1, -1, -1, 0, 0, cycles_unused);
  endtask

  // The model must find each built case among the hits
  function automatic void check_built(uv_job job);
    int exits = 0;
    int gapped = 0;
    int reverse = 0;
    int long_pairs = 0;
    for (int k = 0; k < uv_model_num_results(job.model); k++) begin
      expected_t x;
      if (!job.result_is_hit(k)) continue;
      x = model_header(job, k);
      if (x.band) exits++;
      else if (!x.limit && x.start_col - x.start_row != x.end_col - x.end_row) gapped++;
      reverse += int'(job.result_field(k, "strand"));
      if (job.seqs[job.result_field(k, "index")].len > 512) long_pairs++;
    end
    check(exits > 0, "built pairs: the model puts no pair outside the band");
    check(gapped > 0, "built pairs: the model has no pair that needs a gap");
    check(long_pairs > 0, "built pairs: no traced sequence longer than 512 residues");
    if (Nucleotide) check(reverse > 0, "built pairs: the model has no reverse-strand hit");
  endfunction

  function automatic byte_queue_t plain_residues(uv_job job, int count);
    byte_queue_t residues;
    for (int k = 0; k < count; k++)
    residues.push_back(Nucleotide ? 8'($urandom_range(3)) : job.random_residue());
    return residues;
  endfunction

  function automatic void append(ref byte_queue_t residues, input byte_queue_t from, int first,
                                 int count);
    for (int k = first; k < first + count; k++) residues.push_back(from[k]);
  endfunction

  function automatic void append_random(ref byte_queue_t residues, input uv_job job, int count);
    for (int k = 0; k < count; k++) residues.push_back(job.random_residue());
  endfunction

  // Exact scores above 32767: W against W at +31
  task automatic run_limit(int length);
    uv_job job = new_job($sformatf("limit %0d", length));
    byte unsigned residues[];
    job.gap_open = 11;
    job.gap_ext  = 1;
    if (Nucleotide) begin
      job.match = 31;
      job.mismatch = -31;
      job.nscore = -31;
      job.rev = 0;
    end else begin
      job.alpha = 20;
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 31 : -8);
    end
    job.query = new[length];
    job.qlen  = length;
    foreach (job.query[k]) job.query[k] = Nucleotide ? 8'd3 : 8'd18;
    residues = new[length];
    foreach (residues[k]) residues[k] = job.query[k];
    void'(job.add_sequence(residues));
    // A second pair just under the limit: 1056 x 31 = 32736
    residues = new[1056];
    foreach (residues[k]) residues[k] = job.query[k];
    void'(job.add_sequence(residues));
    job.threshold = 100;
    prepare(job);
    run_trace(job, 1, -1, -1, 0, 0, cycles_unused);
  endtask

  // Every score negative: no hit, so an empty work list
  task automatic run_negative();
    uv_job job = new_job("negative scores");
    if (Nucleotide) begin
      job.match = -1;
      job.mismatch = -2;
      job.nscore = -3;
    end else begin
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, rand_range(-32, -1));
    end
    job.random_query(rand_range(1, 300));
    for (int s = 0; s < 5; s++) void'(job.add_random_sequence(rand_range(1, 300)));
    job.threshold = 0;
    prepare(job);
    check(uv_model_num_hits(job.model) == 0, "negative scores: the model finds a hit");
    run_trace(job, 1 + $urandom_range(1), -1, -1, 0, 0, cycles_unused);
  endtask

  // Job for the error runs: a query of several engine strips against sequences
  // too long for the on-chip boundary row, so the scratch area is used.
  // With weak match scores the copies can stay below the threshold, so the job is
  // drawn again until it has a list entry to fault.
  function automatic uv_job error_job(string name);
    uv_job job;
    do begin
      job = new_job(name);
      job.random_query(rand_range(3 * TracePes, 8 * TracePes));
      void'(mutated_copy(job, 520, 0, job.qlen, 30, 10, 3));
      void'(job.add_random_sequence(rand_range(50, 200)));
      void'(mutated_copy(job, 10, job.qlen / 2, job.qlen / 2, 520, 10, 3));
      job.threshold = 30;
      prepare(job);
    end while (uv_model_num_list(
        job.model
    ) == 0);
    return job;
  endfunction

  task automatic run_errors();
    uv_job job;
    for (int variant = 0; variant < 5; variant++) begin
      int client = variant == 4 ? ClientTbWrite : ClientTbRead;
      logic [1:0] resp = variant % 2 ? RespDecerr : RespSlverr;
      int pages;
      job   = error_job($sformatf("bus error %0d", variant));
      pages = need_pages(job, 1);
      run_trace_fault(job, variant, resp, pages, client);
    end

    // Scratch area one page short of the boundary rows of the longest traced
    // sequence, which fails before the pair's first pass
    job = error_job("scratch too small");
    begin
      int pages = boundary_pages(job, 1);
      if (pages == 1) begin
        void'(mutated_copy(job, 600, 0, job.qlen, 0, 10, 0));
        prepare(job);
        pages = boundary_pages(job, 1);
      end
      run_trace(job, 1, CodeSpillOverflow, -1, 0, pages - 1, cycles_unused);
    end
    run_scratch_need();
  endtask

  // Fault on one of the engine's buffers: 0 work list, 1 query, 2 a traced
  // sequence, 3 scratch reads, 4 scratch writes
  task automatic run_trace_fault(uv_job job, int variant, logic [1:0] resp, int pages, int client);
    addr_t lo;
    addr_t hi;
    int k = uv_model_list_result(job.model, 0);
    uv_sequence seq = job.seqs[job.result_field(k, "index")];
    int unsigned errors_before;
    case (variant)
      0: begin
        lo = job.ring_addr + SlotBytes;
        hi = lo + SlotBytes;
      end
      1: begin
        lo = job.query_addr;
        hi = lo + 16;
      end
      2: begin
        lo = seq.addr + 16;
        hi = seq.addr + seq.record_bytes(Nucleotide);
      end
      default: begin
        lo = 0;
        hi = 0;
      end
    endcase
    // The scratch area is placed by run_trace, so fault the whole window it takes from
    if (variant >= 3) begin
      lo = alloc.next;
      hi = alloc.next + PageSize * (pages + 4);
    end
    u_mem.add_error_range(variant == 4, lo, hi, resp);
    errors_before = u_mem.rd_err_beats + u_mem.wr_err_bursts;
    run_trace(job, 1, CodeBusError, client, 0, pages, cycles_unused);
    check(u_mem.rd_err_beats + u_mem.wr_err_bursts > errors_before, $sformatf(
          "%s: the memory returned no error response", job.name));
    u_mem.clear_errors();
  endtask

  // Stop in the middle of a long traceback, then a normal run
  task automatic run_stop();
    uv_job job = new_job("stopped");
    job.random_query(rand_range(300, 600));
    void'(mutated_copy(job, 20, 0, job.qlen, 20, 10, 3));
    void'(mutated_copy(job, 20, 0, job.qlen, 20, 10, 3));
    job.threshold = 20;
    prepare(job);
    run_trace(job, 1, -1, -1, rand_range(200, 3000), 0, cycles_unused);
  endtask

  // Built pairs. Each builder gives the alignment it plants as runs, and
  // check_planted makes sure that the model traces the pair from the planted
  // start to the planted end inside the band, and that the planted runs score
  // its exact score there. Matches score 6 and mismatches -4 unless given.
  typedef struct {
    int start_row;
    int start_col;
    int end_row;
    int end_col;
    int ops[$];
    int lens[$];
  } planted_t;

  function automatic void identity_scores(uv_job job, int match, int mismatch);
    job.alpha = 20;
    if (Nucleotide) begin
      job.match = match;
      job.mismatch = mismatch;
      job.nscore = mismatch;
      job.rev = 0;
    end else begin
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? match : mismatch);
    end
  endfunction

  // Residues for planted stretches and for fill that matches none of them
  function automatic byte unsigned planted_residue();
    return Nucleotide ? 8'($urandom_range(3)) : 8'($urandom_range(18));
  endfunction

  function automatic byte unsigned fill_residue();
    return Nucleotide ? 8'd4 : 8'd19;
  endfunction

  function automatic void set_ends(ref planted_t plan, input int start_row, input int start_col,
                                   input int end_row, input int end_col);
    plan.start_row = start_row;
    plan.start_col = start_col;
    plan.end_row   = end_row;
    plan.end_col   = end_col;
    plan.ops.delete();
    plan.lens.delete();
  endfunction

  // A run longer than the transcript's length field is planted as runs of
  // MaxRunLength and then the rest, the way a transcript carries it
  localparam int MaxRunLength = 16383;

  function automatic void add_run(ref planted_t plan, input int op, input int len);
    while (len > MaxRunLength) begin
      plan.ops.push_back(op);
      plan.lens.push_back(MaxRunLength);
      len -= MaxRunLength;
    end
    plan.ops.push_back(op);
    plan.lens.push_back(len);
  endfunction

  function automatic void set_query(uv_job job, byte_queue_t query);
    job.query = new[query.size()];
    foreach (query[k]) job.query[k] = query[k];
    job.qlen = query.size();
  endfunction

  function automatic bit check_planted(uv_job job, planted_t plan);
    expected_t x = model_header(job, 0);
    int rescored;
    int violations;
    check(uv_model_num_results(job.model) == 1, $sformatf(
          "%s: %0d results, the bench plants one pair", job.name, uv_model_num_results(job.model)));
    check(
        x.status == 0 && !x.limit && !x.band && x.start_row == plan.start_row &&
            x.start_col == plan.start_col && x.end_row == plan.end_row &&
            x.end_col == plan.end_col,
        $sformatf(
        "%s: the model traces (%0d, %0d) to (%0d, %0d) with BAND %0d, planted (%0d, %0d) to (%0d, %0d)",
        job.name,
        x.start_row,
        x.start_col,
        x.end_row,
        x.end_col,
        x.band,
        plan.start_row,
        plan.start_col,
        plan.end_row,
        plan.end_col
        ));
    uv_model_clear_runs();
    foreach (plan.ops[r]) uv_model_add_run(plan.ops[r], plan.lens[r]);
    violations = uv_model_rescore(job.model, 0, x.start_row, x.start_col, x.end_row, x.end_col,
                                  BandMargin, rescored);
    check(violations == 0 && rescored == x.score, $sformatf(
          "%s: the planted runs rescore to %0d with violations %b, the exact score is %0d",
          job.name,
          rescored,
          violations,
          x.score
          ));
    return violations == 0 && rescored == x.score && x.band == 0;
  endfunction

  // Two planted stretches around one deletion of gap columns: rows 1 to
  // rows, from (1, 1) to (rows, rows + gap)
  function automatic uv_job deletion_pair(string name, int rows, int gap, int match,
                                          output planted_t plan);
    uv_job job = new_job(name);
    byte_queue_t query;
    byte_queue_t residues;
    byte_queue_t stretch;
    identity_scores(job, match, -4);
    job.gap_open = 11;
    job.gap_ext  = 0;
    for (int k = 0; k < rows; k++) stretch.push_back(planted_residue());
    append(query, stretch, 0, rows);
    append(residues, stretch, 0, rows / 2);
    for (int k = 0; k < gap; k++) residues.push_back(planted_residue());
    append(residues, stretch, rows / 2, rows - rows / 2);
    set_query(job, query);
    void'(job.add_sequence(residues));
    job.threshold = 1;
    set_ends(plan, 1, 1, rows, rows + gap);
    add_run(plan, 0, rows / 2);
    add_run(plan, 2, gap);
    add_run(plan, 0, rows - rows / 2);
    return job;
  endfunction

  // 1000 x 1000 with the widest band: query rows 501 to 1000 against the
  // whole sequence, with a deletion of 500 in the middle, from (501, 1) to
  // (1000, 1000), so dl = -516 and dh = 16
  function automatic uv_job widest_band_pair(string name, output planted_t plan);
    uv_job job = new_job(name);
    byte_queue_t query;
    byte_queue_t residues;
    byte_queue_t stretch;
    identity_scores(job, 6, -4);
    job.gap_open = 11;
    job.gap_ext  = 1;
    for (int k = 0; k < 500; k++) query.push_back(planted_residue());
    for (int k = 0; k < 500; k++) stretch.push_back(planted_residue());
    append(query, stretch, 0, 500);
    append(residues, stretch, 0, 250);
    for (int k = 0; k < 500; k++) residues.push_back(planted_residue());
    append(residues, stretch, 250, 250);
    set_query(job, query);
    void'(job.add_sequence(residues));
    job.threshold = 100;
    set_ends(plan, 501, 1, 1000, 1000);
    add_run(plan, 0, 250);
    add_run(plan, 2, 500);
    add_run(plan, 0, 250);
    return job;
  endfunction

  // 1000 x 1000 whose every best alignment has 799 runs: 200 units of two
  // matches, a deletion of one, two matches and an insertion of one. The gap
  // residues match nothing, and a gap opens at 3, so each unit gains 24 - 6.
  function automatic uv_job many_runs_pair(string name, output planted_t plan);
    uv_job job = new_job(name);
    byte_queue_t query;
    byte_queue_t residues;
    identity_scores(job, 6, -4);
    job.gap_open = 3;
    job.gap_ext  = 1;
    set_ends(plan, 1, 1, 999, 1000);
    for (int unit = 0; unit < 200; unit++) begin
      byte unsigned lead [2];
      byte unsigned trail[2];
      foreach (lead[k]) lead[k] = planted_residue();
      foreach (trail[k]) trail[k] = planted_residue();
      query.push_back(lead[0]);
      query.push_back(lead[1]);
      query.push_back(trail[0]);
      query.push_back(trail[1]);
      query.push_back(fill_residue());
      residues.push_back(lead[0]);
      residues.push_back(lead[1]);
      residues.push_back(fill_residue());
      residues.push_back(trail[0]);
      residues.push_back(trail[1]);
      add_run(plan, 0, 2);
      add_run(plan, 2, 1);
      add_run(plan, 0, 2);
      if (unit < 199) add_run(plan, 1, 1);
    end
    set_query(job, query);
    void'(job.add_sequence(residues));
    job.threshold = 100;
    return job;
  endfunction

  // Path along the band's edge: 40 matches, a gap of 16, 1,500 matches on
  // diagonal 16 (or -16 with below set), the opposite gap of 16 and 40
  // matches, from (1, 1) to (1596, 1596). With ds = de = 0 the band's last
  // column in strip t is bottom(t) + 16, so the path runs through the
  // window's last column in the bottom row of every strip it crosses, and
  // the diagonal into that cell comes from the border column above it.
  // Below the diagonal it runs through the first column of the top row of
  // every strip instead.
  function automatic uv_job edge_pair(string name, bit below, output planted_t plan);
    uv_job job = new_job(name);
    byte_queue_t query;
    byte_queue_t residues;
    byte_queue_t stretch;
    identity_scores(job, 6, -4);
    job.gap_open = 11;
    job.gap_ext  = 1;
    for (int k = 0; k < 1580; k++) stretch.push_back(planted_residue());
    append(query, stretch, 0, 1540);
    for (int k = 0; k < 16; k++) query.push_back(fill_residue());
    append(query, stretch, 1540, 40);
    append(residues, stretch, 0, 40);
    for (int k = 0; k < 16; k++) residues.push_back(fill_residue());
    append(residues, stretch, 40, 1540);
    set_ends(plan, 1, 1, 1596, 1596);
    add_run(plan, 0, 40);
    add_run(plan, below ? 1 : 2, 16);
    add_run(plan, 0, 1500);
    add_run(plan, below ? 2 : 1, 16);
    add_run(plan, 0, 40);
    if (below) begin
      set_query(job, residues);
      void'(job.add_sequence(query));
    end else begin
      set_query(job, query);
      void'(job.add_sequence(residues));
    end
    job.threshold = 100;
    return job;
  endfunction

  // Words of every strip of the banded pass and the number of windows
  function automatic void band_words(expected_t x, output int strip_words[$], output int windows);
    int strips = uv_model_band_strips(x.start_row, x.start_col, x.end_row, x.end_col);
    int total;
    strip_words.delete();
    for (int t = 0; t < strips; t++)
    strip_words.push_back(
        uv_model_band_strip_word(x.start_row, x.start_col, x.end_row, x.end_col, t + 1
        ) - uv_model_band_strip_word(x.start_row, x.start_col, x.end_row, x.end_col, t));
    total   = uv_model_band_strip_word(x.start_row, x.start_col, x.end_row, x.end_col, strips);
    windows = (total + DirWindowWords - 1) / DirWindowWords;
  endfunction

  // One traced pair with the direction RAM watched, checked against the model
  task automatic run_watched(uv_job job, bit check_cycles, output int unsigned cycles);
    expected_t x;
    int strips;
    x = model_header(job, 0);
    strips = x.start_row == 0 ? 0 :
        uv_model_band_strips(x.start_row, x.start_col, x.end_row, x.end_col);
    dir_reset(x);
    dir_watch = 1'b1;
    run_trace(job, 1, -1, -1, 0, 0, cycles);
    dir_watch = 1'b0;
    if (strips != 0 && !x.band) void'(check_reruns(job, 0, check_cycles));
  endtask

  // OPS of the one transcript of the last run
  function automatic int last_ops();
    foreach (accepted[a])
    if (int'(accepted[a][7:0]) == TypeTranscript) return int'(accepted[a][159:128]);
    return -1;
  endfunction

  // Bands of 16 windows or more, with strips narrower than a window (800 x
  // 2,250, a deletion of 1,450, strips of about 1,580 words) and wider than
  // one (300 x 4,300, a deletion of 4,000, strips of about 4,130 words)
  task automatic run_windows(bit wide);
    planted_t plan;
    uv_job job;
    expected_t x;
    int strip_words[$];
    int windows;
    int narrowest;
    int widest;
    int unsigned cycles;
    if (wide) job = deletion_pair("wide strips", 300, 4000, 6, plan);
    else job = deletion_pair("narrow strips", 800, 1450, 6, plan);
    prepare(job);
    void'(check_planted(job, plan));
    x = model_header(job, 0);
    band_words(x, strip_words, windows);
    narrowest = strip_words[0];
    widest = strip_words[0];
    foreach (strip_words[t]) begin
      if (strip_words[t] < narrowest) narrowest = strip_words[t];
      if (strip_words[t] > widest) widest = strip_words[t];
    end
    note($sformatf(
         "%s: %0d strips of %0d to %0d words, %0d windows",
         job.name,
         strip_words.size(),
         narrowest,
         widest,
         windows
         ));
    check(windows >= 16, $sformatf("%s: %0d windows, at least 16 wanted", job.name, windows));
    if (wide)
      check(narrowest > DirWindowWords, $sformatf(
            "%s: a strip of %0d words is not wider than a window", job.name, narrowest));
    else
      check(widest < DirWindowWords, $sformatf(
            "%s: a strip of %0d words is not narrower than a window", job.name, widest));
    run_watched(job, 1'b1, cycles);
  endtask

  // Reruns over a path along the band's edge, their words against the first
  // run's. The pair has five windows, and the path crosses the boundaries of
  // the checkpoint strips on the edge.
  task automatic run_edge(bit below);
    planted_t plan;
    uv_job job = edge_pair(below ? "edge below" : "edge above", below, plan);
    expected_t x;
    int strips;
    int crossings = 0;
    int unsigned cycles;
    prepare(job);
    void'(check_planted(job, plan));
    x = model_header(job, 0);
    strips = uv_model_band_strips(x.start_row, x.start_col, x.end_row, x.end_col);
    for (int s = 1; s < strips; s++) begin
      int top;
      int bottom;
      int first_col;
      int last_col;
      int row;
      bit on_edge;
      if (uv_model_band_checkpoint(x.start_row, x.start_col, x.end_row, x.end_col, s) < 0) continue;
      if (below) begin
        uv_model_band_window(x.start_row, x.start_col, x.end_row, x.end_col, s - 1, top, bottom,
                             first_col, last_col);
        row = top;
        on_edge = first_col == top - 16;
      end else begin
        uv_model_band_window(x.start_row, x.start_col, x.end_row, x.end_col, s, top, bottom,
                             first_col, last_col);
        row = bottom;
        on_edge = last_col == bottom + 16;
      end
      // The stretch on diagonal 16 takes rows 41 to 1540, on -16 rows 57 to 1556
      if (on_edge && (below ? row > 57 && row <= 1556 : row >= 41 && row < 1540)) crossings++;
    end
    check(crossings >= 2, $sformatf(
          "%s: the path crosses %0d checkpoint strip boundaries on the edge", job.name, crossings));
    run_watched(job, 1'b1, cycles);
  endtask

  // Scratch need of a short pair with two windows: 64 x 1,114 with a
  // deletion of 1,050 has strips of 1,165 words, so strip 1 holds word 2,048
  // and is a checkpoint. B is 3 pages and R 2, so the need is 5 pages. One
  // page short passes the check of B and fails the one of B + C x R.
  task automatic run_scratch_need();
    planted_t plan;
    uv_job job = deletion_pair("scratch need", 64, 1050, Nucleotide ? 5 : 6, plan);
    expected_t x;
    int strip_words[$];
    int windows;
    int checkpoints;
    int pages;
    int boundary_pages;
    prepare(job);
    void'(check_planted(job, plan));
    x = model_header(job, 0);
    band_words(x, strip_words, windows);
    checkpoints = uv_model_band_checkpoints(x.start_row, x.start_col, x.end_row, x.end_col);
    pages = need_pages(job, 1);
    boundary_pages = int'((uv_model_scratch_bytes(job.seqs[0].len, 0) + PageSize - 1) / PageSize);
    check(windows == 2 && checkpoints == 1 && pages - 1 >= boundary_pages, $sformatf(
          "%s: %0d windows, %0d checkpoints, need %0d pages with %0d for the boundary rows",
          job.name,
          windows,
          checkpoints,
          pages,
          boundary_pages
          ));
    note($sformatf("%s: %0d pages, one short", job.name, pages));
    run_trace(job, 1, CodeSpillOverflow, -1, 0, pages - 1, cycles_unused);
    job.name = "scratch at the need";
    note($sformatf("%s: %0d pages", job.name, pages));
    run_trace(job, 1, -1, -1, 0, pages, cycles_unused);
  endtask

  // Transcript of more than 512 runs on a 1000 x 1000 pair, every operation
  // record checked against the header's OPS and the rescoring
  task automatic run_many_runs();
    planted_t plan;
    uv_job job = many_runs_pair("many runs", plan);
    prepare(job);
    void'(check_planted(job, plan));
    run_trace(job, 1, -1, -1, 0, 0, cycles_unused);
    check(last_ops() > 512, $sformatf(
          "%s: OPS %0d, the pair needs more than 512", job.name, last_ops()));
  endtask

  // Cycles of one 1000 x 1000 protein pair from its first sequence read to the
  // B response of its last record
  typedef enum int {
    ShapeNearDiagonal,
    ShapeLongGaps,
    ShapeWidestBand,
    ShapeManyRuns
  } shape_e;

  task automatic run_cycles(string name, shape_e shape);
    uv_job job;
    byte unsigned residues[$];
    planted_t plan;
    int unsigned cycles;
    case (shape)
      ShapeWidestBand: job = widest_band_pair(name, plan);
      ShapeManyRuns:   job = many_runs_pair(name, plan);
      default: begin
        job = new_job(name);
        job.alpha = 20;
        job.blosum_like_matrix();
        job.gap_open = 11;
        job.gap_ext  = 1;
        job.random_query(1000);
        if (shape == ShapeLongGaps) begin
          // Diagonals 0, +120 and +200: two long deletions inside the band
          for (int k = 0; k < 300; k++) residues.push_back(job.query[k]);
          for (int k = 0; k < 120; k++) residues.push_back(job.random_residue());
          for (int k = 300; k < 580; k++) residues.push_back(job.query[k]);
          for (int k = 0; k < 80; k++) residues.push_back(job.random_residue());
          for (int k = 580; k < 800; k++) residues.push_back(job.query[k]);
        end else begin
          foreach (job.query[k])
          residues.push_back($urandom_range(9) == 0 ? job.random_residue() : job.query[k]);
        end
        void'(job.add_sequence(residues));
        job.threshold = 100;
      end
    endcase
    prepare(job);
    if (shape == ShapeWidestBand || shape == ShapeManyRuns) void'(check_planted(job, plan));
    rec_ready_pct = 100;
    cycle_tags.delete();
    band_runs = 0;
    breakdown_on = 1'b1;
    run_watched(job, 1'b1, cycles);
    breakdown_on = 1'b0;
    if (shape == ShapeManyRuns)
      check(last_ops() > 512, $sformatf(
            "%s: OPS %0d, the pair needs more than 512", name, last_ops()));
    check(first_read_seen, $sformatf("%s: no traceback read after the work list", name));
    check(last_ring_b_cycle > first_read_cycle, $sformatf(
          "%s: no ring write after the first read", name));
    cycles = last_ring_b_cycle - first_read_cycle;
    note($sformatf(
         "traceback cycles %s: %0d from the first sequence read to the last record's B (target %0d), %0d records",
         name,
         cycles,
         CycleTarget,
         accepted.size()
         ));
    check(cycles <= CycleTarget, $sformatf(
          "%s: %0d cycles, above the target of %0d", name, cycles, CycleTarget));
    note($sformatf(
         "traceback cycles %s: work list read %0d, from the ring writes being in to the first sequence read",
         name,
         first_read_cycle - ring_in_cycle
         ));
    print_breakdown(name, first_read_cycle, last_ring_b_cycle);
    rec_ready_pct = 70;
  endtask

  // Longest pair: rows x cols (8,192 x 65,535 unless given) from (1, 1) to
  // (rows, cols), matches at 3 so the score stays below 32,767, with one
  // deletion of cols - rows, so the band spans every column of nearly every
  // strip. The specification gives about 3 x 10^8 cycles at full size. A
  // smaller pair is held to that figure scaled by the area of the pair and
  // its band, which is looser than the full-size figure, because the reruns
  // of strips wider than a window grow faster than the area.
  localparam longint LongestCycles = 300_000_000;
  localparam int LongestRows = 8192;
  localparam int LongestCols = 65535;

  function automatic longint band_cells(int rows, int cols);
    longint cells = 0;
    int strips = uv_model_band_strips(1, 1, rows, cols);
    for (int t = 0; t < strips; t++) begin
      int top;
      int bottom;
      int first_col;
      int last_col;
      uv_model_band_window(1, 1, rows, cols, t, top, bottom, first_col, last_col);
      cells += longint'(bottom - top + 1) * (last_col - first_col + 1);
    end
    return cells;
  endfunction

  task automatic run_longest(int rows, int cols);
    planted_t plan;
    uv_job job = deletion_pair(
        $sformatf("longest %0d x %0d", rows, cols), rows, cols - rows, 3, plan
    );
    longint bound;
    int unsigned cycles;
    bound = longint'(real'(LongestCycles) * (real'(rows) * cols + band_cells(rows, cols)) /
                     (real'(LongestRows) * LongestCols + band_cells(LongestRows, LongestCols)));
    prepare(job);
    void'(check_planted(job, plan));
    rec_ready_pct = 100;
    run_watched(job, 1'b0, cycles);
    check(first_read_seen && last_ring_b_cycle > first_read_cycle, $sformatf(
          "%s: no ring write after the first read", job.name));
    cycles = last_ring_b_cycle - first_read_cycle;
    note($sformatf(
         "traceback cycles %s: %0d from the first sequence read to the last record's B, bound %0d",
         job.name,
         cycles,
         bound
         ));
    check(cycles <= bound, $sformatf("%s: %0d cycles, above %0d", job.name, cycles, bound));
    rec_ready_pct = 70;
  endtask

  // Job read from a fixture file: keywords with their values, and # comments
  task automatic run_fixture(string path, string name);
    uv_job job = new_job(name);
    int fd = $fopen(path, "r");
    string word;
    string comment;
    int value;
    int count;
    int found;
    int tb_sel = 1;
    byte unsigned residues[];
    int unsigned cycles;
    check(fd != 0, $sformatf("fixture %s cannot be read", path));
    if (fd == 0) return;
    forever begin
      found = $fscanf(fd, "%s", word);
      if (found != 1) break;
      if (word.substr(0, 0) == "#") begin
        void'($fgets(comment, fd));
        continue;
      end
      if (word == "matrix") begin
        count = 0;
        for (int q = 0; q < 32; q++)
        for (int d = 0; d < 32; d++) begin
          count += $fscanf(fd, "%d", value);
          job.set_score(q, d, value);
        end
        check(count == 1024, $sformatf("fixture %s: matrix of %0d scores", path, count));
        continue;
      end
      found = $fscanf(fd, "%d", value);
      check(found == 1, $sformatf("fixture %s: no value after %s", path, word));
      case (word)
        "alpha": job.alpha = value;
        "gap_open": job.gap_open = value;
        "gap_ext": job.gap_ext = value;
        "threshold": job.threshold = value;
        "tb_sel": tb_sel = value;
        "match": job.match = value;
        "mismatch": job.mismatch = value;
        "n_score": job.nscore = value;
        "query", "sequence": begin
          residues = new[value];
          count = 0;
          foreach (residues[k]) count += $fscanf(fd, "%d", residues[k]);
          check(count == value, $sformatf(
                "fixture %s: %s of %0d residues holds %0d", path, word, value, count));
          if (word == "query") begin
            job.query = residues;
            job.qlen  = value;
          end else begin
            void'(job.add_sequence(residues));
          end
        end
        default: check(0, $sformatf("fixture %s: unknown keyword %s", path, word));
      endcase
    end
    $fclose(fd);
    check(job.qlen > 0 && job.seqs.size() > 0, {"fixture ", path, ": no query or no sequence"});
    prepare(job);
    cycle_tags.delete();
    band_runs = 0;
    breakdown_on = 1'b1;
    run_trace(job, tb_sel, -1, -1, 0, 0, cycles);
    breakdown_on = 1'b0;
    if (first_read_seen && last_ring_b_cycle > first_read_cycle)
      print_breakdown(name, first_read_cycle, last_ring_b_cycle);
  endtask

  // Test sequence
  string seed_name;
  string phase;
  string build_name;
  int unsigned watchdog;
  int unsigned fixed_read_latency;

  initial begin
    job_stop = 1'b0;
    start = 1'b0;
    job_cfg = '0;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "alder";
    if (!$value$plusargs("phase=%s", phase)) phase = "all";
    if (Nucleotide) build_name = "nucleotide";
    else build_name = "protein";
    void'($urandom(seed_of({build_name, " ", seed_name})));
    u_mem.seed_timing(seed_of({build_name, " ", seed_name, " memory"}));
    row_draws = seed_of({build_name, " ", seed_name, " rows"});
    rec_draws = seed_of({build_name, " ", seed_name, " records"});
    alloc = new(48'h0000_4100_0000_0000 + 48'h10_0000 * $urandom_range(255));
    park_stimulus();

    u_mem.set_read_latency(1, 200);
    u_mem.set_write_latency(1, 40);
    u_mem.set_stalls(15, 15, 15, 10, 10);
    u_mem.set_ordering(1'b1, 1'b1);
    if (phase != "all" && phase != "fixture") u_mem.set_stalls(0, 0, 0, 0, 0);

    // Every read at the same latency, the worst that the cycle target allows,
    // and write responses anywhere up to it
    if ($value$plusargs("read_latency=%d", fixed_read_latency)) begin
      u_mem.set_read_latency(fixed_read_latency, fixed_read_latency);
      u_mem.set_write_latency(1, fixed_read_latency);
    end

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    check(idle === 1'b1, "idle_o low after reset");
    resume_stimulus();

    if (phase == "cycles") begin
      run_cycles("near diagonal", ShapeNearDiagonal);
      run_cycles("long gaps", ShapeLongGaps);
      run_cycles("widest band", ShapeWidestBand);
      run_cycles("many runs", ShapeManyRuns);
    end else if (phase == "windows") begin
      run_windows(1'b0);
      run_windows(1'b1);
      run_edge(1'b0);
      run_edge(1'b1);
    end else if (phase == "longest") begin
      int rows = LongestRows;
      int cols = LongestCols;
      void'($value$plusargs("rows=%d", rows));
      void'($value$plusargs("cols=%d", cols));
      run_longest(rows, cols);
    end else if (phase == "fixture") begin
      string path;
      if (!$value$plusargs("fixture=%s", path)) path = "";
      run_fixture(path, seed_name);
    end else begin
      // A phase can be left out with +skip_<phase>, to reach the later ones
      if (!$test$plusargs("skip_ties")) run_ties();
      if (!$test$plusargs("skip_small")) run_random("small pairs", 40, 12, 120, 1);
      if (!$test$plusargs("skip_medium")) run_random("medium pairs", 400, 6, 700, 2);
      if (!$test$plusargs("skip_negative")) run_negative();
      if (!$test$plusargs("skip_band")) run_band();
      if (!$test$plusargs("skip_built")) run_built();
      if (!$test$plusargs("skip_many_runs")) run_many_runs();
      if (!$test$plusargs("skip_errors")) run_errors();
      run_random("after the errors", 100, 4, 300, 1);
      if (!$test$plusargs("skip_stop")) run_stop();
      run_random("after the stop", 200, 4, 400, 2);
      if (!$test$plusargs("skip_long")) run_random("long pairs", 2000, 2, 2000, 1);
      if (!$test$plusargs("skip_limit")) run_limit(seed_name == "alder" ? 2000 : 1100);
      note($sformatf("cover: %s", trace_cover()));
      check(uv_trace_check::bands > 0 && uv_trace_check::limits > 0 && uv_trace_check::gapped > 0,
            "stimulus missed a band exit, the limit or a gapped transcript");
      if (Nucleotide)
        check(uv_trace_check::reverse > 0, "stimulus missed a reverse-strand transcript");
      note($sformatf(
           "boundary rows: %0d strips from the on-chip row, %0d scratch writes",
           strips_on_chip,
           scratch_writes_total
           ));
      check(strips_on_chip > 0 && scratch_writes_total > 0,
            "stimulus missed the on-chip boundary row or the scratch area");
    end

    check(write_last_errors == 0, $sformatf(
          "%0d scratch write beats with a wrong last flag", write_last_errors));
    $display("traceback %s %s: %0d passed, %0d failed", build_name, seed_name, checks_passed,
             checks_failed);
    if (checks_failed != 0 || checks_passed == 0) $fatal(1, "traceback failed");
    $finish;
  end

  // Cycle watchdog over the whole run
  initial begin
    // Five times the longest seed seen (about 2 million cycles), so a hang fails
    // well inside the 900 s limit of make
    watchdog = 10_000_000;
    void'($value$plusargs("max_cycles=%d", watchdog));
    wait (cycle > watchdog);
    $display("traceback: watchdog expired after %0d cycles", cycle);
    $display("traceback %s %s: %0d passed, %0d failed", build_name, seed_name, checks_passed,
             checks_failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
