// Traceback tests of the top testbench

import uv_tb_trace_pkg::*;

localparam int ClientTbRead = 6;
localparam int ClientTbWrite = 9;

longint unsigned scratch_base;

function automatic bit traceback_test(string name);
  string tests[] = '{
      "traceback_hits",
      "traceback_list",
      "traceback_errors",
      "traceback_abort",
      "traceback_band",
      "traceback_limit",
      "traceback_then_search",
      "traceback_abort_search",
      "traceback_bus_error",
      "traceback_band_latency"
  };
  foreach (tests[k]) if (tests[k] == name) return 1'b1;
  return 1'b0;
endfunction

// Scratch area of the given size in bytes, a multiple of 4 KB
task automatic set_scratch(longint unsigned bytes);
  scratch_base = alloc.take(bytes > 0 ? bytes : 4096, 4096, 4096 * $urandom_range(3));
  reg_write(RegScrLo, scratch_base[31:0]);
  reg_write(RegScrHi, 32'(scratch_base[47:32]));
  reg_write(RegScrSize, 32'(bytes));
endtask

// Scratch need of the job's largest traced pair, with its checkpoints
function automatic longint unsigned scratch_need(uv_job job);
  longint unsigned need = 4096;
  uv_trace_check   traced = new(job, job.tb_sel);
  foreach (traced.traced[k]) begin
    longint unsigned pair = longint'(uv_model_scratch_need(job.model, k));
    if (pair > need) need = pair;
  end
  return need;
endfunction

// Places a traced job with ring room for the hits, the list and every transcript
function automatic void prepare_traced(uv_job job, int tb_sel, int segments = 1);
  uv_trace_check traced;
  int slots;
  job.tb_sel = tb_sel;
  job.place(alloc, segments, 1);
  job.run_model();
  model_invariants(job);
  traced = new(job, tb_sel);
  slots  = job.expected_records() + 1;
  foreach (traced.traced[k])
  slots += 1 + (job.query_len_of(k) + job.seqs[job.result_field(k, "index")].len + 14) / 15;
  job.ring_size = slots + $urandom_range(8);
  job.ring_addr = alloc.take(SlotBytes * job.ring_size, 32, 32 * $urandom_range(4));
  job.build_image();
endfunction

// Completion of a traced job: hit and list records through the common check,
// transcript records against the traceback model, and every slot written once
task automatic check_traced_ring(uv_job job);
  byte unsigned ring[];
  byte unsigned search[];
  record_t transcripts[$];
  int records;
  int kept = 0;
  int slot_writes[int];
  uv_trace_check traced = new(job, job.tb_sel);

  read_bytes(job.ring_addr, SlotBytes * job.ring_size, ring);
  records = int'(get_bits(ring, 0, 64, 32));
  check(records <= job.ring_size - 1, $sformatf(
        "%s: RECORDS %0d past the ring of %0d slots", job.name, records, job.ring_size));
  if (records > job.ring_size - 1) records = job.ring_size - 1;
  search = new[ring.size()];
  for (int b = 0; b < SlotBytes; b++) search[b] = ring[b];
  for (int slot = 1; slot <= records; slot++) begin
    int kind = ring[SlotBytes*slot];
    if (kind == TypeTranscript || kind == TypeOps) begin
      transcripts.push_back(ring_record(ring, slot));
    end else begin
      kept++;
      for (int b = 0; b < SlotBytes; b++) search[SlotBytes*kept+b] = ring[SlotBytes*slot+b];
    end
  end
  for (int b = 0; b < 4; b++) search[8+b] = 8'(kept >> (8 * b));
  note($sformatf(
       "%s: RECORDS %0d, %0d hit and list records, %0d transcript records, %0d pairs traced",
       job.name,
       records,
       kept,
       transcripts.size(),
       traced.expected_headers()
       ));
  job.check_ring(search, CodeOk, job.slot);
  cover_checked_job(job);
  traced.check_records(transcripts);

  foreach (aw_log[k]) begin
    if (aw_log[k].addr >= job.ring_addr && aw_log[k].addr < job.ring_addr + SlotBytes * job.ring_size) begin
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
  foreach (slot_writes[slot]) begin
    if (slot == 0) continue;
    check(slot <= records, $sformatf(
          "%s: write to slot %0d past RECORDS %0d", job.name, slot, records));
    check(slot_writes[slot] == 2, $sformatf(
          "%s: slot %0d written %0d beats, expected 2", job.name, slot, slot_writes[slot]));
  end
endtask

task automatic run_traced_job(uv_job job, int q, int unsigned timeout = 4_000_000);
  logic [31:0] head;
  logic [31:0] status;
  note($sformatf(
       "%s: queue %0d, TB_SEL %0d, %0d hits, %0d list entries",
       job.name,
       q,
       job.tb_sel,
       uv_model_num_hits(
           job.model
       ),
       uv_model_num_list(
           job.model
       )
       ));
  submit(job, q);
  done_expected[q]++;
  wait_done(q, done_expected[q], timeout);
  reg_read(RegIrqStatus, status);
  irq_seen |= status[7:0];
  check(irq_seen[q], $sformatf("%s: IRQ_STATUS.DONE[%0d] not seen", job.name, q));
  irq_seen[q] = 1'b0;
  check_traced_ring(job);
  reg_read(queue_reg(q, RegSqHead), head);
  check(head == sq_tail[q], $sformatf("%s: SQ_HEAD %0d, expected %0d", job.name, head, sq_tail[q]));
endtask

// Query residues from..from+count-1 with substitutions and a few short gaps
function automatic void push_gapped_stretch(uv_job job, ref byte unsigned residues[$],
                                            input int from, input int count, input int change_pct);
  for (int k = from; k < from + count; k++) begin
    if ($urandom_range(99) < 2) begin
      if ($urandom_range(1)) continue;
      for (int g = rand_range(1, 4); g > 0; g--) residues.push_back(job.random_residue());
    end
    residues.push_back($urandom_range(99) < change_pct ? job.random_residue() : job.query[k]);
  end
endfunction

// Query copies with substitutions and a few short gaps, for high and saturated scores
function automatic uv_sequence gapped_copy(uv_job job, int lead, int trail, int change_pct);
  byte unsigned residues[$];
  for (int k = 0; k < lead; k++) residues.push_back(job.random_residue());
  push_gapped_stretch(job, residues, 0, job.query.size(), change_pct);
  for (int k = 0; k < trail; k++) residues.push_back(job.random_residue());
  return job.add_sequence(residues);
endfunction

function automatic void reverse_complement(uv_sequence seq);
  byte unsigned residues[] = new[seq.len];
  foreach (residues[k]) begin
    residues[k] = seq.residues[seq.len-1-k];
    if (residues[k] < 4) residues[k] = 3 - residues[k];
  end
  seq.residues = residues;
endfunction

localparam int SaturatedScore = 1023;

function automatic int pair_score(uv_job job, int q, int d);
  if (!Nucleotide) return job.score_of(q, d);
  if (q == 4 || d == 4) return job.nscore;
  return q == d ? job.match : job.mismatch;
endfunction

// Score of the whole query aligned to itself without gaps
function automatic int self_score(uv_job job);
  int total = 0;
  foreach (job.query[k]) total += pair_score(job, job.query[k], job.query[k]);
  return total;
endfunction

// Copy of the whole query with random flanks and a few substitutions. A
// substitution is kept only while the ungapped diagonal through the copy still
// scores at least 1023, so the pair saturates whatever else it aligns to.
function automatic uv_sequence saturated_copy(uv_job job, int lead, int trail, int changes);
  byte unsigned residues[];
  int diagonal = self_score(job);
  check(diagonal >= SaturatedScore, $sformatf(
        "%s: query scores %0d against itself, below %0d", job.name, diagonal, SaturatedScore));
  residues = new[lead + job.qlen + trail];
  foreach (residues[k]) residues[k] = job.random_residue();
  foreach (job.query[k]) residues[lead+k] = job.query[k];
  repeat (changes) begin
    int k = $urandom_range(job.qlen - 1);
    byte unsigned other = job.random_residue();
    int current = pair_score(job, job.query[k], residues[lead+k]);
    int changed = pair_score(job, job.query[k], other);
    if (diagonal - current + changed >= SaturatedScore) begin
      residues[lead+k] = other;
      diagonal += changed - current;
    end
  end
  return job.add_sequence(residues);
endfunction

// Job of a few dozen hits, some of them saturated, and reverse-strand hits in
// the nucleotide build. With saturate set, the job also holds a saturated copy
// of the query, and in the nucleotide build its reverse complement as well.
function automatic uv_job traced_job(string name, int seqs, int max_len, bit saturate = 1'b0);
  uv_job job = new_job(name);
  if (Nucleotide) begin
    job.rev = 1;
    job.match = 6;
    job.mismatch = -4;
    job.nscore = -1;
    job.random_query(rand_range(170, 220));
    job.threshold = 60;
    // A query of 170 bases scores at most 1,020, so lengthen it with bases
    // other than N until a copy of it can saturate with a few substitutions
    if (saturate) begin
      int capacity = self_score(job);
      while (capacity < SaturatedScore + 6 * job.match) begin
        job.query = new[job.qlen + 1] (job.query);
        job.query[job.qlen] = 8'($urandom_range(3));
        job.qlen++;
        capacity += job.match;
      end
    end
  end else begin
    job.blosum_like_matrix();
    for (int q = 0; q < 32; q++) job.set_score(q, q, rand_range(8, 12));
    job.random_query(Pes);
    job.threshold = 45;
  end
  job.gap_open = rand_range(5, 11);
  job.gap_ext  = rand_range(1, 2);
  for (int k = 0; k < seqs; k++) begin
    case (k % 4)
      0: begin
        uv_sequence seq = gapped_copy(job, rand_range(0, 60), rand_range(0, 60), rand_range(0, 12));
        if (Nucleotide && k % 8 == 4) reverse_complement(seq);
      end
      1: begin
        int from = rand_range(0, job.qlen - 20);
        uv_sequence seq = job.add_query_copy(
            rand_range(0, 80), from, rand_range(12, job.qlen - from), rand_range(0, 80)
        );
        if (Nucleotide && k % 8 == 5) reverse_complement(seq);
      end
      default: void'(job.add_random_sequence(rand_range(1, max_len)));
    endcase
  end
  if (saturate) begin
    uv_sequence copy = saturated_copy(job, rand_range(0, 60), rand_range(0, 60), rand_range(0, 8));
    if (Nucleotide) begin
      copy = saturated_copy(job, rand_range(0, 60), rand_range(0, 60), rand_range(0, 8));
      reverse_complement(copy);
    end
  end
  return job;
endfunction

// ACGG against ATGG, and AA against A, with scores of +1 and -1
function automatic uv_job tie_job(bit two_rows);
  uv_job job = new_job(two_rows ? "tie example AA against A" : "tie example ACGG against ATGG");
  byte unsigned first[] = '{0, 3, 2, 2};
  byte unsigned second[] = '{0};
  job.gap_open = 5;
  job.gap_ext  = 1;
  if (Nucleotide) begin
    job.match = 1;
    job.mismatch = -1;
    job.nscore = -1;
  end else begin
    job.alpha = 4;
    for (int q = 0; q < 32; q++) for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 1 : -1);
  end
  if (two_rows) begin
    job.query = '{0, 0};
    void'(job.add_sequence(second));
  end else begin
    job.query = '{0, 1, 2, 2};
    void'(job.add_sequence(first));
  end
  job.qlen = job.query.size();
  job.threshold = 1;
  return job;
endfunction

// Q_DONE of every queue some time after the last completion, so a second
// completion of any job would show
task automatic check_done_exact(string name);
  logic [31:0] done;
  repeat (2000) @(posedge clk);
  for (int q = 0; q < NumQueues; q++) begin
    reg_read(queue_reg(q, RegQDone), done);
    check(done == done_expected[q], $sformatf(
          "%s: queue %0d Q_DONE %0d 2,000 cycles on, expected %0d", name, q, done, done_expected[q]
          ));
  end
endtask

task automatic test_traceback_hits();
  uv_job job;
  logic [31:0] tb_cycles;
  int saturated = 0;
  test_start();
  reg_write(RegPerfCtrl, 32'h1);

  job = tie_job(1'b0);
  prepare_traced(job, 1);
  set_scratch(scratch_need(job));
  run_traced_job(job, 0);
  begin
    expected_t x = model_header(job, job.find_result(0, 0));
    check(x.score == 2 && x.start_row == 3 && x.start_col == 3 && x.end_row == 4 && x.end_col == 4,
          "tie examples: the model does not trace ACGG against ATGG from (3, 3) to (4, 4)");
  end
  job = tie_job(1'b1);
  prepare_traced(job, 2);
  set_scratch(scratch_need(job));
  run_traced_job(job, 0);
  begin
    expected_t x = model_header(job, job.find_result(0, 0));
    check(x.score == 1 && x.start_row == 1 && x.start_col == 1 && x.end_row == 1 && x.end_col == 1,
          "tie examples: the model does not trace AA against A at (1, 1)");
  end

  for (int round = 0; round < 2; round++) begin
    job = traced_job(
        $sformatf(
            "every hit traced, round %0d", round
        ),
        Nucleotide ? 40 : 48,
        Nucleotide ? 400 : 300,
        1'b1
    );
    prepare_traced(job, 1, round + 1);
    set_scratch(scratch_need(job) + 4096 * round);
    for (int k = 0; k < uv_model_num_results(job.model); k++)
    if (job.result_is_hit(k) && job.result_field(k, "sat")) saturated++;
    run_traced_job(job, round + 1);
  end
  reg_read(RegPerfTb, tb_cycles);
  check(tb_cycles != 0, "TB counter still 0 after traced jobs");
  note($sformatf(
       "traceback cover: %s, %0d saturated hits, TB %0d cycles", trace_cover(), saturated, tb_cycles
       ));
  check(saturated > 0, "no saturated hit among the traced pairs");
  check(uv_trace_check::gapped > 0, "no gapped transcript");
  if (Nucleotide) check(uv_trace_check::reverse > 0, "no reverse-strand transcript");
  check_done_exact("every hit traced");
endtask

task automatic test_traceback_list();
  uv_job job;
  test_start();
  job = traced_job("top-64 list traced", Nucleotide ? 100 : 120, 150);
  job.threshold = Nucleotide ? 14 : 20;
  prepare_traced(job, 2, 2);
  check(uv_model_num_list(job.model) == TopK && uv_model_num_hits(job.model) > TopK, $sformatf(
        "list job has %0d hits, not a full list", uv_model_num_hits(job.model)));
  set_scratch(scratch_need(job));
  run_traced_job(job, 0);
  note($sformatf("traceback cover: %s", trace_cover()));
  check_done_exact("top-64 list traced");
endtask

// Bus errors on the traceback clients and a scratch area that is too small;
// the next job of the same queue then runs normally
task automatic test_traceback_errors();
  uv_job job;
  test_start();
  for (int variant = 0; variant < 4; variant++) begin
    int code = variant == 3 ? CodeSpillOverflow : CodeBusError;
    int client = variant == 3 ? -1 : (variant == 1 ? ClientTbWrite : ClientTbRead);
    job = traced_job($sformatf("traceback error %0d", variant), 10, 200);
    // Only a sequence of more than 512 residues takes its strip boundaries
    // through the scratch area
    if (variant != 0) void'(gapped_copy(job, 700, 10, 5));
    prepare_traced(job, 1);
    set_scratch(variant == 3 ? scratch_need(job) - 4096 : scratch_need(job));
    case (variant)
      // Only the traceback engine reads the result ring
      0:
      mem_fault(1'b0, job.ring_addr + SlotBytes, job.ring_addr + SlotBytes * job.ring_size, 1'b0);
      1: mem_fault(1'b1, scratch_base, scratch_base + scratch_need(job), 1'b0);
      2: mem_fault(1'b0, scratch_base, scratch_base + scratch_need(job), 1'b1);
      default: ;
    endcase
    run_job(job, 0, code, 1'b0, client, 4_000_000);
    mem_fault_clear();

    job = traced_job($sformatf("after traceback error %0d", variant), 8, 150);
    prepare_traced(job, 1);
    set_scratch(scratch_need(job));
    run_traced_job(job, 0);
  end
  check_done_exact("traceback errors");
endtask

// Abort while the engine works, then a traced job on another queue
task automatic test_traceback_abort();
  uv_job job;
  uv_job other;
  logic [31:0] done;
  int unsigned since;
  bit tracing;
  test_start();
  job = traced_job("aborted in traceback", Nucleotide ? 40 : 48, Nucleotide ? 600 : 500);
  prepare_traced(job, 1);
  set_scratch(scratch_need(job));
  other = traced_job("after the traceback abort", 12, 200);
  prepare_traced(other, 2);

  since = cycle;
  submit(job, 2);
  done_expected[2]++;
  // The work list read marks the start of the traceback
  tracing = 1'b0;
  while (!tracing && cycle - since < 2_000_000) begin
    @(posedge clk);
    foreach (ar_log[k]) if (ar_log[k].id == RdTraceback && ar_log[k].cycle >= since) tracing = 1'b1;
  end
  check(tracing, "aborted in traceback: no traceback read seen");
  repeat (rand_range(500, 3000)) @(posedge clk);
  submit(other, 3);
  abort(2);
  done_expected[3]++;
  wait_done(2, done_expected[2]);
  check_ring_completion(job, CodeAborted);
  check_err_info(job, CodeAborted);
  wait_done(3, done_expected[3]);
  check_traced_ring(other);
  repeat (2000) @(posedge clk);
  reg_read(queue_reg(2, RegQDone), done);
  check(done == done_expected[2], $sformatf(
        "queue 2: Q_DONE %0d after the abort, expected %0d", done, done_expected[2]));
  reg_read(queue_reg(3, RegQDone), done);
  check(done == done_expected[3], $sformatf(
        "queue 3: Q_DONE %0d, expected %0d", done, done_expected[3]));
endtask

// One query of A (30), B (40), X (28) and C (30). Sequence A R(s) B X[s:] C
// aligns best with a deletion of s and a later insertion of s, so its path
// runs s diagonals off the one of its start and end. Sequence A R(s) B X C
// ends on the diagonal of the deletion, which the band then holds.
task automatic test_traceback_band();
  uv_job job;
  byte unsigned part_a[$];
  byte unsigned part_b[$];
  byte unsigned part_x[$];
  byte unsigned part_c[$];
  int bands_before;
  int headers_before;
  int shifts[4];
  test_start();
  shifts = '{16, 22, 28, rand_range(17, 27)};
  job = new_job("band exits");
  if (Nucleotide) begin
    job.match = 5;
    job.mismatch = -4;
    job.nscore = -2;
    job.rev = 1;
  end else begin
    job.alpha = 20;
    for (int q = 0; q < 32; q++) for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 6 : -4);
  end
  job.gap_open = rand_range(2, 8);
  job.gap_ext  = rand_range(0, 1);
  repeat (30) part_a.push_back(job.random_residue());
  repeat (40) part_b.push_back(job.random_residue());
  repeat (28) part_x.push_back(job.random_residue());
  repeat (30) part_c.push_back(job.random_residue());
  begin
    byte unsigned query[$];
    foreach (part_a[k]) query.push_back(part_a[k]);
    foreach (part_b[k]) query.push_back(part_b[k]);
    foreach (part_x[k]) query.push_back(part_x[k]);
    foreach (part_c[k]) query.push_back(part_c[k]);
    job.query = new[query.size()];
    foreach (query[k]) job.query[k] = query[k];
  end
  job.qlen = job.query.size();

  foreach (shifts[v]) begin
    for (int back = 0; back < 2; back++) begin
      byte unsigned residues[$];
      byte unsigned sequence_residues[];
      foreach (part_a[k]) residues.push_back(part_a[k]);
      repeat (shifts[v]) residues.push_back(job.random_residue());
      foreach (part_b[k]) residues.push_back(part_b[k]);
      for (int k = back ? shifts[v] : 0; k < part_x.size(); k++) residues.push_back(part_x[k]);
      foreach (part_c[k]) residues.push_back(part_c[k]);
      sequence_residues = new[residues.size()];
      foreach (residues[k]) sequence_residues[k] = residues[k];
      void'(job.add_sequence(sequence_residues));
    end
  end
  job.threshold = 100;
  prepare_traced(job, 1);
  set_scratch(scratch_need(job));
  bands_before   = uv_trace_check::bands;
  headers_before = uv_trace_check::headers;
  run_traced_job(job, 0);
  note($sformatf("traceback cover: %s", trace_cover()));
  check(uv_trace_check::bands > bands_before, "band exits: no pair leaves the band");
  check(uv_trace_check::headers - uv_trace_check::bands > headers_before - bands_before,
        "band exits: every pair leaves the band");
  check_done_exact("band exits");
endtask

// W against W at +31 per residue: a pair of 1,100 reaches the 16-bit limit and a
// pair of 1,056 stays just below it (32,736). The query needs several strips.
task automatic test_traceback_limit();
  uv_job job;
  byte unsigned residues[];
  int limits_before;
  test_start();
  job = new_job("16-bit limit");
  job.gap_open = 11;
  job.gap_ext = 1;
  if (Nucleotide) begin
    job.match = 31;
    job.mismatch = -31;
    job.nscore = -31;
  end else begin
    job.alpha = 20;
    for (int q = 0; q < 32; q++) for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 31 : -8);
  end
  job.query = new[1100];
  foreach (job.query[k]) job.query[k] = Nucleotide ? 8'd3 : 8'd18;
  job.qlen = job.query.size();
  residues = new[1100];
  foreach (residues[k]) residues[k] = job.query[k];
  void'(job.add_sequence(residues));
  residues = new[1056];
  foreach (residues[k]) residues[k] = job.query[k];
  void'(job.add_sequence(residues));
  void'(job.add_random_sequence(rand_range(100, 300)));
  job.threshold = 100;
  prepare_traced(job, 1);
  set_spill(spill_fit(job));
  set_scratch(scratch_need(job));
  limits_before = uv_trace_check::limits;
  run_traced_job(job, 0);
  note($sformatf("traceback cover: %s", trace_cover()));
  check(uv_trace_check::limits == limits_before + 1, $sformatf(
        "16-bit limit: %0d pairs at the limit, expected 1", uv_trace_check::limits - limits_before
        ));
  check_done_exact("16-bit limit");
endtask

`UV_TB_TEST(traceback_hits)
`UV_TB_TEST(traceback_list)
`UV_TB_TEST(traceback_errors)
`UV_TB_TEST(traceback_abort)
`UV_TB_TEST(traceback_band)
`UV_TB_TEST(traceback_limit)

`include "uv_tb_traceback_rows.svh"
