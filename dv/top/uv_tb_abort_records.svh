// Aborts while records of a job pass to the result writer

function automatic bit abort_records_test(string name);
  return name == "traceback_abort_records" || name == "abort_hit_records";
endfunction

// A write of the undisturbed run, in cycles from its doorbell, with the type
// of the record in the ring slot it starts at (0 outside the records)
typedef struct {
  int offset;
  longint unsigned addr;
  int beats;
  int id;
  int kind;
} sweep_write_t;

sweep_write_t sweep_reference[$];
int unsigned sweep_memory_seed;
int sweep_natural;
int sweep_trials;
int sweep_on_schedule;
int sweep_aborted;
longint unsigned sweep_scratch_bytes;

// The memory draws its timing from its own generator, reseeded before every
// doorbell, so a rerun of the job follows the undisturbed run up to the abort.
// Latency is short and W and B see backpressure, so records wait at the writer.
function automatic void sweep_memory(int unsigned seed);
  sweep_memory_seed = seed;
  u_mem.set_read_latency(3, 3);
  u_mem.set_write_latency(3, 3);
  u_mem.set_stalls(0, 10, 30, 0, 30);
  u_mem.set_ordering(1'b0, 1'b0);
endfunction

task automatic sweep_rerun(uv_job job, int q, output int unsigned doorbell_cycle);
  @(posedge clk);
  u_mem.seed_timing(sweep_memory_seed);
  rerun(job, q, doorbell_cycle);
endtask

// Record type of the ring slot at addr, from the ring image of a completed run
function automatic int ring_kind(uv_job job, const ref byte unsigned ring[], longint unsigned addr);
  if (addr < job.ring_addr + SlotBytes || addr >= job.ring_addr + SlotBytes * job.ring_size)
    return 0;
  return ring[SlotBytes*((addr-job.ring_addr)/SlotBytes)];
endfunction

// Undisturbed runs, checked in full. The first job after the set-up runs on a
// schedule of its own, so the trials are planned from the second run.
task automatic sweep_reference_run(uv_job job, int q, bit traced);
  int unsigned doorbell_cycle;
  byte unsigned ring[];
  for (int run = 0; run < 2; run++) begin
    sweep_rerun(job, q, doorbell_cycle);
    wait_done(q, done_expected[q]);
    if (traced) check_traced_ring(job);
    else check_ring_completion(job, CodeOk);
    check_head(job);
  end
  check(aw_valid_cycle.exists(job.ring_addr), $sformatf("%s: no completion entry write", job.name));
  sweep_natural = int'(aw_valid_cycle[job.ring_addr]) - int'(doorbell_cycle);
  read_bytes(job.ring_addr, SlotBytes * job.ring_size, ring);
  sweep_reference.delete();
  foreach (aw_log[k])
    sweep_reference.push_back('{offset: int'(aw_log[k].cycle) - int'(doorbell_cycle),
                              addr: aw_log[k].addr, beats: aw_log[k].beats, id: aw_log[k].id,
                              kind: ring_kind(job, ring, aw_log[k].addr)});
  repeat (200) @(posedge clk);
endtask

// Offsets from the doorbell of the first and last write of a record type
function automatic void sweep_span(int kind, output int first, output int last);
  first = -1;
  last  = -1;
  foreach (sweep_reference[k]) begin
    if (sweep_reference[k].kind != kind) continue;
    if (first < 0) first = sweep_reference[k].offset;
    last = sweep_reference[k].offset;
  end
endfunction

// The run's writes up to the cycle before the abort took effect agree with the
// undisturbed run's
function automatic bit sweep_schedule_kept(int unsigned doorbell_cycle, int unsigned abort_cycle);
  int last_offset = int'(abort_cycle) - int'(doorbell_cycle) - 2;
  int seen = 0;
  foreach (aw_log[k]) begin
    int offset = int'(aw_log[k].cycle) - int'(doorbell_cycle);
    if (offset > last_offset) break;
    if (seen >= sweep_reference.size()) return 1'b0;
    if (sweep_reference[seen].offset != offset || sweep_reference[seen].addr != aw_log[k].addr ||
        sweep_reference[seen].beats != aw_log[k].beats)
      return 1'b0;
    seen++;
  end
  return seen == sweep_reference.size() || sweep_reference[seen].offset > last_offset;
endfunction

