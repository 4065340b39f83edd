// AXI port monitor: burst rules of the block, outstanding counts and write log

// A read's done is the cycle of its last beat, 0 while it is outstanding
typedef struct {
  longint unsigned addr;
  int beats;
  int id;
  int unsigned cycle;
  int unsigned done;
} axi_burst_t;

axi_burst_t aw_log[$];
axi_burst_t ar_log[$];
int axi_errors;
int axi_messages_left = 20;
int reads_outstanding;
int writes_outstanding;
int w_beats_pending;
int w_beats_in_burst;
int bus_error_responses;

// Outstanding reads per ID, as indices into ar_log. R data of one ID comes in order.
int reads_of_id[int][$];

// Result ring bases of submitted jobs, and the end of each ring
bit ring_watch[longint unsigned];
longint unsigned ring_end[longint unsigned];

// First cycle with AWVALID and the cycle of the handshake, per address, and
// the reads outstanding when a completion entry write is offered
int unsigned aw_valid_cycle[longint unsigned];
int reads_at_completion[longint unsigned];
int unsigned aw_done_cycle[longint unsigned];

function automatic void axi_violation(string what);
  axi_errors++;
  if (axi_messages_left > 0) begin
    axi_messages_left--;
    $display("[%0t] FAIL AXI: %s", $time, what);
  end
endfunction

function automatic void check_burst(string channel, longint unsigned addr, int len, int size,
                                    int burst, bit lock, int cache, int prot, int qos);
  if (size != 4) axi_violation($sformatf("%s SIZE %0d at %h", channel, size, addr));
  if (burst != 1) axi_violation($sformatf("%s BURST %0d at %h", channel, burst, addr));
  if (len > 15) axi_violation($sformatf("%s LEN %0d at %h", channel, len, addr));
  if (addr[3:0] != 0) axi_violation($sformatf("%s address %h not 16-byte aligned", channel, addr));
  if ((addr & 'hFFF) + 16 * (len + 1) > 4096)
    axi_violation($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, addr, len + 1));
  if (lock || cache != 3 || prot != 0 || qos != 0)
    axi_violation(
        $sformatf(
        "%s LOCK %0d CACHE %0h PROT %0d QOS %0d at %h", channel, lock, cache, prot, qos, addr));
endfunction

// Outputs quiet while the block is in reset and until its internal reset is released
int unsigned cycles_out_of_reset;
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) cycles_out_of_reset <= 0;
  else if (cycles_out_of_reset < 100) cycles_out_of_reset <= cycles_out_of_reset + 1;
end

// The first edge after reset assertion is not checked: its cycle began before it
int unsigned edges_in_reset = 0;
bit reset_seen = 1'b0;
always @(negedge rst_n) reset_seen = 1'b1;
always @(posedge clk) edges_in_reset <= rst_n ? 0 : edges_in_reset + 1;

