// Query profile loader. For each strip we read the strip's query beats from
// the top one down and build one row per element straight from the beat at
// the head of the read data, element P-1 first, so no strip store is needed.
// In strip 0 of a protein job the 32 x 32 matrix comes first into the matrix
// RAM, one matrix row per word, and each protein row is one read of it. When
// no strip loads, the same path shifts in the traceback's rows.
`include "uv_assert.svh"

module uv_profile
  import uv_pkg::*;
#(
    parameter  uv_build_e   Build   = BUILD_PROTEIN,
    localparam int unsigned RowBits = row_bits(Build)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  uv_job_cfg_t                 job_cfg_i,
    input  logic                        job_stop_i,
    input  logic                        start_i,
    input  logic          [ StripW-1:0] strip_i,
    output logic                        done_o,
    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output uv_dma_req_t                 rd_req_o,
    input  logic                        rd_data_valid_i,
    output logic                        rd_data_ready_o,
    input  uv_dma_rdata_t               rd_data_i,
    output logic                        row_shift_o,
    output logic          [RowBits-1:0] row_o,
    input  logic                        tb_row_valid_i,
    input  logic          [   ResW-1:0] tb_row_code_i,
    input  logic                        tb_row_active_i,
    output logic                        tb_row_ready_o,
    output logic                        tb_row_shifted_o,

    // Packed passes
    output uv_group_cfg_t [        QueryGroups-1:0] group_cfg_o,
    output logic          [$clog2(PesNucleotide):0] packed_rows_o,
    output logic                                    threshold_valid_o,
    output uv_query_idx_t                           threshold_query_o,
    output logic          [             ScoreW-1:0] threshold_value_o,

    output uv_unit_err_t err_o,
    output logic         idle_o
);

  assign group_cfg_o = '0;
  assign packed_rows_o = '0;
  assign threshold_valid_o = 1'b0;
  assign threshold_query_o = '0;
  assign threshold_value_o = '0;

  localparam bit IsNuc = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned Pes = build_pes(Build);

  // Query beats
  localparam int unsigned CodeW = IsNuc ? NucResW : ResW;
  localparam int unsigned MemCodeW = IsNuc ? 4 : 8;
  localparam int unsigned CodesPerBeat = DataW / MemCodeW;
  localparam int unsigned StripBeats = Pes / CodesPerBeat;
  localparam int unsigned PosW = $clog2(CodesPerBeat);
  localparam int unsigned WordIdxW = $clog2(StripBeats);
  localparam int unsigned StripBeatW = WordIdxW + 1;
  localparam int unsigned RowIdxW = $clog2(Pes);
  localparam int unsigned RowCountW = $clog2(Pes + 1);
  localparam int unsigned StripFirstW = StripW + RowIdxW;
  localparam int unsigned QueryBeatW = $clog2(QueryLenMax / CodesPerBeat);

  // Matrix, one 192-bit row per word, loaded as two beats per row
  localparam int unsigned MatrixBeats = AlphaMax * AlphaMax / BeatBytes;
  localparam int unsigned MatrixRowW = AlphaMax * SubW;
  localparam int unsigned HalfRowW = MatrixRowW / 2;
  localparam int unsigned MatrixAddrW = $clog2(AlphaMax);
  localparam int unsigned MatrixCountW = $clog2(MatrixBeats) + 1;

  // Requests
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned BurstW = $clog2(BurstMax + 1);
  localparam int unsigned OffsetW = (QueryBeatW > MatrixCountW) ? QueryBeatW : MatrixCountW;
  localparam int unsigned OutstandingW = $clog2(MatrixBeats + StripBeats + 1);

  typedef enum logic [2:0] {
    LoadIdle,
    LoadPlan,
    LoadRun,
    LoadTail,
    LoadFault
  } load_e;

  load_e                    state_q;
  load_e                    state_d;
  logic  [      StripW-1:0] strip_q;
  logic  [   RowCountW-1:0] strip_rows_q;
  logic                     load_matrix_q;
  logic                     fault_q;
  logic                     err_valid_q;
  logic                     err_bus_q;
  logic                     done_q;

  logic                     req_matrix_q;
  logic  [MatrixCountW-1:0] req_left_q;
  logic  [     OffsetW-1:0] req_beat_q;
  logic  [      BurstW-1:0] burst_q;
  logic                     burst_planned_q;
  logic                     req_offered_q;
  logic  [OutstandingW-1:0] outstanding_q;
  logic  [MatrixCountW-1:0] matrix_rx_q;

  logic  [     RowIdxW-1:0] row_q;
  logic                     stage_valid_q;
  logic                     stage_active_q;
  logic                     stage_tb_q;

  // Strip extent, rows s*P up to the end of the query
  logic  [ StripFirstW-1:0] strip_first;
  logic  [   StripFirstW:0] strip_room;
  logic  [   RowCountW-1:0] strip_rows;

  assign strip_first = {strip_i, {RowIdxW{1'b0}}};
  assign strip_room  = (StripFirstW + 1)'(job_cfg_i.query_len) - (StripFirstW + 1)'(strip_first);

  always_comb begin
    if (strip_room[StripFirstW] || strip_room == '0) begin
      strip_rows = '0;
    end else if (strip_room >= (StripFirstW + 1)'(Pes)) begin
      strip_rows = RowCountW'(Pes);
    end else begin
      strip_rows = RowCountW'(strip_room);
    end
  end

  // Query beats of the strip, fetched from the top one down
  logic [StripBeatW-1:0] query_beats;
  logic [   OffsetW-1:0] query_top;

  assign query_beats = StripBeatW'((strip_rows_q + RowCountW'(CodesPerBeat - 1)) >> PosW);
  assign query_top   = OffsetW'({strip_q, WordIdxW'(query_beats - 1'b1)});

  // Row build from the beat at the head of the read data. The beat of row r
  // is the head whenever r is active, because the beats come in the order the
  // rows leave.
  logic                matrix_done;
  logic                row_active;
  logic [    PosW-1:0] row_pos;
  logic [MemCodeW-1:0] head_code;
  logic                bad_code;
  logic                want_step;
  logic                step;
  logic                pop;
  logic                matrix_beat;
  logic                fault_bus;
  logic                fault_code;

  assign matrix_done = IsNuc || matrix_rx_q[MatrixCountW-1];
  assign row_active = (RowCountW'(row_q) < strip_rows_q);
  assign row_pos = row_q[PosW-1:0];
  assign head_code = rd_data_i.data[row_pos*MemCodeW+:MemCodeW];

  if (IsNuc) begin : g_nuc_check
    assign bad_code = head_code > MemCodeW'(NucN);
  end else begin : g_prot_check
    assign bad_code = head_code >= MemCodeW'(job_cfg_i.alpha_size);
  end

  assign want_step = (state_q == LoadRun) && !fault_q &&
      (!row_active || (rd_data_valid_i && matrix_done));
  assign fault_code = want_step && row_active && (rd_data_i.err || bad_code);
  assign step = want_step && !fault_code && !job_stop_i;
  assign pop = step && row_active && (row_pos == '0);
  assign matrix_beat = (state_q == LoadRun) && !fault_q && rd_data_valid_i && !matrix_done;
  assign fault_bus = (matrix_beat && rd_data_i.err) || (fault_code && rd_data_i.err);

  // Load sequencing
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LoadIdle: begin
        if (start_i) begin
          state_d = LoadPlan;
        end
      end
      LoadPlan:  state_d = LoadRun;
      LoadRun: begin
        if (fault_q) begin
          state_d = LoadFault;
        end else if (step && row_q == '0) begin
          state_d = LoadTail;
        end
      end
      LoadTail:  state_d = LoadIdle;
      LoadFault: state_d = LoadFault;
      default:   state_d = LoadIdle;
    endcase
    if (job_stop_i) begin
      state_d = LoadIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LoadIdle;
      strip_q       <= '0;
      strip_rows_q  <= '0;
      load_matrix_q <= 1'b0;
      done_q        <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= (state_q == LoadTail) && !job_stop_i;
      if (state_q == LoadIdle && start_i) begin
        strip_q       <= strip_i;
        strip_rows_q  <= strip_rows;
        load_matrix_q <= !IsNuc && (strip_i == '0);
      end
    end
  end

  // Requests: the matrix in bursts when it is loaded, then the strip's query
  // beats one per request from the top beat down. A matrix burst is planned
  // a cycle ahead and stops at the end of its 4 KB page.
  logic [    AddrW-1:0] req_base;
  logic [PageBeatW-1:0] req_page_beat;
  logic [  PageBeatW:0] page_left;
  logic [   BurstW-1:0] burst_plan;
  logic                 req_take;
  logic                 req_last;

  assign req_base = req_matrix_q ? job_cfg_i.matrix_addr : job_cfg_i.query_addr;
  assign rd_req_o.addr = req_base + AddrW'({req_beat_q, {BeatOffW{1'b0}}});
  assign rd_req_o.len = BurstLenW'(burst_q - 1'b1);
  assign req_page_beat = rd_req_o.addr[BeatOffW+:PageBeatW];
  assign page_left = (PageBeatW + 1)'(PageBeats) - (PageBeatW + 1)'(req_page_beat);

  always_comb begin
    burst_plan = BurstW'(1);
    if (req_matrix_q) begin
      burst_plan = BurstW'(BurstMax);
      if ((BurstW + 2)'(req_left_q) < (BurstW + 2)'(burst_plan)) begin
        burst_plan = BurstW'(req_left_q);
      end
      if (page_left < (PageBeatW + 1)'(burst_plan)) begin
        burst_plan = BurstW'(page_left);
      end
    end
  end

  // A request on the port stays there until taken, also under job stop
  assign rd_req_valid_o = (req_left_q != '0) && burst_planned_q &&
      (req_offered_q || (!job_stop_i && !fault_q));
  assign req_take = rd_req_valid_o && rd_req_ready_i;
  assign req_last = (req_left_q == MatrixCountW'(burst_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_matrix_q    <= 1'b0;
      req_left_q      <= '0;
      req_beat_q      <= '0;
      burst_q         <= '0;
      burst_planned_q <= 1'b0;
      req_offered_q   <= 1'b0;
    end else begin
      req_offered_q <= rd_req_valid_o && !rd_req_ready_i;
      if (!burst_planned_q) begin
        burst_q <= burst_plan;
      end
      if (state_q == LoadPlan) begin
        burst_planned_q <= 1'b0;
        req_matrix_q    <= load_matrix_q;
        if (load_matrix_q) begin
          req_left_q <= MatrixCountW'(MatrixBeats);
          req_beat_q <= '0;
        end else begin
          req_left_q <= MatrixCountW'(query_beats);
          req_beat_q <= query_top;
        end
      end else if (req_take) begin
        burst_planned_q <= 1'b0;
        if (job_stop_i || fault_q) begin
          req_left_q <= '0;
        end else if (req_matrix_q && req_last) begin
          req_matrix_q <= 1'b0;
          req_left_q   <= MatrixCountW'(query_beats);
          req_beat_q   <= query_top;
        end else if (req_matrix_q) begin
          req_left_q <= req_left_q - MatrixCountW'(burst_q);
          req_beat_q <= req_beat_q + OffsetW'(burst_q);
        end else begin
          req_left_q <= req_left_q - 1'b1;
          req_beat_q <= req_beat_q - 1'b1;
        end
      end else if ((job_stop_i || fault_q) && !req_offered_q) begin
        req_left_q <= '0;
      end else if (req_left_q != '0) begin
        burst_planned_q <= 1'b1;
      end
    end
  end

  // Beats in flight. Matrix beats are written as they come, a query beat is
  // taken with its last row, and outside a load every beat is dropped.
  logic beat_take;

  assign rd_data_ready_o = (state_q != LoadRun) || fault_q || matrix_beat || pop;
  assign beat_take = rd_data_valid_i && rd_data_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (req_take) begin
      outstanding_q <= outstanding_q + OutstandingW'(burst_q) - OutstandingW'(beat_take);
    end else if (beat_take) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Faults and matrix beat count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_rx_q <= '0;
      fault_q     <= 1'b0;
      err_valid_q <= 1'b0;
      err_bus_q   <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;
      if (state_q == LoadPlan) begin
        matrix_rx_q <= load_matrix_q ? '0 : MatrixCountW'(MatrixBeats);
      end else if (matrix_beat) begin
        matrix_rx_q <= matrix_rx_q + 1'b1;
      end
      if (job_stop_i || state_q == LoadIdle) begin
        fault_q <= 1'b0;
      end else if (fault_bus || fault_code) begin
        fault_q     <= 1'b1;
        err_valid_q <= 1'b1;
        err_bus_q   <= fault_bus;
      end
    end
  end

  // Row shift, one cycle behind the step
  logic tb_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q          <= '0;
      stage_valid_q  <= 1'b0;
      stage_active_q <= 1'b0;
      stage_tb_q     <= 1'b0;
    end else begin
      stage_valid_q  <= (step || tb_take) && !job_stop_i;
      stage_active_q <= tb_take ? tb_row_active_i : row_active;
      stage_tb_q     <= tb_take;
      if (state_q == LoadPlan) begin
        row_q <= RowIdxW'(Pes - 1);
      end else if (step) begin
        row_q <= row_q - 1'b1;
      end
    end
  end

  assign row_shift_o = stage_valid_q && !job_stop_i;
  assign tb_row_shifted_o = row_shift_o && stage_tb_q;

  if (IsNuc) begin : g_nucleotide
    logic [CodeW-1:0] stage_code_q;

    always_ff @(posedge clk_i) begin
      if (step) begin
        stage_code_q <= head_code[CodeW-1:0];
      end
    end

    assign row_o = {stage_active_q, stage_code_q};

    // The nucleotide traceback keeps its own query codes
    assign tb_row_ready_o = 1'b0;
    assign tb_take = 1'b0;

    logic unused;
    assign unused = ^{tb_row_code_i, tb_row_active_i, head_code};

    `UV_ASSERT(TbRowUnused, !tb_row_valid_i)

  end else begin : g_protein
    // The matrix RAM is split at bit 92, so that the low part fills two 46-bit
    // macro columns and only the four bits of the even beat above it wait for
    // the odd beat in flops
    localparam int unsigned LowW = 92;
    localparam int unsigned HighW = MatrixRowW - LowW;
    localparam int unsigned CarryW = HalfRowW - LowW;

    logic [   HalfRowW-1:0] beat_half;
    logic [     CarryW-1:0] carry_q;
    logic                   low_write;
    logic                   high_write;
    logic                   row_read;
    logic [MatrixAddrW-1:0] read_addr;
    logic [MatrixAddrW-1:0] write_addr;
    logic [       LowW-1:0] low_rdata;
    logic [      HighW-1:0] high_rdata;

    // Low 6 bits of each matrix byte
    always_comb begin
      for (int unsigned k = 0; k < BeatBytes; k++) begin
        beat_half[k*SubW+:SubW] = rd_data_i.data[k*8+:SubW];
      end
    end

    always_ff @(posedge clk_i) begin
      if (low_write) begin
        carry_q <= beat_half[HalfRowW-1-:CarryW];
      end
    end

    // Writes while the matrix loads, then row reads. Traceback rows come only
    // while no strip loads, so they need no wait.
    assign tb_row_ready_o = (state_q == LoadIdle);
    assign tb_take = tb_row_valid_i && tb_row_ready_o;
    assign low_write = matrix_beat && !matrix_rx_q[0];
    assign high_write = matrix_beat && matrix_rx_q[0];
    assign row_read = (step && row_active) || tb_take;
    assign write_addr = matrix_rx_q[MatrixAddrW:1];

    assign read_addr = tb_take ? tb_row_code_i : head_code[ResW-1:0];

    uv_ram_1p #(
        .Width(LowW),
        .Depth(AlphaMax)
    ) u_matrix_low (
        .clk_i  (clk_i),
        .req_i  (low_write || row_read),
        .we_i   (low_write),
        .addr_i (low_write ? write_addr : read_addr),
        .wdata_i(beat_half[LowW-1:0]),
        .rdata_o(low_rdata)
    );

    uv_ram_1p #(
        .Width(HighW),
        .Depth(AlphaMax)
    ) u_matrix_high (
        .clk_i  (clk_i),
        .req_i  (high_write || row_read),
        .we_i   (high_write),
        .addr_i (high_write ? write_addr : read_addr),
        .wdata_i({beat_half, carry_q}),
        .rdata_o(high_rdata)
    );

    assign row_o = {stage_active_q, high_rdata, low_rdata};

    `UV_ASSERT(TbRowNotDuringLoad, tb_row_valid_i |-> (state_q == LoadIdle) && !start_i)
    `UV_ASSERT_HANDSHAKE(TbRowHandshake, tb_row_valid_i, tb_row_ready_o, {
                         tb_row_code_i, tb_row_active_i})
  end

  assign done_o = done_q;
  assign err_o.valid = err_valid_q;
  assign err_o.code = err_bus_q ? ERR_BUS : ERR_INVALID_RESIDUE;
  assign err_o.client = CLIENT_PROFILE;
  assign idle_o = (state_q == LoadIdle) && (req_left_q == '0) && (outstanding_q == '0) &&
      !stage_valid_q;

