// Tests for corners that the other tests leave out

// Traced pairs with sequences past 512 residues, so the engine writes its
// scratch area while record writes are in flight. Write responses take up to
// 1,500 cycles and the memory picks among IDs at random, so a younger write
// of one ID can get its response before an older one of another ID.
task automatic test_write_order();
  uv_job job;
  int unsigned overtakes_before;
  int long_pairs = Nucleotide ? 5 : 8;
  test_start();
  u_mem.set_write_latency(1, 1500);
  overtakes_before = u_mem.b_overtakes;

  job = traced_job("traced pairs under slow write responses", 3, 120);
  for (int k = 0; k < 4; k++) void'(gapped_copy(job, rand_range(450, 700), rand_range(0, 40), 6));
  prepare_traced(job, 1);
  check(uv_model_num_hits(job.model) >= 4, $sformatf(
        "%s: %0d hits, expected at least 4", job.name, uv_model_num_hits(job.model)));
  set_scratch(scratch_need(job));
  run_traced_job(job, 1);

  // More long pairs under slower responses, so the first scratch writes of a
  // pair often start while the records of the pair before still wait for
  // theirs. The nucleotide build takes fewer, because its pairs run longer.
  u_mem.set_write_latency(1, 4000);
  job = traced_job("long pairs under slower write responses", 0, 120);
  for (int k = 0; k < long_pairs; k++)
    void'(gapped_copy(job, rand_range(450, 700), rand_range(0, 40), 6));
  prepare_traced(job, 1);
  check(uv_model_num_hits(job.model) >= long_pairs, $sformatf(
        "%s: %0d hits, expected at least %0d", job.name, uv_model_num_hits(job.model), long_pairs));
  set_scratch(scratch_need(job));
  run_traced_job(job, 2);

  note($sformatf(
       "write order: %0d write responses overtook an older write of another ID",
       u_mem.b_overtakes - overtakes_before
       ));
  check(u_mem.b_overtakes > overtakes_before,
        "write order: no write response overtook an older one, the stimulus missed its purpose");
  check_done_exact("write order");
endtask

`UV_TB_TEST(write_order)