// Every write of the job lands in its ring, each slot once, or in the scratch
// area. The completion entry is the job's last write, and after it only the job
// on the other queue, when there is one, writes to its own ring.
function automatic void check_sweep_writes(uv_job job, uv_job other);
  int slot_beats[int];
  longint unsigned ring_end = job.ring_addr + SlotBytes * job.ring_size;
  longint unsigned scratch_end = scratch_base + sweep_scratch_bytes;
  int unsigned completion = aw_done_cycle.exists(job.ring_addr) ? aw_done_cycle[job.ring_addr] : '1;
  foreach (aw_log[k]) begin
    longint unsigned last = aw_log[k].addr + 16 * aw_log[k].beats;
    bit ours = aw_log[k].id == WrResult && aw_log[k].addr >= job.ring_addr && last <= ring_end;
    if (aw_log[k].cycle > completion) begin
      check(
          other != null && aw_log[k].addr >= other.ring_addr &&
              last <= other.ring_addr + SlotBytes * other.ring_size,
          $sformatf("%s: write at %h after the completion entry", job.name, aw_log[k].addr));
      continue;
    end
    if (aw_log[k].id == WrScratch && aw_log[k].addr >= scratch_base && last <= scratch_end)
      continue;
    if (!ours) begin
      check(0, $sformatf(
            "%s: write of ID %0d at %h, %0d beats, outside the ring and the scratch area",
            job.name,
            aw_log[k].id,
            aw_log[k].addr,
            aw_log[k].beats
            ));
      continue;
    end
    for (int beat = 0; beat < aw_log[k].beats; beat++) begin
      int slot = int'((aw_log[k].addr + 16 * beat - job.ring_addr) / SlotBytes);
      slot_beats[slot] = slot_beats.exists(slot) ? slot_beats[slot] + 1 : 1;
    end
  end
  foreach (slot_beats[slot])
  check(slot_beats[slot] == 2, $sformatf(
        "%s: slot %0d written %0d beats, expected 2", job.name, slot, slot_beats[slot]));
endfunction

// One rerun with the abort's APB write planned to complete target cycles before
// the undisturbed run's completion write. A job on another queue, when given,
// is rung right after the abort and must then run normally.
task automatic sweep_trial(uv_job job, int q, bit traced, int target, uv_job other = null,
                           int other_queue = 0);
  int unsigned doorbell_cycle;
  int unsigned abort_cycle;
  int planned;
  int distance;
  int code;
  bit kept;
  byte unsigned ring[];
  string name = job.name;

  job.name = $sformatf("%s, abort %0d cycles early", name, target);
  sweep_rerun(job, q, doorbell_cycle);
  while (int'(cycle) < int'(doorbell_cycle) + sweep_natural - target - 3 - int'(ApbWaitStates))
    @(posedge clk);
  abort(q);
  abort_cycle = host.last_access_cycle;
  planned = int'(doorbell_cycle) + sweep_natural - int'(abort_cycle);
  if (other != null) begin
    submit(other, other_queue);
    done_expected[other_queue]++;
  end

  wait_done(q, done_expected[q]);
  repeat (200) @(posedge clk);
  reg_expect(queue_reg(q, RegQDone), done_expected[q], '1, $sformatf(
             "%s: Q_DONE after the completion", job.name));
  kept = sweep_schedule_kept(doorbell_cycle, abort_cycle);
  read_bytes(job.ring_addr, SlotBytes * job.ring_size, ring);
  code = int'(get_bits(ring, 0, 8, 8));
  check(aw_valid_cycle.exists(job.ring_addr), $sformatf("%s: no completion entry write", job.name));
  distance = aw_valid_cycle.exists(job.ring_addr) ?
      int'(aw_valid_cycle[job.ring_addr]) - int'(abort_cycle) : 0;

  // The window rule on the measured distance, and on the planned one when the
  // run kept the undisturbed schedule, because the completion write would then
  // have come at its undisturbed cycle
  if (distance >= AbortWindow || (kept && planned >= AbortWindow))
    check(code == CodeAborted, $sformatf(
          "%s: abort %0d cycles (planned %0d) before the completion write, code %0d",
          job.name,
          distance,
          planned,
          code
          ));
  else if (distance <= 0)
    check(code == CodeOk, $sformatf(
          "%s: abort %0d cycles after the completion write, code %0d", job.name, -distance, code));
  if (code == CodeAborted) begin
    check_ring_completion(job, CodeAborted);
    check_err_info(job, CodeAborted);
    sweep_aborted++;
  end else begin
    check(code == CodeOk, $sformatf("%s: code %0d", job.name, code));
    if (traced) check_traced_ring(job);
    else check_ring_completion(job, CodeOk);
  end
  check_sweep_writes(job, other);
  check_head(job);
  sweep_trials++;
  if (kept) sweep_on_schedule++;
  else note($sformatf("%s: the writes before the abort left the undisturbed schedule", job.name));

  if (other != null) begin
    wait_done(other_queue, done_expected[other_queue]);
    check_ring_completion(other, CodeOk);
    check_head(other);
  end
  job.name = name;
endtask

