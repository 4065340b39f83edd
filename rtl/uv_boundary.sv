// Strip boundary manager. It feeds element 0 one slot per advance, stream A on
// even and stream B on odd advances of a pass, and decides each advance a
// cycle ahead so the array's clock gates see a registered enable. The output
// side follows every slot back out of element P-1 by its tags, keeps each
// sequence's best column and hands the final results to the hit filter. The
// first pass after reset begins with a flush of idle slots through the whole
// array, and a job stop flushes until no slot of ours is left, so every slot in
// the array carries tags that we sent.
`include "uv_assert.svh"

module uv_boundary
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic        clk_i,
    input logic        rst_ni,
    input uv_job_cfg_t job_cfg_i,
    input logic        job_stop_i,

    // Pass control
    input  logic              pass_start_i,
    input  logic [StripW-1:0] pass_strip_i,
    output logic              pass_done_o,

    // Streamer, index 0 is stream A
    input  logic         [1:0] seq_valid_i,
    output logic         [1:0] seq_ready_o,
    input  uv_seq_info_t [1:0] seq_i,
    input  logic         [1:0] res_valid_i,
    output logic         [1:0] res_ready_o,
    input  uv_res_t      [1:0] res_i,
    input  logic         [1:0] stream_end_i,

    // Array edge
    output logic         advance_o,
    output uv_slot_in_t  slot_o,
    input  uv_slot_out_t slot_i,

    // Refill reads
    output logic          refill_req_valid_o,
    input  logic          refill_req_ready_i,
    output uv_dma_req_t   refill_req_o,
    input  logic          refill_data_valid_i,
    output logic          refill_data_ready_o,
    input  uv_dma_rdata_t refill_data_i,

    // Spill writes
    output logic          spill_req_valid_o,
    input  logic          spill_req_ready_i,
    output uv_dma_req_t   spill_req_o,
    output logic          spill_data_valid_o,
    input  logic          spill_data_ready_i,
    output uv_dma_wdata_t spill_data_o,
    input  logic          spill_resp_valid_i,
    output logic          spill_resp_ready_o,
    input  uv_dma_wresp_t spill_resp_i,

    // Hit filter
    output logic       result_valid_o,
    input  logic       result_ready_i,
    output uv_result_t result_o,

    // Performance events
    output logic                           perf_advance_o,
    output logic                           perf_stall_in_o,
    output logic                           perf_stall_out_o,
    output logic [$clog2(PesNucleotide):0] perf_cells_o,
    output logic                           perf_seq_done_o,
    output logic                           perf_in_pass_o,

    output uv_unit_err_t err_o,
    output logic         idle_o
);

  localparam int unsigned Pes = build_pes(Build);
  localparam int unsigned PesW = $clog2(Pes);
  localparam int unsigned Latency = array_latency(Pes);
  localparam int unsigned DrainW = $clog2(Latency + 1);
  localparam int unsigned CellsW = $clog2(PesNucleotide) + 1;
  localparam int unsigned StoreDepth = 32;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned EntryW = $bits(uv_seq_info_t);
  localparam int unsigned StripRowW = StripW + PesW;

  logic                                   primed_q;
  logic                                   pending_q;
  logic                                   in_pass_q;
  logic                                   advance_q;
  logic                                   parity_q;
  logic         [ DrainW-1:0]             drain_q;
  logic                                   pass_done_q;
  logic                                   stall_in_q;
  logic                                   stall_out_q;
  logic         [ CellsW-1:0]             rows_q;

  logic                                   stream_next;
  logic                                   slot_ready;
  logic                                   out_room;
  logic                                   out_busy;
  logic                                   both_ended;
  logic         [ DrainW-1:0]             drain_d;
  logic                                   parity_d;
  logic                                   drained;
  logic                                   advance_d;
  logic                                   begin_now;
  logic                                   begin_late;
  logic                                   pass_done_d;

  logic                                   push;
  logic                                   push_stream;
  uv_seq_info_t                           push_data;
  logic         [        1:0]             pop;
  logic         [        1:0]             head_valid;
  logic         [        1:0][EntryW-1:0] head;
  logic         [        1:0]             store_full;
  logic         [        1:0]             store_empty;

  logic         [StripRowW:0]             rows_left;

  // Advance decision for the next cycle
  assign stream_next = parity_q ^ advance_q;
  assign both_ended = &stream_end_i;
  assign parity_d = stream_next;

  // The drain count is the number of advances since a slot of ours entered
  // the array. Until the first pass after reset the array holds slots we never
  // sent, so that pass start restarts the count and the pass waits for the
  // flush. The flush is not run at reset because rows may shift in before the
  // first pass, and the array must never advance during a row shift.
  always_comb begin
    drain_d = drain_q;
    if (pass_start_i && !primed_q) begin
      drain_d = '0;
    end else if (advance_q) begin
      if (slot_o.valid) begin
        drain_d = '0;
      end else if (drain_q != DrainW'(Latency)) begin
        drain_d = drain_q + 1'b1;
      end
    end
  end

  // No slot of ours left in the array and the next advance would be stream A
  assign drained = (drain_d == DrainW'(Latency)) && !parity_d;

  always_comb begin
    advance_d = 1'b0;
    if (job_stop_i || pending_q) begin
      advance_d = !drained;
    end else if (in_pass_q) begin
      advance_d = slot_ready && out_room && !(both_ended && drained);
    end
  end

  // Pass start, at once or after the reset flush, and pass end
  assign begin_now = pass_start_i && primed_q;
  assign begin_late = pending_q && !job_stop_i && drained;
  assign pass_done_d = in_pass_q && !job_stop_i && both_ended && !advance_q && drained && !out_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q    <= 1'b0;
      pending_q   <= 1'b0;
      in_pass_q   <= 1'b0;
      advance_q   <= 1'b0;
      parity_q    <= 1'b0;
      drain_q     <= DrainW'(Latency);
      pass_done_q <= 1'b0;
      stall_in_q  <= 1'b0;
      stall_out_q <= 1'b0;
    end else begin
      advance_q <= advance_d;
      parity_q <= parity_d;
      drain_q <= drain_d;
      pass_done_q <= pass_done_d;
      stall_in_q <= in_pass_q && !job_stop_i && !slot_ready;
      stall_out_q <= in_pass_q && !job_stop_i && slot_ready && !out_room &&
          !(both_ended && drained);
      if (begin_late) begin
        primed_q <= 1'b1;
      end
      if (job_stop_i || begin_late) begin
        pending_q <= 1'b0;
      end else if (pass_start_i && !primed_q) begin
        pending_q <= 1'b1;
      end
      if (job_stop_i || pass_done_d) begin
        in_pass_q <= 1'b0;
      end else if (begin_now || begin_late) begin
        in_pass_q <= 1'b1;
      end
    end
  end

  // Active rows of the strip
  assign rows_left = (StripRowW + 1)'(job_cfg_i.query_len) -
      ((StripRowW + 1)'(pass_strip_i) << PesW);

  always_ff @(posedge clk_i) begin
    if (pass_start_i) begin
      rows_q <= (rows_left > (StripRowW + 1)'(Pes)) ? CellsW'(Pes) : CellsW'(rows_left);
    end
  end

  uv_boundary_input u_input (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_stop_i   (job_stop_i),
      .pass_start_i (pass_start_i),
      .in_pass_i    (in_pass_q),
      .stream_i     (stream_next),
      .advance_i    (advance_d),
      .slot_ready_o (slot_ready),
      .seq_valid_i  (seq_valid_i),
      .seq_ready_o  (seq_ready_o),
      .seq_i        (seq_i),
      .res_valid_i  (res_valid_i),
      .res_ready_o  (res_ready_o),
      .res_i        (res_i),
      .stream_end_i (stream_end_i),
      .store_full_i (store_full),
      .push_o       (push),
      .push_stream_o(push_stream),
      .push_data_o  (push_data),
      .slot_o       (slot_o)
  );

  uv_boundary_store #(
      .Width(EntryW),
      .Depth(StoreDepth)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (job_stop_i),
      .push_i       (push),
      .push_stream_i(push_stream),
      .push_data_i  (push_data),
      .pop_i        (pop),
      .head_valid_o (head_valid),
      .head_o       (head),
      .full_o       (store_full),
      .empty_o      (store_empty)
  );

  uv_boundary_output #(
      .ResultDepth(ResultDepth)
  ) u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_stop_i    (job_stop_i),
      .in_pass_i     (in_pass_q),
      .capture_i     (advance_q),
      .stream_i      (parity_q),
      .slot_i        (slot_i),
      .head_valid_i  (head_valid),
      .head_i        (head),
      .pop_o         (pop),
      .result_valid_o(result_valid_o),
      .result_ready_i(result_ready_i),
      .result_o      (result_o),
      .room_o        (out_room),
      .busy_o        (out_busy),
      .seq_done_o    (perf_seq_done_o)
  );

  assign advance_o = advance_q;
  assign pass_done_o = pass_done_q;
  assign idle_o = !in_pass_q && !pending_q && !advance_q && (drain_q == DrainW'(Latency)) &&
      !parity_q && !out_busy;

  // Spill and refill ports are not used by a single strip
  assign refill_req_valid_o = 1'b0;
  assign refill_req_o = '0;
  assign refill_data_ready_o = 1'b1;
  assign spill_req_valid_o = 1'b0;
  assign spill_req_o = '0;
  assign spill_data_valid_o = 1'b0;
  assign spill_data_o = '0;
  assign spill_resp_ready_o = 1'b1;
  assign err_o = '0;

  // Performance events
  assign perf_advance_o = advance_q;
  assign perf_stall_in_o = stall_in_q;
  assign perf_stall_out_o = stall_out_q;
  assign perf_cells_o = (advance_q && slot_o.valid) ? rows_q : '0;
  assign perf_in_pass_o = in_pass_q || pending_q;

  // Lint: fields of the job and ports that a single strip does not read
  logic unused;
  assign unused = ^{job_cfg_i, refill_req_ready_i, refill_data_i, spill_req_ready_i,
                    spill_data_ready_i, spill_resp_i};

  // Pass control and array edge
  `UV_ASSERT(PassStartWhenIdle, pass_start_i |-> !in_pass_q && !pending_q && !job_stop_i)
  `UV_ASSERT(PassStartEmptyArray,
             pass_start_i |-> drain_q == DrainW'(Latency) && !parity_q && !advance_q)
  `UV_ASSERT(FlushOnlyBeforeFirstPass, pending_q |-> !primed_q && !in_pass_q)
  `UV_ASSERT(FlushIdleSlots, advance_o && !$past(in_pass_q) |-> !slot_o.valid)
  `UV_ASSERT(PassStartEmptyStore, pass_start_i |-> &store_empty && !out_busy)
  `UV_ASSERT(SingleStripPass,
             pass_start_i |-> job_cfg_i.num_strips == StripW'(1) && pass_strip_i == '0)
  `UV_ASSERT(RowsInStrip, pass_start_i |-> rows_left != '0 && !rows_left[StripRowW])
  `UV_ASSERT(AdvanceOnlyInPassOrStop, advance_o |-> $past(in_pass_q || pending_q || job_stop_i))
  `UV_ASSERT(AdvanceRegistered, advance_o == $past(advance_d))
  `UV_ASSERT(PassEndsEven, pass_done_o |-> !parity_q && drain_q == DrainW'(Latency))
  `UV_ASSERT(PassEndsStoreEmpty, pass_done_o |-> &store_empty)
  `UV_ASSERT(StopEndsDrained, job_stop_i && idle_o |-> &store_empty && !result_valid_o)
  `UV_ASSERT_KNOWN(AdvanceKnown, advance_o)
  `UV_ASSERT_KNOWN(SlotKnown, advance_o ? {slot_o.valid, slot_o.first} : 2'b00)
  `UV_ASSERT_KNOWN(PassDoneKnown, pass_done_o)
  `UV_ASSERT_KNOWN(IdleKnown, idle_o)

  // Spill and refill stay quiet
  `UV_ASSERT(NoRefillData, !refill_data_valid_i)
  `UV_ASSERT(NoSpillResponse, !spill_resp_valid_i)

  // Every sequence taken in a pass gives exactly one result
`ifndef SYNTHESIS
  int unsigned seq_taken;
  int unsigned seq_finished;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_taken <= 0;
      seq_finished <= 0;
    end else if (pass_start_i || job_stop_i) begin
      seq_taken <= 0;
      seq_finished <= 0;
    end else begin
      seq_taken <= seq_taken + 32'(push);
      seq_finished <= seq_finished + 32'($countones(pop));
    end
  end

  `UV_ASSERT(FinishedNotAhead, seq_finished <= seq_taken)
  `UV_ASSERT(OneResultPerSequence, pass_done_d |-> seq_finished == seq_taken)
`endif

endmodule
