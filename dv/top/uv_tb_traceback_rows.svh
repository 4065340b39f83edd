// Traceback tests with a job on another queue after the engine has run

// Search job with its own query and matrix, so the array's rows must all be reloaded
function automatic uv_job other_search_job(string name);
  uv_job job = new_job(name);
  int seqs = Nucleotide ? rand_range(30, 40) : rand_range(60, 90);
  if (Nucleotide) begin
    job.fwd = 1;
    job.rev = $urandom_range(1);
    job.match = rand_range(2, 5);
    job.mismatch = -rand_range(2, 4);
    job.nscore = rand_range(-2, 0);
    job.random_query(rand_range(Pes / 2, Pes));
    job.threshold = rand_range(25, 45);
  end else begin
    job.alpha = rand_range(21, 32);
    job.blosum_like_matrix();
    job.random_query(Pes);
    job.threshold = rand_range(25, 50);
  end
  job.gap_open = rand_range(6, 12);
  job.gap_ext  = rand_range(1, 2);
  for (int k = 0; k < seqs; k++) begin
    if (k % 3 == 0) begin
      int from = rand_range(0, job.qlen / 2);
      void'(job.add_query_copy(
          rand_range(0, 60), from, rand_range(8, job.qlen - from), rand_range(0, 60)
      ));
    end else begin
      void'(job.add_random_sequence(rand_range(1, Nucleotide ? 400 : 300)));
    end
  end
  prepare(job, rand_range(1, 3));
  return job;
endfunction

// Waits for the work list read, the first read of the traceback engine after since
task automatic wait_traceback(string name, int unsigned since);
  bit tracing = 1'b0;
  while (!tracing && cycle - since < 2_000_000) begin
    @(posedge clk);
    foreach (ar_log[k]) if (ar_log[k].id == RdTraceback && ar_log[k].cycle >= since) tracing = 1'b1;
  end
  check(tracing, $sformatf("%s: no traceback read seen", name));
endtask

task automatic check_head(uv_job job);
  logic [31:0] head;
  reg_read(queue_reg(job.queue, RegSqHead), head);
  check(head == sq_tail[job.queue], $sformatf(
        "%s: SQ_HEAD %0d, expected %0d", job.name, head, sq_tail[job.queue]));
endtask

// A traced job, then a search with another query and matrix. In the first round
// the search waits in its queue and starts as soon as the traceback ends.
task automatic test_traceback_then_search();
  uv_job traced;
  uv_job search;
  logic [31:0] status;
  test_start();
  for (int round = 0; round < 2; round++) begin
    traced = traced_job(
        $sformatf(
            "traced before a search, round %0d", round
        ),
        Nucleotide ? 24 : 32,
        Nucleotide ? 400 : 300
    );
    prepare_traced(traced, round + 1);
    check(uv_model_num_hits(traced.model) >= 3, $sformatf(
          "%s: %0d hits, expected several", traced.name, uv_model_num_hits(traced.model)));
    set_scratch(scratch_need(traced));
    search = other_search_job($sformatf("search after a traceback, round %0d", round));
    note($sformatf(
         "%s: %0d sequences, query %0d, %0d hits",
         search.name,
         search.seqs.size(),
         search.qlen,
         uv_model_num_hits(
             search.model
         )
         ));
    if (round == 0) begin
      note($sformatf("%s: queue 0, %0d hits", traced.name, uv_model_num_hits(traced.model)));
      submit(traced, 0);
      done_expected[0]++;
      submit(search, 1);
      done_expected[1]++;
      wait_done(0, done_expected[0], 4_000_000);
      check_traced_ring(traced);
      check_head(traced);
      wait_done(1, done_expected[1]);
      reg_read(RegIrqStatus, status);
      irq_seen |= status[7:0];
      check(irq_seen[0] && irq_seen[1], $sformatf("round 0: IRQ_STATUS.DONE %b", irq_seen[1:0]));
      irq_seen[1:0] = 2'b00;
      check_ring_completion(search, CodeOk);
      check_head(search);
    end else begin
      run_traced_job(traced, 2);
      run_job(search, 3);
    end
  end
  note($sformatf("traceback cover: %s", trace_cover()));
  check_done_exact("traceback then search");
endtask

// Abort in mid-traceback, then a search on another queue that starts behind it
task automatic test_traceback_abort_search();
  uv_job job;
  uv_job search;
  logic [31:0] done;
  int unsigned since;
  test_start();
  job = traced_job("aborted while tracing", Nucleotide ? 40 : 48, Nucleotide ? 600 : 500);
  prepare_traced(job, 1);
  set_scratch(scratch_need(job));
  search = other_search_job("search after the abort");

  since  = cycle;
  note($sformatf("%s: queue 1, %0d hits", job.name, uv_model_num_hits(job.model)));
  submit(job, 1);
  done_expected[1]++;
  wait_traceback(job.name, since);
  repeat (rand_range(200, 2000)) @(posedge clk);
  reg_read(queue_reg(1, RegQDone), done);
  check(done == done_expected[1] - 1, $sformatf("%s: completed before the abort", job.name));
  submit(search, 2);
  done_expected[2]++;
  abort(1);

  wait_done(1, done_expected[1]);
  check_ring_completion(job, CodeAborted);
  check_err_info(job, CodeAborted);
  check_head(job);
  wait_done(2, done_expected[2]);
  check_ring_completion(search, CodeOk);
  check_head(search);

  // The aborted queue takes later jobs again
  job = traced_job("traced after the abort", 8, 150);
  prepare_traced(job, 1);
  set_scratch(scratch_need(job));
  run_traced_job(job, 1);
  check_done_exact("abort while tracing");
