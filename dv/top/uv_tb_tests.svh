// Tests of the top testbench

// Coverage of the model's results over every job of a test
int cover_sat;
int cover_exact_1023;
int cover_just_below;
int cover_far_above;
int cover_ties;
int cover_zero;
int cover_hits;
int cover_reverse_hits;
int cover_list_full;

function automatic void model_invariants(uv_job job);
  int count = uv_model_num_results(job.model);
  for (int k = 0; k < count; k++) begin
    longint exact = job.result_field(k, "exact");
    int score = int'(job.result_field(k, "score"));
    int sat = int'(job.result_field(k, "sat"));
    check(
        sat == (exact >= 1023) && (sat ? score == 1023 : score == exact), $sformatf(
        "%s: model result %0d score %0d SAT %0d exact %0d disagree", job.name, k, score, sat, exact
        ));
    if (sat) cover_sat++;
    if (exact == 1023) cover_exact_1023++;
    if (exact == 1022) cover_just_below++;
    if (exact > 1400) cover_far_above++;
    if (job.result_field(k, "ties") > 1 && job.result_is_hit(k)) cover_ties++;
    if (score == 0) cover_zero++;
    if (job.result_is_hit(k)) cover_hits++;
    if (job.result_is_hit(k) && job.result_field(k, "strand") == 1) cover_reverse_hits++;
  end
  if (uv_model_num_list(job.model) == TopK && uv_model_num_hits(job.model) > TopK)
    cover_list_full++;
endfunction

function automatic void print_cover();
  note($sformatf(
       "cover: %0d hits, %0d reverse hits, %0d saturated, %0d exactly 1023, %0d at 1022, %0d above 1400, %0d tied best columns, %0d zero scores, %0d full lists",
       cover_hits,
       cover_reverse_hits,
       cover_sat,
       cover_exact_1023,
       cover_just_below,
       cover_far_above,
       cover_ties,
       cover_zero,
       cover_list_full
       ));
endfunction

// Places, runs the model and checks its own invariants
function automatic void prepare(uv_job job, int segments = 1, int ring_slots = -1,
                                int empty_at = -1);
  job.place(alloc, segments, ring_slots, empty_at);
  job.run_model();
  model_invariants(job);
  job.build_image();
endfunction

task automatic test_start(int queue_slots = 16);
  // One allocator per run, so no two jobs share an address
  if (alloc == null) alloc = new(48'h0000_7340_0000_0000 + 48'h1000 * $urandom_range(255, 0));
  for (int q = 0; q < NumQueues; q++) done_expected[q] = 0;
  mem_configure(200, 40, 1'b1);
  start_block();
  for (int q = 0; q < NumQueues; q++) setup_queue(q, queue_slots);
endtask

// Database search with a random matrix and every score, flag and record checked
task automatic test_search();
  uv_job job;
  test_start();
  for (int round = 0; round < 3; round++) begin
    int seqs = Nucleotide ? rand_range(40, 60) : rand_range(200, 300);
    int max_len = Nucleotide ? 600 : 400;
    job = new_job($sformatf("search round %0d", round));
    job.junk_reserved = 1'b1;
    if (Nucleotide) begin
      job.fwd = (round != 1);
      job.rev = (round != 0);
      job.match = round == 2 ? 5 : 2;
      job.mismatch = round == 2 ? -4 : -3;
      job.nscore = round == 2 ? 0 : -1;
      job.alpha = $urandom_range(63, 0);
      job.random_query(round == 0 ? Pes : rand_range(round == 2 ? Pes / 2 : Pes / 4, Pes));
      job.threshold = round == 2 ? 12 : rand_range(30, 60);
    end else begin
      job.alpha = round == 0 ? 20 : (round == 1 ? 32 : 5);
      job.blosum_like_matrix();
      job.random_query(round == 0 ? Pes : rand_range(10, Pes));
      job.threshold = round == 1 ? 0 : rand_range(30, 60);
    end
    job.gap_open = round == 2 ? 7 : 11;
    job.gap_ext  = round == 2 ? 7 : 1;
    for (int k = 0; k < seqs; k++) begin
      int pick = $urandom_range(9, 0);
      if (pick == 0) void'(job.add_query_copy(rand_range(0, 50), 0, job.qlen, rand_range(0, 50)));
      else if (pick == 1) begin
        int from = rand_range(0, job.qlen - 1);
        void'(job.add_query_copy(
            rand_range(0, 100), from, rand_range(1, job.qlen - from), rand_range(0, 100)
        ));
      end else void'(job.add_random_sequence(rand_range(1, max_len)));
    end
    if (Nucleotide && job.rev) begin
      // Reverse complements of the query for the reverse strand
      for (int k = 0; k < 6; k++) begin
        uv_sequence seq = job.add_query_copy(rand_range(0, 40), 0, job.qlen, rand_range(0, 40));
        for (int j = 0; j < seq.len / 2; j++) begin
          byte unsigned swap = seq.residues[j];
          seq.residues[j] = seq.residues[seq.len-1-j];
          seq.residues[seq.len-1-j] = swap;
        end
        foreach (seq.residues[j]) if (seq.residues[j] < 4) seq.residues[j] = 3 - seq.residues[j];
      end
    end
    if (!Nucleotide && round == 0) begin
      // A diagonal of at least 9 makes a full copy of the P-residue query saturate
      void'(job.add_query_copy(rand_range(0, 50), 0, job.qlen, rand_range(0, 50)));
      for (int q = 0; q < 32; q++) if (job.score_of(q, q) < 9) job.set_score(q, q, 9);
    end
    if (Nucleotide && round == 2) begin
      // Match 5 over at least P/2 residues saturates once N is out of the query
      foreach (job.query[k]) if (job.query[k] == 4) job.query[k] = 8'($urandom_range(3, 0));
      void'(job.add_query_copy(rand_range(0, 50), 0, job.qlen, rand_range(0, 50)));
    end
    prepare(job, rand_range(2, 5), -1, round == 1 ? 1 : -1);
    note($sformatf(
         "%s: %0d sequences, query %0d, %0d hits, %0d list entries",
         job.name,
         job.seqs.size(),
         job.qlen,
         uv_model_num_hits(
             job.model
         ),
         uv_model_num_list(
             job.model
         )
         ));
    run_job(job, round % NumQueues);
  end
  print_cover();
  check(cover_hits > 0 && cover_list_full > 0 && cover_sat > 0 && cover_zero >= 0,
        "search: no hits, no full list or no saturated score in the stimulus");
  if (Nucleotide) check(cover_reverse_hits > 0, "search: no reverse-strand hit in the stimulus");
endtask

