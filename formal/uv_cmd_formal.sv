// Formal harness of the command processor's queue selection and abort capture
module uv_cmd_formal
  import uv_pkg::*;
#(
    parameter uv_build_e Build       = BUILD_PROTEIN,
    parameter bit        CheckSelect = 1'b1,
    parameter bit        CheckAbort  = 1'b1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input uv_queue_cfg_t [NumQueues-1:0] queue_cfg_i,
    input logic          [NumQueues-1:0] queue_abort_i,
    input logic          [NumQueues-1:0] queue_resume_i,
    input logic          [NumQueues-1:0] queue_ring_reset_i,
    input logic                          enable_i,
    input logic          [    AddrW-1:0] spill_base_i,
    input logic          [    AddrW-1:0] spill_size_i,
    input logic          [    AddrW-1:0] scratch_base_i,
    input logic          [    AddrW-1:0] scratch_size_i,
    input logic                          rd_req_ready_i,
    input logic                          rd_data_valid_i,
    input uv_dma_rdata_t                 rd_data_i,
    input logic                          prof_done_i,
    input logic                          pass_done_i,
    input logic                          list_done_i,
    input logic                          tb_done_i,
    input logic                          cmpl_ready_i,
    input logic                          cmpl_done_i,
    input logic                          cmpl_err_i,
    input uv_unit_err_t  [ NumUnits-1:0] unit_err_i,
    input logic          [ NumUnits-1:0] unit_idle_i
);

  localparam int unsigned BeatCountW = $clog2(DescBeats + 1);

  uv_queue_state_t [NumQueues-1:0] queue_state;
  logic            [NumQueues-1:0] queue_busy;
  logic                            job_end_valid;
  uv_job_end_t                     job_end;
  logic                            busy;
  logic            [   QueueW-1:0] active_queue;
  logic                            rd_req_valid;
  uv_dma_req_t                     rd_req;
  logic                            rd_data_ready;
  uv_job_cfg_t                     job_cfg;
  logic                            job_start;
  logic                            job_stop;
  logic                            prof_start;
  logic            [   StripW-1:0] prof_strip;
  logic                            pass_start;
  logic            [   StripW-1:0] pass_strip;
  logic                            list_start;
  logic                            tb_start;
  logic                            cmpl_valid;
  uv_cmpl_req_t                    cmpl;

  uv_cmd #(
      .Build(Build)
  ) u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .queue_cfg_i       (queue_cfg_i),
      .queue_abort_i     (queue_abort_i),
      .queue_resume_i    (queue_resume_i),
      .queue_ring_reset_i(queue_ring_reset_i),
      .enable_i          (enable_i),
      .spill_base_i      (spill_base_i),
      .spill_size_i      (spill_size_i),
      .scratch_base_i    (scratch_base_i),
      .scratch_size_i    (scratch_size_i),
      .queue_state_o     (queue_state),
      .queue_busy_o      (queue_busy),
      .job_end_valid_o   (job_end_valid),
      .job_end_o         (job_end),
      .busy_o            (busy),
      .active_queue_o    (active_queue),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (rd_req),
      .rd_data_valid_i   (rd_data_valid_i),
      .rd_data_ready_o   (rd_data_ready),
      .rd_data_i         (rd_data_i),
      .job_cfg_o         (job_cfg),
      .job_start_o       (job_start),
      .job_stop_o        (job_stop),
      .prof_start_o      (prof_start),
      .prof_strip_o      (prof_strip),
      .prof_done_i       (prof_done_i),
      .pass_start_o      (pass_start),
      .pass_strip_o      (pass_strip),
      .pass_done_i       (pass_done_i),
      .list_start_o      (list_start),
      .list_done_i       (list_done_i),
      .tb_start_o        (tb_start),
      .tb_done_i         (tb_done_i),
      .cmpl_valid_o      (cmpl_valid),
      .cmpl_ready_i      (cmpl_ready_i),
      .cmpl_o            (cmpl),
      .cmpl_done_i       (cmpl_done_i),
      .cmpl_err_i        (cmpl_err_i),
      .unit_err_i        (unit_err_i),
      .unit_idle_i       (unit_idle_i)
  );

  // Two solver steps per clock cycle, so that the gated clocks are modelled
  uv_formal_clock u_clock (.clk_i(clk_i));

  // Start in reset and stay out of it
  logic first_q = 1'b1;
  logic running_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  logic [NumQueues-1:0] ring_reset_q;

  // Registers and host, as the register block drives them. A ring reset
  // follows an idle cycle of its queue and clears the tail a cycle later. The
  // host never fills a ring, so a doorbell never moves the tail onto the head.
  logic [NumQueues-1:0][QueueIdxW-1:0] tail_q;
  logic [NumQueues-1:0][QueueIdxW-1:0] size_q;
  logic [NumQueues-1:0] ring_idle_q;

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumQueues; q++) begin
      tail_q[q] <= queue_cfg_i[q].tail;
      size_q[q] <= queue_cfg_i[q].size;
      ring_idle_q[q] <= (queue_state[q].head == queue_cfg_i[q].tail) && !queue_busy[q];
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      assume (queue_cfg_i[q].tail < queue_cfg_i[q].size || queue_cfg_i[q].tail == '0);
      if (running_q) begin
        assume (!queue_ring_reset_i[q] || ring_idle_q[q]);
        if (!queue_ring_reset_i[q]) begin
          assume (queue_cfg_i[q].size == size_q[q]);
        end
        if (ring_reset_q[q]) begin
          assume (queue_cfg_i[q].tail == '0);
        end else if (!queue_ring_reset_i[q]) begin
          assume (queue_cfg_i[q].tail == tail_q[q] || queue_cfg_i[q].tail != queue_state[q].head);
        end
      end
    end
    // Units report codes below 8 and never the abort code
    for (int k = 0; k < NumUnits; k++) begin
      assume (!unit_err_i[k].valid ||
              (unit_err_i[k].code != ERR_ABORTED && unit_err_i[k].code < 8'd8));
    end
  end

  // The descriptor read returns its four beats after the request only
  logic [BeatCountW-1:0] beats_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed_q <= '0;
    end else begin
      beats_owed_q <= beats_owed_q + ((rd_req_valid && rd_req_ready_i) ? BeatCountW'(DescBeats) : '0)
          - BeatCountW'(rd_data_valid_i);
    end
  end

  always_comb begin
    assume (!rd_data_valid_i || beats_owed_q != '0);
  end

  // Queues that may start a job, from the ports
  logic [NumQueues-1:0] startable;
  logic [QueueW-1:0] first_startable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_reset_q <= '1;
    end else begin
      ring_reset_q <= queue_ring_reset_i;
    end
  end

  always_comb begin
    first_startable = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      startable[q] = enable_i && !ring_reset_q[q] && !queue_state[q].halted &&
          (queue_state[q].head != tail_q[q]);
      if (startable[q]) begin
        first_startable = QueueW'(q);
      end
    end
  end

  logic was_busy_q;
  logic [NumQueues-1:0] startable_q;
  logic [QueueW-1:0] first_startable_q;
  logic [QueueW-1:0] active_queue_q;
  logic job_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_busy_q <= 1'b0;
      startable_q <= '0;
      first_startable_q <= '0;
      active_queue_q <= '0;
      job_end_q <= 1'b0;
    end else begin
      was_busy_q <= busy;
      startable_q <= startable;
      first_startable_q <= first_startable;
      active_queue_q <= active_queue;
      job_end_q <= job_end_valid;
    end
  end

  // Abort ranges per queue, and whether the running job must end aborted
  logic [NumQueues-1:0] range_live_q;
  logic [NumQueues-1:0][QueueIdxW-1:0] range_end_q;
  logic [NumQueues-1:0] range_open;
  logic committed_q;
  logic committed;
  logic must_abort_q;
  logic job_begin;

  assign job_begin = busy && !was_busy_q;

  // The completion handshake is the commit point, and a job already stopping keeps its code
  assign committed = committed_q || (cmpl_valid && cmpl_ready_i) || job_stop;

  for (genvar q = 0; q < NumQueues; q++) begin : g_range
    assign range_open[q] = range_live_q[q] &&
        ((busy && active_queue == QueueW'(q)) || queue_state[q].head != range_end_q[q]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_live_q <= '0;
      range_end_q  <= '0;
      committed_q  <= 1'b0;
      must_abort_q <= 1'b0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (queue_ring_reset_i[q]) begin
          range_live_q[q] <= 1'b0;
        end else if (queue_abort_i[q]) begin
          range_live_q[q] <= 1'b1;
          range_end_q[q]  <= queue_cfg_i[q].tail;
        end else begin
          range_live_q[q] <= range_open[q];
        end
      end

      if (!busy || job_end_valid) begin
        committed_q  <= 1'b0;
        must_abort_q <= 1'b0;
      end else begin
        committed_q <= committed;
        if ((job_begin && range_open[active_queue]) || (queue_abort_i[active_queue] && !committed)) begin
          must_abort_q <= 1'b1;
        end
      end
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (!first_q && CheckSelect) begin
      // Strict priority
      assert (!(busy && !was_busy_q) || (startable_q != '0 && active_queue == first_startable_q));
      assert (!running_q || was_busy_q || busy || startable_q == '0);

      // No preemption, and jobs end once, at the head of their queue
      assert (!(busy && was_busy_q && !job_end_q) || active_queue == active_queue_q);
      assert (!(was_busy_q && !busy) || job_end_q);
      assert (!job_end_valid || (busy && job_end.queue == active_queue));
      assert (!job_end_valid || job_end.desc_index == queue_state[active_queue].head);
      assert (!job_end_q || !busy);
    end

    // Abort capture
    if (!first_q && CheckAbort) begin
      if (job_end_valid && !job_end.reg_only) begin
        assert ((job_end.code == ERR_ABORTED) == must_abort_q);
      end
      cover (job_end_valid && !job_end.reg_only && job_end.code == ERR_ABORTED && !job_begin);
    end
  end

  // Induction lemmas of the abort capture. The sequencer states are numbered
  // in their declaration order: fetch 1 to 5, decision 6, job 7 to 12, commit
  // 13, stop 14 and end 15.
  logic [3:0] state;
  logic [NumQueues-1:0] abort_pending;

  assign state = u_cmd.state_q;
  assign abort_pending = u_cmd.abort_pending_q;

  always_ff @(posedge clk_i) begin
    if (!first_q && CheckAbort) begin
      for (int q = 0; q < NumQueues; q++) begin
        assert (!abort_pending[q] || (range_live_q[q] && range_end_q[q] == u_cmd.abort_index[q] &&
                                      queue_state[q].head != range_end_q[q]));
        assert (!range_open[q] || abort_pending[q]);
      end
      assert (!busy || tail_q[active_queue] != queue_state[active_queue].head);
      assert (busy || (!must_abort_q && !committed_q));
      assert (!(state >= 4'd2 && state <= 4'd6) || must_abort_q == abort_pending[active_queue]);
      assert (state < 4'd7 || u_cmd.reg_only_q || must_abort_q == (u_cmd.code_q == ERR_ABORTED));
      assert (state > 4'd6 || !committed_q);
      assert (state > 4'd12 || u_cmd.stopped_q || !committed_q);
      assert (!(state == 4'd13 || (state == 4'd15 && !u_cmd.reg_only_q)) || committed_q);
      assert (!(u_cmd.stopped_q && state >= 4'd12 && state != 4'd14) || committed_q ||
              u_cmd.reg_only_q);
      assert (state != 4'd14 || u_cmd.stopped_q);
      assert (!(state >= 4'd7 && state <= 4'd11) || !u_cmd.stopped_q);
    end
  end

  // The start and stop flops are high in exactly the start and stop states
  always_ff @(posedge clk_i) begin
    if (!first_q) begin
      assert (job_start == (state == 4'd7));
      assert (job_stop == (state == 4'd14));
    end
  end

endmodule
