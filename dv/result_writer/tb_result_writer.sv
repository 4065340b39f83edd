// Result writer unit testbench, with the DMA and the AXI memory model
`include "uv_assert.svh"

module tb_result_writer;
  import uv_pkg::*;

  localparam longint unsigned CycleLimit = 2_000_000;

  // Merging rules the reference applies
  localparam int unsigned IdleFlush = 16;
  localparam int unsigned RunMax = BurstMax / RecBeats;
  localparam int unsigned SlotsPerPage = PageBytes / RecBytes;

  localparam logic [1:0] RespSlverr = 2'b10;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] data_t;

  typedef enum int {
    KindFilter,
    KindEngine,
    KindReserve,
    KindFill
  } kind_e;

  // One record or reservation as the writer took it
  typedef struct {
    kind_e           kind;
    uv_rec_t         data;
    longint unsigned offer;
    longint unsigned accept;
  } taken_t;

  // One write burst, as the reference predicts it or as AW carried it
  typedef struct {
    addr_t       addr;
    int unsigned beats;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  // Writer ports
  uv_job_cfg_t                      job_cfg;
  logic                             job_start;
  logic                             job_stop;
  logic                             flush;
  logic                             rec_valid;
  logic                             rec_ready;
  uv_rec_t                          rec;
  logic                             tb_rec_valid;
  logic                             tb_rec_ready;
  logic                             tb_reserve;
  logic                             tb_fill;
  uv_rec_t                          tb_rec;
  logic          [   RingSizeW-1:0] rec_count;
  logic                             rec_idle;
  logic                             cmpl_valid;
  logic                             cmpl_ready;
  uv_cmpl_req_t                     cmpl;
  logic                             cmpl_done;
  logic                             cmpl_err;
  uv_unit_err_t                     unit_err;
  logic                             writer_idle;

  // DMA client ports
  logic          [NumRdClients-1:0] rd_req_ready;
  logic          [NumRdClients-1:0] rd_data_valid;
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

  // AXI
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

  uv_result_writer u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_cfg_i      (job_cfg),
      .job_start_i    (job_start),
      .job_stop_i     (job_stop),
      .flush_i        (flush),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .tb_rec_valid_i (tb_rec_valid),
      .tb_rec_ready_o (tb_rec_ready),
      .tb_reserve_i   (tb_reserve),
      .tb_fill_i      (tb_fill),
      .tb_rec_i       (tb_rec),
      .rec_count_o    (rec_count),
      .rec_idle_o     (rec_idle),
      .cmpl_valid_i   (cmpl_valid),
      .cmpl_ready_o   (cmpl_ready),
      .cmpl_i         (cmpl),
      .cmpl_done_o    (cmpl_done),
      .cmpl_err_o     (cmpl_err),
      .wr_req_valid_o (wr_req_valid[WrResult]),
      .wr_req_ready_i (wr_req_ready[WrResult]),
      .wr_req_o       (wr_req[WrResult]),
      .wr_data_valid_o(wr_data_valid[WrResult]),
      .wr_data_ready_i(wr_data_ready[WrResult]),
      .wr_data_o      (wr_data[WrResult]),
      .wr_resp_valid_i(wr_resp_valid[WrResult]),
      .wr_resp_ready_o(wr_resp_ready[WrResult]),
      .wr_resp_i      (wr_resp[WrResult]),
      .err_o          (unit_err),
      .idle_o         (writer_idle)
  );

  // The other clients stay quiet
  for (genvar k = 0; k < NumWrClients; k++) begin : gen_quiet
    if (k != WrResult) begin : gen_tie
      assign wr_req_valid[k]  = 1'b0;
      assign wr_req[k]        = '0;
      assign wr_data_valid[k] = 1'b0;
      assign wr_data[k]       = '0;
      assign wr_resp_ready[k] = 1'b1;
    end
  end

  uv_dma u_dma (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i ('0),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       ('0),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i('1),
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

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) begin
      $display("[%0d] FAIL: %s", cycle, msg);
    end
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endfunction

  // Event log of the running job, sampled at every clock edge
  taken_t          taken               [$];
  longint unsigned flushes             [$];
  burst_t          seen                [$];
  longint unsigned seen_cycle          [$];
  longint unsigned stop_cycle;
  bit              waiting;
  longint unsigned offer_cycle;
  int              ring_writes;
  int              ring_writes_max;
  int              cmpl_aw_outstanding;
  int              err_reports;
  uv_unit_err_t    last_err;

  function automatic bit in_ring(addr_t addr);
    return addr >= job_cfg.ring_base &&
        addr < job_cfg.ring_base + addr_t'(job_cfg.ring_size) * RecBytes;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if ((rec_valid || tb_rec_valid) && !waiting) begin
        offer_cycle = cycle;
      end
      waiting = (rec_valid && !rec_ready) || (tb_rec_valid && !tb_rec_ready);
      if (!job_stop && rec_valid && rec_ready) begin
        taken.push_back('{kind: KindFilter, data: rec, offer: offer_cycle, accept: cycle});
      end
      if (!job_stop && tb_rec_valid && tb_rec_ready) begin
        taken.push_back('{kind: tb_reserve ? KindReserve : (tb_fill ? KindFill : KindEngine),
                        data: tb_rec, offer: offer_cycle, accept: cycle});
      end
      if (flush) begin
        flushes.push_back(cycle);
      end
      if (awvalid && awready) begin
        check(awid == AxiIdW'(WrResult), $sformatf("AW with ID %0d", awid));
        check(in_ring(awaddr), $sformatf("AW at %h outside the ring", awaddr));
        seen.push_back('{addr: awaddr, beats: int'(awlen) + 1});
        seen_cycle.push_back(cycle);
        if (awaddr == job_cfg.ring_base) begin
          cmpl_aw_outstanding = ring_writes;
        end
        ring_writes++;
        if (ring_writes > ring_writes_max) begin
          ring_writes_max = ring_writes;
        end
      end
      if (bvalid && bready) begin
        ring_writes--;
      end
      if (unit_err.valid) begin
        err_reports++;
        last_err = unit_err;
      end
    end
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $fatal(1, "cycle limit reached");
    end
  end

  // Record drivers. A record is presented after its gap and held until taken.
  function automatic uv_rec_t random_record(uv_rec_type_e kind);
    uv_rec_t value;
    for (int w = 0; w < RecW / 32; w++) begin
      value[32*w+:32] = $urandom;
    end
    value[7:0] = kind;
    return value;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Drivers. Every item waits its gap in idle cycles after the previous one
  // is taken, and a record is then held until the writer takes it.
  typedef struct {
    kind_e        kind;
    bit           flush;
    uv_rec_type_e rec_type;
    int unsigned  gap;
  } item_t;

  item_t       items     [$];
  item_t       item;
  bit          port_busy;
  int unsigned gap_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_busy = 1'b0;
      gap_count = 0;
    end else begin
      flush <= 1'b0;
      if (port_busy && ((rec_valid && rec_ready) || (tb_rec_valid && tb_rec_ready))) begin
        port_busy = 1'b0;
        gap_count = 0;
        rec_valid <= 1'b0;
        tb_rec_valid <= 1'b0;
        tb_reserve <= 1'b0;
        tb_fill <= 1'b0;
      end
      if (!port_busy) begin
        if (items.size() != 0 && gap_count >= items[0].gap) begin
          item = items.pop_front();
          gap_count = 0;
          if (item.flush) begin
            flush <= 1'b1;
          end else if (item.kind == KindFilter) begin
            rec_valid <= 1'b1;
            rec <= random_record(item.rec_type);
            port_busy = 1'b1;
          end else begin
            tb_rec_valid <= 1'b1;
            tb_reserve <= (item.kind == KindReserve);
            tb_fill <= (item.kind == KindFill);
            tb_rec <= random_record(item.kind == KindFill ? REC_TRANSCRIPT : REC_OPS);
            port_busy = 1'b1;
          end
        end else begin
          gap_count++;
        end
      end
    end
  end

  task automatic send_filter(uv_rec_type_e rec_type, int unsigned gap);
    items.push_back('{kind: KindFilter, flush: 1'b0, rec_type: rec_type, gap: gap});
  endtask

  task automatic send_engine(kind_e kind, int unsigned gap);
    items.push_back('{kind: kind, flush: 1'b0, rec_type: REC_OPS, gap: gap});
  endtask

  task automatic pulse_flush(int unsigned gap);
    items.push_back('{kind: KindFilter, flush: 1'b1, rec_type: REC_OPS, gap: gap});
  endtask

  // Waits until every queued item is taken
  task automatic drain();
    do @(posedge clk); while (items.size() != 0 || port_busy);
  endtask

  // Job control as the command processor does it
  task automatic start_job(addr_t base, int unsigned size);
    wait (writer_idle);
    @(posedge clk);
    job_cfg.ring_base <= base;
    job_cfg.ring_size <= RingSizeW'(size);
    job_cfg.queue <= QueueW'($urandom);
    job_cfg.tag <= $urandom;
    job_cfg.desc_index <= QueueIdxW'($urandom);
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    taken.delete();
    flushes.delete();
    seen.delete();
    seen_cycle.delete();
    stop_cycle = 0;
    ring_writes_max = 0;
    cmpl_aw_outstanding = -1;
    err_reports = 0;
  endtask

  task automatic stop_job();
    drain();
    job_stop <= 1'b1;
    @(posedge clk);
    stop_cycle = cycle;
    @(posedge clk);
    while (!(writer_idle && dma_idle)) @(posedge clk);
    job_stop <= 1'b0;
  endtask

  task automatic complete_job(uv_err_e code);
    drain();
    cmpl_valid <= 1'b1;
    cmpl.code  <= code;
    do @(posedge clk); while (!cmpl_ready);
    cmpl_valid <= 1'b0;
    do @(posedge clk); while (!cmpl_done);
    wait_cycles(4);
  endtask

  // Reference: slots of the records in the order the writer takes them, and
  // the bursts that cover them. Plain records bound for consecutive slots
  // share a burst unless eight records, a 4 KB page end, the ring end, a
  // quiet gap of IdleFlush cycles, a flush, a reservation or a header fill
  // lies between them. A header fill is a burst of its own, and the
  // completion entry is the last burst.
  function automatic int unsigned page_of(int unsigned slot);
    return int'((job_cfg.ring_base + addr_t'(slot) * RecBytes) >> 12);
  endfunction

  function automatic bit flush_between(longint unsigned first, longint unsigned last);
    foreach (flushes[k]) begin
      if (flushes[k] > first && flushes[k] < last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void expected_bursts(output burst_t bursts[$], output int slots[$],
                                          output int unsigned records, output int unsigned hits);
    int unsigned next = 1;
    int unsigned reserved = 0;
    bit open = 1'b0;
    int unsigned run_first = 0;
    int unsigned run_count = 0;
    longint unsigned run_accept = 0;
    bursts.delete();
    slots.delete();
    hits = 0;
    foreach (taken[k]) begin
      int unsigned slot;
      bit merge;
      if (stop_cycle != 0 && taken[k].accept >= stop_cycle) break;

      // Reservations and drops end the open run and write nothing
      if (taken[k].kind != KindFill && next >= job_cfg.ring_size) begin
        slots.push_back(-1);
        open = 1'b0;
        continue;
      end
      if (taken[k].kind == KindReserve) begin
        reserved = next;
        slots.push_back(-1);
        next++;
        open = 1'b0;
        continue;
      end

      slot = (taken[k].kind == KindFill) ? reserved : next;
      slots.push_back(int'(slot));
      if (taken[k].kind != KindFill) next++;
      if (taken[k].data[7:0] == REC_HIT) hits++;
      merge = open && taken[k].kind != KindFill && slot == run_first + run_count &&
          run_count < RunMax && page_of(slot) == page_of(run_first) &&
          taken[k].offer - run_accept - 1 < IdleFlush && !flush_between(run_accept, taken[k].offer);
      if (merge) begin
        run_count++;
        bursts[$].beats = run_count * RecBeats;
      end else begin
        run_first = slot;
        run_count = 1;
        bursts.push_back('{addr: job_cfg.ring_base + addr_t'(slot) * RecBytes, beats: RecBeats});
      end
      run_accept = taken[k].accept;
      open = 1'b1;

      // A header fill and the ring's last slot end their run
      if (taken[k].kind == KindFill || slot + 1 >= job_cfg.ring_size) open = 1'b0;
    end
    bursts.push_back('{addr: job_cfg.ring_base, beats: RecBeats});
    records = next - 1;
  endfunction

  // Checks of one finished job against the reference
  task automatic check_job(string name, uv_err_e code, int unsigned start_errors);
    burst_t bursts[$];
    int slots[$];
    int unsigned records;
    int unsigned hits;
    uv_cmpl_rec_t entry;

    expected_bursts(bursts, slots, records, hits);
    check(seen.size() == bursts.size(), $sformatf(
          "%s: %0d bursts, the reference has %0d", name, seen.size(), bursts.size()));
    for (int k = 0; k < bursts.size() && k < seen.size(); k++) begin
      check(seen[k] == bursts[k], $sformatf(
            "%s: burst %0d at %h of %0d beats, the reference has %h of %0d",
            name,
            k,
            seen[k].addr,
            seen[k].beats,
            bursts[k].addr,
            bursts[k].beats
            ));
      check(int'(seen[k].addr[11:0]) + 16 * seen[k].beats <= PageBytes, $sformatf(
            "%s: burst %0d at %h crosses a 4 KB boundary", name, k, seen[k].addr));
    end

    // Completion entry, after every record write has its B response
    check(cmpl_aw_outstanding == 0, $sformatf(
          "%s: completion entry issued with %0d ring writes outstanding", name, cmpl_aw_outstanding
          ));
    for (int b = 0; b < 2; b++) begin
      entry[128*b+:128] = u_mem.read_word(job_cfg.ring_base + addr_t'(16 * b));
    end
    check(
        entry.rec_type == REC_COMPLETION && entry.code == code &&
              entry.queue == job_cfg.queue && entry.tag == job_cfg.tag &&
              entry.desc_index == job_cfg.desc_index,
        $sformatf("%s: completion entry type %h code %h", name, entry.rec_type, entry.code));
    if (code == ERR_NONE) begin
      check(entry.rec_count == records && entry.hit_count == hits, $sformatf(
            "%s: completion has %0d records and %0d hits, the reference %0d and %0d",
            name,
            entry.rec_count,
            entry.hit_count,
            records,
            hits
            ));
      // Every slot holds its record
      foreach (taken[k]) begin
        if (slots[k] < 0) continue;
        for (int b = 0; b < 2; b++) begin
          addr_t at = job_cfg.ring_base + addr_t'(slots[k]) * RecBytes + addr_t'(16 * b);
          check(u_mem.read_word(at) == taken[k].data[128*b+:128], $sformatf(
                "%s: slot %0d beat %0d differs from its record", name, slots[k], b));
        end
      end
    end else begin
      check(entry.rec_count == 0 && entry.hit_count == 0, $sformatf(
            "%s: failed job reports %0d records", name, entry.rec_count));
    end
    check(ring_writes_max <= int'(MaxWritesOutstanding), $sformatf(
          "%s: %0d ring writes outstanding", name, ring_writes_max));

    if (errors == start_errors) begin
      passed++;
      $display("%s: pass (%0d bursts, %0d records, longest burst %0d beats)", name, seen.size(),
               records, longest(seen));
    end else begin
      failed++;
      $display("%s: FAIL (%0d errors)", name, errors - start_errors);
    end
  endtask

  function automatic int unsigned longest(burst_t bursts[$]);
    int unsigned most = 0;
    foreach (bursts[k]) if (bursts[k].beats > most) most = bursts[k].beats;
    return most;
  endfunction

  // Cycle of the first AW at this address, or 0
  function automatic longint unsigned aw_cycle_of(addr_t addr);
    foreach (seen[k]) if (seen[k].addr == addr) return seen_cycle[k];
    return 0;
  endfunction

  // Scenarios

  task automatic run_full_bursts();
    int unsigned start = errors;
    u_mem.set_write_latency(20, 200);
    start_job(48'h0000_3000_0000, 64);
    for (int k = 0; k < 20; k++) send_filter(k % 3 == 0 ? REC_LIST : REC_HIT, 0);
    complete_job(ERR_NONE);
    check(longest(seen) == BurstMax, "full bursts: no burst of 16 beats");
    check_job("full_bursts", ERR_NONE, start);
  endtask

  // Slot 5 starts a new page, so eight records split as 4 and 4
  task automatic run_page_cut();
    int unsigned start = errors;
    u_mem.set_write_latency(0, 60);
    start_job(48'h0000_3000_1000 - 5 * RecBytes, 40);
    for (int k = 0; k < 12; k++) send_filter(REC_HIT, 0);
    complete_job(ERR_NONE);
    check(aw_cycle_of(48'h0000_3000_1000) != 0, "page cut: no burst starts at the page");
    check_job("page_cut", ERR_NONE, start);
  endtask

  // A ring of 7 slots ends a run at slot 6 at once, and one more record overflows
  task automatic run_ring_end();
    int unsigned start = errors;
    u_mem.set_write_latency(0, 60);
    start_job(48'h0000_3100_0000, 7);
    for (int k = 0; k < 6; k++) send_filter(REC_HIT, 0);
    drain();
    wait_cycles(10);
    check(seen.size() == 1 && seen[0].beats == 12,
          "ring end: the run was not issued at the ring end");
    complete_job(ERR_NONE);
    check_job("ring_end", ERR_NONE, start);

    start = errors;
    start_job(48'h0000_3100_1000, 4);
    for (int k = 0; k < 4; k++) send_filter(REC_HIT, 0);
    drain();
    wait_cycles(2);
    check(
        err_reports == 1 && last_err.code == ERR_RING_OVERFLOW && last_err.client == CLIENT_RESULT,
        "ring overflow: no overflow report");
    stop_job();
    complete_job(ERR_RING_OVERFLOW);
    check_job("ring_overflow", ERR_RING_OVERFLOW, start);
  endtask

  // A ring of 9 slots that starts 3 slots before a page: slots 1 and 2 go out
  // at the page end, and slots 3 to 8 in one burst from the page that stops at
  // the ring's last slot. Then a ring of 6 slots whose last slot ends at a page,
  // so the page end and the ring end cut the same run.
  task automatic run_page_ring_end();
    int unsigned start = errors;
    addr_t base = 48'h0000_3700_1000 - 3 * RecBytes;
    u_mem.set_write_latency(0, 60);
    start_job(base, 9);
    for (int k = 0; k < 8; k++) send_filter(k % 4 == 3 ? REC_LIST : REC_HIT, 0);
    drain();
    wait_cycles(10);
    check(
        seen.size() == 2 && seen[0].addr == base + RecBytes && seen[0].beats == 2 * RecBeats &&
              seen[1].addr == 48'h0000_3700_1000 && seen[1].beats == 6 * RecBeats,
        "page and ring end: runs not cut at the page and at the last slot");
    complete_job(ERR_NONE);
    check_job("page_ring_end", ERR_NONE, start);

    start = errors;
    base  = 48'h0000_3700_3000 - 6 * RecBytes;
    start_job(base, 6);
    for (int k = 0; k < 5; k++) send_filter(REC_HIT, 0);
    drain();
    wait_cycles(10);
    check(seen.size() == 1 && seen[0].addr == base + RecBytes && seen[0].beats == 5 * RecBeats,
          "ring end at a page end: the run was not issued as one burst");
    complete_job(ERR_NONE);
    check_job("ring_end_at_page", ERR_NONE, start);
  endtask

  // Gaps of IdleFlush - 1 cycles keep a run open, gaps of IdleFlush close it
  task automatic run_idle_flush();
    int unsigned start = errors;
    int unsigned gaps[$] = '{0, IdleFlush - 1, IdleFlush, 2, IdleFlush - 1, 40, 0, IdleFlush + 5};
    longint unsigned lone_accept;
    u_mem.set_write_latency(0, 60);
    start_job(48'h0000_3200_0000, 64);
    foreach (gaps[k]) send_filter(REC_HIT, gaps[k]);
    drain();
    lone_accept = taken[$].accept;
    wait_cycles(2 * IdleFlush + 10);
    check(
        seen.size() != 0 && seen_cycle[$] > lone_accept &&
              seen_cycle[$] <= lone_accept + IdleFlush + 10,
        $sformatf(
        "idle flush: last run issued %0d cycles after its record",
        seen.size() != 0 ? seen_cycle[$] - lone_accept : 0
        ));
    complete_job(ERR_NONE);
    check_job("idle_flush", ERR_NONE, start);
  endtask

  // A flush issues the open run at once and a record after it starts another
  task automatic run_pass_end();
    int unsigned start = errors;
    longint unsigned flush_at;
    u_mem.set_write_latency(0, 60);
    start_job(48'h0000_3300_0000, 64);
    for (int k = 0; k < 3; k++) send_filter(REC_LIST, 0);
    pulse_flush(2);
    drain();
    wait_cycles(1);
    check(flushes.size() == 1, "pass end: the flush was not seen");
    flush_at = flushes[$];
    send_filter(REC_LIST, 1);
    send_filter(REC_LIST, 0);
    wait_cycles(IdleFlush + 10);
    check(seen.size() >= 1 && seen_cycle[0] <= flush_at + 8, $sformatf(
          "pass end: run issued %0d cycles after the flush",
          seen.size() != 0 ? seen_cycle[0] - flush_at : 0
          ));
    complete_job(ERR_NONE);
    check_job("pass_end", ERR_NONE, start);
  endtask

  // Transcripts: a reservation ends the run before it, operation records run
  // behind it, and the header fills the slot later
  task automatic run_reserved();
    int unsigned start = errors;
    u_mem.set_write_latency(10, 120);
    start_job(48'h0000_3400_0000, 64);
    for (int k = 0; k < 3; k++) send_filter(REC_HIT, 0);
    for (int pair = 0; pair < 4; pair++) begin
      send_engine(KindReserve, pair == 0 ? 0 : $urandom_range(0, 3));
      for (int k = 0; k < pair * 4; k++) send_engine(KindEngine, 0);
      send_engine(KindFill, $urandom_range(0, 3));
    end
    complete_job(ERR_NONE);
    check_job("reserved_slots", ERR_NONE, start);
  endtask

  // SLVERR on one record write ends the job with BUS_ERROR
  task automatic run_write_error();
    int unsigned start = errors;
    addr_t base = 48'h0000_3500_0000;
    u_mem.set_write_latency(10, 80);
    u_mem.add_error_range(1'b1, base + 3 * RecBytes, base + 4 * RecBytes, RespSlverr);
    start_job(base, 64);
    for (int k = 0; k < 6; k++) send_filter(REC_HIT, 0);
    drain();
    while (err_reports == 0 && cycle < CycleLimit) @(posedge clk);
    wait_cycles(2);
    check(err_reports == 1 && last_err.code == ERR_BUS && last_err.client == CLIENT_RESULT,
          $sformatf("write error: %0d reports, code %h", err_reports, last_err.code));
    stop_job();
    u_mem.clear_errors();
    complete_job(ERR_BUS);
    check_job("write_error", ERR_BUS, start);
  endtask

  // Job stop with a run open issues the run and then the completion entry
  task automatic run_stop();
    int unsigned start = errors;
    u_mem.set_write_latency(30, 150);
    start_job(48'h0000_3600_0000, 64);
    for (int k = 0; k < 3; k++) send_filter(REC_HIT, 0);
    drain();
    wait_cycles(3);
    stop_job();
    check(seen.size() == 1 && seen[0].beats == 6, "stop: the open run was not issued");
    complete_job(ERR_ABORTED);
    check_job("job_stop", ERR_ABORTED, start);
  endtask

  // Random jobs: ring bases near page ends, short rings, random gaps, flushes
  // and transcripts, against random write latency and stalls
  task automatic run_random(int unsigned jobs);
    for (int j = 0; j < jobs; j++) begin
      int unsigned start = errors;
      int unsigned size = $urandom_range(8, 90);
      int unsigned count = $urandom_range(5, size - 2);
      addr_t base = 48'h0000_4000_0000 + addr_t'(j) * 48'h2000 + 48'h1000 - addr_t'($urandom_range(
          1, 40
      )) * RecBytes;
      int unsigned left;
      u_mem.set_write_latency($urandom_range(0, 50), $urandom_range(50, 220));
      u_mem.set_stalls(0, $urandom_range(0, 30), $urandom_range(0, 30), 0, $urandom_range(0, 30));
      start_job(base, size);
      left = count;
      while (left > 0) begin
        int unsigned pick = $urandom_range(0, 9);
        int unsigned gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2 * IdleFlush) : 0;
        if (pick == 0 && left >= 2) begin
          int unsigned ops = $urandom_range(0, left - 2 < 10 ? left - 2 : 10);
          send_engine(KindReserve, gap);
          for (int k = 0; k < ops; k++) send_engine(KindEngine, $urandom_range(0, 1) != 0 ? 0 : 3);
          send_engine(KindFill, $urandom_range(0, 4));
          left -= ops + 1;
        end else if (pick == 1) begin
          pulse_flush(gap + 1);
        end else begin
          send_filter(pick < 6 ? REC_HIT : REC_LIST, gap);
          left--;
        end
      end
      complete_job(ERR_NONE);
      check_job($sformatf("random_%0d", j), ERR_NONE, start);
    end
  endtask

  initial begin
    job_cfg = '0;
    job_start = 1'b0;
    job_stop = 1'b0;
    flush = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    tb_rec_valid = 1'b0;
    tb_reserve = 1'b0;
    tb_fill = 1'b0;
    tb_rec = '0;
    cmpl_valid = 1'b0;
    cmpl = '0;
    waiting = 1'b0;
    ring_writes = 0;
    u_mem.seed_timing($urandom);
    u_mem.set_read_latency(0, 0);
    u_mem.set_stalls(0, 0, 0, 0, 0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    run_full_bursts();
    run_page_cut();
    run_ring_end();
    run_page_ring_end();
    run_idle_flush();
    run_pass_end();
    run_reserved();
    run_write_error();
    run_stop();
    run_random(40);

    $display("result_writer: %0d passed, %0d failed, %0d checks", passed, failed, checks);
    if (failed != 0 || errors != 0) begin
      $fatal(1, "result_writer: %0d failed", failed);
    end
    $finish;
  end

endmodule
