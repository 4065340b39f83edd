// Functional coverage of the top testbench

localparam int CoverQlenMax = 8192;
localparam int CoverSeqLenMax = 65535;

typedef enum int {
  CoverTranscript,
  CoverBand,
  CoverLimit,
  CoverError,
  CoverAborted
} cover_outcome_e;

typedef enum int {
  CoverArStall,
  CoverAwStall,
  CoverWStall,
  CoverRStall,
  CoverBStall,
  CoverReadOvertake,
  CoverReadInterleave,
  CoverWriteOvertake
} cover_memory_e;

int cover_queue;
int cover_code;
int cover_strand;
int cover_saturated;
int cover_seq_len;
int cover_query_len;
int cover_tied;
cover_outcome_e cover_outcome;
cover_memory_e cover_memory;
int cover_client;
int cover_resp;

covergroup cg_completion;
  cp_queue: coverpoint cover_queue {bins queue[] = {[0 : NumQueues - 1]};}
  cp_code: coverpoint cover_code {
    bins ok = {CodeOk};
    bins bad_descriptor = {CodeBadDescriptor};
    bins bad_length = {CodeBadLength};
    bins invalid_residue = {CodeInvalidResidue};
    bins bus_error = {CodeBusError};
    bins spill_overflow = {CodeSpillOverflow};
    bins ring_overflow = {CodeRingOverflow};
    bins aborted = {CodeAborted};
  }
  x_queue_code: cross cp_queue, cp_code;
endgroup

covergroup cg_result;
  cp_strand: coverpoint cover_strand {bins forward = {0}; bins reverse = {1};}
  cp_sat: coverpoint cover_saturated {bins exact = {0}; bins saturated = {1};}
  x_strand_sat: cross cp_strand, cp_sat;
endgroup

covergroup cg_sequence_length;
  cp_length: coverpoint cover_seq_len {
    bins one = {1};
    bins below_p = {[2 : Pes - 1]};
    bins p = {Pes};
    bins p_plus_1 = {Pes + 1};
    bins several_strips = {[Pes + 2 : CoverSeqLenMax - 1]};
    bins max = {CoverSeqLenMax};
  }
endgroup

covergroup cg_query_length;
  cp_length: coverpoint cover_query_len {
    bins one = {1};
    bins below_p = {[2 : Pes - 1]};
    bins p = {Pes};
    bins p_plus_1 = {Pes + 1};
    bins two_strips = {[Pes + 2 : 2 * Pes]};
    bins two_p_plus_1 = {2 * Pes + 1};
    bins more_strips = {[2 * Pes + 2 : CoverQlenMax - 1]};
    bins max = {CoverQlenMax};
  }
endgroup

covergroup cg_best_cell;
  cp_tied: coverpoint cover_tied {bins single = {0}; bins tied = {1};}
endgroup

covergroup cg_traceback;
  cp_outcome: coverpoint cover_outcome {
    bins transcript = {CoverTranscript};
    bins band = {CoverBand};
    bins limit = {CoverLimit};
    bins error = {CoverError};
    bins aborted = {CoverAborted};
  }
endgroup

covergroup cg_memory;
  cp_event: coverpoint cover_memory {
    bins ar_stall = {CoverArStall};
    bins aw_stall = {CoverAwStall};
    bins w_stall = {CoverWStall};
    bins r_stall = {CoverRStall};
    bins b_stall = {CoverBStall};
    bins read_overtake = {CoverReadOvertake};
    bins read_interleave = {CoverReadInterleave};
    bins write_overtake = {CoverWriteOvertake};
  }
endgroup

// Read clients by ARID, write clients by AWID plus 8
covergroup cg_bus_error;
  cp_client: coverpoint cover_client {
    bins command = {RdCmd};
    bins profile = {RdProfile};
    bins stream_headers = {RdStreamHd};
    bins stream_a = {RdStreamA};
    bins stream_b = {RdStreamB};
    bins refill = {RdRefill};
    bins traceback_read = {RdTraceback};
    bins spill = {8 + WrSpill};
    bins traceback_write = {8 + WrScratch};
    bins result = {8 + WrResult};
  }
  cp_resp: coverpoint cover_resp {bins slverr = {2}; bins decerr = {3};}
  x_client_resp: cross cp_client, cp_resp;
endgroup

cg_completion cover_completions = new;
cg_result cover_results = new;
cg_sequence_length cover_seq_lengths = new;
cg_query_length cover_query_lengths = new;
cg_best_cell cover_best_cells = new;
cg_traceback cover_traceback = new;
cg_memory cover_memory_events = new;
cg_bus_error cover_bus_errors = new;

function automatic void cover_completion(int q, int code);
  cover_queue = q;
  cover_code  = code;
  cover_completions.sample();
endfunction

function automatic void cover_outcome_of(cover_outcome_e outcome);
  cover_outcome = outcome;
  cover_traceback.sample();
endfunction

function automatic void cover_memory_event(cover_memory_e kind);
  cover_memory = kind;
  cover_memory_events.sample();
endfunction

