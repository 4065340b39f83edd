// Packed jobs: up to eight short queries in one pass over one database

localparam int PackedGroupSize = Pes / PackedGroups;

typedef string packed_records_t[$];

function automatic bit packed_test(string name);
  string tests[] = '{
      "packed_full",
      "packed_lengths",
      "packed_single",
      "packed_group_end",
      "packed_short_run",
      "packed_ties",
      "packed_strands",
      "packed_traceback_hits",
      "packed_traceback_list",
      "packed_traceback_errors",
      "packed_mixed",
      "packed_errors",
      "packed_abort",
      "packed_bus_error",
      "packed_reset",
      "packed_load_bus_error",
      "packed_load_abort",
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
  int saturated_last_row_of[PackedQueriesMax];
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
    c.saturated_last_row_of[q] = 0;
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
      if (job.result_field(k, "sat")) begin
        c.saturated_last_row++;
        c.saturated_last_row_of[q]++;
      end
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

// Query q as an unpacked job: QUERY = ADDR, QLEN = LEN, the entry's threshold
// and every other field unchanged, against the same sequences in the same order
function automatic uv_job alone_job(uv_job job, int q);
  uv_job alone = new_job($sformatf("%s, query %0d alone", job.name, q));
  alone.matrix = job.matrix;
  alone.alpha = job.alpha;
  alone.match = job.match;
  alone.mismatch = job.mismatch;
  alone.nscore = job.nscore;
  alone.gap_open = job.gap_open;
  alone.gap_ext = job.gap_ext;
  alone.fwd = job.fwd;
  alone.rev = job.rev;
  alone.tag = job.tag;
  alone.query = job.queries[q].residues;
  alone.qlen = job.queries[q].residues.size();
  alone.threshold = job.queries[q].threshold;
  foreach (job.seqs[k]) begin
    uv_sequence seq = alone.add_sequence(job.seqs[k].residues);
    seq.junk_padding = job.seqs[k].junk_padding;
  end
  return alone;
endfunction

// The packed model's results and list of query q against the model of the
// query run alone
function automatic void check_alone_model(uv_job job, uv_job alone, int q);
  string fields[] = '{"score", "sat", "end", "hit", "ties"};
  int packed_results = 0;
  int differ = 0;
  int list_len = uv_model_num_list(alone.model);
  for (int k = 0; k < uv_model_num_results(job.model); k++) packed_results += job.query_of(k) == q;
  check(packed_results == uv_model_num_results(alone.model), $sformatf(
        "%s: model has %0d results of query %0d packed and %0d alone",
        job.name,
        packed_results,
        q,
        uv_model_num_results(
            alone.model
        )
        ));
  for (int k = 0; k < uv_model_num_results(alone.model); k++) begin
    int p = job.find_result(
        int'(alone.result_field(k, "index")), int'(alone.result_field(k, "strand")), q
    );
    if (p < 0) differ++;
    else begin
      foreach (fields[f])
      if (job.result_field(p, fields[f]) != alone.result_field(k, fields[f])) differ++;
    end
  end
  check(uv_model_query_num_list(job.model, q) == list_len, $sformatf(
        "%s: model list of query %0d has %0d entries packed and %0d alone",
        job.name,
        q,
        uv_model_query_num_list(
            job.model, q
        ),
        list_len
        ));
  for (int rank = 0; rank < list_len && rank < uv_model_query_num_list(job.model, q); rank++) begin
    int p = uv_model_query_list_result(job.model, q, rank);
    int k = uv_model_list_result(alone.model, rank);
    bit same_index = job.result_field(p, "index") == alone.result_field(k, "index");
    bit same_strand = job.result_field(p, "strand") == alone.result_field(k, "strand");
    if (!same_index || !same_strand) differ++;
  end
  check(differ == 0, $sformatf(
        "%s: %0d model results or list entries of query %0d differ from the run alone",
        job.name,
        differ,
        q
        ));
endfunction

