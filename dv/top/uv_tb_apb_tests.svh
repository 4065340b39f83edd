// Register port timing: wait states, transfers in a row and resets around accesses

// Read/write registers with the bits they keep, and what each should read.
// The registers that read 0 while no job has run are never written here.
logic [31:0] apb_mask[int unsigned];
logic [31:0] apb_shadow[int unsigned];
int unsigned apb_rw[$];
bit apb_zero[int unsigned];
int unsigned apb_unmapped[] = '{
    'h00C,
    'h01C,
    'h03C,
    'h0FC,
    'h180,
    'h1FC,
    'h234,
    'h400,
    'hFFC,
    'h005,
    'h006,
    'h10B
};

// An access whose setup phase is in the first cycle after rst_ni rises spends
// its first access cycle in the internal reset, which adds one wait state
localparam int unsigned ResetReleaseWaits = 1;

// Transfers of the current section, and those planned to follow the one before at once
int unsigned apb_ops;
int unsigned apb_chained;
bit apb_in_chain;
int unsigned apb_host_chained_start;
int unsigned apb_checker_chained_start;
int unsigned apb_checker_transfers_start;

// Shadow values are the reset values, so this is called right after a reset
function automatic void apb_map();
  apb_mask.delete();
  apb_mask[RegCtrl] = 32'h0000_0001;
  apb_mask[RegIrqEnable] = 32'h0000_00FF;
  apb_mask[RegSpillLo] = 32'hFFFF_F000;
  apb_mask[RegSpillHi] = 32'h0000_FFFF;
  apb_mask[RegSpillSize] = 32'hFFFF_F000;
  apb_mask[RegScrLo] = 32'hFFFF_F000;
  apb_mask[RegScrHi] = 32'h0000_FFFF;
  apb_mask[RegScrSize] = 32'hFFFF_F000;
  for (int q = 0; q < NumQueues; q++) begin
    apb_mask[queue_reg(q, RegSqBaseLo)] = 32'hFFFF_FFC0;
    apb_mask[queue_reg(q, RegSqBaseHi)] = 32'h0000_FFFF;
    apb_mask[queue_reg(q, RegSqSize)]   = 32'h0000_FFFF;
  end
  apb_rw.delete();
  apb_shadow.delete();
  foreach (apb_mask[addr]) begin
    apb_rw.push_back(addr);
    apb_shadow[addr] = 0;
  end

  apb_zero.delete();
  apb_zero[RegStatus] = 1'b1;
  apb_zero[RegIrqStatus] = 1'b1;
  apb_zero[RegErrInfo] = 1'b1;
  for (int q = 0; q < NumQueues; q++)
  for (int offset = RegSqTail; offset <= RegQDone; offset += 4)
  apb_zero[queue_reg(q, offset)] = 1'b1;
  for (int addr = RegPerfBusy; addr <= RegPerfCtrl; addr += 4) apb_zero[addr] = 1'b1;
endfunction

function automatic logic [31:0] apb_id_value();
  return {16'(Pes), 7'd0, 1'(Nucleotide), 8'h01};
endfunction

function automatic void apb_section_begin();
  apb_ops = 0;
  apb_chained = 0;
  apb_in_chain = 1'b0;
  apb_host_chained_start = host.back_to_back;
  apb_checker_chained_start = u_apb_checker.back_to_back;
  apb_checker_transfers_start = u_apb_checker.transfers;
endfunction

// The checker counts a completion at the edge that ends it, so we look one edge later
task automatic apb_section_end(string what);
  int unsigned host_chained;
  int unsigned checker_chained;
  int unsigned checker_transfers;
  @(posedge clk);
  #0.1;
  host_chained = host.back_to_back - apb_host_chained_start;
  checker_chained = u_apb_checker.back_to_back - apb_checker_chained_start;
  checker_transfers = u_apb_checker.transfers - apb_checker_transfers_start;
  check(host_chained == apb_chained && checker_chained == apb_chained, $sformatf(
        "%s: %0d transfers right after the previous one, host made %0d, port saw %0d",
        what,
        apb_chained,
        host_chained,
        checker_chained
        ));
  check(checker_transfers == apb_ops, $sformatf(
        "%s: %0d transfers, port saw %0d complete", what, apb_ops, checker_transfers));
  note($sformatf("%s: %0d transfers, %0d with no idle cycle before", what, apb_ops, apb_chained));