// Reference writes of a record type before and after the abort, the record
// stream being open at that moment
function automatic bit sweep_in_span(int kind, int target);
  int abort_offset = sweep_natural - target;
  bit seen_before = 1'b0;
  bit seen_after = 1'b0;
  foreach (sweep_reference[k]) begin
    if (sweep_reference[k].kind != kind) continue;
    if (sweep_reference[k].offset < abort_offset) seen_before = 1'b1;
    else seen_after = 1'b1;
  end
  return seen_before && seen_after;
endfunction

function automatic void sweep_summary(string name);
  note($sformatf(
       "%s: %0d trials, %0d on the undisturbed schedule up to the abort, %0d aborted, completion write %0d cycles after the doorbell",
       name,
       sweep_trials,
       sweep_on_schedule,
       sweep_aborted,
       sweep_natural
       ));
  check(sweep_on_schedule == sweep_trials, $sformatf(
        "%s: %0d of %0d trials left the undisturbed schedule before the abort",
        name,
        sweep_trials - sweep_on_schedule,
        sweep_trials
        ));
endfunction

// Trials of the sweeps, +sweep_near and +sweep_spread
int sweep_near = 80;
int sweep_spread = 10;

function automatic void sweep_sizes();
  void'($value$plusargs("sweep_near=%d", sweep_near));
  void'($value$plusargs("sweep_spread=%d", sweep_spread));
endfunction

// Targets spread evenly from lo to hi, both included
function automatic void spread_targets(ref int targets[$], input int lo, input int hi,
                                       input int count);
  if (hi < lo || count < 1) return;
  for (int k = 0; k < count; k++)
  targets.push_back(count == 1 ? lo : lo + (hi - lo) * k / (count - 1));
endfunction

// Runs every target; every eighth trial rings a job on another queue after the abort
task automatic sweep_targets(uv_job job, int q, bit traced, const ref int targets[$]);
  uv_job other;
  foreach (targets[k]) begin
    other = null;
    if (k % 8 == 7) begin
      error_job($sformatf("other queue, trial %0d", k), other);
      prepare(other, 1);
    end
    sweep_trial(job, q, traced, targets[k], other, (q + 1 + $urandom_range(2)) % NumQueues);
  end
endtask

// Short job of three hits, so three pairs are traced with TB_SEL 1
function automatic uv_job three_pair_job(string name);
  uv_job job;
  for (int attempt = 0; attempt < 20; attempt++) begin
    job = new_job(name);
    if (Nucleotide) begin
      job.rev = $urandom_range(1);
      job.match = 6;
      job.mismatch = -4;
      job.nscore = -1;
      job.random_query(rand_range(50, 70));
      job.threshold = 90;
    end else begin
      job.blosum_like_matrix();
      for (int q = 0; q < 32; q++) job.set_score(q, q, rand_range(8, 12));
      job.random_query(rand_range(30, 40));
      job.threshold = 90;
    end
    job.gap_open = rand_range(5, 11);
    job.gap_ext  = rand_range(1, 2);
    for (int k = 0; k < 3; k++)
    void'(gapped_copy(job, rand_range(0, 20), rand_range(0, 20), rand_range(0, 10)));
    for (int k = 0; k < 2; k++) void'(job.add_random_sequence(rand_range(10, 60)));
    prepare_traced(job, 1);
    if (uv_model_num_hits(job.model) == 3) break;
  end
  check(uv_model_num_hits(job.model) == 3, $sformatf(
        "%s: %0d hits, expected 3", job.name, uv_model_num_hits(job.model)));
  return job;
endfunction