always @(posedge clk) begin
  if (reset_seen && ((!rst_n && edges_in_reset > 0) || (rst_n && cycles_out_of_reset < 2))) begin
    if (arvalid === 1'b1 || awvalid === 1'b1 || wvalid === 1'b1 || rready === 1'b1 ||
        bready === 1'b1)
      axi_violation($sformatf(
                    "in reset: ARVALID %b AWVALID %b WVALID %b RREADY %b BREADY %b",
                    arvalid,
                    awvalid,
                    wvalid,
                    rready,
                    bready
                    ));
    if (!rst_n && apb_pready === 1'b1) axi_violation("PREADY high in reset");
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    reads_outstanding <= 0;
    writes_outstanding <= 0;
    w_beats_pending <= 0;
    w_beats_in_burst <= 0;
    reads_of_id.delete();
  end else begin
    // Assigned on every edge. These locals are static, so an initializer would run
    // only once and carry the counts through a reset.
    int reads;
    int writes;
    int pending;
    reads   = reads_outstanding;
    writes  = writes_outstanding;
    pending = w_beats_pending;

    if (arvalid && arready) begin
      ar_log.push_back('{addr: araddr, beats: arlen + 1, id: arid, cycle: cycle, done: 0});
      reads_of_id[int'(arid)].push_back(ar_log.size() - 1);
      check_burst("AR", araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos);
      if (arid > 6) axi_violation($sformatf("ARID %0d", arid));
      reads++;
    end
    if (rvalid && rready && rlast) begin
      reads--;
      if (reads_of_id.exists(int'(rid)) && reads_of_id[int'(rid)].size() != 0)
        ar_log[reads_of_id[int'(rid)].pop_front()].done = cycle;
    end
    if (rvalid && rready && rresp[1]) bus_error_responses++;

    // A completion entry is issued only after every other write has its B response
    if (awvalid && ring_watch.exists(
            awaddr
        ) && !aw_valid_cycle.exists(
            awaddr
        ) && writes_outstanding != 0)
      axi_violation($sformatf(
                    "completion entry at %h issued with %0d writes outstanding, last write at %h in cycle %0d, now %0d",
                    awaddr,
                    writes_outstanding,
                    aw_log.size() ? aw_log[$].addr : 0,
                    aw_log.size() ? aw_log[$].cycle : 0,
                    cycle
                    ));
    if (awvalid && ring_watch.exists(awaddr) && !aw_valid_cycle.exists(awaddr))
      reads_at_completion[awaddr] = reads;
    if (awvalid && !aw_valid_cycle.exists(awaddr)) aw_valid_cycle[awaddr] = cycle;
    if (awvalid && awready) begin
      aw_log.push_back('{addr: awaddr, beats: awlen + 1, id: awid, cycle: cycle, done: 0});
      if (!aw_done_cycle.exists(awaddr)) aw_done_cycle[awaddr] = cycle;
      check_burst("AW", awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos);
      if (awid > 2) axi_violation($sformatf("AWID %0d", awid));
      writes++;
      pending += awlen + 1;
    end
    if (wvalid && wready) begin
      if (wstrb != '1) axi_violation($sformatf("WSTRB %h", wstrb));
      pending--;
      w_beats_in_burst <= wlast ? 0 : w_beats_in_burst + 1;
    end
    if (bvalid && bready) begin
      writes--;
      if (bresp[1]) bus_error_responses++;
    end

    // A response for a burst abandoned by a reset would drive a count below 0
    if (reads < 0 || writes < 0)
      axi_violation($sformatf(
                    "response without a burst outstanding: %0d reads, %0d writes", reads, writes));
    if (reads > MaxReadsOutstanding) axi_violation($sformatf("%0d reads outstanding", reads));
    if (writes > MaxWritesOutstanding) axi_violation($sformatf("%0d writes outstanding", writes));
    reads_outstanding <= reads;
    writes_outstanding <= writes;
    w_beats_pending <= pending;
  end
end

// Writes that touch [lo, hi)
function automatic int writes_in(longint unsigned lo, longint unsigned hi, int unsigned since = 0);
  int count = 0;
  foreach (aw_log[k])
  if (aw_log[k].cycle >= since && aw_log[k].addr < hi && aw_log[k].addr + 16 * aw_log[k].beats > lo)
    count++;
  return count;
endfunction

function automatic int reads_in(longint unsigned lo, longint unsigned hi, int unsigned since = 0);
  int count = 0;
  foreach (ar_log[k])
  if (ar_log[k].cycle >= since && ar_log[k].addr < hi && ar_log[k].addr + 16 * ar_log[k].beats > lo)
    count++;
  return count;
endfunction

// Handshake trace for debugging, cycles +axi_trace_from to +axi_trace_to
int unsigned trace_from = 1;
int unsigned trace_to = 0;
initial begin
  void'($value$plusargs("axi_trace_from=%d", trace_from));
  void'($value$plusargs("axi_trace_to=%d", trace_to));
end

always @(posedge clk) begin
  if (cycle >= trace_from && cycle <= trace_to) begin
    if (!rst_n) $display("trace %0d: reset", cycle);
    if (arvalid && arready)
      $display("trace %0d: AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
    if (rvalid && rready)
      $display("trace %0d: R id %0d last %0d resp %0d", cycle, rid, rlast, rresp);
    if (awvalid && awready)
      $display("trace %0d: AW id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
    else if (awvalid) $display("trace %0d: AWVALID id %0d addr %h", cycle, awid, awaddr);
    if (wvalid && wready) $display("trace %0d: W last %0d", cycle, wlast);
    if (bvalid && bready) $display("trace %0d: B id %0d resp %0d", cycle, bid, bresp);
    if (awvalid || (bvalid && bready))
      $display(
          "trace %0d: monitor writes %0d, memory writes in flight %0d",
          cycle,
          writes_outstanding,
          u_mem.writes_in_flight()
      );
  end
end
