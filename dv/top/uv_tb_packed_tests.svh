// Packed jobs: up to eight short queries in one pass over one database

localparam int PackedGroupSize = Pes / PackedGroups;

function automatic bit packed_test(string name);
  string tests[] = '{
      "packed_full",
      "packed_lengths",
      "packed_single",
      "packed_last_row",
      "packed_short_run",
      "packed_ties",
      "packed_strands",
      "packed_traceback_hits",
      "packed_traceback_list",
      "packed_mixed",
      "packed_errors",
      "packed_abort",
      "packed_bus_error",
      "packed_reset",
      "packed_throughput"
  };
  foreach (tests[k]) if (tests[k] == name) return 1'b1;
  return 1'b0;
endfunction

// What the model's results of a packed job hold, per query
typedef struct {
  int hits[PackedQueriesMax];
  int last_row_hits[PackedQueriesMax];
  int saturated_last_row;
  int saturated;
  int tied;
  int reverse_hits[PackedQueriesMax];
  int full_lists;
} packed_cover_t;

function automatic packed_cover_t packed_cover(uv_job job);
  packed_cover_t c;
  c.saturated_last_row = 0;
  c.saturated = 0;
  c.tied = 0;
  c.full_lists = 0;
  for (int q = 0; q < PackedQueriesMax; q++) begin
    c.hits[q] = 0;
    c.last_row_hits[q] = 0;
    c.reverse_hits[q] = 0;
  end
  for (int k = 0; k < uv_model_num_results(job.model); k++) begin
    int q = job.query_of(k);
    int score, limit, end_row, end_col;
    if (!job.result_is_hit(k)) continue;
    c.hits[q]++;
    uv_model_exact_end(job.model, k, score, limit, end_row, end_col);
    if (end_row == job.queries[q].residues.size()) begin
      c.last_row_hits[q]++;
      if (job.result_field(k, "sat")) c.saturated_last_row++;
    end
    if (job.result_field(k, "sat")) c.saturated++;
    if (job.result_field(k, "ties") > 1) c.tied++;
    if (job.result_field(k, "strand") == 1) c.reverse_hits[q]++;
  end
  foreach (job.queries[q]) if (uv_model_query_num_list(job.model, q) == TopK) c.full_lists++;
  return c;
endfunction

function automatic string packed_summary(uv_job job);
  string text = "";
  packed_cover_t c = packed_cover(job);
  foreach (job.queries[q])
  text = {
    text,
    $sformatf(
        " q%0d: %0d/%0d/%0d", q, job.queries[q].residues.size(), job.queries[q].threshold, c.hits[q]
    )
  };
  return $sformatf(
      "%s: %0d sequences, queries (length/threshold/hits)%s", job.name, job.seqs.size(), text
  );
endfunction

// Scores as the search test uses them, with gap costs that leave gapped copies a hit
function automatic void packed_scores(uv_job job);
  if (Nucleotide) begin
    job.match = 2;
    job.mismatch = -3;
    job.nscore = -1;
  end else begin
    job.alpha = 20;
    job.blosum_like_matrix();
  end
  job.gap_open = rand_range(6, 11);
  job.gap_ext  = rand_range(1, 2);
endfunction

// Threshold near half the score of a full copy of a query of len residues
function automatic int packed_threshold(uv_job job, int len);
  int typical = Nucleotide ? 2 * len : 8 * len;
  int threshold = rand_range(typical / 3, typical / 2);
  return threshold < 1 ? 1 : (threshold > 1023 ? 1023 : threshold);
endfunction

function automatic uv_job packed_job(string name, int lengths[]);
  uv_job job = new_job(name);
  packed_scores(job);
  foreach (lengths[k]) void'(job.add_query(lengths[k], packed_threshold(job, lengths[k])));
  return job;
endfunction

// Copies of every query, whole and in part, queries back to back in table
// order so that a row leaking into the next group shows, and random sequences
function automatic void add_packed_database(uv_job job, int randoms, int max_len);
  foreach (job.queries[q]) begin
    int len = job.queries[q].residues.size();
    int from = rand_range(0, len - 1);
    void'(job.add_packed_copy(q, rand_range(0, 40), 0, len, rand_range(0, 40)));
    void'(job.add_packed_copy(
        q, rand_range(0, 40), from, rand_range(1, len - from), rand_range(0, 40)
    ));
    if (q + 1 < job.queries.size()) begin
      int lead = rand_range(0, 20);
      uv_sequence seq = job.add_packed_copy(
          q, lead, 0, len, job.queries[q+1].residues.size() + rand_range(0, 20)
      );
      foreach (job.queries[q+1].residues[k])
      seq.residues[lead+len+k] = job.queries[q+1].residues[k];
    end
  end
  for (int k = 0; k < randoms; k++) void'(job.add_random_sequence(rand_range(1, max_len)));
  job.seqs.shuffle();