// TB_SEL 1 with three traced pairs. Aborts every 2 cycles over the last cycles
// before the completion write, where the last operation records go out, and
// spread over the rest of the transcript record writes.
task automatic test_traceback_abort_records();
  uv_job job;
  int first;
  int last;
  int ops_first;
  int ops_last;
  int targets[$];
  int in_span = 0;
  test_start();
  sweep_sizes();
  sweep_memory(seed_of({test_name, "/", seed_name, " memory"}));
  job = three_pair_job("three pairs traced");
  sweep_scratch_bytes = scratch_need(job);
  set_scratch(sweep_scratch_bytes);
  note($sformatf(
       "%s: query %0d, %0d sequences, %0d hits",
       job.name,
       job.qlen,
       job.seqs.size(),
       uv_model_num_hits(
           job.model
       )
       ));
  sweep_reference_run(job, 1, 1'b1);
  sweep_span(TypeTranscript, first, last);
  sweep_span(TypeOps, ops_first, ops_last);
  if (ops_first >= 0 && (first < 0 || ops_first < first)) first = ops_first;
  if (ops_last > last) last = ops_last;
  check(first >= 0 && ops_first >= 0, $sformatf(
        "%s: no transcript header or operation record written", job.name));
  note($sformatf(
       "%s: transcript records written %0d to %0d cycles after the doorbell, completion write at %0d",
       job.name,
       first,
       last,
       sweep_natural
       ));

  for (int target = AbortWindow; target <= sweep_near; target += 2) targets.push_back(target);
  spread_targets(targets, sweep_near + 2, sweep_natural - first + 10, sweep_spread);
  sweep_targets(job, 1, 1'b1, targets);
  foreach (targets[k])
    if (sweep_in_span(TypeTranscript, targets[k]) || sweep_in_span(TypeOps, targets[k])) in_span++;
  sweep_summary("traceback abort sweep");
  note($sformatf("traceback abort sweep: %0d aborts inside the transcript record writes", in_span));
  check(in_span >= 10, $sformatf(
        "traceback abort sweep: only %0d aborts inside the transcript record writes", in_span));

  // The aborted queue takes a traced job again
  job = traced_job("traced after the sweep", 6, 100);
  prepare_traced(job, 1);
  set_scratch(scratch_need(job));
  run_traced_job(job, 1);
  check_done_exact("traceback abort sweep");
endtask

// Job of a few dozen hits from copies of stretches of the query
function automatic uv_job many_hit_job(string name);
  uv_job job;
  for (int attempt = 0; attempt < 20; attempt++) begin
    job = new_job(name);
    if (Nucleotide) begin
      job.rev = $urandom_range(1);
      job.match = 3;
      job.mismatch = -4;
      job.nscore = -1;
      job.random_query(rand_range(30, 40));
      job.threshold = 24;
    end else begin
      job.blosum_like_matrix();
      job.random_query(rand_range(24, 32));
      job.threshold = 30;
    end
    for (int k = 0; k < 40; k++) begin
      if (k % 4 == 3) void'(job.add_random_sequence(rand_range(1, 40)));
      else begin
        int from = rand_range(0, job.qlen - 12);
        void'(job.add_query_copy(
            rand_range(0, 10), from, rand_range(10, job.qlen - from), rand_range(0, 10)
        ));
      end
    end
    prepare(job, 2);
    if (uv_model_num_hits(job.model) >= 20) break;
  end
  check(uv_model_num_hits(job.model) >= 20, $sformatf(
        "%s: %0d hits, expected at least 20", job.name, uv_model_num_hits(job.model)));
  return job;
endfunction

// TB_SEL 0. Aborts every 2 cycles over the last cycles before the completion
// write, where the last list records go out, and spread over the rest of the
// list record writes and over the hit record writes of the pass.
task automatic test_abort_hit_records();
  uv_job job;
  int first;
  int last;
  int hit_first;
  int hit_last;
  int targets[$];
  int list_span = 0;
  int hit_span = 0;
  test_start();
  sweep_sizes();
  sweep_memory(seed_of({test_name, "/", seed_name, " memory"}));
  sweep_scratch_bytes = 0;
  job = many_hit_job("hits and list");
  note($sformatf(
       "%s: query %0d, %0d sequences, %0d hits",
       job.name,
       job.qlen,
       job.seqs.size(),
       uv_model_num_hits(
           job.model
       )
       ));
  sweep_reference_run(job, 0, 1'b0);
  sweep_span(TypeList, first, last);
  sweep_span(TypeHit, hit_first, hit_last);
  check(first >= 0 && hit_first >= 0, $sformatf("%s: no hit or list record written", job.name));
  note($sformatf(
       "%s: hit records written %0d to %0d and list records %0d to %0d cycles after the doorbell, completion write at %0d",
       job.name,
       hit_first,
       hit_last,
       first,
       last,
       sweep_natural
       ));

  for (int target = AbortWindow; target <= sweep_near / 2; target += 2) targets.push_back(target);
  spread_targets(targets, sweep_near / 2 + 2, sweep_natural - first + 4, sweep_spread);
  spread_targets(targets, sweep_natural - hit_last + 4, sweep_natural - hit_first - 4,
                 sweep_spread);
  sweep_targets(job, 0, 1'b0, targets);
  foreach (targets[k]) begin
    if (sweep_in_span(TypeList, targets[k])) list_span++;
    if (sweep_in_span(TypeHit, targets[k])) hit_span++;
  end
  sweep_summary("hit record abort sweep");
  note($sformatf(
       "hit record abort sweep: %0d aborts inside the list record writes, %0d inside the hit record writes",
       list_span,
       hit_span
       ));
  check(list_span >= sweep_spread && hit_span >= sweep_spread / 2, $sformatf(
        "hit record abort sweep: %0d aborts inside the list records, %0d inside the hit records",
        list_span,
        hit_span
        ));

  // The aborted queue takes a job again
  error_job("after the sweep", job);
  prepare(job, 1);
  run_job(job, 0);
  check_done_exact("hit record abort sweep");
endtask

`UV_TB_TEST(traceback_abort_records)
`UV_TB_TEST(abort_hit_records)