endtask

// One transfer checked against the map. An idle below 0 starts it at once,
// which the caller uses right after a rising edge.
task automatic apb_op(bit write, int unsigned addr, int idle, logic [31:0] data = $urandom,
                      logic [3:0] strb = 4'hF, int unsigned waits = ApbWaitStates);
  logic [31:0] seen;
  logic [31:0] bytes;
  bit err;
  bit mapped = apb_mask.exists(addr);
  bit zero = apb_zero.exists(addr);
  bit err_expected = !mapped && !zero && addr != RegId;
  string what = $sformatf("%s %03h after %0d idle cycles", write ? "write" : "read", addr, idle);

  if (idle == 0 && apb_in_chain) apb_chained++;
  if (idle < 0) host.transfer(write, 12'(addr), data, strb, seen, err);
  else if (write) host.write(12'(addr), data, strb, err, idle);
  else host.read(12'(addr), seen, err, idle);
  apb_ops++;
  apb_in_chain = 1'b1;

  check(!host.abandoned && host.last_waits == waits, $sformatf(
        "%s: %0d wait states, expected %0d%s",
        what,
        host.last_waits,
        waits,
        host.abandoned ? ", abandoned" : ""
        ));
  check(err == err_expected, $sformatf("%s: PSLVERR %0d, expected %0d", what, err, err_expected));
  bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  if (write && mapped)
    apb_shadow[addr] = ((apb_shadow[addr] & ~bytes) | (data & bytes)) & apb_mask[addr];
  if (!write && mapped)
    check(seen === apb_shadow[addr], $sformatf(
          "%s: read %h, expected %h", what, seen, apb_shadow[addr]));
  if (!write && zero) check(seen === 0, $sformatf("%s: read %h, expected 0", what, seen));
  if (!write && addr == RegId)
    check(seen === apb_id_value(), $sformatf("%s: read %h, expected %h", what, seen, apb_id_value()
          ));
endtask

// Every mapped register read, in random order
task automatic apb_read_all(int idle);
  int unsigned order[$] = apb_rw;
  foreach (apb_zero[addr]) order.push_back(addr);
  order.push_back(RegId);
  order.shuffle();
  foreach (order[k]) apb_op(1'b0, order[k], idle);
endtask

function automatic int unsigned apb_pick_rw();
  return apb_rw[$urandom_range(apb_rw.size()-1, 0)];
endfunction

// Reset asserted at phase 0 (setup), 1 or 2 (access cycles) of a transfer
task automatic apb_enter_reset_in(int phase, bit write);
  logic [31:0] seen;
  bit err;
  int unsigned transfers;
  int unsigned addr = RegScrLo;
  string what = $sformatf(
      "%s with reset asserted in %s",
      write ? "write" : "read",
      phase == 0 ? "the setup phase" : $sformatf(
          "access cycle %0d", phase
      )
  );

  apb_op(1'b1, addr, 1, 32'h8765_4000);
  @(posedge clk);
  #0.1;
  transfers = u_apb_checker.transfers;
  fork
    host.transfer(write, 12'(addr), 32'hFFFF_FFFF, 4'hF, seen, err);
    begin
      repeat (phase) @(posedge clk);
      #0.2 rst_n = 1'b0;
    end
  join
  check(host.abandoned, $sformatf("%s: transfer completed, PSLVERR %0d", what, err));
  for (int k = 0; k < 4; k++) begin
    @(negedge clk);
    check(apb_pready === 1'b0, $sformatf("%s: PREADY %b in reset", what, apb_pready));
  end
  check(u_apb_checker.transfers == transfers, $sformatf(
        "%s: port saw %0d transfers complete", what, u_apb_checker.transfers - transfers));

  // The host starts again in the first cycle after the reset ends
  @(posedge clk);
  rst_n <= 1'b1;
  apb_map();
  apb_section_begin();
  apb_op(write, addr, -1, 32'h0000_5000, 4'hF, ApbWaitStates + ResetReleaseWaits);
  apb_read_all(0);
  apb_section_end(what);
endtask

task automatic test_apb_timing();
  uv_job job;
  int unsigned restarts;

  // Read in the first cycle after rst_ni rises, then every register in a row
  #0.2 rst_n = 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  apb_map();
  apb_section_begin();
  apb_op(1'b0, RegId, -1, 0, 4'hF, ApbWaitStates + ResetReleaseWaits);
  apb_read_all(0);
  apb_section_end("read in the first cycle after reset");

  // Write in the first cycle after rst_ni rises
  #0.2 rst_n = 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  apb_map();
  apb_section_begin();
  apb_op(1'b1, RegSpillLo, -1, 32'h1357_9BDF, 4'hF, ApbWaitStates + ResetReleaseWaits);
  apb_op(1'b0, RegSpillLo, 0);
  apb_op(1'b0, RegCtrl, 0);
  apb_section_end("write in the first cycle after reset");

  // Reset released between edges, first setup phase at the next edge
  #0.2 rst_n = 1'b0;
  repeat (3) @(posedge clk);
  #0.2 rst_n = 1'b1;
  apb_map();
  apb_section_begin();
  apb_op(1'b0, RegIrqEnable, 1);
  apb_op(1'b1, RegIrqEnable, 0, 32'hFFFF_FF5A);
  apb_op(1'b0, RegIrqEnable, 0);
  apb_section_end("access after reset released between edges");

  // Each register written and read back with no idle cycle, then with one to three
  for (int idle = 0; idle <= 3; idle++) begin
    int unsigned order[$] = apb_rw;
    order.shuffle();
    apb_section_begin();
    foreach (order[k]) begin
      apb_op(1'b1, order[k], idle);
      apb_op(1'b0, order[k], idle);
    end
    foreach (order[k]) begin
      apb_op(1'b1, order[k], idle);
      apb_op(1'b1, order[k], idle, $urandom, 4'($urandom));
      apb_op(1'b0, order[k], idle);
      apb_op(1'b0, order[k], idle);
    end
    apb_section_end($sformatf("write then read, %0d idle cycles between", idle));
  end

  // Errors among good transfers: an error write changes nothing
  apb_section_begin();
  foreach (apb_unmapped[k]) begin
    int unsigned addr = apb_pick_rw();
    apb_op(1'b1, addr, 0);
    apb_op(1'b1, apb_unmapped[k], 0, 32'hFFFF_FFFF);
    apb_op(1'b0, addr, 0);
    apb_op(1'b0, apb_unmapped[k], 0);
    apb_op(1'b0, addr, 0);
    apb_op(1'b1, RegId, 0, 32'h0);
    apb_op(1'b0, RegId, 0);
  end
  apb_section_end("errors in a row of transfers");

  // Random mix
  apb_section_begin();
  for (int k = 0; k < 400; k++) begin
    int pick = $urandom_range(9, 0);
    int idle = $urandom_range(5, 0) < 3 ? 0 : $urandom_range(3, 1);
    int unsigned addr = pick < 7 ? apb_pick_rw() : (pick < 8 ? RegId : apb_unmapped[$urandom_range(
        apb_unmapped.size()-1, 0
    )]);
    apb_op($urandom_range(1, 0), addr, idle, $urandom, $urandom_range(3, 0
           ) == 0 ? 4'($urandom) : 4'hF);
  end
  apb_section_end("random transfers");

  // Reset in the middle of a transfer, which is abandoned
  for (int phase = 0; phase <= 2; phase++)
    for (int write = 0; write <= 1; write++) apb_enter_reset_in(phase, write);

  // The host starts an abandoned write again once the reset ends
  restarts = host.restarts;
  fork
    reg_write(RegScrHi, 32'hFFFF_BEEF);
    begin
      repeat (2) @(posedge clk);
      #0.2 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
  join
  check(host.restarts == restarts + 1, $sformatf(
        "write across a reset: host started it %0d times again, expected once",
        host.restarts - restarts
        ));
  reg_expect(RegScrHi, 32'h0000_BEEF, '1, "SCR_HI written after the reset", 0);
  reg_expect(RegScrLo, 32'h0, '1, "SCR_LO after the reset", 0);

  // A job then runs correctly
  test_start();
  error_job("job after resets in transfers", job);
  prepare(job, 1);
  run_job(job, 0);
endtask

`UV_TB_TEST(apb_timing)
