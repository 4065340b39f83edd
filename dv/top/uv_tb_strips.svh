// Queries longer than P: strips, the spill area and its errors

longint unsigned spill_base;
longint unsigned spill_size;

function automatic longint unsigned region_bytes(int len);
  return 16 * ((longint'(len) + 3) / 4) + 16;
endfunction

// Bytes of the regions of one strand
function automatic longint unsigned spill_need(uv_job job);
  longint unsigned bytes = 0;
  foreach (job.seqs[k]) bytes += region_bytes(job.seqs[k].len);
  return bytes;
endfunction

// Smallest area that holds the job, in 4 KB steps. With both strands each
// strand gets half of the area.
function automatic longint unsigned spill_fit(uv_job job);
  longint unsigned need = spill_need(job);
  if (job.fwd && job.rev) need = 2 * need;
  return (need + 4095) / 4096 * 4096;
endfunction

function automatic int strips_of(uv_job job);
  return (job.qlen + Pes - 1) / Pes;
endfunction

task automatic set_spill(longint unsigned bytes);
  spill_size = bytes;
  spill_base = alloc.take(bytes > 0 ? bytes : 4096, 4096, 4096 * $urandom_range(3, 1));
  reg_write(RegSpillLo, spill_base[31:0]);
  reg_write(RegSpillHi, 32'(spill_base[47:32]));
  reg_write(RegSpillSize, 32'(bytes));
endtask

function automatic longint unsigned region_addr(uv_job job, int index, int strand);
  longint unsigned addr = spill_base + (strand ? spill_size / 2 : 0);
  for (int k = 0; k < index; k++) addr += region_bytes(job.seqs[k].len);
  return addr;
endfunction

// Appends a sequence that rounds the regions up to a multiple of unit bytes
function automatic void pad_regions(uv_job job, longint unsigned unit);
  longint unsigned blocks = spill_need(job) / 16;
  longint unsigned step = unit / 16;
  longint unsigned missing = step - blocks % step;
  if (missing < 2) missing += step;
  void'(job.add_random_sequence(rand_range(4 * int'(missing - 2) + 1, 4 * int'(missing - 1))));
endfunction

function automatic logic [31:0] mem_word(longint unsigned addr);
  return {
    mem_read_byte(addr + 3), mem_read_byte(addr + 2), mem_read_byte(addr + 1), mem_read_byte(addr)
  };
endfunction

function automatic int spill_outside(int unsigned since);
  int outside = 0;
  foreach (aw_log[k])
  if (aw_log[k].cycle >= since && aw_log[k].id == 0 &&
        (aw_log[k].addr < spill_base || aw_log[k].addr + 16 * aw_log[k].beats > spill_base + spill_size))
    outside++;
  foreach (ar_log[k])
  if (ar_log[k].cycle >= since && ar_log[k].id == ClientRefill &&
        (ar_log[k].addr < spill_base || ar_log[k].addr + 16 * ar_log[k].beats > spill_base + spill_size))
    outside++;
  return outside;
endfunction

// Spill writes and refill reads stay inside the area
function automatic void check_spill_traffic(uv_job job, int unsigned since);
  int outside = spill_outside(since);
  int spills = 0;
  int refills = 0;
  foreach (aw_log[k]) if (aw_log[k].cycle >= since && aw_log[k].id == 0) spills++;
  foreach (ar_log[k]) if (ar_log[k].cycle >= since && ar_log[k].id == ClientRefill) refills++;
  check(outside == 0, $sformatf(
        "%s: %0d spill or refill bursts outside the spill area", job.name, outside));
  if (strips_of(job) == 1)
    check(spills == 0 && refills == 0, $sformatf(
          "%s: one strip, but %0d spill and %0d refill bursts", job.name, spills, refills));
  else
    check(spills > 0 && refills > 0, $sformatf(
          "%s: %0d strips, but %0d spill and %0d refill bursts",
          job.name,
          strips_of(
              job
          ),
          spills,
          refills
          ));
endfunction

// The last spill holds row (strips - 1) x P and the best record of the rows
// above it. A reverse-only job has no defined base, so it is skipped.
function automatic void check_spill_contents(uv_job job);
  int rows = (strips_of(job) - 1) * Pes;
  int wrong = 0;
  if (rows == 0 || !job.fwd) return;
  for (int k = 0; k < uv_model_num_results(job.model); k++) begin
    int index = int'(job.result_field(k, "index"));
    int strand = int'(job.result_field(k, "strand"));
    int len = job.seqs[index].len;
    longint unsigned base = region_addr(job, index, strand);
    logic [31:0] word;
    int best;
    int column;
    uv_model_row_state(job.model, k, rows);
    for (int j = 1; j <= len; j++) begin
      word = mem_word(base + 4 * (j - 1));
      // Reserved bits of a column word are written as 0
      if (word[9:0] != 10'(uv_model_row_h(
              j
          )) || word[25:16] != 10'(uv_model_row_f(
              j
          )) || word[15:10] != 0 || word[31:26] != 0) begin
        if (wrong < 3)
          check(0, $sformatf(
                "%s: index %0d strand %0d column %0d spilled H %0d F %0d, expected %0d %0d",
                job.name,
                index,
                strand,
                j,
                word[9:0],
                word[25:16],
                uv_model_row_h(
                    j
                ),
                uv_model_row_f(
                    j
                )
                ));
        wrong++;
      end
    end
    for (longint unsigned at = 4 * longint'(len); at < region_bytes(len) - 16; at += 4)
    if (mem_word(base + at) != 0) begin
      if (wrong < 3)
        check(0, $sformatf(
              "%s: index %0d strand %0d padding at byte %0d is %h",
              job.name,
              index,
              strand,
              at,
              mem_word(
                  base + at
              )
              ));
      wrong++;
    end
    uv_model_row_best(best, column);
    word = mem_word(base + region_bytes(len) - 16);
    check(word[15:10] == 0 && mem_word(base + region_bytes(len) - 12) == 0 && mem_word(
          base + region_bytes(len) - 8) == 0 && mem_word(base + region_bytes(len) - 4) == 0,
          $sformatf(
          "%s: index %0d strand %0d best record has reserved bits set", job.name, index, strand));
    check(word[9:0] == 10'(best) && word[31:16] == 16'(column), $sformatf(
          "%s: index %0d strand %0d best record %0d at %0d, expected %0d at %0d",
          job.name,
          index,
          strand,
          word[9:0],
          word[31:16],
          best,
          column
          ));
  end
  check(wrong == 0, $sformatf("%s: %0d spilled words differ from row %0d", job.name, wrong, rows));
endfunction

// Runs a job that is expected to pass and checks the counters and the spill area
task automatic run_strips_job(uv_job job, int q);
  int unsigned since = cycle;
  longint unsigned cells;
  longint unsigned columns = 0;
  logic [31:0] seqs;
  int strands = job.fwd + (Nucleotide ? job.rev : 0);
  foreach (job.seqs[k]) columns += job.seqs[k].len;
  reg_write(RegPerfCtrl, 32'h1);
  run_job(job, q, CodeOk, 1'b0, -1, 3 * strips_of(job) * (strands * columns + 4 * Pes) + 200_000);
  read_counter64(RegPerfCells, cells);
  reg_read(RegPerfSeqs, seqs);
  check(cells == strands * columns * job.qlen, $sformatf(
        "%s: CELLS %0d, expected %0d", job.name, cells, strands * columns * job.qlen));
  check(seqs == strands * job.seqs.size(), $sformatf(
        "%s: SEQS %0d, expected %0d", job.name, seqs, strands * job.seqs.size()));
  check_spill_traffic(job, since);
  check_spill_contents(job);
endtask

// Q_DONE of a queue stays put once its job has completed
task automatic check_done_settled(int q, string name);
  repeat (300) @(posedge clk);
  reg_expect(queue_reg(q, RegQDone), done_expected[q], '1, $sformatf("%s: Q_DONE later", name));
endtask

// Residue that scores negative against a query residue in the tie jobs
function automatic byte unsigned unlike(uv_job job, byte unsigned residue);
  if (Nucleotide) return residue < 4 ? 8'((residue + 1) % 4) : 8'($urandom_range(3, 0));
  return 8'((residue + 1 + $urandom_range(job.alpha - 2, 0)) % job.alpha);
endfunction

// Copy of query rows [row, row + count) ending at column stop (1-based), with
// two unlike residues on each side of its diagonal so the copy cannot grow
function automatic void place_copy(uv_job job, uv_sequence seq, int row, int count, int stop);
  int first = stop - count;
  for (int k = 0; k < count; k++) seq.residues[first+k] = job.query[row+k];
  for (int k = 1; k <= 2; k++) begin
    if (first - k >= 0 && row - k >= 0) seq.residues[first-k] = unlike(job, job.query[row-k]);
    if (stop - 1 + k < seq.len && row + count - 1 + k < job.qlen)
      seq.residues[stop-1+k] = unlike(job, job.query[row+count-1+k]);
  end
endfunction

// Two strips reach the same score. The copy at the end of strip early_strip
// sits at a later column than the copy at the start of strip late_strip when
// swap is clear, so the single pass must report the column of the later strip.
function automatic uv_sequence add_strip_tie(uv_job job, int early_strip, int late_strip, int count,
                                             bit swap);
  int len = rand_range(4 * count + 40, 4 * count + 400);
  uv_sequence seq = job.add_random_sequence(len);
  int near = rand_range(count + 3, len / 2 - 3);
  int far = rand_range(len / 2 + count + 3, len - 3);
  int end_row = (early_strip + 1) * Pes;
  int start_row = late_strip * Pes;
  place_copy(job, seq, end_row - count, count, swap ? near : far);
  place_copy(job, seq, start_row, count, swap ? far : near);
  return seq;
endfunction

// Matrix and gap costs that keep the tie copies apart from random matches
function automatic void tie_scores(uv_job job);
  if (Nucleotide) begin
    job.match = 5;
    job.mismatch = -20;
    job.nscore = -20;
  end else begin
    job.alpha = 20;
    for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 10 : -12);
  end
  job.gap_open = 40;
  job.gap_ext  = 40;
endfunction

function automatic void no_n_query(uv_job job, int len);
  job.random_query(len);
  if (Nucleotide) foreach (job.query[k]) job.query[k] = 8'($urandom_range(3, 0));
endfunction

// Reverse complement of a stretch of the query, for reverse-strand hits
function automatic uv_sequence add_reverse_copy(uv_job job, int lead, int from, int count,
                                                int trail);
  uv_sequence seq = job.add_query_copy(lead, from, count, trail);
  byte unsigned forward[] = seq.residues;
  foreach (seq.residues[j]) begin
    byte unsigned residue = forward[seq.len-1-j];
    seq.residues[j] = residue < 4 ? 8'(3 - residue) : residue;
  end
  return seq;
endfunction

function automatic bit own_reverse_complement(uv_sequence seq);
  foreach (seq.residues[j]) begin
    byte unsigned residue = seq.residues[seq.len-1-j];
    if (seq.residues[j] != (residue < 4 ? 3 - residue : residue)) return 1'b0;
  end
  return 1'b1;
endfunction

// Strip queries against sequences of 1 to a few thousand residues
task automatic test_strips();
  uv_job job;
  uv_sequence seq;
  int qlens[] = '{Pes, Pes + 1, 2 * Pes, 2 * Pes + 1, 3 * Pes + 5};
  int ties_later = 0;
  int ties_earlier = 0;
  int strands_differ = 0;
  max_cycles = 40_000_000;
  test_start();
  set_spill(64'h40_0000);

  // Query lengths around the strip size
  foreach (qlens[round]) begin
    job = new_job($sformatf("query of %0d", qlens[round]));
    if (!Nucleotide) job.blosum_like_matrix();
    job.random_query(qlens[round]);
    job.threshold = rand_range(25, 45);
    if (Nucleotide) job.rev = round % 2;
    for (int k = 0; k < (Nucleotide ? 6 : 14); k++) begin
      int pick = $urandom_range(5, 0);
      if (pick == 0) void'(job.add_query_copy(rand_range(0, 200), 0, job.qlen, rand_range(0, 200)));
      else if (pick == 1) begin
        int from = rand_range(0, job.qlen - 1);
        void'(job.add_query_copy(
            rand_range(0, 300), from, rand_range(1, job.qlen - from), rand_range(0, 300)
        ));
      end else if (pick == 2) void'(job.add_random_sequence(rand_range(1, 4)));
      else void'(job.add_random_sequence(rand_range(1, Nucleotide ? 900 : 1500)));
    end
    void'(job.add_query_copy(rand_range(0, 50), 0, job.qlen, rand_range(0, 50)));
    void'(job.add_random_sequence(1));
    if (round == 0) void'(job.add_random_sequence(Nucleotide ? 2500 : 3000));
    prepare(job, rand_range(1, 3));
    note($sformatf(
         "%s: %0d sequences, %0d strips, %0d hits",
         job.name,
         job.seqs.size(),
         strips_of(
             job
         ),
         uv_model_num_hits(
             job.model
         )
         ));
    run_strips_job(job, round % NumQueues);
  end

  // Both strands of one sequence keep their own boundary. No sequence is its
  // own reverse complement, so reading the other strand's column shows.
  if (Nucleotide) begin
    job = new_job("both strands, one row past a strip");
    job.rev = 1;
    job.random_query(Pes + 1);
    job.threshold = 30;
    for (int k = 0; k < 8; k++) begin
      int from = rand_range(0, Pes - 40);
      case (k % 4)
        0: seq = job.add_query_copy(rand_range(0, 40), 0, job.qlen, rand_range(0, 40));
        1: seq = add_reverse_copy(job, rand_range(0, 40), 0, job.qlen, rand_range(0, 40));
        2: seq = add_reverse_copy(job, rand_range(0, 40), from, job.qlen - from, rand_range(0, 40));
        default: seq = job.add_random_sequence(rand_range(1, 700));
      endcase
      check(!own_reverse_complement(seq), "both strands: a sequence is its own reverse complement");
    end
    prepare(job, 2);
    for (int k = 0; k + 1 < uv_model_num_results(job.model); k += 2)
    if (job.result_field(
            k, "score"
        ) != job.result_field(
            k + 1, "score"
        ) || job.result_field(
            k, "end"
        ) != job.result_field(
            k + 1, "end"
        ))
      strands_differ++;
    run_strips_job(job, 1);
    check(strands_differ > 0, "both strands: no sequence scores differently on its two strands");
  end

  // Equal best scores in two strips
  for (int variant = 0; variant < 2; variant++) begin
    int late_strip = variant + 1;
    int count = Nucleotide ? 30 : 10;
    job = new_job($sformatf("tie between strips 0 and %0d", late_strip));
    tie_scores(job);
    no_n_query(job, late_strip * Pes + rand_range(count, Pes));
    job.threshold = 5 * count;
    for (int k = 0; k < 6; k++) void'(add_strip_tie(job, 0, late_strip, count, k % 3 == 2));
    for (int k = 0; k < 4; k++) void'(job.add_random_sequence(rand_range(1, 300)));
    prepare(job, 1);
    for (int k = 0; k < 6; k++) begin
      int best;
      int column;
      int score = int'(job.result_field(k, "score"));
      int stop = int'(job.result_field(k, "end"));
      uv_model_row_state(job.model, k, Pes);
      uv_model_row_best(best, column);
      if (k % 3 != 2 && best == score && column > stop) ties_later++;
      if (k % 3 == 2 && best == score && column == stop) ties_earlier++;
    end
    run_strips_job(job, 2);
  end
  note($sformatf(
       "ties: %0d with the later strip at the earlier column, %0d the other way",
       ties_later,
       ties_earlier
       ));
  check(ties_later > 0 && ties_earlier > 0, "ties: no tie across strips in the stimulus");

  // Very unequal neighbours, so the two streams reach the strip end far apart
  job = new_job("long and short neighbours");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes + rand_range(1, Pes));
  job.threshold = 30;
  for (int k = 0; k < 4; k++) begin
    void'(job.add_query_copy(
        rand_range(500, Nucleotide ? 1200 : 2000), 0, job.qlen, rand_range(0, 100)
    ));
    for (int s = 0; s < rand_range(10, 40); s++) void'(job.add_random_sequence(rand_range(1, 3)));
  end
  prepare(job, 2);
  run_strips_job(job, 3);

  // An area that the regions fill to the last byte
  job = new_job("spill area exactly full");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(2 * Pes + rand_range(1, Pes));
  if (Nucleotide) job.rev = 1;
  job.threshold = 30;
  for (int k = 0; k < 6; k++) void'(job.add_random_sequence(rand_range(1, 600)));
  void'(job.add_query_copy(3, 0, job.qlen, 3));
  pad_regions(job, job.rev ? 2048 : 4096);
  prepare(job, 1);
  check(spill_fit(job) == (job.rev ? 2 : 1) * spill_need(job), $sformatf(
        "%s: regions of %0d bytes do not fill the area", job.name, spill_need(job)));
  set_spill(spill_fit(job));
  run_strips_job(job, 0);
