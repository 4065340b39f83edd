// Every completion code on every queue, and bus errors on every client

typedef struct {
  string name;
  bit write;
  int id;
  int client;
} bus_client_t;

// Job that makes the client issue a burst: strips for the refill and spill
// clients, a traceback with a long traced sequence for the engine's clients
function automatic uv_job bus_client_job(bus_client_t target, int resp);
  string name = $sformatf("%s on %s", resp == 3 ? "DECERR" : "SLVERR", target.name);
  bit strips = (!target.write && target.id == RdRefill) || (target.write && target.id == WrSpill);
  bit traced = (!target.write && target.id == RdTraceback) || (target.write && target.id == WrScratch);
  uv_job job;
  if (traced) begin
    job = traced_job(name, 6, 150);
    void'(gapped_copy(job, 2500, 10, 5));
    prepare_traced(job, 1);
    return job;
  end
  job = new_job(name);
  if (!Nucleotide) job.blosum_like_matrix();
  job.random_query(strips ? Pes + rand_range(1, 64) : rand_range(Pes / 2, Pes));
  job.threshold = 20;
  for (int k = 0; k < 10; k++) begin
    if (k % 3 == 0) void'(job.add_query_copy(rand_range(0, 30), 0, job.qlen, rand_range(0, 30)));
    else void'(job.add_random_sequence(rand_range(1, 300)));
  end
  prepare(job, 2);
  return job;
endfunction

// The first burst of the client's ID in each job gets the error. Errors on
// residues can be reported by either stream client or the header reader, so
// their client is not checked.
task automatic test_bus_error_clients();
  bus_client_t targets[] = '{
      '{"descriptor reads", 1'b0, RdCmd, ClientCommand},
      '{"profile reads", 1'b0, RdProfile, ClientProfile},
      '{"header reads", 1'b0, RdStreamHd, ClientStreamHeaders},
      '{"stream A reads", 1'b0, RdStreamA, -1},
      '{"stream B reads", 1'b0, RdStreamB, -1},
      '{"refill reads", 1'b0, RdRefill, ClientRefill},
      '{"traceback reads", 1'b0, RdTraceback, ClientTbRead},
      '{"spill writes", 1'b1, WrSpill, ClientSpill},
      '{"scratch writes", 1'b1, WrScratch, ClientTbWrite},
      '{"record writes", 1'b1, WrResult, ClientResult}
  };
  test_start();
  foreach (targets[t]) begin
    for (int resp = 2; resp <= 3; resp++) begin
      uv_job job = bus_client_job(targets[t], resp);
      int q = (2 * t + resp) % NumQueues;
      bit descriptor = !targets[t].write && targets[t].id == RdCmd;
      set_spill(spill_fit(job));
      if (job.tb_sel != 0) set_scratch(scratch_need(job));
      u_mem.add_error_id(targets[t].write, targets[t].id, 0, 2'(resp));
      run_job(job, q, CodeBusError, descriptor, targets[t].client, 4_000_000);
      check(!u_mem.rd_err_id.exists(targets[t].id) && !u_mem.wr_err_id.exists(targets[t].id),
            $sformatf("%s: no burst of ID %0d took the error", job.name, targets[t].id));
      mem_fault_clear();
      if (descriptor) resume(q);
    end
  end
  check_done_exact("bus errors on every client");
endtask

// Each code on each queue, in a job of its own
task automatic test_completion_codes();
  int codes[] = '{
      CodeOk,
      CodeBadDescriptor,
      CodeBadLength,
      CodeInvalidResidue,
      CodeBusError,
      CodeSpillOverflow,
      CodeRingOverflow,
      CodeAborted
  };
  test_start();
  for (int q = 0; q < NumQueues; q++) begin
    foreach (codes[c]) begin
      uv_job job;
      int client = -1;
      error_job($sformatf("code %0d on queue %0d", codes[c], q), job);
      if (codes[c] == CodeSpillOverflow) job.random_query(Pes + rand_range(1, 16));
      job.threshold = 1;
      prepare(job, 1);
      set_spill(codes[c] == CodeSpillOverflow ? 0 : 4096);
      case (codes[c])
        CodeBadDescriptor: job.tb_sel = 3;
        CodeBadLength: job.qlen = 0;
        CodeInvalidResidue:
        job.seqs[5].residues[0] = Nucleotide ? 8'(rand_range(5, 15)) : 8'(job.alpha);
        CodeBusError: begin
          u_mem.add_error_id(1'b0, RdProfile, 0, 2'(rand_range(2, 3)));
          client = ClientProfile;
        end
        CodeRingOverflow: begin
          check(job.expected_records() > 0, $sformatf("%s: no records expected", job.name));
          job.ring_size = job.expected_records();
        end
        default: ;
      endcase
      job.build_image();
      if (codes[c] == CodeAborted) begin
        note($sformatf("%s: queue %0d, aborted after the doorbell", job.name, q));
        submit(job, q);
        done_expected[q]++;
        abort(q);
        wait_done(q, done_expected[q]);
        check_ring_completion(job, CodeAborted);
        check_err_info(job, CodeAborted);
      end else begin
        run_job(job, q, codes[c], 1'b0, client);
      end
      mem_fault_clear();
    end
  end
  check_done_exact("every code on every queue");
endtask