// Lengths and ties of a job whose results were checked against the model
function automatic void cover_checked_job(uv_job job);
  if (job.is_packed) begin
    foreach (job.queries[q]) begin
      cover_query_len = job.queries[q].residues.size();
      cover_query_lengths.sample();
    end
  end else begin
    cover_query_len = job.qlen;
    cover_query_lengths.sample();
  end
  foreach (job.seqs[k]) begin
    cover_seq_len = job.seqs[k].len;
    cover_seq_lengths.sample();
  end
  for (int k = 0; k < uv_model_num_results(job.model); k++) begin
    if (job.result_is_hit(k)) begin
      cover_tied = job.result_field(k, "ties") > 1;
      cover_best_cells.sample();
    end
  end
endfunction

// Ring writes are sampled at their OKAY response. Write data follows the order
// of the write addresses, and the responses of one ID come in that order too.
int unsigned cover_aw_count;
int unsigned cover_w_count;
longint unsigned cover_aw_addr[int unsigned];
logic [DataW-1:0] cover_w_beats[int unsigned][$];
int unsigned cover_b_order[int][$];
int cover_ar_ids[$];
int cover_aw_ids[$];
bit cover_r_started[int];
bit cover_traced;
int unsigned cover_b_burst;

function automatic bit in_ring(longint unsigned addr);
  foreach (ring_watch[base]) if (addr >= base && addr < ring_end[base]) return 1'b1;
  return 1'b0;
endfunction

function automatic void cover_ring_write(int unsigned burst);
  longint unsigned addr = cover_aw_addr[burst];
  foreach (cover_w_beats[burst][b]) begin
    longint unsigned at = addr + 16 * b;
    logic [DataW-1:0] data = cover_w_beats[burst][b];
    if (at % SlotBytes != 0 || !in_ring(at)) continue;
    if (ring_watch.exists(at) && data[7:0] == 8'h80) begin
      cover_completion(int'(data[17:16]), int'(data[15:8]));
      if (cover_traced && data[15:8] == CodeAborted) cover_outcome_of(CoverAborted);
      else if (cover_traced && data[15:8] != CodeOk) cover_outcome_of(CoverError);
      cover_traced = 1'b0;
    end else if (data[7:0] == 8'h01 || data[7:0] == 8'h02) begin
      cover_strand = int'(data[8]);
      cover_saturated = int'(data[9]);
      cover_results.sample();
    end else if (data[7:0] == 8'h03) begin
      cover_outcome_of(data[10] ? CoverLimit : (data[9] ? CoverBand : CoverTranscript));
    end
  end
endfunction

function automatic void drop_first(ref int ids[$], input int id);
  foreach (ids[k]) begin
    if (ids[k] == id) begin
      ids.delete(k);
      return;
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    cover_aw_addr.delete();
    cover_w_beats.delete();
    cover_b_order.delete();
    cover_ar_ids.delete();
    cover_aw_ids.delete();
    cover_r_started.delete();
    cover_aw_count = 0;
    cover_w_count  = 0;
  end else begin
    // Backpressure
    if (arvalid && !arready) cover_memory_event(CoverArStall);
    if (awvalid && !awready) cover_memory_event(CoverAwStall);
    if (wvalid && !wready) cover_memory_event(CoverWStall);
    if (rvalid && !rready) cover_memory_event(CoverRStall);
    if (bvalid && !bready) cover_memory_event(CoverBStall);

    // Reads
    if (arvalid && arready) begin
      cover_ar_ids.push_back(int'(arid));
      if (arid == RdTraceback) cover_traced = 1'b1;
    end
    if (rvalid && rready) begin
      if (!cover_r_started.exists(int'(rid))) begin
        if (cover_ar_ids.size() != 0 && cover_ar_ids[0] != int'(rid))
          cover_memory_event(CoverReadOvertake);
      end
      foreach (cover_r_started[id]) if (id != int'(rid)) cover_memory_event(CoverReadInterleave);
      if (rresp[1]) begin
        cover_client = int'(rid);
        cover_resp   = int'(rresp);
        cover_bus_errors.sample();
      end
      if (rlast) begin
        cover_r_started.delete(int'(rid));
        drop_first(cover_ar_ids, int'(rid));
      end else begin
        cover_r_started[int'(rid)] = 1'b1;
      end
    end

    // Writes
    if (awvalid && awready) begin
      cover_aw_addr[cover_aw_count] = awaddr;
      cover_b_order[int'(awid)].push_back(cover_aw_count);
      cover_aw_ids.push_back(int'(awid));
      cover_aw_count++;
    end
    if (wvalid && wready) begin
      cover_w_beats[cover_w_count].push_back(wdata);
      if (wlast) cover_w_count++;
    end
    if (bvalid && bready && cover_b_order.exists(
            int'(bid)
        ) && cover_b_order[int'(bid)].size() != 0) begin
      cover_b_burst = cover_b_order[int'(bid)].pop_front();
      if (cover_aw_ids.size() != 0 && cover_aw_ids[0] != int'(bid))
        cover_memory_event(CoverWriteOvertake);
      drop_first(cover_aw_ids, int'(bid));
      if (bresp[1]) begin
        cover_client = 8 + int'(bid);
        cover_resp   = int'(bresp);
        cover_bus_errors.sample();
      end else if (int'(bid) == WrResult && cover_w_beats.exists(cover_b_burst)) begin
        cover_ring_write(cover_b_burst);
      end
      cover_aw_addr.delete(cover_b_burst);
      cover_w_beats.delete(cover_b_burst);
    end
  end
end
