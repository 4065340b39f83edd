// The protein search use case of the requirements at its full size

localparam int UseCaseQuery = 300;
localparam int UseCaseSequences = 3000;
localparam int UseCaseThreshold = 300;

// Stretch of the query with substitutions and a few short gaps, inside random
// residues up to the given length
function automatic uv_sequence near_copy(uv_job job, int len, int from, int count, int change_pct);
  byte unsigned residues[$];
  int lead = rand_range(0, len - count);
  for (int k = 0; k < lead; k++) residues.push_back(job.random_residue());
  push_gapped_stretch(job, residues, from, count, change_pct);
  while (residues.size() < len) residues.push_back(job.random_residue());
  return job.add_sequence(residues);
endfunction

// One job of a 300-residue query against 3,000 sequences of 50 to 600
// residues in one segment. About one sequence in ten holds a near-copy of the
// query or of a stretch of it, and one in a hundred a copy of the whole query
// that saturates. A gap in a near-copy can make its sequence a few residues
// longer than 600. Random sequences score up to about 280 with this matrix, so
// the threshold of 300 passes a few hundred hits, nearly all of them planted.
// With +usecase_traceback the job also traces the top-64 list.
task automatic test_usecase();
  uv_job job;
  bit traced = $test$plusargs("usecase_traceback");
  int planted = 0;
  longint unsigned columns = 0;
  longint unsigned busy;
  longint unsigned cells;
  logic [31:0] seqs;
  int unsigned since;
  int unsigned timeout;
  max_cycles = 200_000_000;
  if (Nucleotide) begin
    check(0, "usecase: the protein use case runs in the protein build only");
    return;
  end
  test_start();

  job = new_job(traced ? "protein use case, list traced" : "protein use case");
  job.blosum_like_matrix();
  job.random_query(UseCaseQuery);
  job.threshold = UseCaseThreshold;
  for (int k = 0; k < UseCaseSequences; k++) begin
    int len = rand_range(50, 600);
    int pick = $urandom_range(99);
    if (pick == 0) begin
      len = rand_range(UseCaseQuery, 600);
      void'(near_copy(job, len, 0, UseCaseQuery, rand_range(0, 10)));
      planted++;
    end else if (pick < 10) begin
      int count = rand_range(10, len < UseCaseQuery ? len : UseCaseQuery);
      void'(near_copy(job, len, rand_range(0, UseCaseQuery - count), count, rand_range(0, 30)));
      planted++;
    end else begin
      void'(job.add_random_sequence(len));
    end
  end
  foreach (job.seqs[k]) columns += job.seqs[k].len;

  if (traced) prepare_traced(job, 2);
  else prepare(job, 1);
  set_spill(spill_fit(job));
  if (traced) set_scratch(scratch_need(job));
  print_cover();
  note($sformatf(
       "%s: %0d sequences, %0d residues, %0d near-copies, query %0d, threshold %0d, %0d hits, %0d list entries, %0d saturated",
       job.name,
       job.seqs.size(),
       columns,
       planted,
       job.qlen,
       job.threshold,
       uv_model_num_hits(
           job.model
       ),
       uv_model_num_list(
           job.model
       ),
       cover_sat
       ));

  // The stimulus must show the use case's traits before the block runs it
  check(uv_model_num_hits(job.model) >= 100 && uv_model_num_hits(job.model) <= 1000, $sformatf(
        "%s: %0d hits, not a few hundred", job.name, uv_model_num_hits(job.model)));
  check(uv_model_num_list(job.model) == TopK && cover_list_full > 0, $sformatf(
        "%s: the top-64 list is not full", job.name));
  check(cover_sat > 0, $sformatf("%s: no saturated score", job.name));

  timeout = 3 * strips_of(job) * (int'(columns) + 4 * Pes) + 200_000;
  if (traced) timeout += 200_000 * TopK;
  since = cycle;
  reg_write(RegPerfCtrl, 32'h1);
  if (traced) run_traced_job(job, 0, timeout);
  else run_job(job, 0, CodeOk, 1'b0, -1, timeout);
  note($sformatf("%s: completed %0d cycles after submission", job.name, cycle - since));

  read_counter64(RegPerfBusy, busy);
  read_counter64(RegPerfCells, cells);
  reg_read(RegPerfSeqs, seqs);
  check(cells == columns * job.qlen, $sformatf(
        "%s: CELLS %0d, expected %0d", job.name, cells, columns * job.qlen));
  check(seqs == job.seqs.size(), $sformatf(
        "%s: SEQS %0d, expected %0d", job.name, seqs, job.seqs.size()));
  check_spill_traffic(job, since);
  check_spill_contents(job);
  note($sformatf(
       "%s: BUSY %0d, CELLS %0d, %0.1f cell updates per cycle",
       job.name,
       busy,
       cells,
       busy ? real'(cells) / real'(busy) : 0.0
       ));
endtask

`UV_TB_TEST(usecase)
