// Query profile loader. For each strip we fetch the strip's query residues
// (after the 32 x 32 substitution matrix in strip 0 of a protein job), check
// the codes and shift one row per element into the array, last element first.
// The matrix RAM holds one matrix row per word, so building a protein row is a
// single read, and the same RAM answers the traceback engine's score look-ups
// whenever no strip is loading.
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
    input  logic                        lut_valid_i,
    input  logic          [   ResW-1:0] lut_query_code_i,
    output logic [AlphaMax*SubW-1:0]    lut_row_o,
    output uv_unit_err_t                err_o,
    output logic                        idle_o
);

  localparam bit IsNuc = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned Pes = build_pes(Build);

  // Query strip buffer, one word per beat of query residues
  localparam int unsigned CodeW = IsNuc ? NucResW : ResW;
  localparam int unsigned MemCodeW = IsNuc ? 4 : 8;
  localparam int unsigned CodesPerBeat = DataW / MemCodeW;
  localparam int unsigned StripBeats = Pes / CodesPerBeat;
  localparam int unsigned WordW = CodesPerBeat * CodeW;
  localparam int unsigned PosW = $clog2(CodesPerBeat);
  localparam int unsigned WordIdxW = $clog2(StripBeats);
  localparam int unsigned StripBeatW = WordIdxW + 1;
  localparam int unsigned RowIdxW = $clog2(Pes);
  localparam int unsigned RowCountW = $clog2(Pes + 1);
  localparam int unsigned StripByteShift = $clog2(Pes * MemCodeW / 8);

  // Matrix, one 192-bit row per word, loaded as two beats per row
  localparam int unsigned MatrixBeats = AlphaMax * AlphaMax / BeatBytes;
  localparam int unsigned MatrixRowW = AlphaMax * SubW;
  localparam int unsigned HalfRowW = MatrixRowW / 2;
  localparam int unsigned MatrixAddrW = $clog2(AlphaMax);
  localparam int unsigned BeatCountW = $clog2(MatrixBeats + 1);

  // Request sizes
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned BurstW = $clog2(BurstMax + 1);
  localparam int unsigned OutstandingW = $clog2(MatrixBeats + StripBeats + 1);
  localparam int unsigned StripFirstW = StripW + RowIdxW;
  localparam int unsigned AddrLowW = 16;

  typedef enum logic [2:0] {
    LoadIdle,
    LoadPlan,
    LoadFetch,
    LoadPrime,
    LoadFill,
    LoadShift,
    LoadTail,
    LoadFault
  } load_e;

  typedef enum logic [1:0] {
    ReqNone,
    ReqMatrix,
    ReqQuery
  } req_e;

  load_e                           state_q;
  load_e                           state_d;
  logic         [      StripW-1:0] strip_q;
  logic         [   RowCountW-1:0] strip_rows_q;
  logic         [  StripBeatW-1:0] query_beats_q;
  logic                            load_matrix_q;
  logic                            fault_q;
  uv_unit_err_t                    err_q;
  logic                            done_q;

  req_e                            req_q;
  logic         [       AddrW-1:0] req_addr_q;
  logic                            req_carry_q;
  logic         [  BeatCountW-1:0] req_left_q;
  logic         [      BurstW-1:0] burst_q;
  logic                            burst_planned_q;
  logic                            req_offered_q;
  logic         [OutstandingW-1:0] outstanding_q;

  logic         [  BeatCountW-1:0] matrix_rx_q;
  logic         [  StripBeatW-1:0] query_rx_q;
  logic         [   RowCountW-1:0] check_left_q;

  logic         [     RowIdxW-1:0] row_q;
  logic         [       WordW-1:0] hold_q;
  logic                            stage_valid_q;
  logic                            stage_active_q;

  logic         [ StripFirstW-1:0] strip_first;
  logic         [   StripFirstW:0] strip_room;
  logic         [   RowCountW-1:0] strip_rows;
  logic         [  StripBeatW-1:0] strip_beats;
  logic         [       AddrW-1:0] query_strip_addr;
  logic         [      AddrLowW:0] query_strip_low;
  logic         [      AddrLowW:0] req_next_low;
  logic         [     PageBeatW:0] page_left;
  logic         [      BurstW-1:0] burst_plan;
  logic                            req_take;
  logic                            req_last;
  logic                            beat_take;
  logic                            capture;
  logic                            matrix_beat;
  logic                            query_beat;
  logic                            bad_code;
  logic                            fault_bus;
  logic                            fault_code;
  logic                            fetch_done;
  logic         [       WordW-1:0] beat_codes;
  logic         [       CodeW-1:0] row_code;
  logic                            row_active;
  logic         [        PosW-1:0] row_pos;
  logic         [    WordIdxW-1:0] row_word;
  logic                            code_read;
  logic                            code_req;
  logic         [    WordIdxW-1:0] code_addr;
  logic         [       WordW-1:0] code_rdata;

  // Strip extent, rows s*P up to the end of the query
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

  assign strip_beats = StripBeatW'((strip_rows_q + RowCountW'(CodesPerBeat - 1)) >> PosW);
  // Address adds cover the low 16 bits only. Their carry reaches the high
  // bits a cycle later, while no request is planned yet.
  assign query_strip_low = {1'b0, job_cfg_i.query_addr[AddrLowW-1:0]} +
      (AddrLowW + 1)'({strip_q, {StripByteShift{1'b0}}});
  assign query_strip_addr = {job_cfg_i.query_addr[AddrW-1:AddrLowW], query_strip_low[AddrLowW-1:0]};
  assign req_next_low = {1'b0, req_addr_q[AddrLowW-1:0]} +
      (AddrLowW + 1)'({burst_q, {BeatOffW{1'b0}}});

  // Load sequencing
  assign fetch_done = (matrix_rx_q == BeatCountW'(MatrixBeats)) && (query_rx_q == query_beats_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LoadIdle: begin
        if (start_i) begin
          state_d = LoadPlan;
        end
      end
      LoadPlan:  state_d = LoadFetch;
      LoadFetch: begin
        if (fault_q) begin
          state_d = LoadFault;
        end else if (fetch_done) begin
          state_d = LoadPrime;
        end
      end
      LoadPrime: state_d = LoadFill;
      LoadFill:  state_d = LoadShift;
      LoadShift: begin
        if (row_q == '0) begin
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
      query_beats_q <= '0;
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
      if (state_q == LoadPlan) begin
        query_beats_q <= strip_beats;
      end
    end
  end

  // Burst requests, the matrix first when it is loaded, then the query strip.
  // The burst size is planned a cycle ahead, so the address add starts from a
  // register. A burst stops at the end of its 4 KB page.
  assign page_left = (PageBeatW + 1)'(PageBeats) -
      (PageBeatW + 1)'(req_addr_q[BeatOffW+:PageBeatW]);

  always_comb begin
    burst_plan = BurstW'(BurstMax);
    if ((BurstW + 2)'(req_left_q) < (BurstW + 2)'(burst_plan)) begin
      burst_plan = BurstW'(req_left_q);
    end
    if (page_left < (PageBeatW + 1)'(burst_plan)) begin
      burst_plan = BurstW'(page_left);
    end
  end

  // A request on the port stays there until taken, also under job stop
  assign rd_req_valid_o = (req_q != ReqNone) && burst_planned_q &&
      (req_offered_q || (!job_stop_i && !fault_q));
  assign rd_req_o.addr = req_addr_q;
  assign rd_req_o.len = BurstLenW'(burst_q - 1'b1);
  assign req_take = rd_req_valid_o && rd_req_ready_i;
  assign req_last = (req_left_q == BeatCountW'(burst_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q           <= ReqNone;
      req_left_q      <= '0;
      burst_planned_q <= 1'b0;
      req_offered_q   <= 1'b0;
    end else begin
      req_offered_q <= rd_req_valid_o && !rd_req_ready_i;
      if (state_q == LoadPlan) begin
        burst_planned_q <= 1'b0;
        if (load_matrix_q) begin
          req_q      <= ReqMatrix;
          req_left_q <= BeatCountW'(MatrixBeats);
        end else begin
          req_q      <= (strip_beats != '0) ? ReqQuery : ReqNone;
          req_left_q <= BeatCountW'(strip_beats);
        end
      end else if (req_take) begin
        burst_planned_q <= 1'b0;
        req_left_q      <= req_left_q - BeatCountW'(burst_q);
        if (job_stop_i || fault_q) begin
          req_q <= ReqNone;
        end else if (req_last) begin
          if (req_q == ReqMatrix && query_beats_q != '0) begin
            req_q      <= ReqQuery;
            req_left_q <= BeatCountW'(query_beats_q);
          end else begin
            req_q <= ReqNone;
          end
        end
      end else if ((job_stop_i || fault_q) && !req_offered_q) begin
        req_q <= ReqNone;
      end else if (req_q != ReqNone) begin
        burst_planned_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LoadPlan) begin
      req_addr_q <= load_matrix_q ? job_cfg_i.matrix_addr : query_strip_addr;
    end else if (req_take) begin
      if (req_last && req_q == ReqMatrix) begin
        req_addr_q <= query_strip_addr;
      end else begin
        req_addr_q[AddrLowW-1:0] <= req_next_low[AddrLowW-1:0];
      end
    end else if (req_carry_q) begin
      req_addr_q[AddrW-1:AddrLowW] <= req_addr_q[AddrW-1:AddrLowW] + 1'b1;
    end
    if (!burst_planned_q) begin
      burst_q <= burst_plan;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_carry_q <= 1'b0;
    end else if (state_q == LoadPlan) begin
      req_carry_q <= !load_matrix_q && query_strip_low[AddrLowW];
    end else if (req_take) begin
      req_carry_q <= (req_last && req_q == ReqMatrix) ? query_strip_low[AddrLowW] :
          req_next_low[AddrLowW];
    end else begin
      req_carry_q <= 1'b0;
    end
  end

  // Beats in flight, taken in every state
  assign rd_data_ready_o = 1'b1;
  assign beat_take = rd_data_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (req_take) begin
      outstanding_q <= outstanding_q + OutstandingW'(burst_q) - OutstandingW'(beat_take);
    end else if (beat_take) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Incoming beats: matrix beats first, then query beats
  assign capture = beat_take && (state_q == LoadFetch) && !fault_q;
  assign matrix_beat = capture && (matrix_rx_q != BeatCountW'(MatrixBeats));
  assign query_beat = capture && (matrix_rx_q == BeatCountW'(MatrixBeats));

  // Query codes of one beat and their check, only below the strip's end
  always_comb begin
    beat_codes = '0;
    bad_code   = 1'b0;
    for (int unsigned k = 0; k < CodesPerBeat; k++) begin
      beat_codes[k*CodeW+:CodeW] = rd_data_i.data[k*MemCodeW+:CodeW];
      if (RowCountW'(k) < check_left_q) begin
        if (IsNuc) begin
          bad_code |= (rd_data_i.data[k*MemCodeW+:MemCodeW] > MemCodeW'(NucN));
        end else begin
          bad_code |= (rd_data_i.data[k*MemCodeW+:MemCodeW] >= MemCodeW'(job_cfg_i.alpha_size));
        end
      end
    end
  end

  assign fault_bus  = capture && rd_data_i.err;
  assign fault_code = query_beat && !rd_data_i.err && bad_code;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_rx_q  <= '0;
      query_rx_q   <= '0;
      check_left_q <= '0;
      fault_q      <= 1'b0;
      err_q        <= '0;
    end else begin
      err_q.valid  <= 1'b0;
      err_q.client <= CLIENT_PROFILE;
      if (state_q == LoadPlan) begin
        matrix_rx_q  <= load_matrix_q ? '0 : BeatCountW'(MatrixBeats);
        query_rx_q   <= '0;
        check_left_q <= strip_rows_q;
      end else begin
        if (matrix_beat) begin
          matrix_rx_q <= matrix_rx_q + 1'b1;
        end
        if (query_beat) begin
          query_rx_q <= query_rx_q + 1'b1;
          check_left_q <= (check_left_q > RowCountW'(CodesPerBeat)) ?
              check_left_q - RowCountW'(CodesPerBeat) : '0;
        end
      end

      if (job_stop_i || state_q == LoadIdle) begin
        fault_q <= 1'b0;
      end else if (fault_bus || fault_code) begin
        fault_q     <= 1'b1;
        err_q.valid <= 1'b1;
        err_q.code  <= fault_bus ? ERR_BUS : ERR_INVALID_RESIDUE;
      end
    end
  end

  // Row shift. Rows go out from element P-1 down to element 0, so the strip
  // buffer is read from its last word down and each word from its top code.
  // The next word is read two codes before the held one runs out.
  assign row_pos = row_q[PosW-1:0];
  assign row_word = row_q[RowIdxW-1:PosW];
  assign row_active = (RowCountW'(row_q) < strip_rows_q);
  assign row_code = row_active ? hold_q[WordW-1-:CodeW] : '0;
  assign code_read = (state_q == LoadShift) && (row_pos == PosW'(1)) && (row_word != '0);

  always_comb begin
    code_req  = 1'b0;
    code_addr = row_word - 1'b1;
    if (query_beat) begin
      code_req  = 1'b1;
      code_addr = query_rx_q[WordIdxW-1:0];
    end else if (state_q == LoadPrime) begin
      code_req  = 1'b1;
      code_addr = WordIdxW'(StripBeats - 1);
    end else if (code_read) begin
      code_req = 1'b1;
    end
  end

  uv_ram_1p #(
      .Width(WordW),
      .Depth(StripBeats)
  ) u_strip_ram (
      .clk_i  (clk_i),
      .req_i  (code_req),
      .we_i   (query_beat),
      .addr_i (code_addr),
      .wdata_i(beat_codes),
      .rdata_o(code_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q          <= '0;
      stage_valid_q  <= 1'b0;
      stage_active_q <= 1'b0;
    end else begin
      stage_valid_q  <= (state_q == LoadShift) && !job_stop_i;
      stage_active_q <= row_active;
      if (state_q == LoadPrime) begin
        row_q <= RowIdxW'(Pes - 1);
      end else if (state_q == LoadShift) begin
        row_q <= row_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LoadFill || (state_q == LoadShift && row_pos == '0)) begin
      hold_q <= code_rdata;
    end else if (state_q == LoadShift) begin
      hold_q <= hold_q << CodeW;
    end
  end

  assign row_shift_o = stage_valid_q && !job_stop_i;

  if (IsNuc) begin : gen_nucleotide
    logic [CodeW-1:0] stage_code_q;

    always_ff @(posedge clk_i) begin
      stage_code_q <= row_code;
    end

    assign row_o = {stage_active_q, stage_code_q};

    // The traceback scores nucleotides from the job's scores on its own
    assign lut_row_o = '0;

    logic unused;
    assign unused = ^{lut_valid_i, lut_query_code_i};

  end else begin : gen_protein
    logic [   HalfRowW-1:0] half_q;
    logic [   HalfRowW-1:0] beat_half;
    logic                   matrix_write;
    logic                   matrix_row_read;
    logic                   matrix_req;
    logic [MatrixAddrW-1:0] matrix_addr;
    logic [ MatrixRowW-1:0] matrix_rdata;

    // Low 6 bits of each matrix byte
    always_comb begin
      for (int unsigned k = 0; k < BeatBytes; k++) begin
        beat_half[k*SubW+:SubW] = rd_data_i.data[k*8+:SubW];
      end
    end

    always_ff @(posedge clk_i) begin
      if (matrix_beat && !matrix_rx_q[0]) begin
        half_q <= beat_half;
      end
    end

    // Matrix port: loading and row builds, otherwise look-ups. Look-ups are
    // never issued while a strip loads, so they need no wait.
    assign matrix_write = matrix_beat && matrix_rx_q[0];
    assign matrix_row_read = (state_q == LoadShift);
    assign matrix_req = matrix_write || matrix_row_read || lut_valid_i;

    always_comb begin
      if (matrix_write) begin
        matrix_addr = matrix_rx_q[MatrixAddrW:1];
      end else if (matrix_row_read) begin
        matrix_addr = row_code;
      end else begin
        matrix_addr = lut_query_code_i;
      end
    end

    uv_ram_1p #(
        .Width(MatrixRowW),
        .Depth(AlphaMax)
    ) u_matrix_ram (
        .clk_i  (clk_i),
        .req_i  (matrix_req),
        .we_i   (matrix_write),
        .addr_i (matrix_addr),
        .wdata_i({beat_half, half_q}),
        .rdata_o(matrix_rdata)
    );

    assign row_o = {stage_active_q, matrix_rdata};

    // Whole matrix row for the traceback, one cycle after the look-up
    assign lut_row_o = matrix_rdata;

    `UV_ASSERT(LookupNotDuringLoad, lut_valid_i |-> !matrix_write && !matrix_row_read)
  end

  assign done_o = done_q;
  assign err_o  = err_q;
  assign idle_o = (state_q == LoadIdle) && (req_q == ReqNone) && (outstanding_q == '0);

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
  `UV_ASSERT(BurstWithinPhase, rd_req_valid_o |-> (BeatCountW'(burst_q) <= req_left_q))
  `UV_ASSERT(AddrCarryLanded, rd_req_valid_o |-> !req_carry_q)
  initial begin
    `UV_ASSERT_I(StripOffsetInLowAdd, StripW + StripByteShift < AddrLowW)
  end
  `UV_ASSERT(StartWhenIdle, start_i |-> idle_o)
  `UV_ASSERT(ShiftOnlyWhenLoading, row_shift_o |-> (state_q inside {LoadShift, LoadTail}))
  `UV_ASSERT(RowKnown, row_shift_o |-> !$isunknown(row_o))
  `UV_ASSERT_KNOWN(ControlKnown, {rd_req_valid_o, row_shift_o, done_o, err_o.valid, idle_o})

endmodule