endtask

// SLVERR, then DECERR, on a read of the traceback engine while it works. Reads
// of that ID come from the engine alone, so ERR_INFO must name it.
task automatic test_traceback_bus_error();
  uv_job job;
  uv_job search;
  int unsigned since;
  int unsigned injected;
  logic [31:0] done;
  test_start();
  for (int variant = 0; variant < 2; variant++) begin
    job = traced_job(
        $sformatf(
            "%s while tracing", variant ? "DECERR" : "SLVERR"
        ),
        Nucleotide ? 30 : 40,
        Nucleotide ? 500 : 400
    );
    prepare_traced(job, 1);
    set_scratch(scratch_need(job));
    since = cycle;
    note($sformatf("%s: queue 0, %0d hits", job.name, uv_model_num_hits(job.model)));
    submit(job, 0);
    done_expected[0]++;
    wait_traceback(job.name, since);
    repeat (rand_range(100, 1500)) @(posedge clk);
    reg_read(queue_reg(0, RegQDone), done);
    check(done == done_expected[0] - 1, $sformatf("%s: completed before the error", job.name));
    injected = cycle;
    u_mem.add_error_id(1'b0, RdTraceback, $urandom_range(3), variant ? 2'b11 : 2'b10);
    wait_done(0, done_expected[0], 4_000_000);
    check(!u_mem.rd_err_id.exists(RdTraceback), $sformatf(
          "%s: the engine made no read after cycle %0d", job.name, injected));
    check_ring_completion(job, CodeBusError);
    check_err_info(job, CodeBusError, ClientTbRead);
    check_head(job);
    mem_fault_clear();

    search = other_search_job($sformatf("search after the %s", variant ? "DECERR" : "SLVERR"));
    run_job(search, 1 + variant);
  end
  check_done_exact("bus error while tracing");
endtask

// Sequence of the query with a deletion of shift residues after row lead and an
// insertion of as many rows later, so the path runs shift diagonals off for span rows
function automatic uv_sequence add_shifted_copy(uv_job job, int lead, int shift, int span);
  byte unsigned residues[$];
  byte unsigned packed_residues[];
  for (int k = 0; k < lead; k++) residues.push_back(job.query[k]);
  repeat (shift) residues.push_back(job.random_residue());
  for (int k = lead; k < lead + span; k++) residues.push_back(job.query[k]);
  for (int k = lead + span + shift; k < job.qlen; k++) residues.push_back(job.query[k]);
  packed_residues = new[residues.size()];
  foreach (residues[k]) packed_residues[k] = residues[k];
  return job.add_sequence(packed_residues);
endfunction

// Banded passes over several strips of 32 rows, with every read at the memory's
// longest latency. Copies of the whole query keep their path inside the band,
// shifted copies leave it.
task automatic test_traceback_band_latency();
  uv_job job;
  int long_pairs = 0;
  int bands_before;
  test_start();
  u_mem.set_read_latency(200, 200);
  job = new_job("band strips at 200 cycles");
  if (Nucleotide) begin
    job.match = 5;
    job.mismatch = -4;
    job.nscore = -2;
    job.random_query(rand_range(150, 200));
  end else begin
    job.blosum_like_matrix();
    for (int q = 0; q < 32; q++) job.set_score(q, q, rand_range(8, 12));
    job.random_query(Pes);
  end
  job.gap_open = rand_range(4, 8);
  job.gap_ext  = 1;
  for (int k = 0; k < 4; k++)
    void'(gapped_copy(job, rand_range(0, 40), rand_range(0, 40), rand_range(0, 10)));
  for (int k = 0; k < 2; k++)
    void'(job.add_query_copy(rand_range(0, 30), 0, job.qlen, rand_range(0, 30)));
  for (int k = 0; k < 3; k++)
    void'(add_shifted_copy(job, rand_range(10, 30), rand_range(20, 28), 40));
  for (int k = 0; k < 4; k++) void'(job.add_random_sequence(rand_range(20, 200)));
  job.threshold = Nucleotide ? 150 : 200;
  prepare_traced(job, 1);
  set_scratch(scratch_need(job));
  for (int k = 0; k < uv_model_num_results(job.model); k++) begin
    if (job.result_is_hit(k)) begin
      expected_t x = model_header(job, k);
      if (!x.band && !x.limit && x.end_row - x.start_row + 1 > 64) long_pairs++;
    end
  end
  check(long_pairs > 0, "band strips: no traced pair spans more than two strips inside the band");
  bands_before = uv_trace_check::bands;
  run_traced_job(job, 0, 8_000_000);
  note($sformatf(
       "traceback cover: %s, %0d pairs over more than two strips", trace_cover(), long_pairs));
  check(uv_trace_check::bands > bands_before, "band strips: no pair leaves the band");
  check_done_exact("band strips at 200 cycles");
endtask

`UV_TB_TEST(traceback_then_search)
`UV_TB_TEST(traceback_abort_search)
`UV_TB_TEST(traceback_bus_error)
`UV_TB_TEST(traceback_band_latency)