endfunction

// Places the job and checks that the model takes its table as valid
function automatic void prepare_packed(uv_job job, int segments = 1);
  prepare(job, segments);
  check(job.packed_code() == CodeOk, $sformatf(
        "%s: the model gives code %0d for a table meant to be valid", job.name, job.packed_code()));
endfunction

// A packed job runs in one strip, so it never touches the spill area. CELLS
// counts the summed query lengths per residue, and SEQS every result of every
// query.
task automatic run_packed_job(uv_job job, int q, int unsigned timeout = 2_000_000);
  int unsigned since = cycle;
  int spills = 0;
  int refills = 0;
  int strands = job.fwd + (Nucleotide ? job.rev : 0);
  longint unsigned columns = 0;
  longint unsigned rows = 0;
  longint unsigned cells;
  logic [31:0] results;
  foreach (job.seqs[k]) columns += job.seqs[k].len;
  foreach (job.queries[k]) rows += job.queries[k].residues.size();
  note(packed_summary(job));
  reg_write(RegPerfCtrl, 32'h1);
  run_job(job, q, CodeOk, 1'b0, -1, timeout);
  read_counter64(RegPerfCells, cells);
  reg_read(RegPerfSeqs, results);
  check(cells == strands * columns * rows, $sformatf(
        "%s: CELLS %0d, expected %0d", job.name, cells, strands * columns * rows));
  check(results == strands * job.seqs.size() * job.queries.size(), $sformatf(
        "%s: SEQS %0d, expected %0d",
        job.name,
        results,
        strands * job.seqs.size() * job.queries.size()
        ));
  foreach (aw_log[k]) if (aw_log[k].cycle >= since && aw_log[k].id == WrSpill) spills++;
  foreach (ar_log[k]) if (ar_log[k].cycle >= since && ar_log[k].id == RdRefill) refills++;
  check(spills == 0 && refills == 0, $sformatf(
        "%s: %0d spill and %0d refill bursts in a packed job", job.name, spills, refills));
endtask

// Packed job with an expected code other than OK, taken from the model and
// compared with the code the test means to provoke
task automatic run_packed_error(uv_job job, int q, int code, int client = -1);
  check(job.packed_code() == code || code == CodeBusError, $sformatf(
        "%s: the model gives code %0d, the test means %0d", job.name, job.packed_code(), code));
  note(packed_summary(job));
  run_job(job, q, code, 1'b0, client);
endtask

// Eight queries of exactly G residues
task automatic test_packed_full();
  int lengths[PackedGroups];
  test_start();
  set_spill(0);
  foreach (lengths[k]) lengths[k] = PackedGroupSize;
  for (int round = 0; round < 2; round++) begin
    uv_job job = packed_job($sformatf("eight queries of G, round %0d", round), lengths);
    packed_cover_t c;
    job.junk_reserved = round == 0;
    add_packed_database(job, Nucleotide ? 40 : 150, Nucleotide ? 600 : 400);
    prepare_packed(job, rand_range(1, 4));
    c = packed_cover(job);
    foreach (lengths[q]) check(c.hits[q] > 0, $sformatf("%s: query %0d has no hit", job.name, q));
    run_packed_job(job, round);
  end
endtask

// Lengths 1, G - 1, G, G + 1 and 2G with one more query to fill the eighth
// group, in that order and shuffled
task automatic test_packed_lengths();
  test_start();
  set_spill(0);
  for (int round = 0; round < 2; round++) begin
    int lengths[$] = '{
        1,
        PackedGroupSize - 1,
        PackedGroupSize,
        PackedGroupSize + 1,
        2 * PackedGroupSize
    };
    uv_job job;
    packed_cover_t c;
    lengths.push_back(rand_range(1, PackedGroupSize));
    if (round == 1) lengths.shuffle();
    job = packed_job($sformatf("mixed lengths, round %0d", round), lengths);
    foreach (job.queries[q]) if (job.queries[q].residues.size() == 1) job.queries[q].threshold = 1;
    add_packed_database(job, Nucleotide ? 40 : 120, Nucleotide ? 500 : 300);
    prepare_packed(job, 2);
    c = packed_cover(job);
    foreach (job.queries[q])
    check(c.hits[q] > 0, $sformatf("%s: query %0d has no hit", job.name, q));
    run_packed_job(job, round);
  end
endtask

// One query of P residues fills all eight groups. The same query then runs
// unpacked against the same database.
task automatic test_packed_single();
  uv_job job;
  uv_job alone;
  test_start();
  set_spill(0);
  job = packed_job("one query of P", '{Pes});
  job.junk_reserved = 1'b1;
  add_packed_database(job, Nucleotide ? 40 : 120, Nucleotide ? 600 : 400);
  prepare_packed(job, 2);
  run_packed_job(job, 0);

  alone = new_job("the same query unpacked");
  alone.matrix = job.matrix;
  alone.match = job.match;
  alone.mismatch = job.mismatch;
  alone.nscore = job.nscore;
  alone.alpha = job.alpha;
  alone.gap_open = job.gap_open;
  alone.gap_ext = job.gap_ext;
  alone.query = job.queries[0].residues;
  alone.qlen = Pes;
  alone.threshold = job.queries[0].threshold;
  foreach (job.seqs[k]) void'(alone.add_sequence(job.seqs[k].residues));
  prepare(alone, 1);
  check(uv_model_num_hits(alone.model) == uv_model_num_hits(job.model), $sformatf(
        "%s: model gives %0d hits packed and %0d alone",
        job.name,
        uv_model_num_hits(
            job.model
        ),
        uv_model_num_hits(
            alone.model
        )
        ));
  run_job(alone, 1);
endtask

// Same diagonal score d for every residue, so a copy of a query scores d per
// row and its best cell is in the query's last row
function automatic void flat_scores(uv_job job, int diagonal);
  if (Nucleotide) begin
    job.match = diagonal;
    job.mismatch = -diagonal;
    job.nscore = -diagonal;
  end else begin
    job.alpha = 20;
    for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? diagonal : -4);
  end
  job.gap_open = 11;
  job.gap_ext  = 2;
endfunction

// Copies of each query whole, followed by residue 0, by the query itself and
// by the next query, so that rows past a query's end would raise the score
function automatic void add_last_row_copies(uv_job job);
  foreach (job.queries[q]) begin
    int len = job.queries[q].residues.size();
    int lead;
    uv_sequence seq;
    seq = job.add_packed_copy(q, rand_range(0, 30), 0, len, PackedGroupSize);
    for (int k = seq.len - PackedGroupSize; k < seq.len; k++) seq.residues[k] = 0;
    lead = rand_range(0, 30);
    seq  = job.add_packed_copy(q, lead, 0, len, len + rand_range(0, 20));
    for (int k = 0; k < len; k++) seq.residues[lead+len+k] = job.queries[q].residues[k];
    if (q + 1 < job.queries.size()) begin
      int next = job.queries[q+1].residues.size();
      seq = job.add_packed_copy(q, rand_range(0, 30), 0, len, next);
      for (int k = 0; k < next; k++) seq.residues[seq.len-next+k] = job.queries[q+1].residues[k];
    end
  end
endfunction

// Best cell in a query's last row, below 1023 and saturated there. With
// diagonal d a query of L residues first reaches 1023 in its last row when
// d x (L - 1) < 1023 <= d x L.
task automatic test_packed_last_row();
  test_start();
  set_spill(0);
  for (int saturate = 0; saturate < 2; saturate++) begin
    int diagonal = saturate ? (Nucleotide ? 20 : 22) : (Nucleotide ? 3 : 8);
    int lengths[$] = '{PackedGroupSize - 1, PackedGroupSize, PackedGroupSize + 1};
    int used = 4;
    uv_job job = new_job(saturate ? "saturated in the last row" : "best in the last row");
    packed_cover_t c;
    flat_scores(job, diagonal);
    if (saturate) begin
      int len = (1023 + diagonal - 1) / diagonal;
      lengths.push_back(len);
      used += job.groups_of(len);
    end
    while (used < PackedGroups) begin
      lengths.push_back(rand_range(2, PackedGroupSize));
      used++;
    end
    lengths.shuffle();
    foreach (lengths[k]) begin
      uv_query entry = job.add_query(lengths[k], diagonal * lengths[k] / 2);
      // No N in the query, so each copy scores d per row
      if (Nucleotide) foreach (entry.residues[r]) entry.residues[r] = 8'($urandom_range(3, 0));
    end
    add_last_row_copies(job);
    for (int k = 0; k < (Nucleotide ? 20 : 60); k++)
    void'(job.add_random_sequence(rand_range(1, 300)));
    prepare_packed(job, 1);
    c = packed_cover(job);
    foreach (job.queries[q])
    check(c.last_row_hits[q] > 0, $sformatf(
          "%s: query %0d has no hit ending in its last row", job.name, q));
    if (saturate)
      check(c.saturated_last_row > 0, $sformatf("%s: no hit saturates in its last row", job.name));
    run_packed_job(job, saturate);
  end
endtask

// Length-1 sequences back to back, packed and unpacked, with the write
// channels held back
task automatic test_packed_short_run();
  int count = Nucleotide ? 500 : 600;
  int lengths[PackedGroups];
  uv_job job;
  test_start();
  set_spill(0);
  u_mem.set_stalls(0, 60, 60, 0, 50);

  foreach (lengths[k]) lengths[k] = PackedGroupSize;
  for (int round = 0; round < 3; round++) begin
    if (round == 1) begin
      job = new_job("length-1 sequences, unpacked");
      packed_scores(job);
      job.random_query(Pes);
      job.threshold = 1;
    end else begin
      if (round == 2) foreach (lengths[k]) lengths[k] = k == 0 ? 1 : rand_range(1, PackedGroupSize);
      job = packed_job($sformatf("length-1 sequences, packed, round %0d", round), lengths);
      foreach (job.queries[q]) job.queries[q].threshold = rand_range(1, 3);
    end
    if (Nucleotide) job.rev = 1;
    for (int k = 0; k < count; k++) begin
      uv_sequence seq = job.add_random_sequence(1);
      seq.junk_padding = 1'b1;
    end
    if (round == 1) prepare(job, 3);
    else prepare_packed(job, 3);
    check(uv_model_num_hits(job.model) > 100, $sformatf(
          "%s: %0d hits, expected many records", job.name, uv_model_num_hits(job.model)));
    if (round == 1) run_job(job, 1);
    else run_packed_job(job, round);
  end
  mem_configure(200, 40, 1'b1);
endtask

// Ties: the best score at two columns of one sequence, identical sequences
// tied in the list, and two identical queries whose results must agree
task automatic test_packed_ties();
  int lengths[$];
  uv_job job;
  packed_cover_t c;
  test_start();
  set_spill(0);
  for (int k = 0; k < 6; k++) lengths.push_back(rand_range(PackedGroupSize / 2, PackedGroupSize));
  job = packed_job("ties", lengths);
  job.queries[4].residues = job.queries[1].residues;
  job.queries[4].threshold = job.queries[1].threshold;
  job.queries[5].threshold = job.queries[2].threshold;
  foreach (job.queries[q]) begin
    int len = job.queries[q].residues.size();
    for (int copy = 0; copy < 3; copy++) begin
      int gap = rand_range(10, 40);
      int lead = rand_range(0, 20);
      uv_sequence seq = job.add_packed_copy(q, lead, 0, len, gap + len + rand_range(0, 20));
      for (int j = 0; j < len; j++) seq.residues[lead+len+gap+j] = job.queries[q].residues[j];
    end
  end
  // The same sequence several times over, tied in score, end and strand
  begin
    uv_sequence seq = job.add_packed_copy(0, 5, 0, job.queries[0].residues.size(), 5);
    for (int k = 0; k < 4; k++) void'(job.add_sequence(seq.residues));
  end
  for (int k = 0; k < (Nucleotide ? 30 : 80); k++)
    void'(job.add_random_sequence(rand_range(1, 200)));
  prepare_packed(job, 2);
  c = packed_cover(job);
  check(c.tied > 0, $sformatf("%s: no hit with its best score at two columns", job.name));
  check(c.hits[1] > 0, $sformatf("%s: identical queries 1 and 4 have no hit", job.name));
  run_packed_job(job, 0);
endtask

// Both strands and the reverse strand alone, with reverse complements of the queries
task automatic test_packed_strands();
  int lengths[PackedGroups];
  test_start();
  set_spill(0);
  check(Nucleotide, "packed_strands: the protein build scores the forward strand only");
  if (!Nucleotide) return;
  foreach (lengths[k]) lengths[k] = rand_range(PackedGroupSize / 2, PackedGroupSize);
  for (int round = 0; round < 2; round++) begin
    uv_job job = packed_job(
        round ? "packed, reverse strand only" : "packed, both strands", lengths
    );
    packed_cover_t c;
    int reverse_queries = 0;
    job.fwd = round == 0;
    job.rev = 1;
    add_packed_database(job, 30, 500);
    foreach (job.queries[q]) begin
      uv_sequence seq = job.add_packed_copy(
          q, rand_range(0, 40), 0, job.queries[q].residues.size(), rand_range(0, 40)
      );
      reverse_complement(seq);
    end
    prepare_packed(job, 2);
    c = packed_cover(job);
    foreach (job.queries[q]) reverse_queries += c.reverse_hits[q] > 0;
    check(reverse_queries == job.queries.size(), $sformatf(
          "%s: %0d of %0d queries have reverse-strand hits",
          job.name,
          reverse_queries,
          job.queries.size()
          ));
    run_packed_job(job, round);
  end
endtask

// Traced packed job: gapped copies of every query among random sequences
function automatic uv_job packed_traced_job(string name, int randoms, int max_len);
  int lengths[PackedGroups];
  uv_job job;
  foreach (lengths[k]) lengths[k] = rand_range(PackedGroupSize / 2, PackedGroupSize);
  lengths[rand_range(0, PackedGroups-1)] = PackedGroupSize;
  job = packed_job(name, lengths);
  if (!Nucleotide) for (int q = 0; q < 32; q++) job.set_score(q, q, rand_range(8, 12));
  foreach (job.queries[q]) begin
    byte unsigned residues[$];
    uv_sequence seq;
    int lead = rand_range(0, 40);
    int trail = rand_range(0, 40);
    repeat (lead) residues.push_back(job.random_residue());
    foreach (job.queries[q].residues[k]) begin
      if ($urandom_range(99) < 4)
        for (int g = rand_range(1, 3); g > 0; g--) residues.push_back(job.random_residue());
      residues.push_back($urandom_range(99
                         ) < 8 ? job.random_residue() : job.queries[q].residues[k]);
    end
    repeat (trail) residues.push_back(job.random_residue());
    seq = job.add_sequence(residues);
    void'(job.add_packed_copy(
        q, rand_range(0, 60), 0, job.queries[q].residues.size(), rand_range(0, 60)
    ));
    if (Nucleotide && q % 2 == 1) reverse_complement(seq);
  end
  for (int k = 0; k < randoms; k++) void'(job.add_random_sequence(rand_range(1, max_len)));
  if (Nucleotide) job.rev = 1;
  return job;
endfunction

task automatic test_packed_traceback_hits();
  uv_job job;
  test_start();
  set_spill(0);
  for (int round = 0; round < 2; round++) begin
    int queries_traced[int];
    job = packed_traced_job(
        $sformatf(
            "packed, every hit traced, round %0d", round
        ),
        Nucleotide ? 16 : 30,
        Nucleotide ? 400 : 300
    );
    prepare_traced(job, 1, round + 1);
    check(job.packed_code() == CodeOk, $sformatf("%s: the model rejects the table", job.name));
    set_scratch(scratch_need(job));
    for (int k = 0; k < uv_model_num_results(job.model); k++)
    if (job.result_is_hit(k)) queries_traced[job.query_of(k)] = 1;
    check(queries_traced.num() == job.queries.size(), $sformatf(
          "%s: hits in %0d of %0d queries", job.name, queries_traced.num(), job.queries.size()));
    note(packed_summary(job));
    run_traced_job(job, round);
  end
  note($sformatf("traceback cover: %s", trace_cover()));
  check(uv_trace_check::gapped > 0, "packed traceback: no gapped transcript");
  check_done_exact("packed, every hit traced");
endtask

task automatic test_packed_traceback_list();
  uv_job job;
  packed_cover_t c;
  test_start();
  set_spill(0);
  job = packed_traced_job("packed, every list traced", Nucleotide ? 90 : 110, 150);

  // Query 0 takes the 71st best score of its results as its threshold, so its
  // list is full whatever the random sequences score
  job.run_model();
  begin
    int scores[$];
    for (int k = 0; k < uv_model_num_results(job.model); k++)
    if (job.query_of(k) == 0) scores.push_back(int'(job.result_field(k, "score")));
    scores.rsort();
    job.queries[0].threshold = scores.size() > TopK + 6 && scores[TopK+6] > 0 ? scores[TopK+6] : 1;
  end
  job.queries[3].threshold = Nucleotide ? 14 : 18;
  prepare_traced(job, 2, 2);
  check(job.packed_code() == CodeOk, $sformatf("%s: the model rejects the table", job.name));
  c = packed_cover(job);
  check(c.full_lists > 0, $sformatf("%s: no query with a full list", job.name));
  set_scratch(scratch_need(job));
  note(packed_summary(job));
  run_traced_job(job, 0);
  note($sformatf("traceback cover: %s", trace_cover()));
  check_done_exact("packed, every list traced");
endtask

// Packed jobs around an unpacked job of two strips and a traced job, so the
// array's rows, the spill area and the engine change hands both ways
task automatic test_packed_mixed();
  int lengths[$];
  uv_job job;
  test_start();
  for (int round = 0; round < 2; round++) begin
    lengths.delete();
    for (int k = 0; k < rand_range(3, 8); k++) lengths.push_back(rand_range(1, PackedGroupSize));
    job = packed_job($sformatf("packed, round %0d", round), lengths);
    add_packed_database(job, Nucleotide ? 30 : 80, 300);
    prepare_packed(job, 1);
    set_spill(0);
    run_packed_job(job, 0);
    if (round == 1) break;

    job = new_job("two strips between packed jobs");
    packed_scores(job);
    job.random_query(2 * Pes + 5);
    job.threshold = Nucleotide ? 60 : 120;
    for (int k = 0; k < (Nucleotide ? 16 : 40); k++) begin
      if (k % 5 == 0) void'(job.add_query_copy(rand_range(0, 30), 0, job.qlen, rand_range(0, 30)));
      else void'(job.add_random_sequence(rand_range(1, Nucleotide ? 700 : 400)));
    end
    prepare(job, 2);
    set_spill(spill_fit(job));
    run_strips_job(job, 1);

    job = traced_job("traced between packed jobs", Nucleotide ? 12 : 20, 200);
    prepare_traced(job, 1);
    set_scratch(scratch_need(job));
    run_traced_job(job, 2);
  end
  check_done_exact("packed around strips and a traceback");
endtask

// QCOUNT, table alignment, lengths and residues, led by a good packed job so
// that the first packed job of the test must run
task automatic test_packed_errors();
  uv_job job;
  int lengths[PackedGroups];
  test_start();
  set_spill(0);
  foreach (lengths[k]) lengths[k] = PackedGroupSize;

  job = packed_job("good table before the errors", lengths);
  add_packed_database(job, 20, 200);
  prepare_packed(job, 1);
  run_packed_job(job, 0);

  // QLEN and THRESHOLD of the descriptor are ignored
  for (int variant = 0; variant < 2; variant++) begin
    job = packed_job($sformatf("descriptor QLEN %0d ignored", variant ? 8193 : 0),
                     '{PackedGroupSize, 3});
    job.ignored_qlen = variant ? 8193 : 0;
    job.ignored_threshold = variant ? 1023 : 0;
    add_packed_database(job, 10, 100);
    prepare_packed(job, 1);
    run_packed_job(job, 1);
  end

  // Descriptor checks, at once
  for (int variant = 0; variant < 4; variant++) begin
    int count = variant == 0 ? 0 : (variant == 1 ? 9 : (variant == 2 ? 15 : 2));
    job = new_job(variant < 3 ? $sformatf("QCOUNT %0d", count) : "table 8 bytes off");
    packed_scores(job);
    job.is_packed = 1'b1;
    for (int q = 0; q < count; q++) void'(job.add_query(1, 1));
    if (variant == 3) job.table_offset = 8;
    for (int k = 0; k < 10; k++) void'(job.add_random_sequence(rand_range(1, 100)));
    prepare(job, 1);
    run_packed_error(job, 0, CodeBadDescriptor);
  end

  // Entry addresses, checked in table order with the lengths
  for (int variant = 0; variant < 3; variant++) begin
    job = packed_job($sformatf("entry address %0d", variant),
                     '{PackedGroupSize, 5, 1, PackedGroupSize, 3});
    case (variant)
      0: job.queries[3].addr_offset = 8;
      1: begin
        job.queries[1].residues = new[0];
        job.queries[3].addr_offset = 4;
      end
      default: begin
        job.queries[1].addr_offset = 8;
        job.queries[2].residues = new[0];
      end
    endcase
    for (int k = 0; k < 10; k++) void'(job.add_random_sequence(rand_range(1, 100)));
    prepare(job, 1);
    run_packed_error(job, 0, variant == 1 ? CodeBadLength : CodeBadDescriptor);
  end

  // Lengths
  for (int variant = 0; variant < 3; variant++) begin
    int bad[$];
    string name = variant == 0 ? "LEN 0 in entry 2" : (variant == 1 ? "nine groups" : "P + 1 residues");
    case (variant)
      0: bad = '{PackedGroupSize, 5, 0, PackedGroupSize};
      1: begin
        bad = '{PackedGroupSize + 1};
        repeat (7) bad.push_back(PackedGroupSize);
      end
      default: bad = '{Pes + 1};
    endcase
    job = new_job(name);
    packed_scores(job);
    foreach (bad[k]) void'(job.add_query(bad[k], 10));
    for (int k = 0; k < 10; k++) void'(job.add_random_sequence(rand_range(1, 100)));
    prepare(job, 1);
    run_packed_error(job, 0, CodeBadLength);
  end

  // Invalid residues in a later query
  for (int variant = 0; variant < 2; variant++) begin
    int q = variant ? PackedGroups - 1 : 5;
    job = packed_job($sformatf("invalid residue in query %0d", q), lengths);
    add_packed_database(job, 10, 100);
    prepare(job, 1);
    job.queries[q].residues[variant?PackedGroupSize-1 : rand_range(0, PackedGroupSize-1)] =
        Nucleotide ? 8'(rand_range(5, 15)) : 8'(rand_range(job.alpha, 255));
    job.run_model();
    job.build_image();
    run_packed_error(job, 0, CodeInvalidResidue);
  end

  // The block goes on with a packed and an unpacked job
  job = packed_job("good table after the errors", lengths);
  add_packed_database(job, 20, 200);
  prepare_packed(job, 1);
  run_packed_job(job, 2);
  error_job("unpacked after the packed errors", job);
  prepare(job, 1);
  run_job(job, 3);
  check_done_exact("packed errors");
endtask

// Long packed job that an abort stops in the middle of its pass
function automatic uv_job packed_long_job(string name);
  int lengths[PackedGroups];
  uv_job job;
  foreach (lengths[k]) lengths[k] = PackedGroupSize;
  job = packed_job(name, lengths);
  for (int k = 0; k < (Nucleotide ? 150 : 300); k++)
  void'(job.add_random_sequence(rand_range(100, 400)));
  add_packed_database(job, 0, 1);
  prepare_packed(job, 1);
  return job;
endfunction

// Waits until the job's pass reads residues, which a job stopped at its
// descriptor never does
task automatic wait_pass(string name, int unsigned since, output bit seen);
  seen = 1'b0;
  while (!seen && cycle - since < 200_000) begin
    @(posedge clk);
    foreach (ar_log[k])
    if (ar_log[k].cycle >= since && (ar_log[k].id == RdStreamA || ar_log[k].id == RdStreamB))
      seen = 1'b1;
  end
  check(seen, $sformatf("%s: no residue read of its pass seen", name));
endtask

task automatic test_packed_abort();
  uv_job job;
  uv_job other;
  int unsigned since;
  bit seen;
  test_start();
  set_spill(0);
  job   = packed_long_job("packed, aborted in its pass");
  other = packed_job("packed, after the abort", '{PackedGroupSize, 1, PackedGroupSize + 3});
  add_packed_database(other, 20, 200);
  prepare_packed(other, 1);
  note(packed_summary(job));
  since = cycle;
  submit(job, 2);
  done_expected[2]++;
  wait_pass(job.name, since, seen);
  repeat (rand_range(500, 3000)) @(posedge clk);
  submit(other, 3);
  abort(2);
  done_expected[3]++;
  wait_done(2, done_expected[2]);
  check_ring_completion(job, CodeAborted);
  check_err_info(job, CodeAborted);
  wait_done(3, done_expected[3]);
  check_ring_completion(other, CodeOk);

  // The aborted queue takes packed jobs again
  other = packed_job("packed, on the aborted queue", '{PackedGroupSize, PackedGroupSize});
  add_packed_database(other, 20, 200);
  prepare_packed(other, 1);
  run_packed_job(other, 2);
  check_done_exact("packed abort");
endtask

// SLVERR and DECERR on the table read, then on a query's residues, each
// reported as a bus error on a query read
task automatic test_packed_bus_error();
  uv_job job;
  int lengths[PackedGroups];
  test_start();
  set_spill(0);
  foreach (lengths[k]) lengths[k] = PackedGroupSize;
  for (int variant = 0; variant < 4; variant++) begin
    job = packed_job($sformatf("packed, bus error %0d", variant), lengths);
    add_packed_database(job, 10, 100);
    prepare_packed(job, 1);
    case (variant)
      0: mem_fault(1'b0, job.table_addr, job.table_addr + TableEntryBytes * PackedGroups, 1'b0);
      1:
      mem_fault(1'b0, job.table_addr + TableEntryBytes * 5, job.table_addr + TableEntryBytes * 6,
                1'b1);
      2: mem_fault(1'b0, job.queries[0].addr, job.queries[0].addr + 16, 1'b0);
      default: mem_fault(1'b0, job.queries[6].addr, job.queries[6].addr + 16, 1'b1);
    endcase
    run_packed_error(job, variant % NumQueues, CodeBusError, ClientProfile);
    mem_fault_clear();
  end
  job = packed_job("packed, after the bus errors", lengths);
  add_packed_database(job, 20, 200);
  prepare_packed(job, 1);
  run_packed_job(job, 0);
  check_done_exact("packed bus errors");
endtask

// Reset of block and memory in the middle of a packed pass, with a read in
// the first cycle after the reset, then a packed job from scratch
task automatic test_packed_reset();
  uv_job job;
  int unsigned since;
  bit seen;
  bit err;
  logic [31:0] data;
  test_start();
  set_spill(0);
  job = packed_long_job("packed, reset in its pass");
  note(packed_summary(job));
  since = cycle;
  submit(job, 1);
  wait_pass(job.name, since, seen);
  repeat (rand_range(200, 2000)) @(posedge clk);
  note($sformatf(
       "%s: reset with %0d reads and %0d writes outstanding",
       job.name,
       reads_outstanding,
       writes_outstanding
       ));
  #0.2 rst_n = 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  host.transfer(1'b0, 12'(RegId), '0, 4'h0, data, err);
  check(!err && data == {16'(Pes), 7'd0, 1'(Nucleotide), 8'h01}, $sformatf(
        "first access after reset: ID %h PSLVERR %0d", data, err));
  check(host.last_waits >= 1, $sformatf(
        "first access after reset: %0d wait states, internal reset still on", host.last_waits));
  check_reset_values();
  for (int q = 0; q < NumQueues; q++) done_expected[q] = 0;

  test_start();
  set_spill(0);
  job = packed_job("packed, after the reset", '{PackedGroupSize, 2, PackedGroupSize - 1});
  add_packed_database(job, 20, 200);
  prepare_packed(job, 1);
  run_packed_job(job, 0);
endtask

// Efficiency of eight queries of G residues on fewer sequences than the full
// runs. Every row of the array is a query row, so the figure per active row is
// CELLS / BUSY over the summed query lengths.
task automatic test_packed_throughput();
  int lengths[$] = '{100, 400, 1000};
  int group_lengths[PackedGroups];
  max_cycles = 200_000_000;
  test_start();
  set_spill(0);
  mem_configure(200, 40, 1'b0);
  foreach (group_lengths[k]) group_lengths[k] = PackedGroupSize;
  foreach (lengths[k]) begin
    int seqs = (Nucleotide ? 36_000 : 20_000) / lengths[k];
    int rows = 0;
    real rate;
    longint unsigned busy;
    longint unsigned cells;
    uv_job job = packed_job($sformatf("packed throughput, length %0d", lengths[k]), group_lengths);
    foreach (job.queries[q]) begin
      job.queries[q].threshold = 1023;
      rows += job.queries[q].residues.size();
    end
    for (int s = 0; s < seqs; s++) void'(job.add_random_sequence(lengths[k]));
    prepare_packed(job, 1);
    run_packed_job(job, 0, 8 * seqs * lengths[k] + 200_000);
    read_counter64(RegPerfBusy, busy);
    read_counter64(RegPerfCells, cells);
    rate = busy ? real'(cells) / real'(busy) : 0.0;
    $display(
        "throughput packed %s: %0d queries of %0d, %0d sequences of length %0d, BUSY %0d, CELLS %0d, %0.3f per active row (target 0.92)",
        Nucleotide ? "nucleotide" : "protein", job.queries.size(), PackedGroupSize, seqs,
        lengths[k], busy, cells, rate / rows);
    check(rate >= 0.92 * rows, $sformatf(
          "%s: %0.3f cell updates per cycle and active row, below 0.92", job.name, rate / rows));
  end
endtask

`UV_TB_TEST(packed_full)
`UV_TB_TEST(packed_lengths)
`UV_TB_TEST(packed_single)
`UV_TB_TEST(packed_last_row)
`UV_TB_TEST(packed_short_run)
`UV_TB_TEST(packed_ties)
`UV_TB_TEST(packed_strands)
`UV_TB_TEST(packed_traceback_hits)
`UV_TB_TEST(packed_traceback_list)
`UV_TB_TEST(packed_mixed)
`UV_TB_TEST(packed_errors)
`UV_TB_TEST(packed_abort)
`UV_TB_TEST(packed_bus_error)
`UV_TB_TEST(packed_reset)
`UV_TB_TEST(packed_throughput)
