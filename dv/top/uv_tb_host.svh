// Host side: registers, rings, submission and completion checks

longint unsigned sq_base[NumQueues];
int sq_size[NumQueues];
int sq_tail[NumQueues];
int unsigned done_expected[NumQueues];
uv_alloc alloc;
logic [7:0] irq_seen;

// Registers
// An idle of 0 starts the transfer in the cycle after the previous one completed
task automatic reg_write(int unsigned addr, logic [31:0] data, bit expect_err = 1'b0,
                         logic [3:0] strb = 4'hF, int idle = 1);
  bit err;
  host.write(12'(addr), data, strb, err, idle);
  check(err == expect_err, $sformatf(
        "write %03h = %h: PSLVERR %0d, expected %0d", addr, data, err, expect_err));
endtask

task automatic reg_read(int unsigned addr, output logic [31:0] data, input bit expect_err = 1'b0,
                        input int idle = 1);
  bit err;
  host.read(12'(addr), data, err, idle);
  check(err == expect_err, $sformatf("read %03h: PSLVERR %0d, expected %0d", addr, err, expect_err
        ));
endtask

task automatic reg_expect(int unsigned addr, logic [31:0] expected, logic [31:0] mask = '1,
                          string what = "", int idle = 1);
  logic [31:0] data;
  reg_read(addr, data, 1'b0, idle);
  check((data & mask) === (expected & mask), $sformatf(
        "%s register %03h reads %h, expected %h (mask %h)", what, addr, data, expected, mask));
endtask

// Memory
task automatic load_image(uv_job job);
  foreach (job.image[k]) mem_write(job.image[k].addr, job.image[k].data);
endtask

task automatic read_bytes(longint unsigned addr, int count, output byte unsigned data[]);
  data = new[count];
  foreach (data[k]) data[k] = mem_read_byte(addr + k);
endtask

// Queues
task automatic setup_queue(int q, int slots);
  sq_base[q] = alloc.take(64 * slots, 64, 64 * $urandom_range(8, 0));
  sq_size[q] = slots;
  sq_tail[q] = 0;
  reg_write(queue_reg(q, RegSqBaseLo), sq_base[q][31:0]);
  reg_write(queue_reg(q, RegSqBaseHi), 32'(sq_base[q][47:32]));
  reg_write(queue_reg(q, RegSqSize), slots);
endtask

function automatic longint unsigned slot_addr(int q, int slot);
  return sq_base[q] + 64 * slot;
endfunction

// Places the job's descriptor in the next slot; the doorbell is separate
task automatic enqueue(uv_job job, int q);
  bit [511:0] desc = job.descriptor();
  byte unsigned bytes[] = new[64];
  job.queue = q;
  job.slot = sq_tail[q];
  ring_watch[job.ring_addr] = 1'b1;
  ring_end[job.ring_addr] = job.ring_addr + SlotBytes * job.ring_size;
  foreach (bytes[b]) bytes[b] = desc[8*b+:8];
  mem_write(slot_addr(q, job.slot), bytes);
  sq_tail[q] = (sq_tail[q] + 1) % sq_size[q];
endtask

task automatic doorbell(int q);
  reg_write(queue_reg(q, RegSqTail), sq_tail[q]);
endtask

task automatic submit(uv_job job, int q);
  if (job.image.size() == 0) job.build_image();
  load_image(job);
  enqueue(job, q);
  doorbell(q);
endtask

// Waits until Q_DONE of queue q reaches count, through the interrupt
task automatic wait_done(int q, int unsigned count, int unsigned timeout = 1_000_000);
  logic [31:0] status;
  logic [31:0] done;
  int unsigned start = cycle;
  bit seen;
  forever begin
    reg_read(queue_reg(q, RegQDone), done);
    if (done >= count) break;
    if (cycle - start > timeout) begin
      check(0, $sformatf(
            "queue %0d: Q_DONE %0d, expected %0d within %0d cycles", q, done, count, timeout));
      break;
    end
    host.wait_irq(2000, seen);
    if (seen) begin
      reg_read(RegIrqStatus, status);
      irq_seen |= status[7:0];
      reg_write(RegIrqStatus, status);
    end
  end
  check(done == count, $sformatf("queue %0d: Q_DONE %0d, expected exactly %0d", q, done, count));
endtask

// Result ring of a job that completed through its ring
task automatic check_ring_completion(uv_job job, int code);
  byte unsigned ring[];
  int unsigned ring_bytes = SlotBytes * job.ring_size;
  int slot_writes[int];
  int records;
  read_bytes(job.ring_addr, ring_bytes, ring);
  job.check_ring(ring, code, job.slot);
  if (code == CodeOk) cover_checked_job(job);
  records = int'(get_bits(ring, 0, 64, 32));

  // Beats per slot: the completion entry once, records once each in slots 1 to RECORDS
  foreach (aw_log[k]) begin
    if (aw_log[k].addr >= job.ring_addr && aw_log[k].addr < job.ring_addr + ring_bytes) begin
      for (int beat = 0; beat < aw_log[k].beats; beat++) begin
        int slot = int'((aw_log[k].addr + 16 * beat - job.ring_addr) / SlotBytes);
        slot_writes[slot] = slot_writes.exists(slot) ? slot_writes[slot] + 1 : 1;
      end
    end
  end
  check(slot_writes.exists(0) && slot_writes[0] == 2, $sformatf(
        "%s: completion entry written %0d beats, expected 2",
        job.name,
        slot_writes.exists(
            0
        ) ? slot_writes[0] : 0
        ));
  if (code == CodeOk) begin
    foreach (slot_writes[slot]) begin
      if (slot == 0) continue;
      check(slot <= records, $sformatf(
            "%s: write to slot %0d past RECORDS %0d", job.name, slot, records));
      check(slot_writes[slot] == 2, $sformatf(
            "%s: slot %0d written %0d beats, expected 2", job.name, slot, slot_writes[slot]));
    end
  end
endtask

// Queue and error registers after a job that ended with a code
task automatic check_err_info(uv_job job, int code, int client = -1);
  logic [31:0] info;
  reg_read(RegErrInfo, info);
  check(info[7:0] == code && info[9:8] == job.queue && info[31:16] == job.slot && info[11:10] == 0,
        $sformatf(
        "%s: ERR_INFO %h, expected code %0d queue %0d index %0d",
        job.name,
        info,
        code,
        job.queue,
        job.slot
        ));
  if (client >= 0)
    check(info[15:12] == client, $sformatf(
          "%s: ERR_INFO client %0d, expected %0d", job.name, info[15:12], client));
endtask

task automatic check_register_only(uv_job job, int code, int unsigned since,
                                   bit ring_untouched = 1'b1);
  logic [31:0] status;
  longint unsigned ring_bytes;
  reg_read(queue_reg(job.queue, RegQStatus), status);
  check(status[7:0] == code && status[8] && status[31:16] == job.slot && status[15:9] == 0,
        $sformatf(
        "%s: Q_STATUS %h, expected code %0d halted index %0d", job.name, status, code, job.slot));
  cover_completion(job.queue, int'(status[7:0]));
  reg_read(RegIrqStatus, status);
  irq_seen |= status[7:0];
  check(irq_seen[job.queue] && irq_seen[4+job.queue], $sformatf(
        "%s: IRQ_STATUS %h lacks DONE and HALT of queue %0d", job.name, irq_seen, job.queue));
  irq_seen[job.queue] = 1'b0;
  irq_seen[4+job.queue] = 1'b0;

  // A ring of size 0 has no slots, so we watch the place its slot 0 would be
  ring_bytes = SlotBytes * ((job.ring_size > 0) ? job.ring_size : 1);
  if (ring_untouched && job.ring_size < 100000)
    check(writes_in(job.ring_addr, job.ring_addr + ring_bytes, since) == 0, $sformatf(
          "%s: register-only completion wrote to its ring", job.name));
  reg_read(RegStatus, status);
  check(status[4+job.queue], $sformatf(
        "%s: STATUS %h does not show queue %0d halted", job.name, status, job.queue));
endtask

task automatic resume(int q);
  reg_write(queue_reg(q, RegQCtrl), 32'h2);
endtask

task automatic abort(int q);
  reg_write(queue_reg(q, RegQCtrl), 32'h1);
endtask

// One job on queue q from submission to checked completion
task automatic run_job(uv_job job, int q, int code = CodeOk, bit reg_only = 1'b0, int client = -1,
                       int unsigned timeout = 1_000_000);
  int unsigned since = cycle;
  note($sformatf("%s: queue %0d, expecting code %0d", job.name, q, code));
  submit(job, q);
  done_expected[q]++;
  wait_done(q, done_expected[q], timeout);
  check_completion(job, q, code, reg_only, client, since);
endtask

// Interrupt, ring or queue status, ERR_INFO and SQ_HEAD once the job has completed
task automatic check_completion(uv_job job, int q, int code, bit reg_only, int client,
                                int unsigned since);
  logic [31:0] head;
  logic [31:0] status;
  reg_read(RegIrqStatus, status);
  irq_seen |= status[7:0];
  check(irq_seen[q], $sformatf("%s: IRQ_STATUS.DONE[%0d] not seen", job.name, q));
  if (!reg_only) irq_seen[q] = 1'b0;
  // A failed completion write is a write to the ring
  if (reg_only)
    check_register_only(job, code, since, !(code == CodeBusError && client == ClientResult));
  else check_ring_completion(job, code);
  if (code != CodeOk) check_err_info(job, code, client);
  reg_read(queue_reg(q, RegSqHead), head);
  check(head == sq_tail[q], $sformatf("%s: SQ_HEAD %0d, expected %0d", job.name, head, sq_tail[q]));
endtask

// Global set-up after reset
task automatic start_block();
  reg_write(RegIrqEnable, 32'hFF);
  reg_write(RegCtrl, 32'h1);
endtask

function automatic uv_job new_job(string name);
  uv_job job = new(Nucleotide, name);
  return job;
endfunction

// Waits until the block runs a job of queue q
task automatic wait_running(int q, int unsigned timeout = 100_000);
  logic [31:0] status;
  int unsigned start = cycle;
  do begin
    reg_read(RegStatus, status);
  end while (!(status[0] && status[2:1] == q) && cycle - start < timeout);
  check(status[0] && status[2:1] == q, $sformatf("queue %0d job not seen running", q));
endtask

// Reads a performance counter of 64 bits
task automatic read_counter64(int unsigned addr, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(addr, low);
  reg_read(addr + 4, high);
  value = {high, low};
endtask
