// Register file and interrupt. An APB4 completer on the block clock with one
// wait state: the first access cycle samples the read mux and the error into
// registers and performs the write, and the second presents them with PREADY.
// Queue controls go to the command processor as one-cycle pulses, and the job
// ends it reports update the completion counts, the interrupt status and the
// error capture.
`include "uv_assert.svh"

module uv_regs
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic            [ ApbAddrW-1:0] paddr_i,
    input  logic            [ ApbDataW-1:0] pwdata_i,
    input  logic            [          3:0] pstrb_i,
    input  logic            [          2:0] pprot_i,
    output logic            [ ApbDataW-1:0] prdata_o,
    output logic                            pready_o,
    output logic                            pslverr_o,
    output uv_queue_cfg_t   [NumQueues-1:0] queue_cfg_o,
    output logic            [NumQueues-1:0] queue_abort_o,
    output logic            [NumQueues-1:0] queue_resume_o,
    output logic            [NumQueues-1:0] queue_ring_reset_o,
    output logic                            enable_o,
    output logic            [    AddrW-1:0] spill_base_o,
    output logic            [    AddrW-1:0] spill_size_o,
    output logic            [    AddrW-1:0] scratch_base_o,
    output logic            [    AddrW-1:0] scratch_size_o,
    input  uv_queue_state_t [NumQueues-1:0] queue_state_i,
    input  logic            [NumQueues-1:0] queue_busy_i,
    input  logic                            job_end_valid_i,
    input  uv_job_end_t                     job_end_i,
    input  logic                            busy_i,
    input  logic            [   QueueW-1:0] active_queue_i,
    input  uv_perf_t                        perf_i,
    output logic                            irq_o
);

  localparam int unsigned Pes = build_pes(Build);
  localparam logic [7:0] Version = 8'h01;
  localparam int unsigned IrqW = 2 * NumQueues;
  localparam int unsigned CountW = 32;
  localparam int unsigned PageOffW = 12;
  localparam int unsigned AreaHiW = AddrW - 32;
  localparam int unsigned RingOffW = $clog2(DescBytes);
  localparam int unsigned CellsW = $bits(perf_i.cells);
  localparam int unsigned CodeW = 3;
  localparam int unsigned ErrW = $bits(uv_err_e);

  // Word index in the global window
  localparam logic [3:0] GlbId = 4'h0;
  localparam logic [3:0] GlbCtrl = 4'h1;
  localparam logic [3:0] GlbStatus = 4'h2;
  localparam logic [3:0] GlbIrqStatus = 4'h4;
  localparam logic [3:0] GlbIrqEnable = 4'h5;
  localparam logic [3:0] GlbErrInfo = 4'h6;
  localparam logic [3:0] GlbSpillLo = 4'h8;
  localparam logic [3:0] GlbSpillHi = 4'h9;
  localparam logic [3:0] GlbSpillSize = 4'ha;
  localparam logic [3:0] GlbScrLo = 4'hc;
  localparam logic [3:0] GlbScrHi = 4'hd;
  localparam logic [3:0] GlbScrSize = 4'he;

  // Word index in a queue's window
  localparam logic [2:0] QBaseLo = 3'd0;
  localparam logic [2:0] QBaseHi = 3'd1;
  localparam logic [2:0] QSize = 3'd2;
  localparam logic [2:0] QTail = 3'd3;
  localparam logic [2:0] QHead = 3'd4;
  localparam logic [2:0] QStatus = 3'd5;
  localparam logic [2:0] QCtrl = 3'd6;
  localparam logic [2:0] QDone = 3'd7;

  // Word index in the counter window
  localparam logic [3:0] PerfBusyLo = 4'd0;
  localparam logic [3:0] PerfStallIn = 4'd6;
  localparam logic [3:0] PerfCtrl = 4'd12;

  // Counters: three 64-bit ones, then six 32-bit ones in address order
  localparam int unsigned NumWide = 3;
  localparam int unsigned NumNarrow = 6;
  localparam int unsigned WideBusy = 0;
  localparam int unsigned WideAdvance = 1;
  localparam int unsigned WideCells = 2;

  // Address decode
  logic              in_global;
  logic              in_queue;
  logic              in_perf;
  logic [       3:0] glb_index;
  logic [QueueW-1:0] q_sel;
  logic [       2:0] q_reg;
  logic [       3:0] perf_index;
  logic              glb_mapped;
  logic              mapped;
  logic              aligned;

  assign in_global = (paddr_i[11:6] == 6'h00);
  assign in_queue = (paddr_i[11:7] == 5'h02);
  assign in_perf = (paddr_i[11:6] == 6'h08);
  assign glb_index = paddr_i[5:2];
  assign q_sel = paddr_i[5+:QueueW];
  assign q_reg = paddr_i[4:2];
  assign perf_index = paddr_i[5:2];
  assign aligned = (paddr_i[1:0] == 2'b00);

  always_comb begin
    unique case (glb_index)
      GlbId, GlbCtrl, GlbStatus, GlbIrqStatus, GlbIrqEnable, GlbErrInfo, GlbSpillLo,
      GlbSpillHi, GlbSpillSize, GlbScrLo, GlbScrHi, GlbScrSize:
      glb_mapped = 1'b1;
      default: glb_mapped = 1'b0;
    endcase
  end

  assign mapped = (in_global && glb_mapped) || in_queue || (in_perf && perf_index <= PerfCtrl);

  // Register state
  logic                                      enable_q;
  logic       [     IrqW-1:0]                irq_status_q;
  logic       [     IrqW-1:0]                irq_status_d;
  logic       [     IrqW-1:0]                irq_enable_q;
  logic       [     IrqW-1:0]                irq_enable_d;
  logic                                      irq_q;
  uv_err_e                                   err_code_q;
  logic       [   QueueW-1:0]                err_queue_q;
  uv_client_e                                err_client_q;
  logic       [QueueIdxW-1:0]                err_index_q;
  logic       [  31:PageOffW]                spill_lo_q;
  logic       [  AreaHiW-1:0]                spill_hi_q;
  logic       [  31:PageOffW]                spill_size_q;
  logic       [  31:PageOffW]                scratch_lo_q;
  logic       [  AreaHiW-1:0]                scratch_hi_q;
  logic       [  31:PageOffW]                scratch_size_q;
  logic       [NumQueues-1:0][  31:RingOffW] ring_base_lo;
  logic       [NumQueues-1:0][  AreaHiW-1:0] ring_base_hi;
  logic       [NumQueues-1:0][QueueIdxW-1:0] ring_size;
  logic       [NumQueues-1:0][QueueIdxW-1:0] tail_q;
  logic       [NumQueues-1:0][   CountW-1:0] done_count;
  logic       [NumQueues-1:0]                abort_q;
  logic       [NumQueues-1:0]                resume_q;
  logic       [NumQueues-1:0]                ring_reset_q;

  // Counter state
  logic       [  NumWide-1:0][   CountW-1:0] wide_lo_q;
  logic       [  NumWide-1:0][   CountW-1:0] wide_hi_q;
  logic       [  NumWide-1:0]                wide_carry_q;
  logic       [  NumWide-1:0][   CountW-1:0] captured;
  logic       [  NumWide-1:0]                capture_load_q;
  logic       [NumNarrow-1:0][   CountW-1:0] narrow_q;
  logic       [  NumWide-1:0][   CellsW-1:0] wide_step_q;
  logic       [NumNarrow-1:0]                narrow_step_q;

  // Queue status seen by the host
  logic       [NumQueues-1:0]                halted;
  logic       [NumQueues-1:0]                pending;
  logic       [NumQueues-1:0]                queue_idle;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_status
    assign halted[q] = queue_state_i[q].halted;
    assign pending[q] = (queue_state_i[q].head != tail_q[q]);
    assign queue_idle[q] = !pending[q] && !queue_busy_i[q];
  end

  // Read words, zero where unmapped or write-only
  localparam int unsigned NumWindowWords = 16;
  localparam int unsigned NumQueueWords = 8;

  logic [NumWindowWords-1:0][ApbDataW-1:0] glb_word;
  logic [NumWindowWords-1:0][ApbDataW-1:0] perf_word;
  logic [NumQueues-1:0][NumQueueWords-1:0][ApbDataW-1:0] queue_word;

  always_comb begin
    glb_word = '0;
    glb_word[GlbId][7:0] = Version;
    glb_word[GlbId][8] = (Build == BUILD_NUCLEOTIDE);
    glb_word[GlbId][31:16] = 16'(Pes);
    glb_word[GlbCtrl][0] = enable_q;
    glb_word[GlbStatus][0] = busy_i;
    glb_word[GlbStatus][2:1] = busy_i ? active_queue_i : '0;
    glb_word[GlbStatus][7:4] = halted;
    glb_word[GlbStatus][11:8] = pending;
    glb_word[GlbIrqStatus][IrqW-1:0] = irq_status_q;
    glb_word[GlbIrqEnable][IrqW-1:0] = irq_enable_q;
    glb_word[GlbErrInfo][7:0] = err_code_q;
    glb_word[GlbErrInfo][9:8] = err_queue_q;
    glb_word[GlbErrInfo][15:12] = err_client_q;
    glb_word[GlbErrInfo][31:16] = err_index_q;
    glb_word[GlbSpillLo][31:PageOffW] = spill_lo_q;
    glb_word[GlbSpillHi][AreaHiW-1:0] = spill_hi_q;
    glb_word[GlbSpillSize][31:PageOffW] = spill_size_q;
    glb_word[GlbScrLo][31:PageOffW] = scratch_lo_q;
    glb_word[GlbScrHi][AreaHiW-1:0] = scratch_hi_q;
    glb_word[GlbScrSize][31:PageOffW] = scratch_size_q;

    queue_word = '0;
    for (int q = 0; q < NumQueues; q++) begin
      queue_word[q][QBaseLo][31:RingOffW] = ring_base_lo[q];
      queue_word[q][QBaseHi][AreaHiW-1:0] = ring_base_hi[q];
      queue_word[q][QSize][QueueIdxW-1:0] = ring_size[q];
      queue_word[q][QTail][QueueIdxW-1:0] = tail_q[q];
      queue_word[q][QHead][QueueIdxW-1:0] = queue_state_i[q].head;
      queue_word[q][QStatus][7:0] = queue_state_i[q].halt_code;
      queue_word[q][QStatus][8] = queue_state_i[q].halted;
      queue_word[q][QStatus][31:16] = queue_state_i[q].halt_index;
      queue_word[q][QDone] = done_count[q];
    end

    perf_word = '0;
    for (int i = 0; i < NumWide; i++) begin
      perf_word[int'(PerfBusyLo)+2*i]   = wide_lo_q[i];
      perf_word[int'(PerfBusyLo)+2*i+1] = captured[i];
    end
    for (int i = 0; i < NumNarrow; i++) begin
      perf_word[int'(PerfStallIn)+i] = narrow_q[i];
    end
  end

  // Read mux, an AND-OR of one-hot word selects
  logic [ApbDataW-1:0] rdata;

  always_comb begin
    rdata = '0;
    for (int i = 0; i < NumWindowWords; i++) begin
      rdata |= {ApbDataW{in_global && glb_index == 4'(i)}} & glb_word[i];
      rdata |= {ApbDataW{in_perf && perf_index == 4'(i)}} & perf_word[i];
    end
    for (int q = 0; q < NumQueues; q++) begin
      for (int r = 0; r < NumQueueWords; r++) begin
        rdata |= {ApbDataW{in_queue && q_sel == QueueW'(q) && q_reg == 3'(r)}} & queue_word[q][r];
      end
    end
  end

  // Access phase and error response
  logic                access;
  logic                ready_q;
  logic [ApbDataW-1:0] prdata_q;
  logic                pslverr_q;
  logic [ApbDataW-1:0] strobe_mask;
  logic [ApbDataW-1:0] wdata_strobed;
  logic [ApbDataW-1:0] wdata_merged;
  logic                ring_write;
  logic                tail_write;
  logic                write_refused;
  logic                access_error;
  logic                write_access;
  logic                read_ok;

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{pstrb_i[b]}};
  end

  assign wdata_strobed = pwdata_i & strobe_mask;
  assign wdata_merged  = (rdata & ~strobe_mask) | wdata_strobed;

  // The new tail is merged from the selected queue's tail and checked
  // against its size by one shared compare
  logic [QueueIdxW-1:0] tail_merged;
  logic                 tail_fits;

  assign tail_merged = (tail_q[q_sel] & ~strobe_mask[QueueIdxW-1:0]) | wdata_strobed[QueueIdxW-1:0];
  assign tail_fits = (tail_merged < ring_size[q_sel]);
  assign ring_write = in_queue && (q_reg == QBaseLo || q_reg == QBaseHi || q_reg == QSize);
  assign tail_write = in_queue && (q_reg == QTail);
  assign write_refused = (ring_write && !queue_idle[q_sel]) || (tail_write && !tail_fits);
  assign access_error = !aligned || !mapped || (pwrite_i && write_refused);

  // The first access cycle is the only one that acts. An access held through
  // a reset starts over with its first cycle after the release.
  assign access = psel_i && penable_i && !ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      ready_q   <= access;
      prdata_q  <= (access && !pwrite_i) ? rdata : '0;
      pslverr_q <= access && access_error;
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // Write strobes per register. Each one checks only its own refusal, which
  // keeps the tail compare off the other registers' enables; unmapped words
  // match no register.
  logic glb_write;
  logic ring_accept;
  logic tail_accept;
  logic ctrl_write;
  logic perf_clear;

  assign write_access = access && pwrite_i && aligned;
  assign read_ok = access && !pwrite_i && aligned;
  assign glb_write = write_access && in_global;
  assign ring_accept = write_access && ring_write && queue_idle[q_sel];
  assign tail_accept = write_access && tail_write && tail_fits;
  assign ctrl_write = write_access && in_queue && q_reg == QCtrl;
  assign perf_clear = write_access && in_perf && perf_index == PerfCtrl && wdata_strobed[0];

  // Interrupt status, a set in the same cycle as a clear wins
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    if (job_end_valid_i) begin
      irq_set[{1'b0, job_end_i.queue}] = 1'b1;
      irq_set[{1'b1, job_end_i.queue}] = job_end_i.reg_only;
    end
  end

  assign irq_clear = (glb_write && glb_index == GlbIrqStatus) ? wdata_strobed[IrqW-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = (glb_write && glb_index == GlbIrqEnable) ?
      wdata_merged[IrqW-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Global settings. The wide registers load through clock gates, one per
  // register, in place of an enable on every flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else if (glb_write && glb_index == GlbCtrl) begin
      enable_q <= wdata_merged[0];
    end
  end

  localparam int unsigned NumAreaRegs = 6;
  localparam logic [NumAreaRegs-1:0][3:0] AreaIndex = {
    GlbScrSize, GlbScrHi, GlbScrLo, GlbSpillSize, GlbSpillHi, GlbSpillLo
  };

  logic [NumAreaRegs-1:0] area_clk;

  for (genvar r = 0; r < NumAreaRegs; r++) begin : g_area_gate
    uv_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (glb_write && glb_index == AreaIndex[r]),
        .test_en_i(1'b0),
        .clk_o    (area_clk[r])
    );
  end

  always_ff @(posedge area_clk[0] or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_lo_q <= '0;
    end else begin
      spill_lo_q <= wdata_merged[31:PageOffW];
    end
  end

  always_ff @(posedge area_clk[1] or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_hi_q <= '0;
    end else begin
      spill_hi_q <= wdata_merged[AreaHiW-1:0];
    end
  end

  always_ff @(posedge area_clk[2] or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_size_q <= '0;
    end else begin
      spill_size_q <= wdata_merged[31:PageOffW];
    end
  end

  always_ff @(posedge area_clk[3] or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_lo_q <= '0;
    end else begin
      scratch_lo_q <= wdata_merged[31:PageOffW];
    end
  end

  always_ff @(posedge area_clk[4] or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_hi_q <= '0;
    end else begin
      scratch_hi_q <= wdata_merged[AreaHiW-1:0];
    end
  end

  always_ff @(posedge area_clk[5] or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_size_q <= '0;
    end else begin
      scratch_size_q <= wdata_merged[31:PageOffW];
    end
  end

  assign enable_o = enable_q;
  assign spill_base_o = {spill_hi_q, spill_lo_q, {PageOffW{1'b0}}};
  assign spill_size_o = {{AreaHiW{1'b0}}, spill_size_q, {PageOffW{1'b0}}};
  assign scratch_base_o = {scratch_hi_q, scratch_lo_q, {PageOffW{1'b0}}};
  assign scratch_size_o = {{AreaHiW{1'b0}}, scratch_size_q, {PageOffW{1'b0}}};

  // Error capture, the client is kept for bus errors only. Every code is
  // below 8, so only its low bits are stored.
  logic err_clk;

  uv_clock_gate u_err_gate (
      .clk_i    (clk_i),
      .en_i     (job_end_valid_i && job_end_i.code != ERR_NONE),
      .test_en_i(1'b0),
      .clk_o    (err_clk)
  );

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      err_code_q   <= ERR_NONE;
      err_queue_q  <= '0;
      err_client_q <= CLIENT_CMD;
      err_index_q  <= '0;
    end else begin
      err_code_q   <= uv_err_e'(ErrW'(job_end_i.code[CodeW-1:0]));
      err_queue_q  <= job_end_i.queue;
      err_client_q <= (job_end_i.code == ERR_BUS) ? job_end_i.client : CLIENT_CMD;
      err_index_q  <= job_end_i.desc_index;
    end
  end

  // Ring configuration and doorbells
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      abort_q <= '0;
      resume_q <= '0;
      ring_reset_q <= '0;
    end else begin
      abort_q <= '0;
      resume_q <= '0;
      ring_reset_q <= '0;

      // The tail is cleared together with the head, one cycle after the write
      for (int q = 0; q < NumQueues; q++) begin
        if (ring_reset_q[q]) begin
          tail_q[q] <= '0;
        end
      end

      if (ring_accept) begin
        ring_reset_q[q_sel] <= 1'b1;
      end

      if (tail_accept) begin
        tail_q[q_sel] <= tail_merged;
      end

      if (ctrl_write) begin
        abort_q[q_sel]  <= wdata_strobed[0];
        resume_q[q_sel] <= wdata_strobed[1];
      end
    end
  end

  // Ring base and size, each register behind its own clock gate
  for (genvar q = 0; q < NumQueues; q++) begin : g_ring_regs
    logic                 base_lo_clk;
    logic                 base_hi_clk;
    logic                 size_clk;
    logic                 this_queue;
    logic [  31:RingOffW] base_lo_q;
    logic [  AreaHiW-1:0] base_hi_q;
    logic [QueueIdxW-1:0] size_q;

    assign this_queue = ring_accept && (q_sel == QueueW'(q));

    uv_clock_gate u_base_lo_gate (
        .clk_i    (clk_i),
        .en_i     (this_queue && q_reg == QBaseLo),
        .test_en_i(1'b0),
        .clk_o    (base_lo_clk)
    );

    uv_clock_gate u_base_hi_gate (
        .clk_i    (clk_i),
        .en_i     (this_queue && q_reg == QBaseHi),
        .test_en_i(1'b0),
        .clk_o    (base_hi_clk)
    );

    uv_clock_gate u_size_gate (
        .clk_i    (clk_i),
        .en_i     (this_queue && q_reg == QSize),
        .test_en_i(1'b0),
        .clk_o    (size_clk)
    );

    always_ff @(posedge base_lo_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        base_lo_q <= '0;
      end else begin
        base_lo_q <= wdata_merged[31:RingOffW];
      end
    end

    always_ff @(posedge base_hi_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        base_hi_q <= '0;
      end else begin
        base_hi_q <= wdata_merged[AreaHiW-1:0];
      end
    end

    always_ff @(posedge size_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        size_q <= '0;
      end else begin
        size_q <= wdata_merged[QueueIdxW-1:0];
      end
    end

    assign ring_base_lo[q] = base_lo_q;
    assign ring_base_hi[q] = base_hi_q;
    assign ring_size[q] = size_q;
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_cfg
    assign queue_cfg_o[q].base = {ring_base_hi[q], ring_base_lo[q], {RingOffW{1'b0}}};
    assign queue_cfg_o[q].size = ring_size[q];
    assign queue_cfg_o[q].tail = tail_q[q];
  end

  assign queue_abort_o = abort_q;
  assign queue_resume_o = resume_q;
  assign queue_ring_reset_o = ring_reset_q;

  // Counter adds as plain carry chains. Every counter has a whole cycle for
  // its add, and the mapper's parallel-prefix adders took about twice the area.
  function automatic logic [CountW:0] chain_add(logic [CountW-1:0] value, logic [CountW-1:0] step);
    logic            carry;
    logic [CountW:0] sum;
    carry = 1'b0;
    for (int i = 0; i < CountW; i++) begin
      sum[i] = value[i] ^ step[i] ^ carry;
      carry  = (value[i] & step[i]) | (carry & (value[i] ^ step[i]));
    end
    sum[CountW] = carry;
    return sum;
  endfunction

  function automatic logic [CountW-1:0] chain_inc(logic [CountW-1:0] value, logic step);
    logic              carry;
    logic [CountW-1:0] sum;
    carry = step;
    for (int i = 0; i < CountW; i++) begin
      sum[i] = value[i] ^ carry;
      carry  = value[i] & carry;
    end
    return sum;
  endfunction

  // Completion counts, one shared incrementer and a clock gate per queue
  logic [CountW-1:0] done_count_next;

  assign done_count_next = chain_inc(done_count[job_end_i.queue], 1'b1);

  for (genvar q = 0; q < NumQueues; q++) begin : g_done
    logic              done_clk;
    logic [CountW-1:0] count_q;

    uv_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (job_end_valid_i && job_end_i.queue == QueueW'(q)),
        .test_en_i(1'b0),
        .clk_o    (done_clk)
    );

    always_ff @(posedge done_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= done_count_next;
      end
    end

    assign done_count[q] = count_q;
  end

  // Counter events, registered once before the adders
  logic [  NumWide-1:0][CellsW-1:0] wide_step;
  logic [NumNarrow-1:0]             narrow_step;

  assign wide_step[WideBusy] = CellsW'(perf_i.busy);
  assign wide_step[WideAdvance] = CellsW'(perf_i.advance);
  assign wide_step[WideCells] = perf_i.cells;
  assign narrow_step = {
    perf_i.tb_busy,
    perf_i.hit,
    perf_i.seq_done,
    perf_i.busy && !perf_i.in_pass,
    perf_i.stall_out,
    perf_i.stall_in
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_step_q   <= '0;
      narrow_step_q <= '0;
    end else begin
      wide_step_q   <= wide_step;
      narrow_step_q <= narrow_step;
    end
  end

  // The high half adds the low half's carry one cycle later. Reading a low
  // word loads the capture register a cycle after the read, when the high
  // half has taken the carry that belongs to the value just read.
  logic [NumWide-1:0] capture_request;

  for (genvar i = 0; i < NumWide; i++) begin : g_wide
    logic [CountW:0] lo_sum;
    logic            clear_q;

    // One clear register per counter keeps each clear net to about 100
    // loads instead of one net to all 480. The keep attribute stops synthesis
    // from merging the copies back into one.
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_q <= 1'b0;
      end else begin
        clear_q <= perf_clear;
      end
    end

    assign lo_sum = chain_add(wide_lo_q[i], CountW'(wide_step_q[i]));
    assign capture_request[i] = read_ok && in_perf && perf_index == PerfBusyLo + 4'(2 * i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wide_lo_q[i] <= '0;
        wide_hi_q[i] <= '0;
        wide_carry_q[i] <= 1'b0;
        capture_load_q[i] <= 1'b0;
      end else if (clear_q) begin
        wide_lo_q[i] <= '0;
        wide_hi_q[i] <= '0;
        wide_carry_q[i] <= 1'b0;
        capture_load_q[i] <= 1'b0;
      end else begin
        wide_lo_q[i] <= lo_sum[CountW-1:0];
        wide_carry_q[i] <= lo_sum[CountW];
        wide_hi_q[i] <= chain_inc(wide_hi_q[i], wide_carry_q[i]);
        capture_load_q[i] <= capture_request[i];
      end
    end

    // High half captured for the read of the high word
    logic              capture_clk;
    logic [CountW-1:0] capture_q;

    uv_clock_gate u_capture_gate (
        .clk_i    (clk_i),
        .en_i     (clear_q || capture_load_q[i]),
        .test_en_i(1'b0),
        .clk_o    (capture_clk)
    );

    always_ff @(posedge capture_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_q <= '0;
      end else begin
        capture_q <= clear_q ? '0 : wide_hi_q[i];
      end
    end

    assign captured[i] = capture_q;
  end

  for (genvar i = 0; i < NumNarrow; i++) begin : g_narrow
    logic clear_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_q <= 1'b0;
      end else begin
        clear_q <= perf_clear;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        narrow_q[i] <= '0;
      end else if (clear_q) begin
        narrow_q[i] <= '0;
      end else begin
        narrow_q[i] <= chain_inc(narrow_q[i], narrow_step_q[i]);
      end
    end
  end

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // Protocol and invariants
  `UV_ASSERT(ReadyLowInReset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `UV_ASSERT(FirstAccessWaits, psel_i && penable_i && !$past(psel_i && penable_i) |-> !pready_o)
  `UV_ASSERT(SecondAccessReady, psel_i && penable_i && !pready_o |=> pready_o)
  `UV_ASSERT(ReadyOneCycle, pready_o |=> !pready_o)
  `UV_ASSERT(ErrorOnlyWhenReady, pslverr_o |-> pready_o)
  `UV_ASSERT(ReadDataOnlyInRead, prdata_o != '0 |-> pready_o && $past(!pwrite_i))
  `UV_ASSERT(AbortOneCycle, |queue_abort_o |=> queue_abort_o == '0)
  `UV_ASSERT(ResumeOneCycle, |queue_resume_o |=> queue_resume_o == '0)
  `UV_ASSERT(RingResetOneCycle, |queue_ring_reset_o |=> queue_ring_reset_o == '0)
  `UV_ASSERT(AbortOneQueue, $onehot0(queue_abort_o))
  `UV_ASSERT(RingResetOneQueue, $onehot0(queue_ring_reset_o))
  `UV_ASSERT(RingResetWhenIdle, |(queue_ring_reset_o & queue_busy_i) == 1'b0)
  `UV_ASSERT(IrqFollowsStatus, irq_o == |(irq_status_q & irq_enable_q))
  `UV_ASSERT(CaptureNotOverlapped, |capture_load_q |-> !access)
  `UV_ASSERT_KNOWN(PrdataKnown, prdata_o)
  `UV_ASSERT_KNOWN(ReadyKnown, pready_o)
  `UV_ASSERT_KNOWN(PslverrKnown, pslverr_o)
  `UV_ASSERT_KNOWN(IrqKnown, irq_o)
  `UV_ASSERT_KNOWN(PulsesKnown, {queue_abort_o, queue_resume_o, queue_ring_reset_o})
  `UV_ASSERT_KNOWN(JobEndValidKnown, job_end_valid_i)
  `UV_ASSERT(JobEndCodeFits, job_end_valid_i |-> job_end_i.code < ErrW'(1 << CodeW))

  for (genvar q = 0; q < NumQueues; q++) begin : g_tail_check
    `UV_ASSERT(TailBelowSize,
               !queue_ring_reset_o[q] |-> tail_q[q] < ring_size[q] || tail_q[q] == '0)
  end

endmodule