endtask

// A job of the given number of strips with copies of the query. The
// nucleotide query is long, so there each copy only spans a strip boundary.
task automatic strip_job(string name, int strips, int seqs, output uv_job job);
  job = new_job(name);
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query((strips - 1) * Pes + rand_range(Pes / 2, Pes));
  job.threshold = 25;
  for (int k = 0; k < seqs; k++)
    void'(job.add_random_sequence(rand_range(100, Nucleotide ? 300 : 700)));
  if (Nucleotide)
    for (int s = 1; s < strips; s++) void'(job.add_query_copy(5, s * Pes - 60, 120, 5));
  else void'(job.add_query_copy(5, 0, job.qlen, 5));
endtask

// Another queue's job after a failed one
task automatic follow_up(int q, string after);
  uv_job job;
  strip_job($sformatf("after %s", after), 2, 3, job);
  prepare(job, 1);
  run_strips_job(job, q);
endtask

// Refills of the first column of the first region, one per strip after strip 0
function automatic int first_refills(int unsigned since);
  int count = 0;
  foreach (ar_log[k])
  if (ar_log[k].cycle >= since && ar_log[k].id == ClientRefill && ar_log[k].addr <= spill_base &&
        ar_log[k].addr + 16 * ar_log[k].beats > spill_base)
    count++;
  return count;