// Hit and list records of query q in a completed job's ring, each as its key
// and its bits with QUERY and the sequence address cleared, sorted. Each job's
// own ring check has already compared ADDR with its own layout.
function automatic packed_records_t ring_records_of(uv_job job, int q);
  packed_records_t records;
  int count = int'(get_bits_mem(job.ring_addr + 8, 32));
  if (get_bits_mem(job.ring_addr + 1, 8) != CodeOk) count = 0;
  if (count > job.ring_size - 1) count = job.ring_size - 1;
  for (int slot = 1; slot <= count; slot++) begin
    longint unsigned base = job.ring_addr + SlotBytes * slot;
    bit [255:0] value;
    for (int b = 0; b < SlotBytes; b++) value[8*b+:8] = mem_read_byte(base + b);
    if (value[7:0] != 8'h01 && value[7:0] != 8'h02) continue;
    if (value[RecordQueryLo+:RecordQueryWidth] != RecordQueryWidth'(q)) continue;
    value[RecordQueryLo+:RecordQueryWidth] = '0;
    value[175:128] = '0;
    records.push_back($sformatf("%h", value));
  end
  records.sort();
  return records;
endfunction

function automatic longint unsigned get_bits_mem(longint unsigned addr, int width);
  longint unsigned value = 0;
  for (int b = 0; b < width / 8; b++) value |= longint'(mem_read_byte(addr + b)) << (8 * b);
  return value;
endfunction

// Query q of a completed packed job run again alone on the block. Its records
// must equal the packed job's records of query q, QUERY aside.
task automatic run_alone(uv_job job, int q, int queue);
  uv_job alone = alone_job(job, q);
  packed_records_t packed_records;
  packed_records_t alone_records;
  int differ = 0;
  prepare(alone, 1);
  check_alone_model(job, alone, q);
  run_job(alone, queue);
  packed_records = ring_records_of(job, q);
  alone_records  = ring_records_of(alone, 0);
  foreach (alone_records[k])
    if (k >= packed_records.size() || packed_records[k] != alone_records[k]) differ++;
  check(packed_records.size() == alone_records.size() && differ == 0, $sformatf(
        "%s: %0d records of query %0d packed, %0d alone, %0d differ",
        job.name,
        packed_records.size(),
        q,
        alone_records.size(),
        differ
        ));
endtask

// Moves a placed job's query table so that its first entries_before entries
// end at a 4 KB page, and builds the image again
function automatic void table_across_page(uv_job job, int entries_before);
  longint unsigned page = alloc.take(2 * 4096, 4096) + 4096;
  job.table_addr = page - TableEntryBytes * entries_before;
  job.query_addr = job.table_addr + job.table_offset;
  job.build_image();
endfunction

// Pages of the query table that profile reads touched since a cycle
function automatic int table_pages_read(uv_job job, int unsigned since);
  bit pages[longint unsigned];
  longint unsigned table_end = job.table_addr + TableEntryBytes * job.queries.size();
  foreach (ar_log[k]) begin
    if (ar_log[k].cycle < since || ar_log[k].id != RdProfile) continue;
    for (int beat = 0; beat < ar_log[k].beats; beat++) begin
      longint unsigned addr = ar_log[k].addr + 16 * beat;
      if (addr >= job.table_addr && addr < table_end) pages[addr>>12] = 1'b1;
    end
  end
  return pages.num();
endfunction

// Eight queries of exactly G residues, the second job with its table across a
// 4 KB page
task automatic test_packed_full();
  int lengths[PackedGroups];
  int unsigned since;
  test_start();
  set_spill(0);
  foreach (lengths[k]) lengths[k] = PackedGroupSize;
  for (int round = 0; round < 2; round++) begin
    uv_job job = packed_job($sformatf("eight queries of G, round %0d", round), lengths);
    packed_cover_t c;
    job.junk_reserved = round == 0;
    add_packed_database(job, Nucleotide ? 40 : 150, Nucleotide ? 600 : 400);
    prepare_packed(job, rand_range(1, 4));
    if (round == 1) table_across_page(job, rand_range(1, PackedGroups - 1));
    c = packed_cover(job);
    foreach (lengths[q]) check(c.hits[q] > 0, $sformatf("%s: query %0d has no hit", job.name, q));
    since = cycle;
    run_packed_job(job, round);
    if (round == 0) foreach (job.queries[q]) run_alone(job, q, 3);
    else
      check(table_pages_read(job, since) == 2, $sformatf(
            "%s: profile reads cover %0d pages of a table across a page",
            job.name,
            table_pages_read(
                job, since
            )
            ));
  end
  check_done_exact("eight queries of G");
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
    if (round == 1) foreach (job.queries[q]) run_alone(job, q, 3);
  end
  check_done_exact("mixed lengths");
endtask

// One query of P residues fills all eight groups. The same query then runs
// unpacked against the same database.
task automatic test_packed_single();
  uv_job job;
  test_start();
  set_spill(0);
  job = packed_job("one query of P", '{Pes});
  job.junk_reserved = 1'b1;
  add_packed_database(job, Nucleotide ? 40 : 120, Nucleotide ? 600 : 400);
  prepare_packed(job, 2);
  run_packed_job(job, 0);

  run_alone(job, 0, 1);
  check_done_exact("one query of P");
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

// Query of 3G protein residues whose rows score 22 or 21 on the diagonal
// (codes 0 to 9 and 10 to 19), 1,022 over its first 3G - 1 rows and 22 in its
// last one. Protein queries of G and 2G residues cannot reach 1023 with
// diagonal scores of at most 31, so this is the shortest one that saturates
// exactly in the last row of a group.
function automatic void saturate_in_last_row(uv_job job, uv_query entry);
  int last = entry.residues.size() - 1;
  int wide = 0;
  for (int r = 0; r < last; r++) begin
    wide += r < 35;
    entry.residues[r] = r < 35 ? 8'(rand_range(0, 9)) : 8'(rand_range(10, 19));
  end
  for (int r = last - 1; r > 0; r--) begin
    int other = rand_range(0, r);
    byte unsigned swap = entry.residues[r];
    entry.residues[r] = entry.residues[other];
    entry.residues[other] = swap;
  end
  entry.residues[last] = 8'(rand_range(0, 9));
  check(wide == 35 && last == 3 * PackedGroupSize - 1, $sformatf(
        "%s: query of %0d built with %0d rows of 22", job.name, last + 1, wide));
endfunction

// Best cell in a query's last row at a group's end, below 1023 and saturated
// there, beside queries that end inside a group. With diagonal d a query of L
// residues first reaches 1023 in its last row when d x (L - 1) < 1023 <= d x L,
// which is d = 16 for G and d = 8 for 2G in the nucleotide build. Every query
// whose length is a multiple of G then runs alone as an unpacked job, and its
// records must equal those of the packed job.
task automatic test_packed_group_end();
  int rounds = Nucleotide ? 3 : 2;
  test_start();
  set_spill(0);
  for (int round = 0; round < rounds; round++) begin
    int diagonal;
    int saturate_len = 0;
    int lengths[$];
    int used = 0;
    uv_job job;
    packed_cover_t c;

    case (round)
      0: begin
        diagonal = Nucleotide ? 3 : 8;
        lengths = '{
            PackedGroupSize,
            2 * PackedGroupSize,
            PackedGroupSize - 1,
            PackedGroupSize + 1,
            PackedGroupSize
        };
      end
      1: begin
        diagonal = Nucleotide ? 16 : 22;
        saturate_len = Nucleotide ? PackedGroupSize : 3 * PackedGroupSize;
        lengths = '{
            saturate_len,
            PackedGroupSize - 1,
            PackedGroupSize,
            Nucleotide ? PackedGroupSize + 1 : 2 * PackedGroupSize
        };
      end
      default: begin
        diagonal = 8;
        saturate_len = 2 * PackedGroupSize;
        lengths = '{saturate_len, saturate_len, PackedGroupSize, PackedGroupSize - 1};
      end
    endcase
    job = new_job(
        saturate_len ? $sformatf(
            "saturated in the last row at %0d residues", saturate_len) : "best in the last row"
    );
    flat_scores(job, diagonal);
    if (!Nucleotide && saturate_len) for (int r = 10; r < 20; r++) job.set_score(r, r, 21);
    foreach (lengths[k]) used += job.groups_of(lengths[k]);
    while (used < PackedGroups) begin
      lengths.push_back(rand_range(2, PackedGroupSize));
      used++;
    end
    lengths.shuffle();
    foreach (lengths[k]) begin
      uv_query entry = job.add_query(lengths[k], diagonal * lengths[k] / 2);
      // No N in the query, so each copy scores d per row
      if (Nucleotide) foreach (entry.residues[r]) entry.residues[r] = 8'($urandom_range(3, 0));
      if (!Nucleotide && lengths[k] == saturate_len) begin
        saturate_in_last_row(job, entry);
        entry.threshold = 500;
      end
    end
    add_last_row_copies(job);
    for (int k = 0; k < (Nucleotide ? 20 : 60); k++)
    void'(job.add_random_sequence(rand_range(1, 300)));
    prepare_packed(job, 1);

    c = packed_cover(job);
    foreach (job.queries[q]) begin
      int len = job.queries[q].residues.size();
      check(c.last_row_hits[q] > 0, $sformatf(
            "%s: query %0d has no hit ending in its last row", job.name, q));
      if (len == saturate_len)
        check(c.saturated_last_row_of[q] > 0, $sformatf(
              "%s: query %0d of %0d residues has no hit that saturates in its last row",
              job.name,
              q,
              len
              ));
    end
    run_packed_job(job, round % NumQueues);
    foreach (job.queries[q])
    if (job.queries[q].residues.size() % PackedGroupSize == 0) run_alone(job, q, 3);
  end
  check_done_exact("packed group ends");
