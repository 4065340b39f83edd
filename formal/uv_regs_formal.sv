// Formal harness of the APB handshake and the 32-bit performance counters of uv_regs
module uv_regs_formal
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic            [ ApbAddrW-1:0] paddr_i,
    input logic            [ ApbDataW-1:0] pwdata_i,
    input logic            [          3:0] pstrb_i,
    input logic            [          2:0] pprot_i,
    input uv_queue_state_t [NumQueues-1:0] queue_state_i,
    input logic            [NumQueues-1:0] queue_busy_i,
    input logic                            job_end_valid_i,
    input uv_job_end_t                     job_end_i,
    input logic                            busy_i,
    input logic            [   QueueW-1:0] active_queue_i,
    input uv_perf_t                        perf_i,
    input logic            [          2:0] counter_i
);

  localparam int unsigned NumCounters = 6;
  localparam logic [ApbAddrW-1:0] FirstCounter = 12'h218;
  localparam logic [ApbAddrW-1:0] PerfCtrlAddr = 12'h230;

  logic          [ ApbDataW-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  uv_queue_cfg_t [NumQueues-1:0] queue_cfg;
  logic          [NumQueues-1:0] queue_abort;
  logic          [NumQueues-1:0] queue_resume;
  logic          [NumQueues-1:0] queue_ring_reset;
  logic                          enable;
  logic          [    AddrW-1:0] spill_base;
  logic          [    AddrW-1:0] spill_size;
  logic          [    AddrW-1:0] scratch_base;
  logic          [    AddrW-1:0] scratch_size;
  logic                          irq;

  uv_regs #(
      .Build(Build)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .queue_cfg_o       (queue_cfg),
      .queue_abort_o     (queue_abort),
      .queue_resume_o    (queue_resume),
      .queue_ring_reset_o(queue_ring_reset),
      .enable_o          (enable),
      .spill_base_o      (spill_base),
      .spill_size_o      (spill_size),
      .scratch_base_o    (scratch_base),
      .scratch_size_o    (scratch_size),
      .queue_state_i     (queue_state_i),
      .queue_busy_i      (queue_busy_i),
      .job_end_valid_i   (job_end_valid_i),
      .job_end_i         (job_end_i),
      .busy_i            (busy_i),
      .active_queue_i    (active_queue_i),
      .perf_i            (perf_i),
      .irq_o             (irq)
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

  // APB: an access phase follows its setup phase with the same transfer and
  // lasts until PREADY
  logic setup_q;
  logic wait_q;
  logic [ApbAddrW+ApbDataW+4:0] transfer_q;
  logic [2:0] counter_q;

  always_ff @(posedge clk_i) begin
    setup_q    <= psel_i && !penable_i;
    wait_q     <= psel_i && penable_i && !pready;
    transfer_q <= {pwrite_i, paddr_i, pwdata_i, pstrb_i};
    counter_q  <= counter_i;
  end

  always_comb begin
    assume (!penable_i || psel_i);
    assume (int'(counter_i) < NumCounters);
    if (running_q) begin
      assume (counter_i == counter_q);
      assume (penable_i == (setup_q || wait_q));
      if (penable_i) begin
        assume ({pwrite_i, paddr_i, pwdata_i, pstrb_i} == transfer_q);
      end
    end
  end

  // Handshake: one wait state, then ready with the registered response
  always_ff @(posedge clk_i) begin
    if (running_q) begin
      if (psel_i && penable_i && setup_q) begin
        assert (!pready);
      end
      if (psel_i && penable_i && wait_q) begin
        assert (pready);
      end
      if (!pready) begin
        assert (prdata == '0 && !pslverr);
      end
      cover (psel_i && penable_i && pready && !pwrite_i);
    end
  end

  // Events of each counter, in address order as the register map lists them
  logic [NumCounters-1:0] events;
  logic watched_event;
  logic clear;
  logic [ApbDataW-1:0] model_q;
  logic [1:0] event_seen_q;
  logic [2:0] clear_seen_q;

  assign events = {
    perf_i.tb_busy,
    perf_i.hit,
    perf_i.seq_done,
    perf_i.busy && !perf_i.in_pass,
    perf_i.stall_out,
    perf_i.stall_in
  };
  // A transfer acts in its first access cycle, the one without PREADY
  assign watched_event = events[counter_i];
  assign clear = psel_i && penable_i && !pready && pwrite_i && paddr_i == PerfCtrlAddr &&
      pstrb_i[0] && pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= '0;
      event_seen_q <= '0;
      clear_seen_q <= '0;
    end else begin
      model_q <= clear ? '0 : model_q + ApbDataW'(watched_event);
      event_seen_q <= {event_seen_q[0], watched_event};
      clear_seen_q <= {clear_seen_q[1:0], clear};
    end
  end

  // A read sampled after two quiet cycles returns the events since reset or
  // the last clear, one cycle later with PREADY
  logic sampled_q;
  logic [ApbDataW-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q  <= 1'b0;
      expected_q <= '0;
    end else begin
      sampled_q <= psel_i && penable_i && !pready && !pwrite_i &&
          paddr_i == FirstCounter + ApbAddrW'(4 * counter_i) &&
          event_seen_q == '0 && clear_seen_q == '0;
      expected_q <= model_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // Induction lemma: the counter trails the model by the event in flight
    if (running_q && !clear_seen_q[0]) begin
      assert (u_regs.narrow_q[counter_i] == model_q - ApbDataW'(event_seen_q[0]));
    end
    if (running_q && sampled_q) begin
      assert (pready && prdata == expected_q);
      cover (expected_q == ApbDataW'(3));
    end
  end

endmodule
