// Command processor. It takes the next job of the highest-priority queue that
// has one, fetches the descriptor, checks it and runs the job strip by strip,
// then the top-64 list and the completion entry. Jobs that cannot use their
// result ring end through the registers only and halt their queue. A unit
// error or an abort of the running queue stops the job: every unit drains to
// idle and the completion entry goes out with the first error's code.
`include "uv_assert.svh"

module uv_cmd
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  uv_queue_cfg_t   [NumQueues-1:0] queue_cfg_i,
    input  logic            [NumQueues-1:0] queue_abort_i,
    input  logic            [NumQueues-1:0] queue_resume_i,
    input  logic            [NumQueues-1:0] queue_ring_reset_i,
    input  logic                            enable_i,
    input  logic            [    AddrW-1:0] spill_base_i,
    input  logic            [    AddrW-1:0] spill_size_i,
    input  logic            [    AddrW-1:0] scratch_base_i,
    input  logic            [    AddrW-1:0] scratch_size_i,
    output uv_queue_state_t [NumQueues-1:0] queue_state_o,
    output logic            [NumQueues-1:0] queue_busy_o,
    output logic                            job_end_valid_o,
    output uv_job_end_t                     job_end_o,
    output logic                            busy_o,
    output logic            [   QueueW-1:0] active_queue_o,
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    output uv_dma_req_t                     rd_req_o,
    input  logic                            rd_data_valid_i,
    output logic                            rd_data_ready_o,
    input  uv_dma_rdata_t                   rd_data_i,
    output uv_job_cfg_t                     job_cfg_o,
    output logic                            job_start_o,
    output logic                            job_stop_o,
    output logic                            prof_start_o,
    output logic            [   StripW-1:0] prof_strip_o,
    input  logic                            prof_done_i,
    output logic                            pass_start_o,
    output logic            [   StripW-1:0] pass_strip_o,
    input  logic                            pass_done_i,
    output logic                            list_start_o,
    input  logic                            list_done_i,
    output logic                            tb_start_o,
    input  logic                            tb_done_i,
    output logic                            cmpl_valid_o,
    input  logic                            cmpl_ready_i,
    output uv_cmpl_req_t                    cmpl_o,
    input  logic                            cmpl_done_i,
    input  logic                            cmpl_err_i,
    input  uv_unit_err_t    [ NumUnits-1:0] unit_err_i,
    input  logic            [ NumUnits-1:0] unit_idle_i
);

  localparam int unsigned Pes = build_pes(Build);
  localparam int unsigned StripShift = $clog2(Pes);
  localparam int unsigned DescOffW = $clog2(DescBytes);
  localparam int unsigned RecOffW = $clog2(RecBytes);
  localparam int unsigned AddrLowW = 16;
  localparam int unsigned AddrHighW = AddrW - DescOffW - AddrLowW;
  localparam int unsigned RingTopW = AddrW - RecOffW - RingSizeW;
  localparam int unsigned BeatW = $clog2(DescBeats);
  localparam int unsigned PageOffW = 12;
  localparam int unsigned AreaHiW = AddrW - 32;
  localparam int unsigned CodeW = 3;
  localparam int unsigned ErrW = $bits(uv_err_e);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_ADDR,
    ST_ADDR_HIGH,
    ST_REQ,
    ST_DATA,
    ST_CHECK,
    ST_DECIDE,
    ST_START,
    ST_PROFILE,
    ST_PASS,
    ST_LIST,
    ST_TB,
    ST_CMPL,
    ST_COMMIT,
    ST_STOP,
    ST_END
  } state_e;

  state_e                                    state_q;

  // Queue state
  logic       [NumQueues-1:0][QueueIdxW-1:0] head;
  logic       [NumQueues-1:0]                pending_q;
  logic       [NumQueues-1:0]                halted_q;
  uv_err_e    [NumQueues-1:0]                halt_code;
  logic       [NumQueues-1:0][QueueIdxW-1:0] halt_index;
  logic       [NumQueues-1:0]                abort_pending_q;
  logic       [NumQueues-1:0][QueueIdxW-1:0] abort_index;

  // Running job
  logic       [   QueueW-1:0]                active_q;
  uv_err_e                                   code_q;
  uv_client_e                                client_q;
  logic                                      reg_only_q;
  logic                                      stopped_q;
  logic                                      stop_settled_q;
  logic       [   StripW-1:0]                strip_q;
  logic       [    BeatW-1:0]                beat_q;
  logic                                      read_err_q;
  logic                                      job_start_q;
  logic                                      job_stop_q;
  logic                                      prof_start_q;
  logic                                      pass_start_q;
  logic                                      list_start_q;
  logic                                      tb_start_q;

  // Fetch address, job configuration and descriptor checks, written before use
  typedef struct packed {
    uv_tb_sel_e            tb_sel;
    logic                  strand_fwd;
    logic                  strand_rev;
    logic                  query_packed;
    logic [AlphaSizeW-1:0] alpha_size;
    logic [QueryLenW-1:0]  query_len;
    logic [GapW-1:0]       gap_open;
    logic [GapW-1:0]       gap_ext;
    logic [ScoreW-1:0]     threshold;
    logic [SubW-1:0]       match;
    logic [SubW-1:0]       mismatch;
    logic [SubW-1:0]       n_score;
    logic [TagW-1:0]       tag;
  } scoring_t;

  typedef struct packed {
    logic [AddrW-1:BeatOffW] query_addr;
    logic [PackedCountW-1:0] query_count;
    logic [AddrW-1:BeatOffW] seg_addr;
    logic [SegCountW-1:0]    seg_count;
  } database_t;

  typedef struct packed {
    logic [AddrW-1:BeatOffW] matrix_addr;
    logic [AddrW-1:RecOffW]  ring_base;
  } tables_t;

  typedef struct packed {
    logic [AddrW-1:0] spill_base;
    logic [AddrW-1:0] spill_size;
    logic [AddrW-1:0] scratch_base;
    logic [AddrW-1:0] scratch_size;
  } areas_t;

  logic        [   AddrLowW:0] addr_low_q;
  scoring_t                    scoring_q;
  database_t                   database_q;
  tables_t                     tables_q;
  logic        [RingSizeW-1:0] ring_size_q;
  logic        [   StripW-1:0] num_strips_q;
  areas_t                      areas_q;
  uv_job_cfg_t                 job_cfg;
  logic                        database_misaligned_q;
  logic                        matrix_misaligned_q;
  logic                        ring_misaligned_q;
  logic                        bad_desc_q;
  logic                        bad_len_q;
  logic                        bad_ring_q;

  // Queue selection, lowest index first
  logic        [NumQueues-1:0] ready_queues;
  logic        [   QueueW-1:0] pick;

  assign ready_queues = pending_q & ~halted_q & {NumQueues{enable_i}};

  always_comb begin
    pick = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (ready_queues[q]) begin
        pick = QueueW'(q);
      end
    end
  end

  // Fields of the active queue. The registers refuse ring writes while the
  // queue has jobs, so these hold still for the whole job.
  uv_queue_cfg_t                 active_cfg;
  logic          [QueueIdxW-1:0] active_head;
  logic          [QueueIdxW-1:0] head_inc;
  logic          [QueueIdxW-1:0] next_head;

  assign active_cfg = queue_cfg_i[active_q];
  assign active_head = head[active_q];
  assign head_inc = active_head + 1'b1;
  assign next_head = (head_inc == active_cfg.size) ? '0 : head_inc;

  // Descriptor beat k lands in bits 128k+127:128k, so each field is taken
  // from its place in a copy of the beat spread over the whole descriptor.
  // The reserved fields of the copy are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  uv_desc_t beat_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_desc = uv_desc_t'({DescBeats{rd_data_i.data}});

  // Descriptor field checks, in the order of their precedence
  logic              strand_bad;
  logic              alpha_bad;
  logic              addr_misaligned;
  logic              count_bad;
  logic              bad_desc;
  logic [StripW-1:0] num_strips;
  logic              bad_len;

  assign strand_bad = (Build == BUILD_PROTEIN) ?
      !(job_cfg.strand_fwd && !job_cfg.strand_rev) :
      !(job_cfg.strand_fwd || job_cfg.strand_rev);
  assign alpha_bad = (Build == BUILD_PROTEIN)
                  && (job_cfg.alpha_size == '0 || job_cfg.alpha_size > AlphaSizeW'(AlphaMax));
  assign addr_misaligned = database_misaligned_q || matrix_misaligned_q;

  // A packed job's table is checked by the profile loader, so only its entry
  // count is checked here. Its QLEN is not used.
  assign count_bad = job_cfg.query_packed
                  && (database_q.query_count == '0
                      || database_q.query_count > PackedCountW'(MaxQueries));

  assign bad_desc = (job_cfg.tb_sel == TB_INVALID) || strand_bad || alpha_bad
                 || (job_cfg.gap_ext > job_cfg.gap_open) || addr_misaligned
                 || (job_cfg.seg_count == '0) || count_bad;

  assign num_strips = job_cfg.query_packed ? StripW'(1) :
      StripW'((job_cfg.query_len >> StripShift)
              + QueryLenW'(job_cfg.query_len[StripShift-1:0] != '0));

  assign bad_len = !job_cfg.query_packed
                && ((job_cfg.query_len == '0) || (job_cfg.query_len > QueryLenW'(QueryLenMax)));

  // Result ring checks: empty, misaligned, or ending past the address space.
  // The end in slots is the top address bits plus the 25-bit sum of the low
  // ones and the size, so it passes 2^43 slots only when the top bits are all
  // ones and the sum carries with a nonzero remainder.
  logic [RingSizeW:0] ring_sum;
  logic               ring_bad;

  assign ring_sum = {1'b0, job_cfg.ring_base[RecOffW+:RingSizeW]} + {1'b0, job_cfg.ring_size};
  assign ring_bad = (job_cfg.ring_size == '0) || ring_misaligned_q
                 || (&job_cfg.ring_base[AddrW-1-:RingTopW] && ring_sum[RingSizeW]
                     && (ring_sum[RingSizeW-1:0] != '0));

  // First unit error, lowest unit first. Every code is below 8, so only its
  // low bits are taken, and the code and halt registers keep no more.
  logic       err_any;
  uv_err_e    err_code;
  uv_client_e err_client;

  always_comb begin
    err_any = 1'b0;
    err_code = ERR_NONE;
    err_client = CLIENT_CMD;
    for (int k = NumUnits - 1; k >= 0; k--) begin
      if (unit_err_i[k].valid) begin
        err_any = 1'b1;
        err_code = uv_err_e'(ErrW'(unit_err_i[k].code[CodeW-1:0]));
        err_client = unit_err_i[k].client;
      end
    end
  end

  // Job stop, from job start up to the completion handshake
  logic armed;
  logic abort_now;
  logic stop;

  assign armed = !stopped_q && (state_q inside {ST_START, ST_PROFILE, ST_PASS, ST_LIST, ST_TB, ST_CMPL});
  assign abort_now = queue_abort_i[active_q];
  assign stop = armed && (abort_now || (err_any && code_q == ERR_NONE))
             && !(state_q == ST_CMPL && cmpl_ready_i);

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      active_q <= '0;
      code_q <= ERR_NONE;
      client_q <= CLIENT_CMD;
      reg_only_q <= 1'b0;
      stopped_q <= 1'b0;
      stop_settled_q <= 1'b0;
      strip_q <= '0;
      beat_q <= '0;
      read_err_q <= 1'b0;
      job_start_q <= 1'b0;
      job_stop_q <= 1'b0;
      prof_start_q <= 1'b0;
      pass_start_q <= 1'b0;
      list_start_q <= 1'b0;
      tb_start_q <= 1'b0;
    end else begin
      job_start_q  <= 1'b0;
      prof_start_q <= 1'b0;
      pass_start_q <= 1'b0;
      list_start_q <= 1'b0;
      tb_start_q   <= 1'b0;

      if (stop) begin
        state_q <= ST_STOP;
        job_stop_q <= 1'b1;
        code_q <= abort_now ? ERR_ABORTED : err_code;
        client_q <= abort_now ? CLIENT_CMD : err_client;
        stopped_q <= 1'b1;
        stop_settled_q <= 1'b0;
      end else begin
        unique case (state_q)
          ST_IDLE: begin
            if (ready_queues != '0) begin
              active_q <= pick;
              state_q  <= ST_ADDR;
            end
          end

          ST_ADDR: state_q <= ST_ADDR_HIGH;

          ST_ADDR_HIGH: state_q <= ST_REQ;

          ST_REQ: begin
            beat_q <= '0;
            read_err_q <= 1'b0;
            if (rd_req_ready_i) begin
              state_q <= ST_DATA;
            end
          end

          ST_DATA: begin
            if (rd_data_valid_i) begin
              beat_q <= beat_q + 1'b1;
              read_err_q <= read_err_q || rd_data_i.err;
              if (beat_q == BeatW'(DescBeats - 1)) begin
                state_q <= ST_CHECK;
              end
            end
          end

          ST_CHECK: state_q <= ST_DECIDE;

          ST_DECIDE: begin
            client_q  <= CLIENT_CMD;
            stopped_q <= 1'b0;
            strip_q   <= '0;
            if (read_err_q) begin
              code_q <= ERR_BUS;
              reg_only_q <= 1'b1;
              state_q <= ST_END;
            end else if (bad_ring_q) begin
              code_q <= ERR_BAD_DESCRIPTOR;
              reg_only_q <= 1'b1;
              state_q <= ST_END;
            end else begin
              reg_only_q <= 1'b0;
              job_start_q <= 1'b1;
              state_q <= ST_START;
              if (abort_pending_q[active_q] || abort_now) begin
                code_q <= ERR_ABORTED;
              end else if (bad_desc_q) begin
                code_q <= ERR_BAD_DESCRIPTOR;
              end else if (bad_len_q) begin
                code_q <= ERR_BAD_LENGTH;
              end else begin
                code_q <= ERR_NONE;
              end
            end
          end

          ST_START: begin
            if (code_q == ERR_NONE) begin
              prof_start_q <= 1'b1;
              state_q <= ST_PROFILE;
            end else begin
              state_q <= ST_CMPL;
            end
          end

          ST_PROFILE: begin
            if (prof_done_i) begin
              pass_start_q <= 1'b1;
              state_q <= ST_PASS;
            end
          end

          ST_PASS: begin
            if (pass_done_i) begin
              if (strip_q == job_cfg.num_strips - 1'b1) begin
                list_start_q <= 1'b1;
                state_q <= ST_LIST;
              end else begin
                strip_q <= strip_q + 1'b1;
                prof_start_q <= 1'b1;
                state_q <= ST_PROFILE;
              end
            end
          end

          ST_LIST: begin
            if (list_done_i) begin
              if (job_cfg.tb_sel == TB_NONE) begin
                state_q <= ST_CMPL;
              end else begin
                tb_start_q <= 1'b1;
                state_q <= ST_TB;
              end
            end
          end

          ST_TB: begin
            if (tb_done_i) begin
              state_q <= ST_CMPL;
            end
          end

          ST_CMPL: begin
            if (cmpl_ready_i) begin
              state_q <= ST_COMMIT;
            end
          end

          ST_COMMIT: begin
            if (cmpl_done_i) begin
              if (cmpl_err_i) begin
                code_q <= ERR_BUS;
                client_q <= CLIENT_RESULT;
                reg_only_q <= 1'b1;
              end
              state_q <= ST_END;
            end
          end

          // Units get at least one cycle to drop idle before it is sampled
          ST_STOP: begin
            stop_settled_q <= 1'b1;
            if (stop_settled_q && &unit_idle_i) begin
              job_stop_q <= 1'b0;
              state_q <= ST_CMPL;
            end
          end

          ST_END: state_q <= ST_IDLE;

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // Fetch address: base plus 64 times the head. The low 16 bits are added a
  // cycle ahead, and their carry goes into the top bits of the held base.
  logic [AddrHighW-1:0] addr_high;

  assign addr_high = active_cfg.base[AddrW-1-:AddrHighW] + AddrHighW'(addr_low_q[AddrLowW]);

  assign rd_req_valid_o = (state_q == ST_REQ);
  assign rd_req_o.addr = {addr_high, addr_low_q[AddrLowW-1:0], {DescOffW{1'b0}}};
  assign rd_req_o.len = BurstLenW'(DescBeats - 1);
  assign rd_data_ready_o = 1'b1;

  // The beat count ends the burst, and the tail is only checked by assertions
  logic unused_fetch;
  assign unused_fetch = rd_data_i.last ^ (^active_cfg.tail);

  // Job configuration. Each group of fields loads through its own clock gate
  // rather than an enable on every flop. The descriptor fields are loaded
  // while the descriptor arrives, which is only between jobs, and the rest
  // with the job start.
  localparam int unsigned LoadFetch = DescBeats;
  localparam int unsigned LoadCheck = DescBeats + 1;
  localparam int unsigned LoadStart = DescBeats + 2;
  localparam int unsigned NumLoads = DescBeats + 3;

  logic [NumLoads-1:0] load;
  logic [NumLoads-1:0] load_clk;

  for (genvar b = 0; b < DescBeats; b++) begin : g_beat_load
    assign load[b] = (state_q == ST_DATA) && rd_data_valid_i && (beat_q == BeatW'(b));
  end

  assign load[LoadFetch] = (state_q == ST_ADDR);
  assign load[LoadCheck] = (state_q == ST_CHECK);
  assign load[LoadStart] = (state_q == ST_DECIDE);

  for (genvar g = 0; g < NumLoads; g++) begin : g_load_gate
    uv_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (load[g]),
        .test_en_i(1'b0),
        .clk_o    (load_clk[g])
    );
  end

  // Fetch address
  always_ff @(posedge load_clk[LoadFetch]) begin
    addr_low_q <= {1'b0, active_cfg.base[DescOffW+:AddrLowW]} + {1'b0, active_head};
  end

  // Descriptor beats
  always_ff @(posedge load_clk[0]) begin
    scoring_q.tb_sel <= beat_desc.tb_sel;
    scoring_q.strand_fwd <= beat_desc.strand_fwd;
    scoring_q.strand_rev <= beat_desc.strand_rev;
    scoring_q.query_packed <= beat_desc.query_packed;
    scoring_q.alpha_size <= beat_desc.alpha_size;
    scoring_q.query_len <= beat_desc.query_len;
    scoring_q.gap_open <= beat_desc.gap_open;
    scoring_q.gap_ext <= beat_desc.gap_ext;
    scoring_q.threshold <= beat_desc.threshold;
    scoring_q.match <= beat_desc.match;
    scoring_q.mismatch <= beat_desc.mismatch;
    scoring_q.n_score <= beat_desc.n_score;
    scoring_q.tag <= beat_desc.tag;
  end

  // The low address bits are checked as the beat arrives and only their
  // flags are kept, so the configuration carries aligned addresses. A job
  // with a misaligned address never starts a unit.
  always_ff @(posedge load_clk[1]) begin
    database_q.query_addr <= beat_desc.query_addr[AddrW-1:BeatOffW];
    database_q.query_count <= beat_desc.query_count;
    database_q.seg_addr <= beat_desc.seg_addr[AddrW-1:BeatOffW];
    database_q.seg_count <= beat_desc.seg_count;
    database_misaligned_q <= |{beat_desc.query_addr[BeatOffW-1:0],
                               beat_desc.seg_addr[BeatOffW-1:0]};
  end

  always_ff @(posedge load_clk[2]) begin
    tables_q.matrix_addr <= beat_desc.matrix_addr[AddrW-1:BeatOffW];
    tables_q.ring_base <= beat_desc.ring_base[AddrW-1:RecOffW];
    matrix_misaligned_q <= (beat_desc.matrix_addr[BeatOffW-1:0] != '0);
    ring_misaligned_q <= (beat_desc.ring_base[RecOffW-1:0] != '0);
  end

  always_ff @(posedge load_clk[3]) begin
    ring_size_q <= beat_desc.ring_size;
  end

  // Checks
  always_ff @(posedge load_clk[LoadCheck]) begin
    num_strips_q <= num_strips;
    bad_desc_q <= bad_desc;
    bad_len_q <= bad_len;
    bad_ring_q <= ring_bad;
  end

  // Spill and scratch areas as the job starts
  always_ff @(posedge load_clk[LoadStart]) begin
    areas_q.spill_base   <= {spill_base_i[AddrW-1:PageOffW], PageOffW'(0)};
    areas_q.spill_size   <= {AreaHiW'(0), spill_size_i[31:PageOffW], PageOffW'(0)};
    areas_q.scratch_base <= {scratch_base_i[AddrW-1:PageOffW], PageOffW'(0)};
    areas_q.scratch_size <= {AreaHiW'(0), scratch_size_i[31:PageOffW], PageOffW'(0)};
  end

  always_comb begin
    job_cfg.queue        = active_q;
    job_cfg.desc_index   = active_head;
    job_cfg.tb_sel       = scoring_q.tb_sel;
    job_cfg.strand_fwd   = scoring_q.strand_fwd;
    job_cfg.strand_rev   = scoring_q.strand_rev;
    job_cfg.alpha_size   = scoring_q.alpha_size;
    job_cfg.query_packed = scoring_q.query_packed;
    job_cfg.query_count  = scoring_q.query_packed ? database_q.query_count : PackedCountW'(1);
    job_cfg.query_len    = scoring_q.query_len;
    job_cfg.num_strips   = num_strips_q;
    job_cfg.gap_open     = scoring_q.gap_open;
    job_cfg.gap_ext      = scoring_q.gap_ext;
    job_cfg.threshold    = scoring_q.threshold;
    job_cfg.match        = scoring_q.match;
    job_cfg.mismatch     = scoring_q.mismatch;
    job_cfg.n_score      = scoring_q.n_score;
    job_cfg.tag          = scoring_q.tag;
    job_cfg.query_addr   = {database_q.query_addr, BeatOffW'(0)};
    job_cfg.seg_addr     = {database_q.seg_addr, BeatOffW'(0)};
    job_cfg.seg_count    = database_q.seg_count;
    job_cfg.matrix_addr  = {tables_q.matrix_addr, BeatOffW'(0)};
    job_cfg.ring_base    = {tables_q.ring_base, RecOffW'(0)};
    job_cfg.ring_size    = ring_size_q;
    job_cfg.spill_base   = areas_q.spill_base;
    job_cfg.spill_size   = areas_q.spill_size;
    job_cfg.scratch_base = areas_q.scratch_base;
    job_cfg.scratch_size = areas_q.scratch_size;
  end

  assign job_cfg_o = job_cfg;

  // Queue heads, halts and abort ranges
  logic [NumQueues-1:0]                end_here;
  logic [NumQueues-1:0][QueueIdxW-1:0] head_d;

  for (genvar q = 0; q < NumQueues; q++) begin : g_head
    assign end_here[q] = (state_q == ST_END) && (active_q == QueueW'(q));
    assign head_d[q]   = queue_ring_reset_i[q] ? '0 : end_here[q] ? next_head : head[q];
  end

  // Only the active queue ends a job, so one compare serves every abort range
  logic range_done;

  assign range_done = (next_head == abort_index[active_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      halted_q <= '0;
      abort_pending_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        // The ring reset clears the tail in this same cycle, so the stale tail is ignored
        pending_q[q] <= !queue_ring_reset_i[q] && (head_d[q] != queue_cfg_i[q].tail);

        if (end_here[q] && reg_only_q) begin
          halted_q[q] <= 1'b1;
        end else if (queue_resume_i[q]) begin
          halted_q[q] <= 1'b0;
        end

        // An abort only marks a range when the queue has jobs left
        if (queue_ring_reset_i[q]) begin
          abort_pending_q[q] <= 1'b0;
        end else if (queue_abort_i[q]) begin
          abort_pending_q[q] <= (head_d[q] != queue_cfg_i[q].tail);
        end else if (end_here[q] && range_done) begin
          abort_pending_q[q] <= 1'b0;
        end
      end
    end
  end

  // Head, halt record and abort index of each queue, each behind a clock gate
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_regs
    logic                    head_clk;
    logic                    halt_clk;
    logic                    abort_clk;
    logic    [QueueIdxW-1:0] head_q;
    uv_err_e                 halt_code_q;
    logic    [QueueIdxW-1:0] halt_index_q;
    logic    [QueueIdxW-1:0] abort_index_q;

    uv_clock_gate u_head_gate (
        .clk_i    (clk_i),
        .en_i     (queue_ring_reset_i[q] || end_here[q]),
        .test_en_i(1'b0),
        .clk_o    (head_clk)
    );

    uv_clock_gate u_halt_gate (
        .clk_i    (clk_i),
        .en_i     (end_here[q] && reg_only_q),
        .test_en_i(1'b0),
        .clk_o    (halt_clk)
    );

    uv_clock_gate u_abort_gate (
        .clk_i    (clk_i),
        .en_i     (queue_abort_i[q] && !queue_ring_reset_i[q]),
        .test_en_i(1'b0),
        .clk_o    (abort_clk)
    );

    always_ff @(posedge head_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q <= '0;
      end else begin
        head_q <= head_d[q];
      end
    end

    always_ff @(posedge halt_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        halt_code_q  <= ERR_NONE;
        halt_index_q <= '0;
      end else begin
        halt_code_q  <= code_q;
        halt_index_q <= job_cfg.desc_index;
      end
    end

    always_ff @(posedge abort_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        abort_index_q <= '0;
      end else begin
        abort_index_q <= queue_cfg_i[q].tail;
      end
    end

    assign head[q] = head_q;
    assign halt_code[q] = halt_code_q;
    assign halt_index[q] = halt_index_q;
    assign abort_index[q] = abort_index_q;
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_state
    assign queue_state_o[q].head = head[q];
    assign queue_state_o[q].halted = halted_q[q];
    assign queue_state_o[q].halt_code = halt_code[q];
    assign queue_state_o[q].halt_index = halt_index[q];
    assign queue_busy_o[q] = busy_o && (active_q == QueueW'(q));
  end

  // Job outputs
  assign busy_o = (state_q != ST_IDLE);
  assign active_queue_o = active_q;
  assign job_end_valid_o = (state_q == ST_END);
  assign job_end_o.queue = active_q;
  assign job_end_o.code = code_q;
  assign job_end_o.client = client_q;
  assign job_end_o.desc_index = job_cfg.desc_index;
  assign job_end_o.reg_only = reg_only_q;
  // The start and stop pulses have flops of their own, set and cleared with
  // their states, because the stop net reaches every unit and a state decode
  // in front of it missed timing.
  assign job_start_o = job_start_q;
  assign job_stop_o = job_stop_q;
  assign prof_start_o = prof_start_q;
  assign prof_strip_o = strip_q;
  assign pass_start_o = pass_start_q;
  assign pass_strip_o = strip_q;
  assign list_start_o = list_start_q;
  assign tb_start_o = tb_start_q;
  assign cmpl_valid_o = (state_q == ST_CMPL);
  assign cmpl_o.code = code_q;

`ifndef SYNTHESIS
  // Job bookkeeping for the assertions: a fetch opens a job, and the job end
  // closes it exactly once, with or without a job start in between
  logic fetch_open_q;
  logic job_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_open_q <= 1'b0;
      job_open_q   <= 1'b0;
    end else begin
      if (state_q == ST_IDLE && ready_queues != '0) begin
        fetch_open_q <= 1'b1;
      end else if (job_end_valid_o) begin
        fetch_open_q <= 1'b0;
      end
      if (job_start_o) begin
        job_open_q <= 1'b1;
      end else if (job_end_valid_o) begin
        job_open_q <= 1'b0;
      end
    end
  end

  `UV_ASSERT(OneJobAtATime, state_q == ST_IDLE && ready_queues != '0 |-> !fetch_open_q)
  `UV_ASSERT(StartOncePerFetch, job_start_o |-> fetch_open_q && !job_open_q)
  `UV_ASSERT(EndClosesFetch, job_end_valid_o |-> fetch_open_q)
  `UV_ASSERT(
      EndWithoutStartIsRegOnly,
      job_end_valid_o && !job_open_q |-> job_end_o.reg_only && job_end_o.code inside {ERR_BUS, ERR_BAD_DESCRIPTOR})
  `UV_ASSERT(StopInsideJob, job_stop_o |-> job_open_q)
  `UV_ASSERT(StartHasPendingJob, state_q == ST_ADDR |-> active_head != active_cfg.tail)
  `UV_ASSERT(HeadNotPastTail, job_end_valid_o |-> active_head != active_cfg.tail)
`endif

  // The spill and scratch registers hold whole pages and sizes below 4 GB
  logic [4*PageOffW+2*AreaHiW-1:0] area_zero_bits;
  logic                            unused_area_bits;

  assign area_zero_bits = {
    spill_base_i[PageOffW-1:0],
    spill_size_i[AddrW-1:32],
    spill_size_i[PageOffW-1:0],
    scratch_base_i[PageOffW-1:0],
    scratch_size_i[AddrW-1:32],
    scratch_size_i[PageOffW-1:0]
  };
  assign unused_area_bits = ^area_zero_bits;

  `UV_ASSERT(AreasInPages, area_zero_bits == '0)

  for (genvar k = 0; k < NumUnits; k++) begin : g_code_check
    `UV_ASSERT(UnitCodeFits, unit_err_i[k].valid |-> unit_err_i[k].code < ErrW'(1 << CodeW))
  end

  // Handshakes and pulses
  `UV_ASSERT_HANDSHAKE(RdReqHandshake, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `UV_ASSERT_HANDSHAKE_STOP(CmplHandshake, cmpl_valid_o, cmpl_ready_i, cmpl_o, job_stop_o)
  `UV_ASSERT(RdDataExpected, rd_data_valid_i |-> state_q == ST_DATA)
  `UV_ASSERT(RdDataLast, rd_data_valid_i |-> rd_data_i.last == (beat_q == BeatW'(DescBeats - 1)))
  `UV_ASSERT(ProfDoneExpected, prof_done_i |-> state_q inside {ST_PROFILE, ST_STOP})
  `UV_ASSERT(PassDoneExpected, pass_done_i |-> state_q inside {ST_PASS, ST_STOP})
  `UV_ASSERT(ListDoneExpected, list_done_i |-> state_q inside {ST_LIST, ST_STOP})
  `UV_ASSERT(TbDoneExpected, tb_done_i |-> state_q inside {ST_TB, ST_STOP})
  `UV_ASSERT(CmplDoneExpected, cmpl_done_i |-> state_q == ST_COMMIT)
  // A unit must not report an error in the cycle the completion is taken,
  // because the request can no longer be withdrawn then
  `UV_ASSERT(NoErrorAtCommit, cmpl_valid_o && cmpl_ready_i && code_q == ERR_NONE |-> !err_any)
  `UV_ASSERT(
      NoErrorAfterCommit,
      err_any |-> state_q inside {ST_START, ST_PROFILE, ST_PASS, ST_LIST, ST_TB, ST_CMPL, ST_STOP})
  `UV_ASSERT(JobStartOneCycle, job_start_o |=> !job_start_o)
  `UV_ASSERT(JobEndOneCycle, job_end_valid_o |=> !job_end_valid_o)
  `UV_ASSERT(ProfStartOneCycle, prof_start_o |=> !prof_start_o)
  `UV_ASSERT(PassStartOneCycle, pass_start_o |=> !pass_start_o)
  `UV_ASSERT(ListStartOneCycle, list_start_o |=> !list_start_o)
  `UV_ASSERT(TbStartOneCycle, tb_start_o |=> !tb_start_o)
  `UV_ASSERT_MUTEX(StartNotStop, job_start_o, job_stop_o)
  `UV_ASSERT(StartFlopMatchesState, job_start_o == (state_q == ST_START))
  `UV_ASSERT(StopFlopMatchesState, job_stop_o == (state_q == ST_STOP))
  `UV_ASSERT(StripInRange, prof_start_o || pass_start_o |-> strip_q < job_cfg.num_strips)
  `UV_ASSERT(PackedOneStrip, job_cfg.query_packed && prof_start_o |-> job_cfg.num_strips == 1)
  `UV_ASSERT(
      QueryCountRuns,
      prof_start_o |-> job_cfg.query_packed ? job_cfg.query_count inside {[1 : MaxQueries]} : job_cfg.query_count == 1)
  `UV_ASSERT(QueueBusyOneHot, $onehot0(queue_busy_o))
  `UV_ASSERT_KNOWN(StateKnown, state_q)
  `UV_ASSERT_KNOWN(OutputsKnown, {rd_req_valid_o, job_start_o, job_stop_o, prof_start_o,
                                  pass_start_o, list_start_o, tb_start_o, cmpl_valid_o,
                                  job_end_valid_o})
  `UV_ASSERT_KNOWN(InputsKnown, {rd_req_ready_i, rd_data_valid_i, prof_done_i, pass_done_i,
                                 list_done_i, tb_done_i, cmpl_ready_i, cmpl_done_i})

endmodule
