// Miter of the hit filter and its mutant m37
module m37_miter
  import uv_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input uv_job_cfg_t                job_cfg_i,
    input logic                       job_start_i,
    input logic                       job_stop_i,
    input logic                       result_valid_i,
    input uv_result_t                 result_i,
    input logic                       threshold_valid_i,
    input uv_query_idx_t              threshold_query_i,
    input logic          [ScoreW-1:0] threshold_value_i,
    input logic                       list_start_i,
    input logic                       rec_ready_i
);

  typedef struct packed {
    logic    result_ready;
    logic    list_done;
    logic    rec_valid;
    uv_rec_t rec;
    logic    perf_hit;
    logic    idle;
  } ports_t;

  ports_t original;
  ports_t mutant;

  uv_hit_filter u_original (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_cfg_i        (job_cfg_i),
      .job_start_i      (job_start_i),
      .job_stop_i       (job_stop_i),
      .result_valid_i   (result_valid_i),
      .result_ready_o   (original.result_ready),
      .result_i         (result_i),
      .threshold_valid_i(threshold_valid_i),
      .threshold_query_i(threshold_query_i),
      .threshold_value_i(threshold_value_i),
      .list_start_i     (list_start_i),
      .list_done_o      (original.list_done),
      .rec_valid_o      (original.rec_valid),
      .rec_ready_i      (rec_ready_i),
      .rec_o            (original.rec),
      .perf_hit_o       (original.perf_hit),
      .idle_o           (original.idle)
  );

  uv_hit_filter_m37 u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_cfg_i        (job_cfg_i),
      .job_start_i      (job_start_i),
      .job_stop_i       (job_stop_i),
      .result_valid_i   (result_valid_i),
      .result_ready_o   (mutant.result_ready),
      .result_i         (result_i),
      .threshold_valid_i(threshold_valid_i),
      .threshold_query_i(threshold_query_i),
      .threshold_value_i(threshold_value_i),
      .list_start_i     (list_start_i),
      .list_done_o      (mutant.list_done),
      .rec_valid_o      (mutant.rec_valid),
      .rec_ready_i      (rec_ready_i),
      .rec_o            (mutant.rec),
      .perf_hit_o       (mutant.perf_hit),
      .idle_o           (mutant.idle)
  );

  // Two solver steps per clock cycle, so that the gated clocks are modelled
  uv_formal_clock u_clock (.clk_i(clk_i));

  `include "equiv_miter.svh"

  // Heap registers with reset
  `SAME(state, state_q)
  `SAME(size, size_q)
  `SAME(query, query_q)
  `SAME(hole, hole_q)
  `SAME(child_right, child_right_q)
  `SAME(move, move_q)
  `SAME(list_pending, list_pending_q)
  `SAME(drain, drain_q)
  `SAME(rec_pending, rec_pending_q)
  `SAME(rec_list, rec_list_q)
  `SAME(list_done, list_done_q)
  `SAME(perf_hit, perf_hit_q)

  // Thresholds, loaded through clock gates and without reset
  for (genvar q = 0; q < MaxQueries; q++) begin : g_threshold
    `START(threshold, g_threshold[q].value_q)
    `START(threshold_gate, g_threshold[q].u_threshold_gate.en_latched)
  end

  // Clock gate latches
  `START(x_gate, u_x_gate.en_latched)
  `START(child_gate, u_child_gate.en_latched)

  `undef SAME
  `undef START

  // The entries differ in the saturation flag alone, in the registers, the
  // heap RAM and its read data, and nothing reads the flag
  function automatic uv_result_t flagless(uv_result_t entry);
    uv_result_t result;
    result = entry;
    result.saturated = 1'b0;
    return result;
  endfunction

  `define FLAGLESS(label, name) \
    always_comb begin \
      if (first_step) begin \
        assume (u_original.name == u_mutant.name); \
      end \
      label: assert (flagless(u_original.name) == flagless(u_mutant.name)); \
    end

  `FLAGLESS(x, x_q)
  `FLAGLESS(child, child_q)

  // Heap RAM entry at a free address, with reads of every other address
  // assumed equal, because a lemma on all 512 entries builds too large a
  // model. In the first cycle in which the copies differ anywhere, all earlier
  // reads were equal, so the probe on that entry would fail the proof.
  localparam int unsigned HeapAddrW = $clog2(MaxQueries * TopK);

  logic [HeapAddrW-1:0] probe;

  equiv_any_const #(.Width(HeapAddrW)) u_probe (.value_o(probe));

  `FLAGLESS(entry, u_heap_ram.g_model.mem_q[probe])

  // The read data is undefined after a write, and defined again by the next read
  logic                 read_last_q;
  logic [HeapAddrW-1:0] read_addr_q;
  logic                 rdata_same;

  assign rdata_same = (flagless(u_original.ram_rdata) == flagless(u_mutant.ram_rdata));

  always_ff @(posedge clk_i) begin
    if (u_original.ram_req) begin
      read_last_q <= !u_original.ram_we;
      read_addr_q <= u_original.heap_addr;
    end
  end

  always_comb begin
    if (first_step) begin
      assume (u_original.u_heap_ram.g_model.rdata_q == u_mutant.u_heap_ram.g_model.rdata_q);
    end
    if (read_last_q && (read_addr_q != probe)) begin
      assume (rdata_same);
    end
    rdata : assert (!read_last_q || rdata_same);
  end

  `undef FLAGLESS

endmodule
