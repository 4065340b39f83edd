// Tests at the sizes of the design review's failing cases

localparam int ManyHits = 320;
localparam int ManyHitsMaxSequences = 1000;

// Short sequences, three in four of them copies of the query or of a stretch
// of it, added in groups of 20 until the model gives at least 320 hits. In the
// nucleotide build both strands are scored and a quarter of the copies are
// reverse complements.
function automatic uv_job many_hits_job(string name);
  uv_job job = new_job(name);
  int hits = 0;
  if (Nucleotide) begin
    job.rev = 1;
    job.match = 6;
    job.mismatch = -4;
    job.nscore = -1;
    job.random_query(rand_range(48, 64));
    job.threshold = 60;
  end else begin
    job.blosum_like_matrix();
    for (int q = 0; q < 32; q++) job.set_score(q, q, rand_range(8, 12));
    job.random_query(rand_range(48, 64));
    job.threshold = 45;
  end
  job.gap_open = rand_range(5, 11);
  job.gap_ext  = rand_range(1, 2);

  while (hits < ManyHits && job.seqs.size() < ManyHitsMaxSequences) begin
    for (int k = 0; k < 20; k++) begin
      uv_sequence seq;
      case (k % 4)
        0, 2: seq = gapped_copy(job, rand_range(0, 20), rand_range(0, 20), rand_range(0, 15));
        1: begin
          int from = rand_range(0, job.qlen - 16);
          seq = job.add_query_copy(rand_range(0, 20), from, rand_range(16, job.qlen - from),
                                   rand_range(0, 20));
        end
        default: seq = job.add_random_sequence(rand_range(1, 80));
      endcase
      if (Nucleotide && k % 4 != 3 && $urandom_range(3) == 0) reverse_complement(seq);
    end
    job.run_model();
    hits = uv_model_num_hits(job.model);
  end
  return job;
endfunction

// One TB_SEL 1 job of at least 320 hits under the usual memory latency,
// reordering and backpressure, then a traced job on another queue
task automatic test_traceback_many();
  uv_job job;
  uv_job other;
  int hits;
  int headers_before;
  int unsigned since;
  longint unsigned busy_cycles;
  logic [31:0] tb_cycles;
  logic [31:0] hit_count;
  test_start();
  max_cycles = 4_000_000;

  job = many_hits_job("several hundred hits traced");
  prepare_traced(job, 1, 2);
  hits = uv_model_num_hits(job.model);
  check(hits >= ManyHits, $sformatf(
        "%s: %0d hits from %0d sequences, expected at least %0d",
        job.name,
        hits,
        job.seqs.size(),
        ManyHits
        ));
  set_scratch(scratch_need(job));

  // Every hit traced
  reg_write(RegPerfCtrl, 32'h1);
  headers_before = uv_trace_check::headers;
  since = cycle;
  run_traced_job(job, 1, 3_000_000);
  check(uv_trace_check::headers - headers_before == hits, $sformatf(
        "%s: %0d transcripts checked, expected one for each of %0d hits",
        job.name,
        uv_trace_check::headers - headers_before,
        hits
        ));
  read_counter64(RegPerfBusy, busy_cycles);
  reg_read(RegPerfTb, tb_cycles);
  reg_read(RegPerfHits, hit_count);
  check(hit_count == hits, $sformatf("%s: HITS counter %0d, expected %0d", job.name, hit_count, hits
        ));
  note($sformatf(
       "%s: %0d sequences, query %0d, %0d hits traced in %0d cycles from submission to the check, BUSY %0d, TB %0d",
       job.name,
       job.seqs.size(),
       job.qlen,
       hits,
       cycle - since,
       busy_cycles,
       tb_cycles
       ));

  // Next job on another queue
  other = traced_job("traced job after several hundred", 8, 120);
  prepare_traced(other, 1);
  set_scratch(scratch_need(other));
  run_traced_job(other, 2);

  note($sformatf("traceback cover: %s", trace_cover()));
  check(uv_trace_check::gapped > 0, "no gapped transcript");
  if (Nucleotide) check(uv_trace_check::reverse > 0, "no reverse-strand transcript");
  check_done_exact("several hundred hits traced");
endtask

`UV_TB_TEST(traceback_many)
