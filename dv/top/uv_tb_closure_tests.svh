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
  // Whether a response overtakes depends on the engine's timing, so such a
  // job runs again, up to three times, until one has.
  u_mem.set_write_latency(1, 4000);
  for (int round = 0; round < 3 && u_mem.b_overtakes == overtakes_before; round++) begin
    job =
        traced_job($sformatf("long pairs under slower write responses, round %0d", round), 0, 120);
    for (int k = 0; k < long_pairs; k++)
    void'(gapped_copy(job, rand_range(450, 700), rand_range(0, 40), 6));
    prepare_traced(job, 1);
    check(uv_model_num_hits(job.model) >= long_pairs, $sformatf(
          "%s: %0d hits, expected at least %0d", job.name, uv_model_num_hits(job.model), long_pairs
          ));
    set_scratch(scratch_need(job));
    run_traced_job(job, 2);
  end

  note($sformatf(
       "write order: %0d write responses overtook an older write of another ID",
       u_mem.b_overtakes - overtakes_before
       ));
  check(u_mem.b_overtakes > overtakes_before,
        "write order: no write response overtook an older one, the stimulus missed its purpose");
  check_done_exact("write order");
endtask

`UV_TB_TEST(write_order)

// Address carries

// The query, a sequence, the ring and the spill area each straddle a boundary
// of the address space, so every address counter carries across it while it
// walks them. All four boundaries are multiples of 64 MB.
localparam longint unsigned CarryBase = 48'h7341_0000_0000;
localparam longint unsigned CarrySegment = CarryBase + 48'h1000_0000;
localparam longint unsigned CarryRing = CarryBase + 48'h2000_0000;
localparam longint unsigned CarrySpill = CarryBase + 48'h4000_0000;
localparam longint unsigned CarrySpillOffset = 48'h4_0000;

function automatic longint unsigned data_bytes_of(uv_job job, int len);
  return Nucleotide ? (longint'(len) + 1) / 2 : longint'(len);
endfunction

// Moves segment s and its records to the given address
function automatic void move_segment(uv_job job, int s, longint unsigned to);
  longint unsigned from = job.seg_addr[s];
  foreach (job.seqs[k])
  if (job.seqs[k].addr >= from && job.seqs[k].addr < from + job.seg_bytes[s])
    job.seqs[k].addr = to + (job.seqs[k].addr - from);
  job.seg_addr[s] = to;
endfunction

function automatic bit straddles(longint unsigned first, longint unsigned last,
                                 longint unsigned boundary);
  return first < boundary && last > boundary;
endfunction

task automatic test_address_carry();
  uv_job job;
  uv_sequence copy;
  longint unsigned offset;
  int across;
  test_start();

  // Query, database and ring, one strip
  job = new_job("query, sequence and ring across address boundaries");
  if (Nucleotide) begin
    job.rev = 1;
    job.random_query(rand_range(Pes / 2, Pes));
  end else begin
    job.blosum_like_matrix();
    job.random_query(Pes);
  end
  job.threshold = 40;
  for (int k = 0; k < 30; k++) begin
    if (k == 15) copy = job.add_query_copy(rand_range(200, 600), 0, job.qlen, rand_range(200, 600));
    else void'(job.add_random_sequence(rand_range(50, 800)));
  end
  job.place(alloc, 1, -1);

  // The query copy has its residues on both sides of the segment boundary,
  // and the ring its slot 0 below the ring boundary and the records above
  job.query_addr = CarryBase - 16 * ((data_bytes_of(job, job.qlen) + 31) / 32);
  offset = copy.addr - job.seg_addr[0] + 16 + 16 * (data_bytes_of(job, copy.len) / 32);
  move_segment(job, 0, CarrySegment - offset);
  job.ring_addr = CarryRing - SlotBytes;
  job.run_model();
  model_invariants(job);
  job.build_image();
  check(straddles(job.query_addr, job.query_addr + data_bytes_of(job, job.qlen), CarryBase
        ) && straddles(copy.addr + 16, copy.addr + 16 + data_bytes_of(job, copy.len), CarrySegment
        ) && job.ring_size >= 2 && uv_model_num_hits(job.model) >= 1,
        "address carry: the query, the sequence or the ring does not straddle its boundary");
  run_job(job, 0);

  // Spill area across a boundary of the address space and, from its base, of
  // 256 KB. The protein build reaches that offset with a long database, the
  // nucleotide build with the reverse half of an area of 2 x 252 KB.
  job = new_job("spill area across address boundaries");
  if (Nucleotide) begin
    job.rev = 1;
    job.random_query(Pes + rand_range(1, 64));
  end else begin
    job.blosum_like_matrix();
    job.random_query(Pes + rand_range(1, Pes / 2));
  end
  job.threshold = 40;
  // The first region, of 2,100 residues, is longer than the 8 KB below the
  // boundary and than the 4 KB between the reverse half and the offset boundary
  begin
    int lead = rand_range(100, 500);
    void'(job.add_query_copy(lead, 0, job.qlen, 2100 - job.qlen - lead));
  end
  if (Nucleotide) begin
    for (int k = 0; k < 20; k++) void'(job.add_random_sequence(rand_range(300, 1500)));
  end else begin
    while (spill_need(
        job
    ) < 300 * 1024) begin
      if ($urandom_range(9) == 0)
        void'(job.add_query_copy(rand_range(0, 400), 0, job.qlen, rand_range(0, 400)));
      else void'(job.add_random_sequence(rand_range(600, 1400)));
      // A region that ends exactly at the offset boundary straddles nothing
      if (spill_need(job) == CarrySpillOffset) void'(job.seqs.pop_back());
    end
  end
  prepare(job, 2);
  spill_base = CarrySpill - 48'h2000;
  spill_size = Nucleotide ? 2 * (CarrySpillOffset - 48'h1000) : spill_fit(job) + 48'h1000;
  reg_write(RegSpillLo, spill_base[31:0]);
  reg_write(RegSpillHi, 32'(spill_base[47:32]));
  reg_write(RegSpillSize, 32'(spill_size));

  across = 0;
  foreach (job.seqs[k]) begin
    for (int strand = 0; strand < 1 + job.rev; strand++) begin
      longint unsigned first = region_addr(job, k, strand);
      longint unsigned last = first + region_bytes(job.seqs[k].len);
      if (straddles(first, last, CarrySpill)) across |= 1;
      if (straddles(first - spill_base, last - spill_base, CarrySpillOffset)) across |= 2;
    end
  end
  check(across == 3 && spill_fit(job) <= spill_size, $sformatf(
        "address carry: regions across the address boundary %0d, across the offset %0d, need %0d of %0d bytes",
        across & 1,
        across >> 1,
        spill_fit(
            job
        ),
        spill_size
        ));
  run_strips_job(job, 1);
  check_done_exact("address carry");
endtask

`UV_TB_TEST(address_carry)