endtask

// Every pair scores at least 1, so at threshold 1 every result is a hit
// record and the ring check sees each result exactly once
function automatic void positive_scores(uv_job job);
  if (Nucleotide) begin
    job.match = 3;
    job.mismatch = 1;
    job.nscore = 2;
  end else begin
    job.alpha = 20;
    for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? rand_range(5, 12) : rand_range(1, 3));
  end
  job.gap_open = rand_range(6, 11);
  job.gap_ext  = rand_range(1, 2);
endfunction

// Length-1 sequences back to back, packed and unpacked, with AW, W and B held
// back so that the result writer pushes back on the hit filter. The progress
// watchdog of the testbench fails a hung pass.
task automatic test_packed_short_run();
  int count = Nucleotide ? 500 : 600;
  int lengths[$];
  uv_job job;
  test_start();
  set_spill(0);
  u_mem.set_stalls(0, 60, 60, 0, 50);

  repeat (PackedGroups) lengths.push_back(PackedGroupSize);
  for (int round = 0; round < 3; round++) begin
    int results;
    if (round == 1) begin
      job = new_job("length-1 sequences, unpacked");
      positive_scores(job);
      job.random_query(Pes);
      job.threshold = 1;
    end else begin
      // Five queries leave groups 5 to 7 idle, so each side store entry
      // retires while its column still crosses them
      if (round == 2) begin
        lengths.delete();
        lengths.push_back(1);
        repeat (4) lengths.push_back(rand_range(1, PackedGroupSize));
      end
      job = packed_job($sformatf("length-1 sequences, packed, round %0d", round), lengths);
      positive_scores(job);
      foreach (job.queries[q]) job.queries[q].threshold = 1;
    end
    if (Nucleotide) job.rev = 1;
    for (int k = 0; k < count; k++) begin
      uv_sequence seq = job.add_random_sequence(1);
      seq.junk_padding = 1'b1;
    end
    if (round == 1) prepare(job, 3);
    else prepare_packed(job, 3);
    results = (Nucleotide ? 2 : 1) * count * job.num_queries();
    check(uv_model_num_results(job.model) == results && uv_model_num_hits(job.model) == results,
          $sformatf(
          "%s: model gives %0d results and %0d hits, expected %0d of each",
          job.name,
          uv_model_num_results(
              job.model
          ),
          uv_model_num_hits(
              job.model
          ),
          results
          ));
    if (round == 1) run_job(job, 1);
    else run_packed_job(job, round);
  end
  note($sformatf(
       "longest stretch without progress %0d cycles (limit %0d)", quiet_longest, progress_cycles));
  check(progress_cycles != 0, "short run: the progress watchdog is off");
  mem_configure(200, 40, 1'b1);
  check_done_exact("length-1 sequences");
endtask

// Ties: the best score at two columns of one sequence, identical sequences
// tied in the list, and two identical queries whose results must agree
task automatic test_packed_ties();
  int tie_queries[3] = '{0, 2, 3};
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

  // More tied results than the list holds, in two identical queries and one
  // other, so the tie order decides which 64 of them each list keeps
  lengths.delete();
  for (int k = 0; k < 5; k++) lengths.push_back(rand_range(PackedGroupSize / 2, PackedGroupSize));
  job = packed_job("ties past the end of the list", lengths);
  job.queries[3].residues = job.queries[0].residues;
  job.queries[3].threshold = job.queries[0].threshold;
  begin
    uv_sequence seq = job.add_packed_copy(0, 3, 0, job.queries[0].residues.size(), 7);
    uv_sequence other = job.add_packed_copy(2, 4, 0, job.queries[2].residues.size(), 2);
    for (int k = 0; k < TopK + 20; k++) begin
      void'(job.add_sequence(seq.residues));
      void'(job.add_sequence(other.residues));
    end
  end
  for (int k = 0; k < (Nucleotide ? 30 : 60); k++)
    void'(job.add_random_sequence(rand_range(1, 200)));
  job.seqs.shuffle();
  prepare_packed(job, 3);
  foreach (tie_queries[k]) begin
    int q = tie_queries[k];
    int best = 0;
    int tied = 0;
    for (int r = 0; r < uv_model_num_results(job.model); r++)
    if (job.query_of(r) == q && job.result_field(r, "score") > best)
      best = int'(job.result_field(r, "score"));
    for (int r = 0; r < uv_model_num_results(job.model); r++)
    if (job.query_of(r) == q && job.result_field(r, "score") == best) tied++;
    check(tied > TopK && uv_model_query_num_list(job.model, q) == TopK, $sformatf(
          "%s: query %0d has %0d results tied at %0d and a list of %0d",
          job.name,
          q,
          tied,
          best,
          uv_model_query_num_list(
              job.model, q
          )
          ));
  end
  run_packed_job(job, 1);
  run_alone(job, 0, 3);
  check_done_exact("packed ties");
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

// SLVERR and DECERR on the query table once the pass has started, after the
// profile loader has read it, so that only the traceback engine's read of an
// entry fails (BUS_ERROR, client 6). The first variant faults the whole table
// with every hit traced, the second only the entry of one query with every
// list traced. Then a scratch area too small for one packed pair, and a good
// traced packed job.
task automatic test_packed_traceback_errors();
  uv_job job;
  test_start();
  set_spill(0);
  for (int variant = 0; variant < 2; variant++) begin
    int unsigned since;
    int faulted = variant == 0 ? -1 : rand_range(1, PackedGroups - 1);
    int table_reads = 0;
    bit seen;
    job = packed_traced_job(
        $sformatf(
            "packed, traceback table read fails, variant %0d", variant
        ),
        Nucleotide ? 12 : 20,
        200
    );
    prepare_traced(job, variant + 1, 1);
    check(job.packed_code() == CodeOk, $sformatf("%s: the model rejects the table", job.name));
    if (faulted >= 0)
      check(uv_model_query_num_list(job.model, faulted) > 0, $sformatf(
            "%s: query %0d has an empty list, nothing of it is traced", job.name, faulted));
    set_scratch(scratch_need(job));
    note(packed_summary(job));
    since = cycle;
    submit(job, 1);
    done_expected[1]++;
    wait_pass(job.name, since, seen);
    foreach (ar_log[k])
    if (ar_log[k].cycle >= since && ar_log[k].id == RdProfile && ar_log[k].addr < job.table_addr +
        TableEntryBytes * job.queries.size() && ar_log[k].addr + 16 * ar_log[k].beats >
        job.table_addr)
      table_reads++;
    check(table_reads > 0, $sformatf("%s: no profile read of the table before the pass", job.name));
    if (faulted < 0)
      mem_fault(1'b0, job.table_addr, job.table_addr + TableEntryBytes * job.queries.size(), 1'b0);
    else
      mem_fault(1'b0, job.table_addr + TableEntryBytes * faulted,
                job.table_addr + TableEntryBytes * (faulted + 1), 1'b1);
    wait_done(1, done_expected[1], 4_000_000);
    check_ring_completion(job, CodeBusError);
    check_err_info(job, CodeBusError, ClientTbRead);
    mem_fault_clear();
  end

  // A query copied behind 700 random residues takes its pair's strip
  // boundaries through the scratch area, which is one page short
  job = packed_traced_job("packed, scratch area one page short", Nucleotide ? 12 : 20, 200);
  void'(job.add_packed_copy(2, 700, 0, job.queries[2].residues.size(), 10));
  prepare_traced(job, 2, 1);
  check(scratch_need(job) > 4096, $sformatf(
        "%s: scratch need %0d, no pair needs more than a page", job.name, scratch_need(job)));
  set_scratch(scratch_need(job) - 4096);
  note(packed_summary(job));
  run_job(job, 2, CodeSpillOverflow, 1'b0, -1, 4_000_000);

  job = packed_traced_job("packed, traced after the table read errors", Nucleotide ? 12 : 20, 200);
  prepare_traced(job, 1, 1);
  set_scratch(scratch_need(job));
  run_traced_job(job, 1);
  check_done_exact("packed traceback bus errors");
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

  // A ring that holds every query's records alone but not all of them together
  job = packed_job("ring short of the job's records", '{PackedGroupSize, PackedGroupSize, 4});
  foreach (job.queries[q]) job.queries[q].threshold = 1;
  add_packed_database(job, 20, 100);
  begin
    int largest = 0;
    job.run_model();
    foreach (job.queries[q]) begin
      int records = uv_model_query_num_list(job.model, q);
      for (int k = 0; k < uv_model_num_results(job.model); k++)
      records += job.query_of(k) == q && job.result_is_hit(k);
      if (records > largest) largest = records;
    end
    prepare(job, 1, job.expected_records());
    check(
        job.packed_code() == CodeOk && largest <= job.ring_size - 1 &&
              job.expected_records() > job.ring_size - 1,
        $sformatf(
        "%s: %0d records in a ring of %0d slots, at most %0d per query",
        job.name,
        job.expected_records(),
        job.ring_size,
        largest
        ));
  end
  note(packed_summary(job));
  run_job(job, 1, CodeRingOverflow);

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

// Whether an address lies in the residues of one of a packed job's queries
function automatic bit in_query(uv_job job, longint unsigned addr);
  foreach (job.queries[q]) begin
    int bytes = Nucleotide ? (job.queries[q].residues.size() + 1) / 2 :
        job.queries[q].residues.size();
    if (addr >= job.queries[q].addr && addr < job.queries[q].addr + bytes) return 1'b1;
  end
  return 1'b0;
endfunction

// SLVERR and DECERR on the table read, on a query's residues and on an entry
// read after the table has passed, each reported as a bus error on a query
// read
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

  // DECERR on one entry from the loader's first residue read on, when the
  // table has passed its checks, so that only a later read of the entry fails
  begin
    int faulted = rand_range(0, PackedGroups - 2);
    longint unsigned entry_lo;
    int unsigned since;
    int unsigned faulted_at;
    bit seen = 1'b0;
    job = packed_job("packed, bus error on an entry read after the table", lengths);
    add_packed_database(job, 10, 100);
    prepare_packed(job, 1);
    note(packed_summary(job));
    entry_lo = job.table_addr + TableEntryBytes * faulted;
    since = cycle;
    submit(job, 1);
    done_expected[1]++;
    while (!seen && cycle - since < 200_000) begin
      @(posedge clk);
      foreach (ar_log[k])
      if (ar_log[k].cycle >= since && ar_log[k].id == RdProfile && in_query(job, ar_log[k].addr))
        seen = 1'b1;
    end
    check(seen, $sformatf("%s: no residue read of the loader seen", job.name));
    faulted_at = cycle;
    mem_fault(1'b0, entry_lo, entry_lo + TableEntryBytes, 1'b1);
    wait_done(1, done_expected[1]);
    check(reads_in(entry_lo, entry_lo + TableEntryBytes, faulted_at) > 0, $sformatf(
          "%s: no read of entry %0d after its fault was set", job.name, faulted));
    check_ring_completion(job, CodeBusError);
    check_err_info(job, CodeBusError, ClientProfile);
    mem_fault_clear();
  end

  job = packed_job("packed, after the bus errors", lengths);
  add_packed_database(job, 20, 200);
  prepare_packed(job, 1);
  run_packed_job(job, 0);
  check_done_exact("packed bus errors");
endtask

// Parts of a packed job's load, told apart by address: the query table from
// QUERY, and the residues of every query from its entry's ADDR
localparam int LoadTable = 0;
localparam int LoadResidues = 1;
localparam int LoadEither = 2;

function automatic void load_ranges(uv_job job, int part, ref longint unsigned lo[$],
                                    ref longint unsigned hi[$]);
  lo.delete();
  hi.delete();
  if (part != LoadResidues) begin
    lo.push_back(job.query_addr);
    hi.push_back(job.query_addr + TableEntryBytes * job.queries.size());
  end
  if (part != LoadTable)
    foreach (job.queries[q]) begin
      lo.push_back(job.queries[q].addr + job.queries[q].addr_offset);
      hi.push_back(lo[$] + job.residue_bytes(job.queries[q].residues.size()));
    end
endfunction

function automatic bit load_read(uv_job job, int part, axi_burst_t burst);
  longint unsigned lo[$];
  longint unsigned hi[$];
  load_ranges(job, part, lo, hi);
  foreach (lo[r]) if (burst.addr < hi[r] && burst.addr + 16 * burst.beats > lo[r]) return 1'b1;
  return 1'b0;
endfunction

// Reads of the part issued from ar_log entry first on
function automatic int load_reads(uv_job job, int part, int first);
  int count = 0;
  for (int k = first; k < ar_log.size(); k++) count += load_read(job, part, ar_log[k]);
  return count;
endfunction

function automatic bit load_outstanding(uv_job job, int part, int first, int unsigned at = 0);
  for (int k = first; k < ar_log.size(); k++) begin
    bit issued = ar_log[k].cycle <= (at ? at : cycle);
    bit pending = ar_log[k].done == 0 || (at != 0 && ar_log[k].done >= at);
    if (issued && pending && load_read(job, part, ar_log[k])) return 1'b1;
  end
  return 1'b0;
endfunction

// Cycles in which a read of the load was outstanding
function automatic int load_cycles(uv_job job, int first);
  bit busy[int unsigned];
  for (int k = first; k < ar_log.size(); k++) begin
    if (!load_read(job, LoadEither, ar_log[k])) continue;
    for (int unsigned c = ar_log[k].cycle; c < ar_log[k].done; c++) busy[c] = 1'b1;
  end
  return busy.num();
endfunction

// Every table entry must have come back from a read before the first residue
// read is issued, whatever order the loader reads them in otherwise
function automatic void check_table_first(uv_job job, int first);
  int unsigned first_residue = 0;
  int missing = 0;
  for (int k = first; k < ar_log.size() && first_residue == 0; k++) begin
    if (load_read(job, LoadResidues, ar_log[k])) first_residue = ar_log[k].cycle;
  end
  check(first_residue != 0, $sformatf("%s: no residue read", job.name));
  foreach (job.queries[e]) begin
    longint unsigned entry = job.query_addr + TableEntryBytes * e;
    bit in_time = 1'b0;
    for (int k = first; k < ar_log.size(); k++) begin
      bit covers = ar_log[k].addr <= entry && entry < ar_log[k].addr + 16 * ar_log[k].beats;
      if (covers && ar_log[k].done != 0 && ar_log[k].done < first_residue) in_time = 1'b1;
    end
    missing += !in_time;
  end
  check(missing == 0, $sformatf(
        "%s: %0d table entries not read before the first residue read in cycle %0d",
        job.name,
        missing,
        first_residue
        ));
endfunction

// A job stop lets every issued read complete before the completion entry is
// offered, and the job writes nothing outside its ring. No other job may be
// pending, since its reads would count.
task automatic check_job_stop(uv_job job, int unsigned since);
  longint unsigned ring_top = job.ring_addr + SlotBytes * job.ring_size;
  int outside = 0;
  foreach (aw_log[k])
    if (aw_log[k].cycle >= since &&
        (aw_log[k].addr < job.ring_addr || aw_log[k].addr + 16 * aw_log[k].beats > ring_top))
      outside++;
  check(outside == 0, $sformatf("%s: %0d write bursts outside its ring", job.name, outside));
  check(reads_at_completion.exists(job.ring_addr) && reads_at_completion[job.ring_addr] == 0,
        $sformatf(
        "%s: completion entry offered with %0d reads outstanding",
        job.name,
        reads_at_completion.exists(
            job.ring_addr
        ) ? reads_at_completion[job.ring_addr] : -1
        ));
  reg_expect(RegStatus, 0, 32'h0000_0FF1, $sformatf("%s: STATUS after the job stop", job.name));
endtask

// The same job again, with a ring of its own so that its writes are told apart
function automatic void fresh_ring(uv_job job);
  job.ring_addr = alloc.take(SlotBytes * job.ring_size, 32, 32 * $urandom_range(4, 0));
  job.build_image();
endfunction

// Queries of one or two groups that fill all eight
function automatic void load_lengths(output int lengths[$]);
  int used = 0;
  lengths.delete();
  while (used < PackedGroups) begin
    int groups = rand_range(1, used < PackedGroups - 1 ? 2 : 1);
    lengths.push_back(rand_range((groups - 1) * PackedGroupSize + 1, groups * PackedGroupSize));
    used += groups;
  end
endfunction

// One run with SLVERR or DECERR on the read of the part that follows skip
// earlier reads of it. If the job makes fewer reads there, the error never
// comes and the job must complete normally.
task automatic run_load_fault(uv_job job, int q, int part, int skip, output bit fired);
  longint unsigned lo[$];
  longint unsigned hi[$];
  int unsigned since;
  logic [1:0] resp = 2'(rand_range(2, 3));
  fresh_ring(job);
  load_ranges(job, part, lo, hi);
  foreach (lo[r]) u_mem.add_read_nth_range(AddrW'(lo[r]), AddrW'(hi[r]));
  u_mem.arm_read_nth(skip, resp);
  note($sformatf(
       "%s: queue %0d, %s after %0d reads", job.name, q, resp == 3 ? "DECERR" : "SLVERR", skip));
  since = cycle;
  submit(job, q);
  done_expected[q]++;
  wait_done(q, done_expected[q]);
  fired = !u_mem.nth_armed;
  mem_fault_clear();
  if (!fired) note($sformatf("%s: fewer than %0d reads, no error given", job.name, skip + 1));
  check_completion(job, q, fired ? CodeBusError : CodeOk, 1'b0, fired ? ClientProfile : -1, since);
  if (fired) check_job_stop(job, since);
endtask

// Error on each read of the table in turn, then on each read of the residues.
// The reads are counted in a clean run of the same job, and every faulted run
// is followed by the job run clean, which counts them again, and by an
// unpacked job.
task automatic test_packed_load_bus_error();
  string part_names[2] = '{"table", "residue"};
  int lengths[$];
  uv_job job;
  uv_job other;
  int first;
  test_start();
  set_spill(0);
  load_lengths(lengths);
  job = packed_job("packed, clean before the load faults", lengths);
  add_packed_database(job, 10, 150);
  prepare_packed(job, 1);
  if (job.queries.size() > 1 && $urandom_range(1))
    table_across_page(job, rand_range(1, job.queries.size() - 1));
  first = ar_log.size();
  run_packed_job(job, 0);
  check_table_first(job, first);

  for (int part = LoadTable; part <= LoadResidues; part++) begin
    int reads = load_reads(job, part, first);
    int fired_runs = 0;
    note($sformatf("%s: %0d %s reads", job.name, reads, part_names[part]));
    check(reads > 0, $sformatf("%s: no %s read", job.name, part_names[part]));
    for (int skip = 0; skip < reads; skip++) begin
      int q = skip % NumQueues;
      bit fired;
      job.name = $sformatf("packed, error on %s read %0d", part_names[part], skip);
      run_load_fault(job, q, part, skip, fired);
      fired_runs += fired;

      // The block goes on with the packed job and an unpacked one
      job.name = $sformatf("packed, clean after %s read %0d", part_names[part], skip);
      fresh_ring(job);
      first = ar_log.size();
      run_packed_job(job, q);
      check_table_first(job, first);
      reads = load_reads(job, part, first);
      error_job($sformatf("unpacked after %s read %0d", part_names[part], skip), other);
      prepare(other, 1);
      run_job(other, q);
    end
    note($sformatf("%s reads: errors given in %0d runs", part_names[part], fired_runs));
    check(fired_runs > 0, $sformatf("no %s read took its error", part_names[part]));
  end
  check_done_exact("packed load faults");
endtask

// Waits from submission until a read of the part has been outstanding in
// target earlier cycles and is outstanding in this one. A load that ends
// first (1,000 cycles with none outstanding) returns at once, with outstanding
// clear.
task automatic wait_load(uv_job job, int part, int first, int unsigned target,
                         output bit outstanding);
  int unsigned start = cycle;
  int unsigned counted = 0;
  int unsigned quiet = 0;
  bit seen = 1'b0;
  forever begin
    @(posedge clk);
    #0.1;
    outstanding = load_outstanding(job, part, first);
    if (outstanding && counted == target) break;
    if (outstanding) counted++;
    seen |= outstanding;
    quiet = outstanding ? 0 : quiet + seen;
    if (quiet >= 1000 || cycle - start > 200_000) break;
  end
endtask

// Abort once the job's table or residue reads have been outstanding for a
// number of cycles drawn below the load cycles of the clean run before it
task automatic abort_in_load(uv_job job, int q, int unsigned target, inout int in_load);
  int unsigned since = cycle;
  int unsigned abort_cycle;
  int first = ar_log.size();
  int distance = 0;
  bit outstanding;
  note($sformatf("%s: queue %0d, abort after %0d load cycles", job.name, q, target));
  submit(job, q);
  done_expected[q]++;
  wait_load(job, LoadEither, first, target, outstanding);
  abort(q);
  abort_cycle = host.last_access_cycle;
  outstanding = load_outstanding(job, LoadEither, first, abort_cycle);
  note($sformatf(
       "%s: abort in cycle %0d with %0sload read outstanding",
       job.name,
       abort_cycle,
       outstanding ? "a " : "no "
       ));
  in_load += outstanding;
  wait_done(q, done_expected[q]);
  if (aw_valid_cycle.exists(job.ring_addr))
    distance = int'(aw_valid_cycle[job.ring_addr]) - int'(abort_cycle);
  check(distance >= AbortWindow, $sformatf(
        "%s: completion entry within %0d cycles of the abort", job.name, AbortWindow));
  check_completion(job, q, CodeAborted, 1'b0, -1, since);
  check_job_stop(job, since);
endtask

// Each round draws a read latency maximum of 20 to 200 cycles and runs a clean
// packed job, which is also the packed job after the previous round's abort
// on the same queue, then a job of the same query lengths aborted in its load
task automatic test_packed_load_abort();
  int rounds = 6;
  int in_load = 0;
  int queue = 0;
  test_start();
  set_spill(0);
  for (int round = 0; round <= rounds; round++) begin
    int lengths[$];
    int first;
    int busy;
    uv_job job;
    mem_configure(rand_range(20, 200), 40, 1'b1);
    load_lengths(lengths);
    job = packed_job($sformatf("packed, clean, round %0d", round), lengths);
    add_packed_database(job, 10, 150);
    prepare_packed(job, 1);
    first = ar_log.size();
    run_packed_job(job, queue);
    check_table_first(job, first);
    if (round == rounds) break;

    busy = load_cycles(job, first);
    check(busy > 0, $sformatf("%s: no load read", job.name));
    queue = round % NumQueues;
    job   = packed_job($sformatf("packed, aborted in its load, round %0d", round), lengths);
    for (int k = 0; k < 40; k++) void'(job.add_random_sequence(rand_range(100, 300)));
    add_packed_database(job, 0, 1);
    prepare_packed(job, 1);
    abort_in_load(job, queue, rand_range(0, busy > 1 ? busy - 1 : 0), in_load);
  end
  note($sformatf("%0d of %0d aborts with a load read outstanding", in_load, rounds));
  check(in_load > 0, "packed load abort: no abort with a load read outstanding");
  mem_configure(200, 40, 1'b1);
  check_done_exact("packed load aborts");
endtask

// Reset of block and memory in the middle of a packed job, twice in its pass
// and twice in its load, the first time with a table read outstanding and the
// second with a residue read outstanding. Each reset is followed by an access
// whose setup phase is in the first cycle after rst_ni rises (a read of ID,
// then a write of SCR_HI, in turn), then by a packed job from scratch.
task automatic test_packed_reset();
  uv_job job;
  test_start();
  set_spill(0);
  for (int round = 0; round < 4; round++) begin
    int unsigned since;
    int first;
    bit seen;
    bit err;
    logic [31:0] data;
    bit in_load = round >= 2;
    job = packed_long_job(
        $sformatf("packed, reset in its %s, round %0d", in_load ? "load" : "pass", round));
    note(packed_summary(job));
    since = cycle;
    first = ar_log.size();
    submit(job, (round + 1) % NumQueues);
    if (in_load) begin
      int part = round == 2 ? LoadTable : LoadResidues;
      wait_load(job, part, first, rand_range(0, part == LoadTable ? 60 : 300), seen);
      check(seen, $sformatf(
            "%s: no %s read outstanding at the reset",
            job.name,
            part == LoadTable ? "table" : "residue"
            ));
    end else begin
      wait_pass(job.name, since, seen);
      repeat (rand_range(200, 2000)) @(posedge clk);
    end
    note($sformatf(
         "%s: reset with %0d reads and %0d writes outstanding",
         job.name,
         reads_outstanding,
         writes_outstanding
         ));
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (round % 2 == 0) begin
      host.transfer(1'b0, 12'(RegId), '0, 4'h0, data, err);
      check(!err && data == apb_id_value(), $sformatf(
            "first read after reset: ID %h PSLVERR %0d", data, err));
    end else begin
      host.transfer(1'b1, 12'(RegScrHi), 32'h0000_BEEF, 4'hF, data, err);
      check(!err, "first write after reset: PSLVERR");
    end
    check(!host.abandoned && host.last_waits == ApbWaitStates + ResetReleaseWaits, $sformatf(
          "first access after reset: %0d wait states, expected %0d%s",
          host.last_waits,
          ApbWaitStates + ResetReleaseWaits,
          host.abandoned ? ", abandoned" : ""
          ));
    if (round % 2 == 1) begin
      reg_read(RegScrHi, data);
      check(data == 32'h0000_BEEF, $sformatf("SCR_HI %h after the write in the first cycle", data));
      reg_write(RegScrHi, 32'h0);
    end
    check_reset_values();
    for (int q = 0; q < NumQueues; q++) done_expected[q] = 0;

    test_start();
    set_spill(0);
    job = packed_job($sformatf("packed, after reset %0d", round),
                     '{PackedGroupSize, 2, PackedGroupSize - 1});
    add_packed_database(job, 20, 200);
    prepare_packed(job, 1);
    run_packed_job(job, 0);
  end
endtask

// Efficiency of eight queries of exactly G residues against sequences of one
// length, read and write latency random up to 200 cycles. The full runs set
// +throughput_length and +throughput_count (2,000 sequences), and
// +throughput_both for both strands. The reduced run takes fewer sequences and
// is kept out of make test as a known failure. Each length runs
// with a typical threshold and with threshold 1, where nearly every result is
// a hit. Every row of the pass is a query row, so the figure per active row is
// CELLS / BUSY over the summed query lengths, over the whole job.
task automatic test_packed_throughput();
  int lengths[$];
  int length;
  int count;
  int group_lengths[PackedGroups];
  bit full = $value$plusargs("throughput_count=%d", count);
  bit both_strands = $test$plusargs("throughput_both");
  int strands = both_strands ? 2 : 1;
  string build_name = Nucleotide ? "nucleotide" : "protein";
  string strand_name = both_strands ? ", both strands" : "";
  check(Nucleotide || !both_strands,
        "packed throughput: the protein build scores the forward strand only");
  if ($value$plusargs("throughput_length=%d", length)) lengths.push_back(length);
  else lengths = '{100, 400, 1000};
  max_cycles = 400_000_000;
  test_start();
  set_spill(0);
  mem_configure(200, 200, 1'b0);
  foreach (group_lengths[k]) group_lengths[k] = PackedGroupSize;
  foreach (lengths[k]) begin
    for (int every_hit = 0; every_hit < 2; every_hit++) begin
      int seqs = full ? count : (Nucleotide ? 36_000 : 20_000) / strands / lengths[k];
      int rows = 0;
      int copy_every = 16;
      real rate;
      longint unsigned busy;
      longint unsigned cells;
      longint unsigned advances;
      logic [31:0] stall_in;
      logic [31:0] stall_out;
      logic [31:0] setup;
      logic [31:0] results;
      logic [31:0] hits;
      string threshold_name = every_hit ? "threshold 1" : "typical threshold";
      uv_job job = packed_job(
          $sformatf(
              "packed throughput%s, %s, length %0d", strand_name, threshold_name, lengths[k]
          ),
          group_lengths
      );
      job.rev = both_strands;
      foreach (job.queries[q]) begin
        if (every_hit) job.queries[q].threshold = 1;
        rows += job.queries[q].residues.size();
      end
      // Every 16th sequence holds a copy of one query, every other copy
      // reversed on both strands, so the typical threshold gives hits too
      for (int s = 0; s < seqs; s++) begin
        if (s % copy_every == 0 && lengths[k] >= PackedGroupSize) begin
          int q = (s / copy_every) % PackedGroups;
          int lead = rand_range(0, lengths[k] - PackedGroupSize);
          uv_sequence seq = job.add_packed_copy(
              q, lead, 0, PackedGroupSize, lengths[k] - PackedGroupSize - lead
          );
          if (both_strands && (s / copy_every) % 2 == 1) reverse_complement(seq);
        end else void'(job.add_random_sequence(lengths[k]));
      end
      prepare_packed(job, 1);
      if (both_strands) check_strand_hits(job);
      run_packed_job(job, 0, strands * 8 * seqs * lengths[k] + 400_000);
      read_counter64(RegPerfBusy, busy);
      read_counter64(RegPerfCells, cells);
      read_counter64(RegPerfAdv, advances);
      reg_read(RegPerfStallIn, stall_in);
      reg_read(RegPerfStallOut, stall_out);
      reg_read(RegPerfSetup, setup);
      reg_read(RegPerfSeqs, results);
      reg_read(RegPerfHits, hits);
      check(hits == uv_model_num_hits(job.model), $sformatf(
            "%s: HITS %0d, expected %0d", job.name, hits, uv_model_num_hits(job.model)));
      rate = busy ? real'(cells) / real'(busy) : 0.0;
      $display(
          "throughput packed %s%s, %s: %0d queries of %0d, %0d sequences of length %0d, BUSY %0d, ADV %0d, STALL_IN %0d, STALL_OUT %0d, SETUP %0d, CELLS %0d, SEQS %0d, HITS %0d, %0.3f per active row (target 0.92)",
          build_name, strand_name, threshold_name, job.queries.size(), PackedGroupSize, seqs,
          lengths[k], busy, advances, stall_in, stall_out, setup, cells, results, hits,
          rate / rows);
      check(rate >= 0.92 * rows, $sformatf(
            "%s: %0.3f cell updates per cycle and active row, below 0.92", job.name, rate / rows));
    end
  end
endtask

`UV_TB_TEST(packed_full)
`UV_TB_TEST(packed_lengths)
`UV_TB_TEST(packed_single)
`UV_TB_TEST(packed_group_end)
`UV_TB_TEST(packed_short_run)
`UV_TB_TEST(packed_ties)
`UV_TB_TEST(packed_strands)
`UV_TB_TEST(packed_traceback_hits)
`UV_TB_TEST(packed_traceback_list)
`UV_TB_TEST(packed_traceback_errors)
`UV_TB_TEST(packed_mixed)
`UV_TB_TEST(packed_errors)
`UV_TB_TEST(packed_abort)
`UV_TB_TEST(packed_bus_error)
`UV_TB_TEST(packed_reset)
`UV_TB_TEST(packed_load_bus_error)
`UV_TB_TEST(packed_load_abort)
`UV_TB_TEST(packed_throughput)
