// Strip boundary manager. It feeds element 0 one slot per advance, A and B in
// turn, and decides each advance a cycle ahead so the array's clock gates see a
// registered enable. The output side follows every slot out of element P-1 by
// its tags, spills the last row and the merged best record in every strip but
// the last, and gives results in the last strip only. After reset and on a job
// stop the array is flushed with idle slots, so every slot in it is one we sent.
// In a packed pass the exit taps report the results, the collector completes
// them from the side store, and the array waits on the taps' room instead.
`include "uv_assert.svh"

module uv_boundary
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN,
    localparam int unsigned AdvanceCopies = array_groups(build_pes(Build))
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

    // Array edge, one advance copy per group of elements
    output logic         [AdvanceCopies-1:0] advance_o,
    output uv_slot_in_t                      slot_o,
    input  uv_slot_out_t                     slot_i,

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

    // Exit taps of a packed pass
    input  logic           [$clog2(PesNucleotide):0] packed_rows_i,
    output logic                                     tap_on_o,
    output logic                                     tap_stream_o,
    input  logic           [        QueryGroups-1:0] tap_valid_i,
    output logic           [        QueryGroups-1:0] tap_ready_o,
    input  uv_tap_result_t [        QueryGroups-1:0] tap_i,
    input  logic                                     tap_room_i,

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
  localparam int unsigned StoreDepth = SideStoreDepth;
  // Four entries cover the three results in flight and one more. The FIFO
  // sits on a 32-row macro, and we use every row to absorb hit filter stalls.
  localparam int unsigned ResultDepth = 32;
  localparam int unsigned EntryW = $bits(uv_bnd_entry_t);
  localparam int unsigned StripRowW = StripW + PesW;
  localparam int unsigned CarryW = ColW + ScoreW;
  localparam int unsigned Copies = AdvanceCopies + 2;
  localparam int unsigned FifoCountW = $clog2(ResultDepth + 1);

  logic                                      primed_q;
  logic                                      pending_q;
  logic                                      in_pass_q;
  logic          [    Copies-1:0]            advance_copies;
  logic                                      advance_q;
  logic                                      advance_decide_q;
  logic                                      parity_q;
  logic          [    DrainW-1:0]            drain_q;
  logic                                      pass_done_q;
  logic                                      stall_in_q;
  logic                                      stall_out_q;
  logic          [    CellsW-1:0]            rows_q;
  logic                                      refill_on_q;
  logic                                      spill_on_q;
  logic                                      result_on_q;
  logic                                      packed_q;
  logic                                      refill_open_q;
  logic                                      reported_q;
  uv_unit_err_t                              err_q;

  logic                                      stream_next;
  logic          [           1:0]            stream_ready;
  logic                                      slot_ready;
  logic                                      room_hold;
  logic                                      room_step;
  logic                                      out_room_hold;
  logic                                      out_room_step;
  logic                                      settled;
  logic                                      out_room;
  logic                                      out_busy;
  logic                                      both_ended;
  logic                                      drain_restart;
  logic          [    DrainW-1:0]            drain_hold;
  logic          [    DrainW-1:0]            drain_step;
  logic          [    DrainW-1:0]            drain_d;
  logic                                      parity_d;
  logic                                      drained_hold;
  logic                                      drained_step;
  logic                                      drained;
  logic                                      advance_hold;
  logic                                      advance_step;
  logic                                      advance_d;
  logic                                      begin_now;
  logic                                      begin_late;
  logic                                      pass_done_d;

  logic                                      push;
  logic                                      push_stream;
  uv_bnd_entry_t                             push_data;
  logic          [           1:0]            pop;
  logic          [           1:0]            retire;
  uv_bnd_entry_t                             head;
  logic          [           1:0]            store_full;
  logic          [           1:0]            store_empty;

  logic          [   StripRowW:0]            rows_left;
  logic                                      last_strip;

  // Carried records, stored per sequence beside the side store
  logic                                      carry_push;
  logic                                      carry_stream;
  logic          [    CarryW-1:0]            carry_data;
  logic          [    CarryW-1:0]            carry_head;
  logic          [           1:0]            carry_full;
  logic          [           1:0]            carry_empty;
  logic          [           1:0]            carry_pop;

  // Refill reader
  logic          [           1:0]            lookup_full;
  logic          [           1:0]            lookup_push;
  logic          [           1:0]            column_valid;
  logic          [           1:0][DataW-1:0] column;
  logic          [           1:0]            column_pop;
  logic          [           1:0]            refill_carry_valid;
  logic          [           1:0]            refill_carry_pop;
  logic                                      refill_err;
  logic                                      refill_idle;

  // Spill writer
  logic                                      spill_valid;
  logic                                      spill_stream;
  logic                                      spill_first;
  logic                                      spill_last;
  logic          [           1:0]            spill_word;
  logic          [    ScoreW-1:0]            spill_h;
  logic          [    ScoreW-1:0]            spill_f;
  logic          [ SpillOffW-1:0]            spill_region;
  logic          [    ScoreW-1:0]            spill_score;
  logic          [      ColW-1:0]            spill_col;
  logic                                      spill_room;
  logic                                      spill_busy;
  logic                                      spill_err;
  logic                                      spill_idle;
  logic                                      out_busy_slots;

  // Collector
  logic                                      collect;
  logic                                      collect_stream;
  logic          [   SeqPosW-1:0]            collect_pos;
  uv_query_idx_t                             collect_query;
  logic                                      collect_push;
  uv_result_t                                collect_result;
  logic                                      collect_busy;
  logic          [FifoCountW-1:0]            result_count;

  // Advance decision for the next cycle. We work out the decision for both
  // outcomes of the advance now in flight, hold and step, and let a copy of
  // the advance pick one at the end. This keeps the advance off the start of
  // the long paths through the input side into the streamer.
  assign stream_next = parity_q ^ advance_q;
  assign both_ended = &stream_end_i;
  assign parity_d = stream_next;

  // The drain count is the number of advances since a slot of ours entered
  // the array. Until the first pass after reset the array holds slots we never
  // sent, so that pass start restarts the count and the pass waits for the
  // flush. The flush is not run at reset because rows may shift in before the
  // first pass, and the array must never advance during a row shift.
  assign drain_restart = pass_start_i && !primed_q;

  always_comb begin
    drain_hold = drain_restart ? '0 : drain_q;
    drain_step = drain_q;
    if (drain_restart || slot_o.valid) begin
      drain_step = '0;
    end else if (drain_q != DrainW'(Latency)) begin
      drain_step = drain_q + 1'b1;
    end
  end

  // No slot of ours left in the array and the next advance would be stream A
  assign drained_hold = (drain_hold == DrainW'(Latency)) && !parity_q;
  assign drained_step = (drain_step == DrainW'(Latency)) && parity_q;

  // A packed pass goes on advancing idle slots after the drain until every
  // side store entry has retired. A sequence ends at a tap only when the next
  // slot of its stream gets there, and the drain count can stop before that
  // slot reaches the tap at the array output.
  assign settled = !packed_q || (&store_empty);
  assign room_hold = packed_q ? tap_room_i : out_room_hold;
  assign room_step = packed_q ? tap_room_i : out_room_step;

  assign advance_hold = (job_stop_i || pending_q) ? !drained_hold :
      (in_pass_q && stream_ready[parity_q] && room_hold &&
       !(both_ended && drained_hold && settled));
  assign advance_step = (job_stop_i || pending_q) ? !drained_step :
      (in_pass_q && stream_ready[!parity_q] && room_step &&
       !(both_ended && drained_step && settled));
  assign advance_d = advance_decide_q ? advance_step : advance_hold;

  // Outcome of the advance now in flight for the boundary's own state
  assign drain_d = advance_q ? drain_step : drain_hold;
  assign drained = advance_q ? drained_step : drained_hold;
  assign slot_ready = stream_ready[stream_next];
  assign out_room = advance_q ? room_step : room_hold;

  // Pass start, at once or after the reset flush, and pass end
  assign begin_now = pass_start_i && primed_q;
  assign begin_late = pending_q && !job_stop_i && drained;
  assign pass_done_d = in_pass_q && !job_stop_i && both_ended && !advance_q && drained &&
      !out_busy && settled && !(packed_q && ((|tap_valid_i) || collect_busy));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q    <= 1'b0;
      pending_q   <= 1'b0;
      in_pass_q   <= 1'b0;
      parity_q    <= 1'b0;
      drain_q     <= DrainW'(Latency);
      pass_done_q <= 1'b0;
      stall_in_q  <= 1'b0;
      stall_out_q <= 1'b0;
    end else begin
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

  // Advance copies: the boundary's own, the one that picks the decision and
  // drives the streamer's handshakes, and one per group of array elements.
  // They carry keep so that synthesis does not merge them again.
  for (genvar c = 0; c < Copies; c++) begin : g_advance
    (* keep *) logic copy_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= 1'b0;
      end else begin
        copy_q <= advance_d;
      end
    end

    assign advance_copies[c] = copy_q;
  end

  assign advance_q = advance_copies[0];
  assign advance_decide_q = advance_copies[1];

  // Active rows and role of the strip
  assign rows_left = (StripRowW + 1)'(job_cfg_i.query_len) -
      ((StripRowW + 1)'(pass_strip_i) << PesW);
  assign last_strip = (pass_strip_i == job_cfg_i.num_strips - 1'b1);

  always_ff @(posedge clk_i) begin
    if (pass_start_i) begin
      if (job_cfg_i.query_packed) begin
        rows_q <= CellsW'(packed_rows_i);
      end else begin
        rows_q <= (rows_left > (StripRowW + 1)'(Pes)) ? CellsW'(Pes) : CellsW'(rows_left);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_on_q <= 1'b0;
      spill_on_q  <= 1'b0;
      result_on_q <= 1'b0;
      packed_q    <= 1'b0;
    end else if (pass_start_i) begin
      refill_on_q <= (pass_strip_i != '0);
      spill_on_q  <= !last_strip;
      result_on_q <= last_strip;
      packed_q    <= job_cfg_i.query_packed;
    end
  end

  // Exit taps run while a packed pass does, and a job stop clears them
  assign tap_on_o = in_pass_q && packed_q && !job_stop_i;
  assign tap_stream_o = parity_q;

  // Refill reads of a strip wait until every spill write of the strip before
  // has its B response, because AXI does not order reads after writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_open_q <= 1'b0;
    end else if (job_stop_i || pass_start_i) begin
      refill_open_q <= 1'b0;
    end else if (in_pass_q && refill_on_q && spill_idle) begin
      refill_open_q <= 1'b1;
    end
  end

  uv_boundary_input u_input (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_stop_i    (job_stop_i),
      .pass_start_i  (pass_start_i),
      .in_pass_i     (in_pass_q),
      .refill_on_i   (refill_on_q),
      .spill_base_i  (job_cfg_i.spill_base[31:BeatOffW]),
      .turn_i        (parity_q),
      .step_i        (advance_decide_q),
      .advance_hold_i(advance_hold),
      .advance_step_i(advance_step),
      .advance_i     (advance_d),
      .ready_o       (stream_ready),
      .seq_valid_i   (seq_valid_i),
      .seq_ready_o   (seq_ready_o),
      .seq_i         (seq_i),
      .res_valid_i   (res_valid_i),
      .res_ready_o   (res_ready_o),
      .res_i         (res_i),
      .stream_end_i  (stream_end_i),
      .store_full_i  (store_full),
      .push_o        (push),
      .push_stream_o (push_stream),
      .push_data_o   (push_data),
      .lookup_full_i (lookup_full),
      .lookup_push_o (lookup_push),
      .column_valid_i(column_valid),
      .column_i      (column),
      .column_pop_o  (column_pop),
      .carry_valid_i (refill_carry_valid),
      .carry_pop_o   (refill_carry_pop),
      .slot_o        (slot_o)
  );

  uv_boundary_refill u_refill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_stop_i    (job_stop_i),
      .issue_en_i    (refill_open_q),
      .spill_base_i  (job_cfg_i.spill_base),
      .lookup_push_i (lookup_push),
      .lookup_off_i  (push_data.spill_off),
      .lookup_len_i  (push_data.seq_len),
      .lookup_full_o (lookup_full),
      .req_valid_o   (refill_req_valid_o),
      .req_ready_i   (refill_req_ready_i),
      .req_o         (refill_req_o),
      .data_valid_i  (refill_data_valid_i),
      .data_ready_o  (refill_data_ready_o),
      .data_i        (refill_data_i),
      .column_valid_o(column_valid),
      .column_o      (column),
      .column_pop_i  (column_pop),
      .carry_valid_o (refill_carry_valid),
      .carry_pop_i   (refill_carry_pop),
      .carry_push_o  (carry_push),
      .carry_stream_o(carry_stream),
      .carry_data_o  (carry_data),
      .bus_err_o     (refill_err),
      .idle_o        (refill_idle)
  );

  // Positions restart at every pass start, where the taps count from
  uv_boundary_store #(
      .Width  (EntryW),
      .Depth  (StoreDepth),
      .Counted(1'b1),
      .Queries(MaxQueries),
      .OwedW  (PackedCountW)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (job_stop_i || pass_start_i),
      .push_i          (push),
      .push_stream_i   (push_stream),
      .push_data_i     (push_data),
      .read_i          (advance_q),
      .read_stream_i   (parity_q),
      .pop_i           (pop),
      .head_o          (head),
      .full_o          (store_full),
      .empty_o         (store_empty),
      .pop_o           (retire),
      .count_on_i      (packed_q),
      .owed_i          (job_cfg_i.query_count),
      .collect_i       (collect),
      .collect_stream_i(collect_stream),
      .collect_pos_i   (collect_pos),
      .collect_query_i (collect_query)
  );

  uv_boundary_store #(
      .Width(CarryW),
      .Depth(StoreDepth)
  ) u_carry_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (job_stop_i),
      .push_i          (carry_push),
      .push_stream_i   (carry_stream),
      .push_data_i     (carry_data),
      .read_i          (advance_q),
      .read_stream_i   (parity_q),
      .pop_i           (pop & {2{refill_on_q}}),
      .head_o          (carry_head),
      .full_o          (carry_full),
      .empty_o         (carry_empty),
      .pop_o           (carry_pop),
      .count_on_i      (1'b0),
      .owed_i          ('0),
      .collect_i       (1'b0),
      .collect_stream_i(1'b0),
      .collect_pos_i   ('0),
      .collect_query_i ('0)
  );

  uv_boundary_collect #(
      .ResultDepth(ResultDepth)
  ) u_collect (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_stop_i      (job_stop_i),
      .tap_valid_i     (tap_valid_i),
      .tap_ready_o     (tap_ready_o),
      .tap_i           (tap_i),
      .collect_o       (collect),
      .collect_stream_o(collect_stream),
      .collect_pos_o   (collect_pos),
      .collect_query_o (collect_query),
      .entry_i         (head),
      .fifo_count_i    (result_count),
      .push_o          (collect_push),
      .result_o        (collect_result),
      .busy_o          (collect_busy)
  );

  uv_boundary_output #(
      .ResultDepth(ResultDepth)
  ) u_output (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_stop_i      (job_stop_i),
      .in_pass_i       (in_pass_q),
      .refill_on_i     (refill_on_q),
      .spill_on_i      (spill_on_q),
      .result_on_i     (result_on_q),
      .packed_i        (packed_q),
      .capture_i       (advance_q),
      .stream_i        (parity_q),
      .slot_i          (slot_i),
      .stored_i        (~store_empty),
      .head_i          (head),
      .pop_o           (pop),
      .carry_i         (carry_head),
      .spill_valid_o   (spill_valid),
      .spill_stream_o  (spill_stream),
      .spill_first_o   (spill_first),
      .spill_last_o    (spill_last),
      .spill_word_o    (spill_word),
      .spill_h_o       (spill_h),
      .spill_f_o       (spill_f),
      .spill_region_o  (spill_region),
      .spill_score_o   (spill_score),
      .spill_col_o     (spill_col),
      .spill_room_i    (spill_room),
      .collect_push_i  (collect_push),
      .collect_result_i(collect_result),
      .result_count_o  (result_count),
      .result_valid_o  (result_valid_o),
      .result_ready_i  (result_ready_i),
      .result_o        (result_o),
      .room_hold_o     (out_room_hold),
      .room_step_o     (out_room_step),
      .busy_o          (out_busy_slots),
      .seq_done_o      (perf_seq_done_o)
  );

  uv_boundary_spill u_spill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_stop_i  (job_stop_i),
      .spill_base_i(job_cfg_i.spill_base),
      .col_valid_i (spill_valid),
      .col_stream_i(spill_stream),
      .col_first_i (spill_first),
      .col_last_i  (spill_last),
      .col_word_i  (spill_word),
      .col_h_i     (spill_h),
      .col_f_i     (spill_f),
      .col_region_i(spill_region),
      .best_score_i(spill_score),
      .best_col_i  (spill_col),
      .req_valid_o (spill_req_valid_o),
      .req_ready_i (spill_req_ready_i),
      .req_o       (spill_req_o),
      .data_valid_o(spill_data_valid_o),
      .data_ready_i(spill_data_ready_i),
      .data_o      (spill_data_o),
      .resp_valid_i(spill_resp_valid_i),
      .resp_ready_o(spill_resp_ready_o),
      .resp_i      (spill_resp_i),
      .room_o      (spill_room),
      .busy_o      (spill_busy),
      .bus_err_o   (spill_err),
      .idle_o      (spill_idle)
  );

  assign out_busy = out_busy_slots || spill_busy;

  // First bus error of the job, reported once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= 1'b0;
      err_q <= '{valid: 1'b0, code: ERR_NONE, client: CLIENT_SPILL};
    end else begin
      err_q.valid <= 1'b0;
      if (pass_start_i && pass_strip_i == '0) begin
        reported_q <= 1'b0;
      end else if ((spill_err || refill_err) && !reported_q && !job_stop_i) begin
        reported_q <= 1'b1;
        err_q <= '{valid: 1'b1, code: ERR_BUS, client: spill_err ? CLIENT_SPILL : CLIENT_REFILL};
      end
    end
  end

  assign err_o = err_q;

  assign advance_o = advance_copies[Copies-1:2];
  assign pass_done_o = pass_done_q;
  assign idle_o = !in_pass_q && !pending_q && !advance_q && (drain_q == DrainW'(Latency)) &&
      !parity_q && !out_busy && !collect_busy && refill_idle && spill_idle;

  // Performance events
  assign perf_advance_o = advance_q;
  assign perf_stall_in_o = stall_in_q;
  assign perf_stall_out_o = stall_out_q;
  assign perf_cells_o = (advance_q && slot_o.valid) ? rows_q : '0;
  assign perf_in_pass_o = in_pass_q || pending_q;

  // Lint: the boundary reads only a few fields of the job
  logic unused;
  assign unused = ^{job_cfg_i, carry_full, carry_pop};

  // Pass control and array edge
  `UV_ASSERT(PassStartWhenIdle, pass_start_i |-> !in_pass_q && !pending_q && !job_stop_i)
  `UV_ASSERT(PassStartEmptyArray,
             pass_start_i |-> drain_q == DrainW'(Latency) && !parity_q && !advance_q)
  `UV_ASSERT(FlushOnlyBeforeFirstPass, pending_q |-> !primed_q && !in_pass_q)
  `UV_ASSERT(FlushIdleSlots, advance_q && !$past(in_pass_q) |-> !slot_o.valid)
  `UV_ASSERT(PassStartEmptyStore, pass_start_i |-> &store_empty && !out_busy)
  `UV_ASSERT(StripInJob, pass_start_i |-> pass_strip_i < job_cfg_i.num_strips)
  `UV_ASSERT(RowsInStrip,
             pass_start_i && !job_cfg_i.query_packed |-> rows_left != '0 && !rows_left[StripRowW])
  `UV_ASSERT(AdvanceOnlyInPassOrStop, advance_q |-> $past(in_pass_q || pending_q || job_stop_i))
  `UV_ASSERT(AdvanceRegistered, advance_q == $past(advance_d))
  `UV_ASSERT(AdvanceCopiesAgree, advance_copies == '0 || advance_copies == '1)
  `UV_ASSERT(PassEndsEven, pass_done_o |-> !parity_q && drain_q == DrainW'(Latency))
  `UV_ASSERT(PassEndsStoreEmpty, pass_done_o |-> &store_empty)
  `UV_ASSERT(StopEndsDrained, job_stop_i && idle_o |-> &store_empty && !result_valid_o)
  `UV_ASSERT_KNOWN(AdvanceKnown, advance_copies)
  `UV_ASSERT_KNOWN(SlotKnown, advance_q ? {slot_o.valid, slot_o.first} : 2'b00)
  `UV_ASSERT_KNOWN(PassDoneKnown, pass_done_o)
  `UV_ASSERT_KNOWN(IdleKnown, idle_o)

  // Spill and refill
`ifndef SYNTHESIS
  // Spill writes of the strip before that still wait for B
  logic earlier_spill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earlier_spill_q <= 1'b0;
    end else if (pass_start_i) begin
      earlier_spill_q <= !spill_idle;
    end else if (spill_idle) begin
      earlier_spill_q <= 1'b0;
    end
  end

  `UV_ASSERT(RefillAfterSpillDone, refill_req_valid_o |-> !earlier_spill_q)
`endif
  `UV_ASSERT(RefillOnlyInRefillStrip, refill_open_q |-> refill_on_q)
  `UV_ASSERT(NoSpillInLastStrip, spill_valid |-> spill_on_q)
  `UV_ASSERT(PassStartSpillQuiet, pass_start_i && pass_strip_i == '0 |-> spill_idle && refill_idle)
  `UV_ASSERT(PassStartRefillQuiet, pass_start_i |-> refill_idle)
  `UV_ASSERT(CarryWithSequence, carry_push |-> !carry_full[carry_stream])
  `UV_ASSERT(CarryAtPop, pop[0] && refill_on_q |-> !carry_empty[0])
  `UV_ASSERT(CarryAtPopB, pop[1] && refill_on_q |-> !carry_empty[1])
  `UV_ASSERT(NoCarryOutsideRefill, !refill_on_q |-> &carry_empty)
  `UV_ASSERT(ErrOnce, err_o.valid |=> !err_o.valid)

  // Packed pass
  logic packed_start;

  assign packed_start = pass_start_i && job_cfg_i.query_packed;

  `UV_ASSERT(PackedOneStrip,
             packed_start |-> pass_strip_i == '0 && job_cfg_i.num_strips == StripW'(1))
  `UV_ASSERT(PackedRows, packed_start |-> packed_rows_i != '0 && packed_rows_i <= CellsW'(Pes))
  `UV_ASSERT(PackedCount, packed_start |-> job_cfg_i.query_count inside {[1 : MaxQueries]})
`ifndef SYNTHESIS
  logic tap_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_room_q <= 1'b0;
    end else begin
      tap_room_q <= tap_room_i || !in_pass_q || job_stop_i;
    end
  end

  `UV_ASSERT(AdvanceWithTapRoom, advance_q && packed_q |-> tap_room_q)
`endif
  `UV_ASSERT(NoTapsUnpacked, in_pass_q && !packed_q |-> tap_valid_i == '0)
  `UV_ASSERT(NoCollectUnpacked, collect |-> packed_q && in_pass_q)
  `UV_ASSERT(PassEndsCollected, pass_done_o && packed_q |-> !collect_busy && result_count == '0)

  // Every sequence taken in a pass finishes exactly once, every column that
  // enters leaves, and in a spill or refill strip every column is spilled or
  // refilled exactly once
`ifndef SYNTHESIS
  int unsigned seq_taken;
  int unsigned seq_finished;
  int unsigned col_in;
  int unsigned col_spilled;
  int unsigned col_refilled;
  int unsigned carry_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_taken <= 0;
      seq_finished <= 0;
      col_in <= 0;
      col_spilled <= 0;
      col_refilled <= 0;
      carry_taken <= 0;
    end else if (pass_start_i || job_stop_i) begin
      seq_taken <= 0;
      seq_finished <= 0;
      col_in <= 0;
      col_spilled <= 0;
      col_refilled <= 0;
      carry_taken <= 0;
    end else begin
      seq_taken <= seq_taken + 32'(push);
      seq_finished <= seq_finished + 32'($countones(retire));
      col_in <= col_in + 32'(advance_q && slot_o.valid);
      col_spilled <= col_spilled + 32'(spill_valid);
      col_refilled <= col_refilled + 32'(|res_ready_o && refill_on_q);
      carry_taken <= carry_taken + 32'($countones(refill_carry_pop));
    end
  end

  `UV_ASSERT(FinishedNotAhead, seq_finished <= seq_taken)
  `UV_ASSERT(OneResultPerSequence, pass_done_d |-> seq_finished == seq_taken)
  `UV_ASSERT(SpilledNotAhead, col_spilled <= col_in)
  `UV_ASSERT(EveryColumnSpilled, pass_done_d && spill_on_q |-> col_spilled == col_in)
  `UV_ASSERT(EveryColumnRefilled, pass_done_d && refill_on_q |-> col_refilled == col_in)
  `UV_ASSERT(EveryCarryTaken, pass_done_d && refill_on_q |-> carry_taken == seq_taken)
  `UV_ASSERT(NoSpillOutsideStrip, spill_valid |-> !job_stop_i)

  // In a packed pass every query owes one result per sequence, and each tap
  // reports the sequences of a stream in order, one position after another
  int unsigned results_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_out <= 0;
    end else if (pass_start_i || job_stop_i) begin
      results_out <= 0;
    end else begin
      results_out <= results_out + 32'(collect_push);
    end
  end

  `UV_ASSERT(ResultsNotAhead,
             in_pass_q && packed_q |-> results_out <= seq_taken * 32'(job_cfg_i.query_count))
  `UV_ASSERT(EveryQueryOnce,
             pass_done_d && packed_q |-> results_out == seq_taken * 32'(job_cfg_i.query_count))

  for (genvar g = 0; g < QueryGroups; g++) begin : gen_tap_order
    logic [1:0][SeqPosW-1:0] next_pos_q;
    logic                    taken;

    assign taken = tap_valid_i[g] && tap_ready_o[g];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_pos_q <= '0;
      end else if (pass_start_i || job_stop_i) begin
        next_pos_q <= '0;
      end else if (taken) begin
        next_pos_q[tap_i[g].stream] <= tap_i[g].seq_pos + 1'b1;
      end
    end

    `UV_ASSERT(TapInOrder, taken |-> tap_i[g].seq_pos == next_pos_q[tap_i[g].stream])
    `UV_ASSERT(TapQueryInJob, taken |-> PackedCountW'(tap_i[g].query) < job_cfg_i.query_count)
  end
`endif

endmodule