// Short sequences, exact-length query, long and short neighbours, negative matrix, ties, 1023
task automatic test_corners();
  uv_job job;
  uv_sequence seq;
  byte unsigned motif[];
  test_start();

  // Length-1 sequences against a query of exactly P residues
  job = new_job("length one");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes);
  job.threshold = 1;
  for (int k = 0; k < 80; k++) begin
    seq = job.add_random_sequence(1);
    seq.junk_padding = 1'b1;
  end
  prepare(job, 2);
  run_job(job, 0);

  // One long sequence among many short ones
  job = new_job("long among short");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes);
  job.threshold = 20;
  if (Nucleotide) job.fwd = 1;
  for (int k = 0; k < 60; k++) begin
    if (k == 7) void'(job.add_query_copy(Nucleotide ? 1500 : 3000, 0, Pes, 200));
    else void'(job.add_random_sequence(rand_range(1, 12)));
  end
  prepare(job, 1);
  run_job(job, 1);

  // Every score negative: no hit even with threshold 0
  job = new_job("negative scores");
  if (Nucleotide) begin
    job.match = -1;
    job.mismatch = -2;
    job.nscore = -3;
    job.rev = 1;
  end else begin
    for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++) job.set_score(q, d, rand_range(-32, -1));
  end
  job.random_query(rand_range(1, Pes));
  job.threshold = 0;
  for (int k = 0; k < 30; k++) void'(job.add_random_sequence(rand_range(1, 200)));
  prepare(job, 1);
  check(uv_model_num_hits(job.model) == 0, "negative scores: model finds hits");
  run_job(job, 2);

  // Ties: the best score at several columns
  job = new_job("ties");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes);
  job.threshold = 10;
  for (int k = 0; k < 20; k++) begin
    int len = rand_range(8, 30);
    int from = rand_range(0, Pes - len);
    int gap = rand_range(20, 60);
    seq = job.add_query_copy(rand_range(0, 30), from, len, gap + len + rand_range(1, 30));
    for (int j = 0; j < len; j++) seq.residues[seq.len-gap-len+j-1] = job.query[from+j];
  end
  prepare(job, 1);
  run_job(job, 3);
  check(cover_ties > 0, "ties: no tied best column in the stimulus");

  // Best of exactly 1023, 1022 and far above
  for (int variant = 0; variant < 2; variant++) begin
    job = new_job(variant ? "far above 1023" : "exactly 1023");
    job.threshold = 500;
    if (Nucleotide) begin
      // 512 matches of 2 minus one mismatch for 1023 needs a gap; use 31 per match instead
      job.match = variant ? 31 : 2;
      job.mismatch = -31;
      job.nscore = -31;
      job.query = new[Pes];
      job.qlen = Pes;
      foreach (job.query[k]) job.query[k] = 8'($urandom_range(3, 0));
      // 511 matches of 2 = 1022, 512 = 1024. The shorter copies end at the
      // sequence's edge next to the missing query residue, so no random
      // neighbour can extend them to 1024.
      void'(job.add_query_copy(10, 0, Pes, 10));
      void'(job.add_query_copy(10, 0, Pes - 1, 0));
      void'(job.add_query_copy(0, 1, Pes - 1, 3));
    end else begin
      for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? (variant ? 31 : 8) : -4);
      if (!variant) job.set_score(0, 0, 7);
      job.alpha = 20;
      job.query = new[Pes];
      job.qlen  = Pes;
      foreach (job.query[k]) job.query[k] = 8'(k == 0 ? 0 : rand_range(1, 19));
      // 127 x 8 + 7 = 1023, one residue less gives 1015 and 1016
      void'(job.add_query_copy(10, 0, Pes, 10));
      void'(job.add_query_copy(10, 0, Pes - 1, 10));
      void'(job.add_query_copy(3, 1, Pes - 1, 3));
    end
    for (int k = 0; k < 10; k++) void'(job.add_random_sequence(rand_range(1, 300)));
    prepare(job, 2);
    run_job(job, variant);
  end

  // Query of one residue
  job = new_job("query of one residue");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(1);
  job.threshold = 1;
  for (int k = 0; k < 20; k++) void'(job.add_random_sequence(rand_range(1, 40)));
  prepare(job, 1);
  run_job(job, 2);
  print_cover();
  check(cover_sat > 0 && cover_far_above > 0, "1023: no saturated or far-above score");
  if (!Nucleotide) check(cover_exact_1023 > 0, "1023: no exact score of 1023 in the stimulus");
  else check(cover_just_below > 0, "1023: no exact score of 1022 in the stimulus");
endtask

// A long run of length-1 sequences must finish
task automatic test_short_run();
  uv_job job;
  test_start();
  job = new_job("two thousand length-one sequences");
  job.random_query(rand_range(Pes / 2, Pes));
  if (Nucleotide) job.rev = 1;
  else job.blosum_like_matrix();
  job.threshold = 1;
  for (int k = 0; k < 2000; k++) void'(job.add_random_sequence(1));
  prepare(job, 4);
  run_job(job, 0);
endtask

// Long sequences next to long runs of length-1 sequences must finish
task automatic test_long_then_short();
  uv_job job;
  int shorts = 2100;
  test_start();
  for (int order = 0; order < 2; order++) begin
    job = new_job(order ? "short run, then long" : "long, then short run");
    if (Nucleotide) begin
      job.rev = 1;
      job.threshold = 2;
    end else begin
      job.blosum_like_matrix();
      job.threshold = 9;
    end
    job.random_query(rand_range(Pes / 2, Pes));
    if (!order) void'(job.add_random_sequence(2000));
    for (int k = 0; k < shorts; k++) void'(job.add_random_sequence(1));
    if (order) begin
      void'(job.add_random_sequence(2000));
      void'(job.add_random_sequence(1500));
    end
    prepare(job, 3);
    note($sformatf(
         "%s: %0d sequences, query %0d, %0d hits, %0d list entries",
         job.name,
         job.seqs.size(),
         job.qlen,
         uv_model_num_hits(
             job.model
         ),
         uv_model_num_list(
             job.model
         )
         ));
    check(uv_model_num_hits(job.model) > 0, $sformatf("%s: no hits in the stimulus", job.name));
    run_job(job, order);
  end
endtask

// Strand, SAT, score and end column of one record
function automatic longint unsigned record_key(const ref byte unsigned ring[], input int slot);
  return get_bits(ring, SlotBytes * slot, 8, 24) | (get_bits(ring, SlotBytes * slot, 64, 16) << 24);
endfunction