`ifndef SYNTHESIS
  // The head beat is the strip's query beat that holds the active row
  logic [StripBeatW-1:0] query_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_taken_q <= '0;
    end else if (state_q == LoadPlan) begin
      query_taken_q <= '0;
    end else if (pop) begin
      query_taken_q <= query_taken_q + 1'b1;
    end
  end

  `UV_ASSERT(
      HeadBeatOfRow,
      step && row_active |-> (StripBeatW'(row_q >> PosW) == query_beats - 1'b1 - query_taken_q))
  `UV_ASSERT(EveryBeatTaken, state_q == LoadTail |-> (query_taken_q == query_beats))
`endif

  logic unused_fields;
  assign unused_fields = ^{job_cfg_i, rd_data_i.last};

  // Handshakes and bounds
  `UV_ASSERT_HANDSHAKE(RdReqHandshake, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `UV_ASSERT(RdDataExpected, rd_data_valid_i |-> (outstanding_q != '0))
  `UV_ASSERT(OutstandingBound, outstanding_q <= OutstandingW'(MatrixBeats + StripBeats))
  `UV_ASSERT(
      BurstInPage,
      rd_req_valid_o |-> (({1'b0, rd_req_o.addr[BeatOffW+:PageBeatW]} + (PageBeatW + 1)'(rd_req_o.len)) < (PageBeatW + 1)'(PageBeats)))
  `UV_ASSERT(BurstAligned, rd_req_valid_o |-> (rd_req_o.addr[BeatOffW-1:0] == '0))
  `UV_ASSERT(BurstWithinPhase, rd_req_valid_o |-> (MatrixCountW'(burst_q) <= req_left_q))
  `UV_ASSERT(QueryBeatsSingle, rd_req_valid_o && !req_matrix_q |-> (rd_req_o.len == '0))
  `UV_ASSERT(StartWhenIdle, start_i |-> idle_o)
  `UV_ASSERT(ShiftOnlyWhenLoading,
             row_shift_o |-> (state_q inside {LoadRun, LoadTail}) || stage_tb_q)
  `UV_ASSERT(RowKnown, row_shift_o |-> !$isunknown(row_o))
  `UV_ASSERT_KNOWN(ControlKnown, {rd_req_valid_o, rd_data_ready_o, row_shift_o, done_o,
                                  err_o.valid, idle_o, tb_row_ready_o})

endmodule
