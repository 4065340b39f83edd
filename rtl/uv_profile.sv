// Query profile loader. For each strip we read the strip's query beats from
// the top one down and build one row per element straight from the beat at
// the head of the read data, element P-1 first, so no strip store is needed.
// In strip 0 of a protein job the 32 x 32 matrix comes first into the matrix
// RAM, one matrix row per word, and each protein row is one read of it. A
// packed job reads and checks its whole query table, then reads every entry
// again from the last one down for the residue addresses, so that all
// residue reads go out in one run, and the rows take each query's length
// from one more entry read just ahead of its residues. When no strip loads,
// the same path shifts in the traceback's rows.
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

  // Packed queries start at group boundaries, which are beat boundaries in
  // the full builds
  localparam int unsigned GroupPes = Pes / QueryGroups;
  localparam bit GroupWholeBeats = (GroupPes % CodesPerBeat) == 0;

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
  localparam int unsigned OutstandingMax = 3 * MaxQueries + MatrixBeats + StripBeats;
  localparam int unsigned OutstandingW = $clog2(OutstandingMax + 1);

  // Landing room
  localparam int unsigned GroupBeats = (GroupPes + CodesPerBeat - 1) / CodesPerBeat;
  localparam int unsigned AddressWaitBeats = (MaxQueries - 1) + (QueryGroups - 1) * GroupBeats;
  localparam int unsigned TableBurst = (MaxQueries < BurstMax) ? MaxQueries : BurstMax;
  localparam int unsigned LongestBurst = IsNuc ? TableBurst : BurstMax;
  localparam int unsigned LandingNeed =
      (AddressWaitBeats > LongestBurst) ? AddressWaitBeats : LongestBurst;

  typedef enum logic [2:0] {
    LoadIdle,
    LoadPlan,
    LoadTable,
    LoadRun,
    LoadTail,
    LoadFault
  } load_e;

  typedef enum logic [1:0] {
    ReqTable,
    ReqMatrix,
    ReqEntry,
    ReqQuery
  } req_e;

  load_e                            state_q;
  load_e                            state_d;
  logic          [      StripW-1:0] strip_q;
  logic          [   RowCountW-1:0] row_limit_q;
  logic          [   RowCountW-1:0] row_bound_q;
  logic                             load_matrix_q;
  logic                             fault_q;
  logic                             err_valid_q;
  uv_err_e                          err_code_q;
  logic                             done_q;

  req_e                             req_phase_q;
  uv_query_idx_t                    req_query_q;
  logic          [MatrixCountW-1:0] req_left_q;
  logic          [     OffsetW-1:0] req_beat_q;
  logic          [      BurstW-1:0] burst_q;
  logic                             burst_planned_q;
  logic                             req_offered_q;
  logic          [OutstandingW-1:0] outstanding_q;
  logic          [MatrixCountW-1:0] matrix_rx_q;
  logic          [PackedCountW-1:0] addr_left_q;

  logic          [     RowIdxW-1:0] row_q;
  logic                             stage_valid_q;
  logic                             stage_active_q;
  logic                             stage_tb_q;

  // Strip extent, rows s*P up to the end of the query
  logic          [ StripFirstW-1:0] strip_first;
  logic          [   StripFirstW:0] strip_room;
  logic          [   RowCountW-1:0] strip_rows;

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

  assign query_beats = StripBeatW'((row_limit_q + RowCountW'(CodesPerBeat - 1)) >> PosW);
  assign query_top   = OffsetW'({strip_q, WordIdxW'(query_beats - 1'b1)});

  // Row build from the beat at the head of the read data. The beat of row r
  // is the head whenever r is active, because the beats come in the order the
  // rows leave. Rows from the bound up to the limit are active. A packed job
  // moves both down per query, and a row below the bound waits for the next
  // query's table entry at the head. The address beats of a packed job come
  // ahead of every residue beat and go to the requests, not the rows.
  logic                matrix_done;
  logic                addr_wait;
  logic                addr_first;
  logic                need_entry;
  logic                row_active;
  logic [    PosW-1:0] row_pos;
  logic [MemCodeW-1:0] head_code;
  logic                bad_code;
  logic                want_step;
  logic                want_entry;
  logic                want_addr;
  logic                step;
  logic                pop;
  logic                entry_take;
  logic                addr_take;
  logic                bound_take;
  logic                matrix_beat;
  logic                table_beat;
  logic                table_take;
  logic                fault_code;
  logic                fault_other;

  assign matrix_done = IsNuc || matrix_rx_q[MatrixCountW-1];
  assign addr_wait   = (addr_left_q != '0);
  assign addr_first  = (addr_left_q == job_cfg_i.query_count);
  assign need_entry  = (RowCountW'(row_q) < row_bound_q);
  assign row_active  = !need_entry && (RowCountW'(row_q) < row_limit_q);
  assign head_code   = rd_data_i.data[row_pos*MemCodeW+:MemCodeW];

  if (GroupWholeBeats) begin : g_pos_row
    assign row_pos = row_q[PosW-1:0];
  end else begin : g_pos_query
    logic [RowCountW-1:0] query_row;
    assign query_row = RowCountW'(row_q) - row_bound_q;
    assign row_pos   = query_row[PosW-1:0];
  end

  if (IsNuc) begin : g_nuc_check
    assign bad_code = head_code > MemCodeW'(NucN);
  end else begin : g_prot_check
    assign bad_code = head_code >= MemCodeW'(job_cfg_i.alpha_size);
  end

  assign want_step = (state_q == LoadRun) && !fault_q && !need_entry &&
      (!row_active || (rd_data_valid_i && matrix_done && !addr_wait));
  assign fault_code = want_step && row_active && (rd_data_i.err || bad_code);
  assign step = want_step && !fault_code && !job_stop_i;
  assign pop = step && row_active && (row_pos == '0);
  assign matrix_beat = (state_q == LoadRun) && !fault_q && rd_data_valid_i && !matrix_done;
  assign want_entry = (state_q == LoadRun) && !fault_q && need_entry && rd_data_valid_i &&
      matrix_done && !addr_wait;
  assign entry_take = want_entry && !rd_data_i.err && !job_stop_i;

  // An address beat holds the head until the requests of the query above are
  // out. The rows take the first one too, because the rows above it are
  // inactive.
  assign want_addr = (state_q == LoadRun) && !fault_q && addr_wait && rd_data_valid_i &&
      matrix_done && (req_left_q == '0);
  assign addr_take = want_addr && !rd_data_i.err && !job_stop_i;
  assign bound_take = entry_take || (addr_take && addr_first);

  // Query table, one entry per beat
  logic                    table_done;
  logic                    table_ok;
  uv_err_e                 table_code;
  logic    [RowCountW-1:0] table_rows;

  assign table_beat = (state_q == LoadTable) && !fault_q && !table_done && rd_data_valid_i;
  assign table_take = table_beat && !rd_data_i.err && !job_stop_i;

  uv_profile_table #(
      .Build(Build)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          ((state_q == LoadIdle) && start_i),
      .query_count_i    (job_cfg_i.query_count),
      .entry_valid_i    (table_take),
      .entry_i          (uv_query_entry_t'(rd_data_i.data)),
      .entry_ok_o       (table_ok),
      .entry_code_o     (table_code),
      .done_o           (table_done),
      .group_rows_o     (table_rows),
      .group_cfg_o      (group_cfg_o),
      .packed_rows_o    (packed_rows_o),
      .threshold_valid_o(threshold_valid_o),
      .threshold_query_o(threshold_query_o),
      .threshold_value_o(threshold_value_o)
  );

  // Entry at the head when the rows reach the next query down, or the first
  // address beat. Its rows end at the bound and fill whole groups.
  uv_query_entry_t                  head_entry;
  logic            [ RowCountW-1:0] entry_len;
  logic            [ RowCountW-1:0] entry_rows;
  logic            [ RowCountW-1:0] entry_first;
  logic            [StripBeatW-1:0] entry_beats;

  assign head_entry = uv_query_entry_t'(rd_data_i.data);
  assign entry_len = RowCountW'(head_entry.len);
  assign entry_rows = (entry_len + RowCountW'(GroupPes - 1)) & ~RowCountW'(GroupPes - 1);
  assign entry_first = row_bound_q - entry_rows;
  assign entry_beats = StripBeatW'((entry_len + RowCountW'(CodesPerBeat - 1)) >> PosW);

  // Every fault comes from the beat at the head
  assign fault_other = ((matrix_beat || table_beat || want_entry || want_addr) && rd_data_i.err) ||
      (table_beat && !table_ok);

  // Load sequencing
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LoadIdle: begin
        if (start_i) begin
          state_d = LoadPlan;
        end
      end
      LoadPlan: begin
        state_d = job_cfg_i.query_packed ? LoadTable : LoadRun;
      end
      LoadTable: begin
        if (fault_q) begin
          state_d = LoadFault;
        end else if (table_done) begin
          state_d = LoadRun;
        end
      end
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
      row_limit_q   <= '0;
      row_bound_q   <= '0;
      load_matrix_q <= 1'b0;
      done_q        <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= (state_q == LoadTail) && !job_stop_i;
      if (state_q == LoadIdle && start_i) begin
        strip_q       <= strip_i;
        row_limit_q   <= strip_rows;
        row_bound_q   <= '0;
        load_matrix_q <= !IsNuc && (strip_i == '0);
      end else if (state_q == LoadTable && table_done) begin
        row_limit_q <= table_rows;
        row_bound_q <= table_rows;
      end else if (bound_take) begin
        row_limit_q <= entry_first + entry_len;
        row_bound_q <= entry_first;
      end
    end
  end

  // Residue address of the query being built
  logic [AddrW-BeatOffW-1:0] entry_addr_q;

  always_ff @(posedge clk_i) begin
    if (addr_take) begin
      entry_addr_q <= head_entry.addr[AddrW-1:BeatOffW];
    end
  end

  // Requests: the query table of a packed job and the matrix in bursts, then
  // the strip's query beats one per request from the top beat down. A packed
  // job then asks for every entry from the last one down, and for a query's
  // residues as soon as its address beat is taken, followed by the entry of
  // the query below for the rows. A burst is planned a cycle ahead and stops
  // at the end of its 4 KB page.
  logic [    AddrW-1:0] req_base;
  logic [PageBeatW-1:0] req_page_beat;
  logic [  PageBeatW:0] page_left;
  logic [   BurstW-1:0] burst_plan;
  logic                 req_burst;
  logic                 req_take;
  logic                 req_last;

  always_comb begin
    req_base = job_cfg_i.query_addr;
    if (req_phase_q == ReqMatrix) begin
      req_base = job_cfg_i.matrix_addr;
    end else if (req_phase_q == ReqQuery && job_cfg_i.query_packed) begin
      req_base = {entry_addr_q, {BeatOffW{1'b0}}};
    end
  end

  assign req_burst = (req_phase_q == ReqTable) || (req_phase_q == ReqMatrix);
  assign rd_req_o.addr = req_base + AddrW'({req_beat_q, {BeatOffW{1'b0}}});
  assign rd_req_o.len = BurstLenW'(burst_q - 1'b1);
  assign req_page_beat = rd_req_o.addr[BeatOffW+:PageBeatW];
  assign page_left = (PageBeatW + 1)'(PageBeats) - (PageBeatW + 1)'(req_page_beat);

  always_comb begin
    burst_plan = BurstW'(1);
    if (req_burst) begin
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
      req_phase_q     <= ReqQuery;
      req_query_q     <= '0;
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
        req_query_q     <= uv_query_idx_t'(job_cfg_i.query_count - 1'b1);
        if (job_cfg_i.query_packed) begin
          req_phase_q <= ReqTable;
          req_left_q  <= MatrixCountW'(job_cfg_i.query_count);
          req_beat_q  <= '0;
        end else if (load_matrix_q) begin
          req_phase_q <= ReqMatrix;
          req_left_q  <= MatrixCountW'(MatrixBeats);
          req_beat_q  <= '0;
        end else begin
          req_phase_q <= ReqQuery;
          req_left_q  <= MatrixCountW'(query_beats);
          req_beat_q  <= query_top;
        end
      end else if (addr_take) begin
        burst_planned_q <= 1'b0;
        req_phase_q     <= ReqQuery;
        req_left_q      <= MatrixCountW'(entry_beats);
        req_beat_q      <= OffsetW'(entry_beats - 1'b1);
      end else if (req_take) begin
        burst_planned_q <= 1'b0;
        if (job_stop_i || fault_q) begin
          req_left_q <= '0;
        end else if (req_phase_q == ReqTable && req_last && load_matrix_q) begin
          req_phase_q <= ReqMatrix;
          req_left_q  <= MatrixCountW'(MatrixBeats);
          req_beat_q  <= '0;
        end else if (req_burst && req_last && job_cfg_i.query_packed) begin
          req_phase_q <= ReqEntry;
          req_left_q  <= MatrixCountW'(job_cfg_i.query_count);
          req_beat_q  <= OffsetW'(req_query_q);
        end else if (req_burst && req_last) begin
          req_phase_q <= ReqQuery;
          req_left_q  <= MatrixCountW'(query_beats);
          req_beat_q  <= query_top;
        end else if (req_burst) begin
          req_left_q <= req_left_q - MatrixCountW'(burst_q);
          req_beat_q <= req_beat_q + OffsetW'(burst_q);
        end else if (req_phase_q == ReqQuery && req_last && job_cfg_i.query_packed &&
                     req_query_q != '0) begin
          req_phase_q <= ReqEntry;
          req_query_q <= req_query_q - 1'b1;
          req_left_q  <= MatrixCountW'(1);
          req_beat_q  <= OffsetW'(req_query_q - 1'b1);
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

  // Beats in flight. Table and matrix beats are taken as they come, an
  // address beat when the requests are out, a query beat with its last row
  // and an entry beat when the rows reach its query. Outside a load every
  // beat is dropped.
  logic beat_take;

  assign rd_data_ready_o = !(state_q inside {LoadTable, LoadRun}) || fault_q || matrix_beat ||
      table_beat || pop || entry_take || addr_take;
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

  // Landing room. The loader waits on its own requests only while an address
  // beat holds the head. It then has in flight at most one table entry for
  // every query but one, the head among them, and the residue beats of every
  // group but one, which is 14 beats (protein) or 21 (nucleotide). The head
  // has left the region, so the next request still fits as long as the region
  // takes that many. It must also take a whole burst.
  if (LandingNeed > ProfileLandingBeats) begin : g_landing_check
    $error("uv_profile: the landing region is smaller than the loader's worst case");
  end

  `UV_ASSERT(
      AddressWaitInRoom,
      (state_q == LoadRun) && !fault_q && addr_wait && rd_data_valid_i && matrix_done && (req_left_q != '0) |-> (outstanding_q <= OutstandingW'(AddressWaitBeats)))

  // Faults and matrix beat count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_rx_q <= '0;
      addr_left_q <= '0;
      fault_q     <= 1'b0;
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
    end else begin
      err_valid_q <= 1'b0;
      if (state_q == LoadPlan) begin
        matrix_rx_q <= load_matrix_q ? '0 : MatrixCountW'(MatrixBeats);
      end else if (matrix_beat) begin
        matrix_rx_q <= matrix_rx_q + 1'b1;
      end
      if (state_q == LoadPlan) begin
        addr_left_q <= job_cfg_i.query_packed ? job_cfg_i.query_count : '0;
      end else if (addr_take) begin
        addr_left_q <= addr_left_q - 1'b1;
      end
      if (job_stop_i || state_q == LoadIdle) begin
        fault_q <= 1'b0;
      end else if (fault_code || fault_other) begin
        fault_q     <= 1'b1;
        err_valid_q <= 1'b1;
        if (rd_data_i.err) begin
          err_code_q <= ERR_BUS;
        end else if (table_beat) begin
          err_code_q <= table_code;
        end else begin
          err_code_q <= ERR_INVALID_RESIDUE;
        end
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
  assign err_o.code = err_code_q;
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
      step && row_active && !job_cfg_i.query_packed |-> (StripBeatW'(row_q >> PosW) == query_beats - 1'b1 - query_taken_q))
  `UV_ASSERT(EveryBeatTaken,
             state_q == LoadTail && !job_cfg_i.query_packed |-> (query_taken_q == query_beats))

  // A packed load takes every entry once, last query first, and every beat
  // of each query before the next entry
  logic [PackedCountW-1:0] entries_q;
  logic [  StripBeatW-1:0] entry_beats_q;
  logic [  StripBeatW-1:0] entry_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q     <= '0;
      entry_beats_q <= '0;
      entry_taken_q <= '0;
    end else if (state_q == LoadPlan) begin
      entries_q     <= '0;
      entry_beats_q <= '0;
      entry_taken_q <= '0;
    end else if (bound_take) begin
      entries_q     <= entries_q + 1'b1;
      entry_beats_q <= entry_beats;
      entry_taken_q <= '0;
    end else if (pop) begin
      entry_taken_q <= entry_taken_q + 1'b1;
    end
  end

  `UV_ASSERT(
      EntryFits,
      bound_take |-> (entry_len != '0) && (entry_rows <= row_bound_q) && (head_entry.addr[BeatOffW-1:0] == '0))
  `UV_ASSERT(EntryAfterBeats, bound_take |-> (entry_taken_q == entry_beats_q))
  `UV_ASSERT(AddressWhileRequestsWait, addr_take |-> (req_left_q == '0) && !rd_req_valid_o)
  `UV_ASSERT(AddressFits, addr_take |-> (entry_len != '0) && (head_entry.addr[BeatOffW-1:0] == '0))
  `UV_ASSERT(AddressesBeforeRows, (pop || entry_take) |-> !addr_wait)
  `UV_ASSERT(AddressesOnlyPacked, state_q == LoadRun && addr_wait |-> job_cfg_i.query_packed)
  `UV_ASSERT(
      EntriesAtTail,
      state_q == LoadTail && job_cfg_i.query_packed |-> (entries_q == job_cfg_i.query_count) && (addr_left_q == '0) && (row_bound_q == '0) && (entry_taken_q == entry_beats_q))
  `UV_ASSERT(ResiduesAfterTable,
             rd_req_valid_o && req_phase_q == ReqQuery && job_cfg_i.query_packed |-> table_done)
  `UV_ASSERT(RowsAfterTable, row_shift_o && !stage_tb_q && job_cfg_i.query_packed |-> table_done)
  `UV_ASSERT(BoundBelowLimit, row_bound_q <= row_limit_q)
  `UV_ASSERT(PackedStripZero, start_i && job_cfg_i.query_packed |-> (strip_i == '0))
  `UV_ASSERT(
      UnpackedNoGroups,
      state_q == LoadRun && !job_cfg_i.query_packed |-> (group_cfg_o == '0) && (packed_rows_o == '0) && (row_bound_q == '0))
`endif

  logic unused_fields;
  assign unused_fields = ^{job_cfg_i, rd_data_i.last, head_entry.rsvd_106, head_entry.threshold,
                          head_entry.rsvd_80, head_entry.rsvd_48};

  // Handshakes and bounds
  `UV_ASSERT_HANDSHAKE(RdReqHandshake, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `UV_ASSERT(RdDataExpected, rd_data_valid_i |-> (outstanding_q != '0))
  `UV_ASSERT(OutstandingBound, outstanding_q <= OutstandingW'(OutstandingMax))
  `UV_ASSERT(
      BurstInPage,
      rd_req_valid_o |-> (({1'b0, rd_req_o.addr[BeatOffW+:PageBeatW]} + (PageBeatW + 1)'(rd_req_o.len)) < (PageBeatW + 1)'(PageBeats)))
  `UV_ASSERT(BurstAligned, rd_req_valid_o |-> (rd_req_o.addr[BeatOffW-1:0] == '0))
  `UV_ASSERT(BurstWithinPhase, rd_req_valid_o |-> (MatrixCountW'(burst_q) <= req_left_q))
  `UV_ASSERT(QueryBeatsSingle, rd_req_valid_o && !req_burst |-> (rd_req_o.len == '0))
  `UV_ASSERT(TableBurstsShort,
             rd_req_valid_o && req_phase_q == ReqTable |-> (rd_req_o.len < BurstLenW'(MaxQueries)))
  `UV_ASSERT(StartWhenIdle, start_i |-> idle_o)
  `UV_ASSERT(ShiftOnlyWhenLoading,
             row_shift_o |-> (state_q inside {LoadRun, LoadTail}) || stage_tb_q)
  `UV_ASSERT(TableOnlyPacked, table_take |-> job_cfg_i.query_packed)
  `UV_ASSERT(RowKnown, row_shift_o |-> !$isunknown(row_o))
  `UV_ASSERT_KNOWN(ControlKnown, {rd_req_valid_o, rd_data_ready_o, row_shift_o, done_o,
                                  err_o.valid, idle_o, tb_row_ready_o})

endmodule