// Results of one sequence do not depend on its neighbours or its place
task automatic test_invariants();
  uv_job first;
  uv_job second;
  uv_sequence seq;
  byte unsigned residues[$][];
  byte unsigned ring[];
  longint unsigned score_first[int];
  longint unsigned score_second[int];
  test_start();

  for (int k = 0; k < 40; k++) begin
    byte unsigned res[] = new[rand_range(1, Nucleotide ? 400 : 300)];
    residues.push_back(res);
  end

  first = new_job("neighbours, first order");
  if (!Nucleotide) first.blosum_like_matrix();
  first.random_query(Pes);
  first.threshold = 1;
  foreach (residues[k]) begin
    foreach (residues[k][j]) residues[k][j] = first.random_residue();
    if (k % 5 == 0) begin
      int len = residues[k].size() < Pes ? residues[k].size() : Pes;
      for (int j = 0; j < len; j++) residues[k][j] = first.query[j];
    end
    void'(first.add_sequence(residues[k]));
  end
  prepare(first, 3);
  run_job(first, 0);

  second = new_job("neighbours, reversed with others between");
  second.matrix = first.matrix;
  second.query = first.query;
  second.qlen = first.qlen;
  second.threshold = 1;
  for (int k = residues.size() - 1; k >= 0; k--) begin
    void'(second.add_sequence(residues[k]));
    void'(second.add_random_sequence(rand_range(1, 500)));
  end
  prepare(second, 2);
  run_job(second, 1);

  // The same sequence gives the same record in both jobs
  read_bytes(first.ring_addr, SlotBytes * first.ring_size, ring);
  for (int slot = 1; slot <= int'(get_bits(ring, 0, 64, 32)); slot++)
    if (get_bits(ring, SlotBytes * slot, 0, 8) == 1)
      score_first[int'(get_bits(ring, SlotBytes*slot, 32, 32))] = record_key(ring, slot);
  read_bytes(second.ring_addr, SlotBytes * second.ring_size, ring);
  for (int slot = 1; slot <= int'(get_bits(ring, 0, 64, 32)); slot++)
    if (get_bits(ring, SlotBytes * slot, 0, 8) == 1) begin
      int index = int'(get_bits(ring, SlotBytes * slot, 32, 32));
      if (index % 2 == 0) score_second[residues.size()-1-index/2] = record_key(ring, slot);
    end
  foreach (residues[k])
    check(score_first.exists(k) == score_second.exists(k) && (!score_first.exists(k
          ) || score_first[k] == score_second[k]), $sformatf(
          "neighbours: sequence %0d differs between the two orders", k));

  // Scores around the clamp
  first = new_job("around 1023");
  if (Nucleotide) begin
    // No N in the query, so a full copy scores 2 x 512 = 1024
    first.match = 2;
    first.mismatch = -3;
    first.random_query(Pes);
    foreach (first.query[k]) first.query[k] = 8'($urandom_range(3, 0));
  end else begin
    for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++) first.set_score(q, d, q == d ? 8 : -2);
    first.alpha = 32;
    first.random_query(Pes);
  end
  first.threshold = 900;
  for (int k = 0; k < 60; k++) begin
    seq = first.add_query_copy(rand_range(0, 20), 0, Pes, rand_range(0, 20));
    for (int m = 0; m < k % 6; m++) seq.residues[seq.len/2-m*7] = first.random_residue();
  end
  prepare(first, 1);
  run_job(first, 2);
  print_cover();
  check(cover_sat > 0 && cover_hits > cover_sat, "around 1023: no saturated and unsaturated mix");
endtask

// Descriptor, database and bus errors
task automatic error_job(string name, output uv_job job);
  job = new_job(name);
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(rand_range(4, Pes));
  job.threshold = 20;
  for (int k = 0; k < 12; k++) void'(job.add_random_sequence(rand_range(1, 150)));
  void'(job.add_query_copy(5, 0, job.qlen, 5));
endtask

// Packed job of count queries, each the start of the job's query within one
// group. QCOUNT and the table's alignment are descriptor checks, made at once,
// and QLEN is not checked, so a good table runs whatever its QLEN.
function automatic void packed_table(uv_job job, int count);
  int group = Pes / PackedGroups;
  job.is_packed = 1'b1;
  job.queries.delete();
  for (int k = 0; k < count; k++) begin
    uv_query entry = new(1 + (job.qlen - 1) % group);
    foreach (entry.residues[r]) entry.residues[r] = job.query[r];
    entry.threshold = rand_range(1, 60);
    entry.addr = job.query_addr;
    job.queries.push_back(entry);
  end
  job.table_addr = alloc.take(16 * (count > 0 ? count : 1), 16, 16 * $urandom_range(4, 0));
  job.query_addr = job.table_addr;
endfunction

task automatic test_errors();
  uv_job job;
  uv_job other;
  uv_job blocked;
  int unsigned since;
  test_start();

  // Descriptor checks, ring completion at once
  for (int variant = 0; variant < 17; variant++) begin
    int code = CodeBadDescriptor;
    error_job($sformatf("descriptor check %0d", variant), job);
    prepare(job, 1);
    case (variant)
      0:  job.tb_sel = 3;
      1:
      if (Nucleotide) begin
        job.fwd = 0;
        job.rev = 0;
      end else job.fwd = 0;
      2:
      if (Nucleotide) begin
        job.fwd = 0;
        job.rev = 0;
        job.tb_sel = 0;
      end else job.rev = 1;
      3:  if (Nucleotide) job.gap_ext = job.gap_open + 1;
 else job.alpha = 0;
      4:  if (Nucleotide) job.gap_ext = 63;
 else job.alpha = 33;
      5:  job.gap_ext = job.gap_open + 1;
      6:  job.query_addr += 8;
      7:  job.segs_addr += 4;
      8:  if (Nucleotide) job.query_addr += 1;
 else job.matrix_addr += 8;
      9:  job.nsegs = 0;
      10: begin
        job.qlen = 0;
        code = CodeBadLength;
      end
      11: begin
        job.qlen = 8193;
        code = CodeBadLength;
      end
      12: begin
        job.tb_sel = 3;
        job.qlen   = 0;
      end
      13: begin
        packed_table(job, 2);
        job.ignored_qlen = 0;
        // The ring is sized from the model's record count, so the model runs
        // the packed job before the job is placed again
        job.run_model();
        prepare(job, 1);
      end
      14: begin
        packed_table(job, 0);
        job.ignored_qlen = 0;
      end
      15: packed_table(job, 9);
      16: begin
        packed_table(job, 2);
        job.query_addr += 8;
      end
    endcase
    if (job.is_packed) begin
      job.run_model();
      code = job.packed_code();
      check(code == (variant == 13 ? CodeOk : CodeBadDescriptor), $sformatf(
            "%s: the model gives code %0d for the packed table", job.name, code));
    end
    job.build_image();
    run_job(job, 0, code);
  end

  // Segment list and records, job stop
  for (int variant = 0; variant < 5; variant++) begin
    int code = variant < 2 ? CodeBadDescriptor : CodeBadLength;
    error_job($sformatf("database check %0d", variant), job);
    prepare(job, 2);
    case (variant)
      0: job.seg_addr[1] += 8;
      1: job.seg_bytes[0] += 4;
      2: job.seqs[3].header_len = 0;
      3: job.seg_bytes[1] -= 16;
      4: begin
        job.seqs[job.seqs.size()-1].header_len += 40;
      end
    endcase
    job.build_image();
    run_job(job, 0, code);
  end

  // Invalid residues
  for (int variant = 0; variant < 2; variant++) begin
    error_job(variant ? "invalid database residue" : "invalid query residue", job);
    prepare(job, 1);
    if (variant)
      job.seqs[5].residues[job.seqs[5].len-1] = Nucleotide ? 8'(rand_range(5, 15)) : 8'(job.alpha);
    else
      job.query[job.qlen-1] = Nucleotide ? 8'(rand_range(5, 15)) : 8'(rand_range(job.alpha, 255));
    job.build_image();
    run_job(job, 0, CodeInvalidResidue);
  end

  // Bus errors on reads and on record writes
  for (int variant = 0; variant < 5; variant++) begin
    int client;
    error_job($sformatf("bus error %0d", variant), job);
    prepare(job, 1);
    case (variant)
      0: begin
        mem_fault(1'b0, job.seqs[4].addr + 16, job.seqs[4].addr + 32, 1'b0);
        client = -1;
      end
      1: begin
        mem_fault(1'b0, job.seqs[6].addr, job.seqs[6].addr + 16, 1'b1);
        client = -1;
      end
      2: begin
        mem_fault(1'b0, job.segs_addr, job.segs_addr + 16, 1'b0);
        client = ClientStreamHeaders;
      end
      3: begin
        mem_fault(1'b0, job.query_addr, job.query_addr + 16, 1'b1);
        client = ClientProfile;
      end
      4: begin
        mem_fault(1'b1, job.ring_addr + SlotBytes, job.ring_addr + SlotBytes * job.ring_size, 1'b0);
        client = ClientResult;
      end
    endcase
    run_job(job, 0, CodeBusError, 1'b0, client);
    if (variant == 0) begin
      logic [31:0] info;
      reg_read(RegErrInfo, info);
      // Residues are read by stream A or B, or with their header as part of the record
      check(
          info[15:12] == ClientStreamA || info[15:12] == ClientStreamB ||
            info[15:12] == ClientStreamHeaders,
          $sformatf("bus error on residues: client %0d", info[15:12]));
    end
    mem_fault_clear();
  end

  // Ring overflow and a ring that is exactly big enough
  error_job("ring one slot short", job);
  job.threshold = 1;
  prepare(job, 1);
  check(job.expected_records() > 0, "ring one slot short: no records expected");
  job.ring_size = job.expected_records();
  job.build_image();
  run_job(job, 0, CodeRingOverflow);
  error_job("ring exactly full", job);
  job.threshold = 1;
  prepare(job, 1, -1);
  job.ring_size = job.expected_records() + 1;
  job.build_image();
  run_job(job, 0);

  // Register-only completions: ring fields, descriptor read, completion write
  for (int variant = 0; variant < 5; variant++) begin
    int code = variant < 3 ? CodeBadDescriptor : CodeBusError;
    int client = variant == 3 ? ClientCommand : (variant == 4 ? ClientResult : -1);
    error_job($sformatf("register-only %0d", variant), job);
    prepare(job, 1);
    case (variant)
      0: job.ring_size = 0;
      1: job.ring_addr += 16;
      2: begin
        job.ring_addr = 48'hFFFF_FFFF_FF00;
        job.ring_size = 9;
        job.tb_sel = 3;
      end
      3: ;
      4: mem_fault(1'b1, job.ring_addr, job.ring_addr + SlotBytes, 1'b0);
    endcase
    job.build_image();
    if (variant == 3)
      mem_fault(1'b0, slot_addr(1, sq_tail[1]), slot_addr(1, sq_tail[1]) + 64, 1'b1);
    since = cycle;
    run_job(job, 1, code, 1'b1, client);
    mem_fault_clear();

    // The next job of the halted queue waits, another queue goes on
    error_job("waits behind a halt", blocked);
    prepare(blocked, 1);
    submit(blocked, 1);
    error_job("other queue during a halt", other);
    prepare(other, 1);
    run_job(other, 2);
    begin
      logic [31:0] done;
      reg_read(queue_reg(1, RegQDone), done);
      check(done == done_expected[1], $sformatf("halted queue 1 ran a job: Q_DONE %0d", done));
      check(reads_in(slot_addr(1, blocked.slot), slot_addr(1, blocked.slot) + 64, since) == 0,
            "halted queue 1: next descriptor read before resume");
    end
    resume(1);
    done_expected[1]++;
    wait_done(1, done_expected[1]);
    check_ring_completion(blocked, CodeOk);
  end

  // Two register-only completions in a row keep their own codes
  error_job("first in a row", job);
  prepare(job, 1);
  job.ring_size = 0;
  job.build_image();
  error_job("second in a row", other);
  prepare(other, 1);
  mem_fault(1'b0, slot_addr(3, (sq_tail[3] + 1) % sq_size[3]), slot_addr(
            3, (sq_tail[3] + 1) % sq_size[3]) + 64, 1'b0);
  error_job("after the two", blocked);
  prepare(blocked, 1);
  load_image(job);
  load_image(other);
  load_image(blocked);
  enqueue(job, 3);
  enqueue(other, 3);
  enqueue(blocked, 3);
  since = cycle;
  doorbell(3);
  done_expected[3]++;
  wait_done(3, done_expected[3]);
  check_register_only(job, CodeBadDescriptor, since);
  check_err_info(job, CodeBadDescriptor);
  repeat (500) @(posedge clk);
  reg_expect(queue_reg(3, RegQDone), done_expected[3], '1, "halted queue 3");
  resume(3);
  done_expected[3]++;
  wait_done(3, done_expected[3]);
  check_register_only(other, CodeBusError, since);
  check_err_info(other, CodeBusError, ClientCommand);
  mem_fault_clear();
  resume(3);
  done_expected[3]++;
  wait_done(3, done_expected[3]);
  check_ring_completion(blocked, CodeOk);
  reg_expect(queue_reg(3, RegQStatus), {16'(other.slot), 7'd0, 1'b0, 8'(CodeBusError)}, '1,
             "queue 3 after resume");
endtask

// Abort near the commit point
localparam int AbortWindow = 16;

int abort_kept;
int abort_aborted;
int abort_early;
int abort_window;
int abort_late;

// Runs the same job again on queue q, with its ring cleared and its writes forgotten
task automatic rerun(uv_job job, int q, output int unsigned doorbell_cycle);
  byte unsigned zeros[] = new[SlotBytes * job.ring_size];
  mem_write(job.ring_addr, zeros);
  aw_valid_cycle.delete(job.ring_addr);
  aw_done_cycle.delete(job.ring_addr);
  aw_log.delete();
  load_image(job);
  enqueue(job, q);
  doorbell(q);
  doorbell_cycle = host.last_access_cycle;
  done_expected[q]++;
endtask

// The distance counts cycles from the cycle in which the abort's APB write
// completes to the first cycle of AWVALID of the completion entry write
task automatic check_abort_outcome(uv_job job, int unsigned abort_cycle, output int distance);
  byte unsigned ring[];
  int code;
  wait_done(job.queue, done_expected[job.queue]);
  repeat (200) @(posedge clk);
  reg_expect(queue_reg(job.queue, RegQDone), done_expected[job.queue], '1, $sformatf(
             "%s: Q_DONE after the completion", job.name));

  read_bytes(job.ring_addr, SlotBytes * job.ring_size, ring);
  code = int'(get_bits(ring, 0, 8, 8));
  check(aw_valid_cycle.exists(job.ring_addr), $sformatf("%s: no completion entry write", job.name));
  distance = aw_valid_cycle.exists(job.ring_addr) ?
      int'(aw_valid_cycle[job.ring_addr]) - int'(abort_cycle) : 0;
  if (distance >= AbortWindow)
    check(code == CodeAborted, $sformatf(
          "%s: abort %0d cycles before the completion write, code %0d", job.name, distance, code));
  else if (distance <= 0)
    check(code == CodeOk, $sformatf(
          "%s: abort %0d cycles after the completion write, code %0d", job.name, -distance, code));
  else
    check(code == CodeOk || code == CodeAborted, $sformatf(
          "%s: abort %0d cycles before the completion write, code %0d", job.name, distance, code));
  check_ring_completion(job, code == CodeAborted ? CodeAborted : CodeOk);
  if (code == CodeAborted) check_err_info(job, CodeAborted);

  if (code == CodeAborted) abort_aborted++;
  else abort_kept++;
  if (distance >= AbortWindow) abort_early++;
  else if (distance <= 0) abort_late++;
  else abort_window++;
endtask

function automatic void abort_sweep_summary(string round);
  note($sformatf(
       "abort sweep %s: %0d kept, %0d aborted; %0d aborts %0d or more cycles early, %0d in the window, %0d at or after AWVALID",
       round,
       abort_kept,
       abort_aborted,
       abort_early,
       AbortWindow,
       abort_window,
       abort_late
       ));
  abort_kept = 0;
  abort_aborted = 0;
  abort_early = 0;
  abort_window = 0;
  abort_late = 0;
endfunction

// A job for the abort sweeps must have records to lose. Random nucleotide
// scores can leave the query copy below the threshold, so we draw again.
task automatic sweep_job(string name, output uv_job job);
  for (int attempt = 0; attempt < 20; attempt++) begin
    error_job(name, job);
    job.threshold = 15;
    prepare(job, 1);
    if (job.expected_records() > 0) break;
  end
endtask

// With fixed latencies, no stalls and no reordering, every run of one job keeps
// the schedule of an undisturbed run. The abort then goes in at a planned
// distance from where the completion write would have been.
task automatic abort_sweep_fixed();
  uv_job job;
  int unsigned doorbell_cycle;
  int unsigned abort_cycle;
  int natural;
  int planned;
  int distance;
  int planned_seen[int];
  int off_schedule = 0;
  int targets[$] = '{48, 40, 32};

  for (int target = 24; target >= -6; target--) targets.push_back(target);
  sweep_job("abort sweep on a fixed schedule", job);
  check(job.expected_records() > 0, "abort sweep: job without records");
  u_mem.set_read_latency(12, 12);
  u_mem.set_write_latency(6, 6);
  u_mem.set_stalls(0, 0, 0, 0, 0);
  u_mem.set_ordering(1'b0, 1'b0);

  // Undisturbed run
  rerun(job, 0, doorbell_cycle);
  wait_done(0, done_expected[0]);
  check_ring_completion(job, CodeOk);
  natural = aw_valid_cycle.exists(job.ring_addr) ?
      int'(aw_valid_cycle[job.ring_addr]) - int'(doorbell_cycle) : 0;
  note($sformatf("abort sweep: completion write %0d cycles after the doorbell", natural));
  check(natural > 60, $sformatf(
        "abort sweep: completion write only %0d cycles after the doorbell", natural));
  repeat (200) @(posedge clk);

  // The abort write takes three cycles and its wait states from the call to
  // its completion
  foreach (targets[k]) begin
    job.name = $sformatf("abort sweep, %0d cycles planned", targets[k]);
    rerun(job, 0, doorbell_cycle);
    while (int'(cycle) < int'(doorbell_cycle) + natural - targets[k] - 3 - int'(ApbWaitStates)) begin
      @(posedge clk);
    end
    abort(0);
    abort_cycle = host.last_access_cycle;
    planned = int'(doorbell_cycle) + natural - int'(abort_cycle);
    planned_seen[planned] = 1;
    check_abort_outcome(job, abort_cycle, distance);
    if (distance <= 0 && distance != planned) off_schedule++;
  end
  abort_sweep_summary("on a fixed schedule");
  check(off_schedule == 0, $sformatf(
        "abort sweep: %0d runs off the undisturbed schedule", off_schedule));
  foreach (targets[k])
    check(planned_seen.exists(targets[k]), $sformatf(
          "abort sweep: no abort planned %0d cycles before the completion write", targets[k]));
endtask

// Fresh jobs with random latency and stalls. Each abort follows the issue of the
// last record write by 0 to 39 cycles.
task automatic abort_sweep_random();
  uv_job job;
  int unsigned ready_cycle;
  int distance;
  mem_configure(200, 40, 1'b1);
  for (int delay = 0; delay < 40; delay++) begin
    sweep_job($sformatf("abort sweep, random latency, delay %0d", delay), job);
    check(job.expected_records() > 0, "abort sweep: job without records");
    aw_log.delete();
    submit(job, 0);
    done_expected[0]++;

    ready_cycle = 0;
    for (int waited = 0; waited < 200000 && ready_cycle == 0; waited++) begin
      @(posedge clk);
      if (ring_slots_issued(job) >= job.expected_records()) ready_cycle = cycle;
    end
    check(ready_cycle != 0, $sformatf("%s: records not all written", job.name));
    repeat (delay) @(posedge clk);
    abort(0);
    check_abort_outcome(job, host.last_access_cycle, distance);
  end
  abort_sweep_summary("with random latency");
endtask

// Abort of running and pending jobs, and around the commit point
task automatic test_abort();
  uv_job job;
  uv_job jobs[$];
  uv_job other;
  logic [31:0] data;
  test_start();

  // A running job stops, another queue's job then completes
  job = new_job("aborted while running");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes);
  job.threshold = 1;
  for (int k = 0; k < 300; k++) void'(job.add_random_sequence(rand_range(100, 400)));
  prepare(job, 1);
  other = new_job("after the abort");
  if (!Nucleotide) other.blosum_like_matrix();
  other.random_query(rand_range(1, Pes));
  for (int k = 0; k < 20; k++) void'(other.add_random_sequence(rand_range(1, 100)));
  prepare(other, 1);
  submit(job, 2);
  wait_running(2);
  submit(other, 3);
  repeat (2000) @(posedge clk);
  abort(2);
  done_expected[2]++;
  done_expected[3]++;
  wait_done(2, done_expected[2]);
  check_ring_completion(job, CodeAborted);
  check_err_info(job, CodeAborted);
  wait_done(3, done_expected[3]);
  check_ring_completion(other, CodeOk);

  // Pending jobs, one with an invalid ring, and a doorbell after the abort
  reg_write(RegCtrl, 32'h0);
  for (int k = 0; k < 5; k++) begin
    error_job($sformatf("pending %0d", k), job);
    prepare(job, 1);
    if (k == 1) begin
      job.ring_size = 0;
      job.build_image();
    end
    load_image(job);
    enqueue(job, 1);
    jobs.push_back(job);
    if (k == 2) begin
      doorbell(1);
      abort(1);
    end
  end
  doorbell(1);
  reg_write(RegCtrl, 32'h1);
  done_expected[1] += 2;
  wait_done(1, done_expected[1]);
  check_ring_completion(jobs[0], CodeAborted);
  check_register_only(jobs[1], CodeBadDescriptor, 0);
  resume(1);
  done_expected[1] += 3;
  wait_done(1, done_expected[1]);
  check_ring_completion(jobs[2], CodeAborted);
  check_ring_completion(jobs[3], CodeOk);
  check_ring_completion(jobs[4], CodeOk);

  // Abort of an idle queue has no effect
  abort(0);
  error_job("after an idle abort", job);
  prepare(job, 1);
  run_job(job, 0);

  // Abort near the commit point, first on a fixed schedule, then with random
  // latency and stalls
  abort_sweep_fixed();
  abort_sweep_random();

  // A later doorbell runs normally
  error_job("after the sweep", job);
  prepare(job, 1);
  run_job(job, 0);
endtask

function automatic int ring_slots_issued(uv_job job);
  int slots[int];
  foreach (aw_log[k])
  if (aw_log[k].addr >= job.ring_addr + SlotBytes && aw_log[k].addr < job.ring_addr + SlotBytes * job.ring_size)
    for (int beat = 0; beat < aw_log[k].beats; beat++)
    slots[int'((aw_log[k].addr+16*beat-job.ring_addr)/SlotBytes)] = 1;
  return slots.num();
endfunction

// Queue priorities, ring order and the global enable
task automatic test_queues();
  uv_job jobs[$];
  uv_job grid[NumQueues][2];
  uv_job job;
  longint unsigned order[$];
  int unsigned since;
  test_start();

  // Submitted from the lowest priority up, expected from the highest down
  reg_write(RegCtrl, 32'h0);
  for (int q = NumQueues - 1; q >= 0; q--) begin
    for (int k = 0; k < 2; k++) begin
      error_job($sformatf("queue %0d job %0d", q, k), grid[q][k]);
      prepare(grid[q][k], 1);
      submit(grid[q][k], q);
    end
  end
  for (int q = 0; q < NumQueues; q++) for (int k = 0; k < 2; k++) jobs.push_back(grid[q][k]);
  repeat (300) @(posedge clk);
  check(writes_in(0, 48'hFFFF_FFFF_FFFF) == 0 && ar_log.size() == 0,
        "disabled block touched memory");
  reg_expect(RegStatus, 32'hF00, 32'hFFF, "pending queues while disabled");
  since = cycle;
  reg_write(RegCtrl, 32'h1);
  for (int q = 0; q < NumQueues; q++) begin
    done_expected[q] += 2;
    wait_done(q, done_expected[q]);
  end

  // Completion entries in priority and ring order
  for (int k = 0; k < jobs.size(); k++) begin
    check_ring_completion(jobs[k], CodeOk);
    order.push_back(aw_done_cycle[jobs[k].ring_addr]);
  end
  for (int k = 1; k < order.size(); k++)
    check(order[k] > order[k-1], $sformatf("%s completed before %s", jobs[k].name, jobs[k-1].name));

  // Jobs added while a low-priority job runs go by priority afterwards
  jobs.delete();
  job = new_job("long on queue 3");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes);
  for (int k = 0; k < 60; k++) void'(job.add_random_sequence(rand_range(200, 400)));
  prepare(job, 1);
  submit(job, 3);
  jobs.push_back(job);
  wait_running(3);
  for (int q = 2; q >= 1; q--) begin
    error_job($sformatf("late on queue %0d", q), job);
    prepare(job, 1);
    submit(job, q);
    jobs.push_back(job);
  end
  // Clearing the enable does not stop the running job
  reg_write(RegCtrl, 32'h0);
  done_expected[3]++;
  wait_done(3, done_expected[3]);
  check_ring_completion(jobs[0], CodeOk);
  repeat (500) @(posedge clk);
  reg_expect(queue_reg(1, RegQDone), done_expected[1], '1, "queue 1 while disabled");
  reg_write(RegCtrl, 32'h1);
  done_expected[1]++;
  done_expected[2]++;
  wait_done(1, done_expected[1]);
  wait_done(2, done_expected[2]);
  check_ring_completion(jobs[1], CodeOk);
  check_ring_completion(jobs[2], CodeOk);
  check(aw_done_cycle[jobs[2].ring_addr] < aw_done_cycle[jobs[1].ring_addr],
        "queue 2 job completed before the queue 1 job");
endtask

// Register reset values and access rules
task automatic check_reset_values(int idle = 1);
  reg_expect(RegId, {16'(Pes), 7'd0, 1'(Nucleotide), 8'h01}, '1, "ID", idle);
  reg_expect(RegCtrl, 0, '1, "CTRL", idle);
  reg_expect(RegStatus, 0, '1, "STATUS", idle);
  reg_expect(RegIrqStatus, 0, '1, "IRQ_STATUS", idle);
  reg_expect(RegIrqEnable, 0, '1, "IRQ_ENABLE", idle);
  reg_expect(RegErrInfo, 0, '1, "ERR_INFO", idle);
  reg_expect(RegSpillLo, 0, '1, "SPILL_LO", idle);
  reg_expect(RegSpillHi, 0, '1, "SPILL_HI", idle);
  reg_expect(RegSpillSize, 0, '1, "SPILL_SIZE", idle);
  reg_expect(RegScrLo, 0, '1, "SCR_LO", idle);
  reg_expect(RegScrHi, 0, '1, "SCR_HI", idle);
  reg_expect(RegScrSize, 0, '1, "SCR_SIZE", idle);
  for (int q = 0; q < NumQueues; q++)
    for (int offset = 0; offset < 'h20; offset += 4)
      reg_expect(queue_reg(q, offset), 0, '1, $sformatf("queue %0d", q), idle);
  for (int addr = 'h200; addr <= 'h230; addr += 4) reg_expect(addr, 0, '1, "counter", idle);
endtask

task automatic check_register_rules();
  logic [31:0] data;
  int unmapped[] = '{'h00C, 'h01C, 'h03C, 'h0FC, 'h180, 'h1FC, 'h234, 'h400, 'hFFC};

  // Unmapped and misaligned addresses
  foreach (unmapped[k]) begin
    reg_read(unmapped[k], data, 1'b1);
    reg_write(unmapped[k], 32'hFFFF_FFFF, 1'b1);
  end
  reg_read('h005, data, 1'b1);
  reg_write('h006, 32'h1, 1'b1);
  reg_expect(RegCtrl, 0, '1, "CTRL after a misaligned write");

  // Field masks and strobes
  reg_write(RegSpillLo, 32'hFFFF_FFFF);
  reg_expect(RegSpillLo, 32'hFFFF_F000, '1, "SPILL_LO mask");
  reg_write(RegSpillHi, 32'hFFFF_FFFF);
  reg_expect(RegSpillHi, 32'h0000_FFFF, '1, "SPILL_HI mask");
  reg_write(RegSpillLo, 32'h1234_5678, 1'b0, 4'b0100);
  reg_expect(RegSpillLo, 32'hFF34_F000, '1, "SPILL_LO byte strobe");
  reg_write(RegScrSize, 32'hABCD_EFFF);
  reg_expect(RegScrSize, 32'hABCD_E000, '1, "SCR_SIZE mask");
  reg_write(queue_reg(2, RegSqBaseLo), 32'hFFFF_FFFF);
  reg_expect(queue_reg(2, RegSqBaseLo), 32'hFFFF_FFC0, '1, "SQ_BASE_LO mask");
  reg_write(queue_reg(2, RegSqBaseHi), 32'hFFFF_FFFF);
  reg_expect(queue_reg(2, RegSqBaseHi), 32'h0000_FFFF, '1, "SQ_BASE_HI mask");
  reg_write(queue_reg(2, RegSqSize), 32'hFFFF_0010);
  reg_expect(queue_reg(2, RegSqSize), 32'h0000_0010, '1, "SQ_SIZE mask");
  reg_write(queue_reg(2, RegSqTail), 32'h10, 1'b1);
  reg_expect(queue_reg(2, RegSqTail), 0, '1, "SQ_TAIL after a refused write");

  // Doorbells in a row and byte strobes on SQ_TAIL, with the block disabled
  reg_write(queue_reg(2, RegSqTail), 32'h3);
  reg_expect(queue_reg(2, RegSqTail), 32'h3, '1, "SQ_TAIL after a doorbell");
  reg_write(queue_reg(2, RegSqTail), 32'h5);
  reg_expect(queue_reg(2, RegSqTail), 32'h5, '1, "SQ_TAIL after a second doorbell");
  reg_write(queue_reg(2, RegSqTail), 32'h0000_FF0B, 1'b0, 4'b0001);
  reg_expect(queue_reg(2, RegSqTail), 32'hB, '1, "SQ_TAIL after a byte 0 write");
  reg_write(queue_reg(2, RegSqTail), 32'h0000_00FF, 1'b0, 4'b0010);
  reg_expect(queue_reg(2, RegSqTail), 32'hB, '1, "SQ_TAIL after a byte 1 write");
  reg_write(queue_reg(2, RegSqTail), 32'h0);
  reg_expect(queue_reg(2, RegSqTail), 0, '1, "SQ_TAIL back at the head");
  reg_write(RegIrqEnable, 32'hFFFF_FFFF);
  reg_expect(RegIrqEnable, 32'hFF, '1, "IRQ_ENABLE mask");
  reg_write(RegIrqEnable, 32'h0);
  reg_write(RegCtrl, 32'hFFFF_FFFF);
  reg_expect(RegCtrl, 32'h1, '1, "CTRL mask");
  reg_write(RegCtrl, 32'h0);

  // Read-only and write-only registers
  reg_write(RegId, 32'h0);
  reg_expect(RegId, {16'(Pes), 7'd0, 1'(Nucleotide), 8'h01}, '1, "ID after a write");
  reg_write(queue_reg(2, RegSqHead), 32'h5);
  reg_expect(queue_reg(2, RegSqHead), 0, '1, "SQ_HEAD after a write");
  reg_write(RegErrInfo, 32'hFFFF_FFFF);
  reg_expect(RegErrInfo, 0, '1, "ERR_INFO after a write");
  reg_expect(queue_reg(2, RegQCtrl), 0, '1, "Q_CTRL read");
  reg_expect(RegPerfCtrl, 0, '1, "PERF_CTRL read");
  // Unstrobed Q_CTRL bytes count as 0: an abort in byte 1 only is no abort
  reg_write(queue_reg(2, RegQCtrl), 32'h0000_0001, 1'b0, 4'b0010);
  reg_write(queue_reg(2, RegSqBaseLo), 32'h0);
  reg_write(queue_reg(2, RegSqBaseHi), 32'h0);
  reg_write(queue_reg(2, RegSqSize), 32'h0);
  reg_write(RegSpillLo, 32'h0);
  reg_write(RegSpillHi, 32'h0);
  reg_write(RegScrSize, 32'h0);
endtask

// Reset in the middle of a job, with bursts outstanding
task automatic test_reset();
  uv_job job;
  bit err;
  logic [31:0] data;
  int unsigned waited;
  int unsigned rise_cycle;

  check_reset_values();
  check_register_rules();
  test_start();

  for (int variant = 0; variant < 2; variant++) begin
    bit hit = 0;
    job = new_job(variant ? "reset mid write burst" : "reset mid read burst");
    if (!Nucleotide) job.blosum_like_matrix();
    job.random_query(Pes);
    job.threshold = 1;
    for (int k = 0; k < 200; k++) void'(job.add_random_sequence(rand_range(50, 300)));
    prepare(job, 2);
    submit(job, variant);
    for (waited = 0; waited < 500000; waited++) begin
      @(posedge clk);
      #0.1;
      if (variant == 0 && reads_outstanding > 1 && !(rvalid && rready)) begin
        hit = 1;
        break;
      end
      if (variant == 1 && w_beats_in_burst > 0 && writes_outstanding > 0) begin
        hit = 1;
        break;
      end
    end
    check(hit, $sformatf("%s: no outstanding burst seen", job.name));
    note($sformatf(
         "%s: reset with %0d reads and %0d writes outstanding, %0d beats into a write burst",
         job.name,
         reads_outstanding,
         writes_outstanding,
         w_beats_in_burst
         ));
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // Setup phase in the first cycle after rst_ni rises
    rst_n <= 1'b1;
    rise_cycle = cycle;
    host.transfer(1'b0, 12'(RegId), '0, 4'h0, data, err);
    check(!err && data == {16'(Pes), 7'd0, 1'(Nucleotide), 8'h01}, $sformatf(
          "first access after reset: ID %h PSLVERR %0d", data, err));
    check(host.last_waits >= 1, $sformatf(
          "first access after reset: %0d wait states, internal reset still on", host.last_waits));
    check_reset_values();
    for (int q = 0; q < NumQueues; q++) done_expected[q] = 0;

    // A new job then runs correctly
    test_start();
    error_job("after the reset", job);
    prepare(job, 2);
    run_job(job, 0);
  end
endtask

// Array efficiency with uniform sequence lengths, reported only
task automatic test_throughput();
  uv_job job;
  longint unsigned busy;
  longint unsigned cells;
  longint unsigned cells_expected;
  logic [31:0] seqs;
  int lengths[] = Nucleotide ? '{100, 400, 1000} : '{100, 400, 1000};
  test_start();
  foreach (lengths[k]) begin
    int count = (Nucleotide ? 12000 : 40000) / lengths[k];
    job = new_job($sformatf("throughput, length %0d", lengths[k]));
    if (!Nucleotide) job.blosum_like_matrix();
    job.random_query(Pes);
    job.threshold = 1023;
    for (int s = 0; s < count; s++) void'(job.add_random_sequence(lengths[k]));
    prepare(job, 1);
    reg_write(RegPerfCtrl, 32'h1);
    run_job(job, 0);
    read_counter64(RegPerfBusy, busy);
    read_counter64(RegPerfCells, cells);
    reg_read(RegPerfSeqs, seqs);
    cells_expected = longint'(count) * lengths[k] * Pes;
    check(cells == cells_expected, $sformatf(
          "%s: CELLS %0d, expected %0d", job.name, cells, cells_expected));
    check(seqs == count, $sformatf("%s: SEQS %0d, expected %0d", job.name, seqs, count));
    note($sformatf(
         "%s: %0d sequences, BUSY %0d, CELLS %0d, %0.1f cell updates per cycle of %0d",
         job.name,
         count,
         busy,
         cells,
         busy ? real'(cells) / real'(busy) : 0.0,
         Pes
         ));
  end
endtask

// Queries longer than P run in strips through the spill area
task automatic test_long_query();
  uv_job job;
  longint unsigned spill;
  test_start();
  spill = alloc.take(64'h100_0000, 4096);
  reg_write(RegSpillLo, spill[31:0]);
  reg_write(RegSpillHi, 32'(spill[47:32]));
  reg_write(RegSpillSize, 32'h100_0000);
  for (int round = 0; round < 2; round++) begin
    job = new_job($sformatf("query of %0d strips", round + 2));
    if (!Nucleotide) job.blosum_like_matrix();
    if (Nucleotide) job.rev = round;
    job.random_query(Pes * (round + 1) + rand_range(1, Pes));
    job.threshold = 25;
    for (int k = 0; k < (Nucleotide ? 30 : 120); k++) begin
      if (k % 9 == 0) void'(job.add_query_copy(rand_range(0, 30), 0, job.qlen, rand_range(0, 30)));
      else void'(job.add_random_sequence(rand_range(1, Nucleotide ? 700 : 400)));
    end
    prepare(job, 2);
    run_job(job, round, CodeOk, 1'b0, -1, 4_000_000);
  end

  // Spill area one region short
  job = new_job("spill area too small");
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(Pes + 1);
  for (int k = 0; k < 200; k++) void'(job.add_random_sequence(1000));
  prepare(job, 1);
  reg_write(RegSpillSize, 32'h1000);
  run_job(job, 2, CodeSpillOverflow);
endtask

`include "uv_tb_strips.svh"
`include "uv_tb_codes.svh"

// Test selection. Each test runs from its own initial block, which keeps the
// simulator's code for one process small enough to compile in reasonable time.
bit test_go;
bit test_finished;
string test_base;
string seed_name;

// Stimulus seed from the test name and the seed name given with +seed_name=
function automatic int unsigned stimulus_seed();
  if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "";
  return seed_of(seed_name == "" ? test_name : {test_name, "/", seed_name});
endfunction

function automatic void select_test(string name);
  string build = Nucleotide ? "nucleotide_" : "protein_";
  string tests[] = '{
      "search",
      "corners",
      "short_run",
      "invariants",
      "errors",
      "abort",
      "queues",
      "reset",
      "throughput",
      "long_then_short",
      "long_query",
      "throughput_strips",
      "throughput_both",
      "strips",
      "strips_errors",
      "limits",
      "write_order",
      "address_carry",
      "traceback_many",
      "bus_error_clients",
      "completion_codes",
      "usecase",
      "apb_timing"
  };
  test_base = "";
  if (name.len() > build.len() && name.substr(0, build.len() - 1) == build)
    test_base = name.substr(build.len(), name.len() - 1);
  foreach (tests[k]) if (tests[k] == test_base) return;
  if (traceback_test(test_base)) return;
  if (checkpoint_test(test_base)) return;
  if (packed_test(test_base)) return;
  if (abort_records_test(test_base)) return;
  check(0, $sformatf("unknown test %s in the %s build", name, Nucleotide ? "nucleotide" : "protein"
        ));
  test_finished = 1'b1;
endfunction

`define UV_TB_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_base == `"name`") begin \
      void'($urandom(stimulus_seed())); \
      test_``name(); \
      test_finished = 1'b1; \
    end \
  end

`UV_TB_TEST(search)
`UV_TB_TEST(corners)
`UV_TB_TEST(short_run)
`UV_TB_TEST(invariants)
`UV_TB_TEST(errors)
`UV_TB_TEST(abort)
`UV_TB_TEST(queues)
`UV_TB_TEST(reset)
`UV_TB_TEST(throughput)
`UV_TB_TEST(long_then_short)
`UV_TB_TEST(long_query)
`UV_TB_TEST(throughput_strips)
`UV_TB_TEST(throughput_both)
`UV_TB_TEST(strips)
`UV_TB_TEST(strips_errors)
`UV_TB_TEST(limits)
`UV_TB_TEST(bus_error_clients)
`UV_TB_TEST(completion_codes)

`include "uv_tb_traceback_tests.svh"
`include "uv_tb_abort_records.svh"
`include "uv_tb_closure_tests.svh"
`include "uv_tb_review_tests.svh"
`include "uv_tb_checkpoint_tests.svh"
`include "uv_tb_usecase_tests.svh"
`include "uv_tb_apb_tests.svh"
`include "uv_tb_packed_tests.svh"