endfunction

function automatic int spill_bursts(int unsigned since);
  int count = 0;
  foreach (aw_log[k]) if (aw_log[k].cycle >= since && aw_log[k].id == 0) count++;
  return count;
endfunction

// Waits until strip s of the running job has begun, seen as its first spill
// write for strip 0 and as the s-th refill of the first region after that
task automatic wait_strip(int strip, int unsigned since, int unsigned timeout, output bit seen);
  int aw_at = 0;
  int ar_at = 0;
  int spills = 0;
  int refills = 0;
  seen = 1'b0;
  for (int unsigned waited = 0; waited < timeout && !seen; waited++) begin
    @(posedge clk);
    for (; aw_at < aw_log.size(); aw_at++)
    if (aw_log[aw_at].cycle >= since && aw_log[aw_at].id == 0) spills++;
    for (; ar_at < ar_log.size(); ar_at++)
    if (ar_log[ar_at].cycle >= since && ar_log[ar_at].id == ClientRefill &&
          ar_log[ar_at].addr <= spill_base && ar_log[ar_at].addr + 16 * ar_log[ar_at].beats > spill_base)
      refills++;
    seen = strip == 0 ? spills > 0 : refills >= strip;
  end
endtask

// Spill area too small, bus errors on it, and aborts in each kind of strip
task automatic test_strips_errors();
  uv_job job;
  uv_job other;
  longint unsigned lo;
  int index;
  int len;
  int unsigned since;
  max_cycles = 40_000_000;
  test_start();

  // One strip needs no area at all
  job = new_job("one strip without a spill area");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes);
  for (int k = 0; k < 10; k++) void'(job.add_random_sequence(rand_range(1, 300)));
  void'(job.add_query_copy(5, 0, job.qlen, 5));
  prepare(job, 1);
  set_spill(0);
  run_strips_job(job, 0);

  // Areas that are too small: one 4 KB step short, none, and in the nucleotide
  // build an area that holds one strand's regions but not both in halves
  for (int variant = 0; variant < (Nucleotide ? 3 : 2); variant++) begin
    strip_job($sformatf("spill area too small %0d", variant), 2, 8, job);
    void'(job.add_random_sequence(1000));
    if (variant == 2) job.rev = 1;
    prepare(job, 1);
    case (variant)
      0: set_spill(spill_fit(job) - 4096);
      1: set_spill(0);
      default: set_spill((spill_need(job) + 4095) / 4096 * 4096);
    endcase
    check(spill_size < (job.rev ? 2 : 1) * spill_need(job), $sformatf("%s: area fits", job.name));
    since = cycle;
    run_job(job, variant % 2, CodeSpillOverflow);
    check(spill_outside(since) == 0, $sformatf("%s: spill writes outside the area", job.name));
    check_done_settled(variant % 2, job.name);
    set_spill(64'h10_0000);
    follow_up(2 + variant % 2, job.name);
  end

  // SLVERR and DECERR on spill writes and refill reads, of columns and of the
  // best record in the last 16 bytes of a region
  set_spill(64'h10_0000);
  for (int variant = 0; variant < 5; variant++) begin
    bit write = variant < 2 || variant == 4;
    bit record = variant % 2;
    int q = variant % NumQueues;
    strip_job($sformatf("spill area bus error %0d", variant), variant == 3 ? 3 : 2, 6, job);
    prepare(job, 1);
    index = rand_range(1, job.seqs.size() - 2);
    len = job.seqs[index].len;
    lo = region_addr(job, index, 0);
    lo += record ? region_bytes(len) - 16 : 16 * rand_range(0, (len - 1) / 4);
    if (variant == 4) begin
      // Every spill write fails while AW and W are mostly held off
      lo = spill_base;
      u_mem.set_stalls(20, 85, 85, 10, 60);
      mem_fault(1'b1, spill_base, spill_base + spill_size, 1'b0);
    end else begin
      mem_fault(write, lo, lo + 16, variant == 1 || variant == 2);
    end
    run_job(job, q, CodeBusError, 1'b0, write ? ClientSpill : ClientRefill, 4_000_000);
    mem_fault_clear();
    mem_configure(200, 40, 1'b1);
    check_done_settled(q, job.name);
    follow_up((q + 1) % NumQueues, job.name);
  end

  // Aborts in strip 0, the middle strip and the last strip, and one while a
  // spill burst is held up by write backpressure
  for (int variant = 0; variant < 4; variant++) begin
    int strip = variant < 3 ? variant : 1;
    int unsigned abort_cycle;
    int begun;
    int distance;
    bit seen;
    longint unsigned columns = 0;
    string name = $sformatf("abort in strip %0d", strip);
    if (variant == 3) name = {name, " under write backpressure"};
    strip_job(name, 3, Nucleotide ? 6 : 10, job);
    prepare(job, 1);
    foreach (job.seqs[k]) columns += job.seqs[k].len;
    strip_job("runs after the abort", 2, 3, other);
    prepare(other, 1);
    if (variant == 3) u_mem.set_stalls(20, 90, 90, 10, 60);
    since = cycle;
    aw_log.delete();
    submit(job, 2);
    done_expected[2]++;
    submit(other, 3);
    done_expected[3]++;
    wait_strip(strip, since, 3 * (strip + 1) * int'(columns) + 50_000, seen);
    check(seen, $sformatf("%s: strip %0d never began", job.name, strip));
    if (variant == 3) begin
      for (int waited = 0; waited < 200_000; waited++) begin
        @(posedge clk);
        if (aw_log.size() > 0 && aw_log[$].id == 0 && w_beats_pending > 0 && writes_outstanding > 0)
          break;
      end
    end else begin
      repeat (rand_range(0, int'(columns) / 3)) @(posedge clk);
    end
    abort(2);
    abort_cycle = host.last_access_cycle;
    begun = first_refills(since);
    note($sformatf(
         "%s: abort with %0d strips begun, %0d writes outstanding, %0d W beats pending",
         job.name,
         begun + 1,
         writes_outstanding,
         w_beats_pending
         ));
    check(begun == strip, $sformatf("%s: abort landed in strip %0d", job.name, begun));
    check_abort_outcome(job, abort_cycle, distance);
    check(distance >= AbortWindow, $sformatf(
          "%s: abort only %0d cycles before the completion write", job.name, distance));
    wait_done(3, done_expected[3], 4_000_000);
    check_ring_completion(other, CodeOk);
    check_done_settled(2, job.name);
    check_done_settled(3, other.name);
    mem_configure(200, 40, 1'b1);
  end
endtask

// Efficiency of a query of two strips against sequences of one length. CI runs
// fewer sequences than the full runs, which set +throughput_count.
task automatic run_throughput(bit both_strands);
  uv_job job;
  longint unsigned busy;
  longint unsigned cells;
  longint unsigned cells_expected;
  int lengths[$];
  int length;
  int count;
  int strands = both_strands ? 2 : 1;
  bit full = $value$plusargs("throughput_count=%d", count);
  string build_name = "protein";
  string strand_name = both_strands ? ", both strands" : "";
  if (Nucleotide) build_name = "nucleotide";
  if ($value$plusargs("throughput_length=%d", length)) lengths.push_back(length);
  else lengths = '{100, 400, 1000};
  max_cycles = 200_000_000;
  test_start();
  mem_configure(200, 40, 1'b0);
  foreach (lengths[k]) begin
    // The reduced runs keep the residues entering the array per length the same on both strands
    int seqs = full ? count : (Nucleotide ? 36_000 : 20_000) / strands / lengths[k];
    real rate;
    longint unsigned advances;
    logic [31:0] stall_in;
    logic [31:0] stall_out;
    logic [31:0] results;
    job = new_job($sformatf("two strips%s, length %0d", strand_name, lengths[k]));
    if (!Nucleotide) job.blosum_like_matrix();
    job.rev = both_strands;
    job.random_query(2 * Pes);
    job.threshold = 1023;
    for (int s = 0; s < seqs; s++) begin
      // Every seqs / 8-th sequence holds a stretch of the query, every other one reversed
      if (both_strands && s % ((seqs + 7) / 8) == 0) begin
        int copy_len = lengths[k] * 4 / 5;
        int lead = rand_range(0, lengths[k] - copy_len);
        uv_sequence seq = job.add_query_copy(
            lead, rand_range(0, job.qlen - copy_len), copy_len, lengths[k] - copy_len - lead
        );
        if (s % (2 * ((seqs + 7) / 8)) != 0) reverse_complement(seq);
        job.threshold = copy_len;
      end else void'(job.add_random_sequence(lengths[k]));
    end

    prepare(job, 1);
    if (both_strands) check_strand_hits(job);
    set_spill(spill_fit(job));
    reg_write(RegPerfCtrl, 32'h1);
    run_job(job, 0, CodeOk, 1'b0, -1, strands * 8 * seqs * lengths[k] + 200_000);
    read_counter64(RegPerfBusy, busy);
    read_counter64(RegPerfCells, cells);
    read_counter64(RegPerfAdv, advances);
    reg_read(RegPerfStallIn, stall_in);
    reg_read(RegPerfStallOut, stall_out);
    reg_read(RegPerfSeqs, results);
    // A cycle of a pass advances, waits for input or waits for room, never two
    check(advances + stall_in + stall_out <= busy, $sformatf(
          "%s: ADV %0d + STALL_IN %0d + STALL_OUT %0d above BUSY %0d",
          job.name,
          advances,
          stall_in,
          stall_out,
          busy
          ));
    cells_expected = longint'(strands) * seqs * lengths[k] * 2 * Pes;
    check(cells == cells_expected, $sformatf(
          "%s: CELLS %0d, expected %0d", job.name, cells, cells_expected));
    check(results == strands * seqs, $sformatf(
          "%s: SEQS %0d, expected %0d", job.name, results, strands * seqs));
    rate = busy ? real'(cells) / real'(busy) : 0.0;
    $display(
        "throughput %s%s: query %0d, %0d sequences of length %0d, BUSY %0d, CELLS %0d, %0.1f cell updates per cycle, %0.3f x P (target 0.92 x P)",
        build_name, strand_name, job.qlen, seqs, lengths[k], busy, cells, rate, rate / Pes);
    check(rate >= 0.92 * Pes, $sformatf(
          "%s: %0.1f cell updates per cycle, below 0.92 x %0d", job.name, rate, Pes));
  end
endtask

// The stimulus of a both-strand run must give hits on each strand
function automatic void check_strand_hits(uv_job job);
  int hits[2] = '{0, 0};
  for (int k = 0; k < uv_model_num_results(job.model); k++)
  if (job.result_is_hit(k)) hits[job.result_field(k, "strand")]++;
  note($sformatf("%s: %0d forward and %0d reverse hits", job.name, hits[0], hits[1]));
  check(hits[0] > 0 && hits[1] > 0, $sformatf("%s: no hit on one strand", job.name));
endfunction

task automatic test_throughput_strips();
  run_throughput(1'b0);
endtask

task automatic test_throughput_both();
  check(Nucleotide, "throughput_both: the protein build scores the forward strand only");
  if (Nucleotide) run_throughput(1'b1);
endtask

// The longest query against the longest sequence, outside CI
task automatic test_limits();
  uv_job job;
  max_cycles = 400_000_000;
  test_start();
  job = new_job("limits");
  if (Nucleotide) job.rev = 1;
  else job.blosum_like_matrix();
  job.random_query(8192);
  job.threshold = 40;
  void'(job.add_random_sequence(1));
  void'(job.add_query_copy(rand_range(100, 1000), 0, 2 * Pes, 50));
  void'(job.add_query_copy(60_000, 8192 - 3000, 3000, 65_535 - 63_000));
  void'(job.add_random_sequence(rand_range(1, 700)));
  void'(job.add_random_sequence(Pes));
  prepare(job, 2);
  set_spill(spill_fit(job));
  note($sformatf(
       "limits: query %0d, longest sequence %0d, spill area %0d bytes, %0d hits",
       job.qlen,
       job.seqs[2].len,
       spill_size,
       uv_model_num_hits(
           job.model
       )
       ));
  run_strips_job(job, 0);
endtask
