// Shared widths, codes and inter-unit bundles
package uv_pkg;

  // Builds
  typedef enum logic {
    BUILD_PROTEIN    = 1'b0,
    BUILD_NUCLEOTIDE = 1'b1
  } uv_build_e;

  // Element counts. The layout flow routes reduced builds, which set UV_PES
  // to a multiple of 32 for both kinds.
`ifdef UV_PES
  localparam int unsigned PesProtein = `UV_PES;
  localparam int unsigned PesNucleotide = `UV_PES;
`else
  localparam int unsigned PesProtein = 128;
  localparam int unsigned PesNucleotide = 512;
`endif

  function automatic int unsigned build_pes(uv_build_e build);
    return (build == BUILD_NUCLEOTIDE) ? PesNucleotide : PesProtein;
  endfunction

  // Slot latency of the array in advances, element 0 input to element P-1 output
  function automatic int unsigned array_latency(int unsigned pes);
    return 2 * pes;
  endfunction

  // Array groups. Every group of elements has its own copy of the job
  // constants and of the advance enable.
  localparam int unsigned ArrayGroupPes = 16;

  function automatic int unsigned array_groups(int unsigned pes);
    return (pes + ArrayGroupPes - 1) / ArrayGroupPes;
  endfunction

  // Bus widths
  localparam int unsigned AddrW = 48;
  localparam int unsigned DataW = 128;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned BurstMax = 16;
  localparam int unsigned BurstLenW = $clog2(BurstMax);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MaxReadsOutstanding = 16;
  localparam int unsigned MaxWritesOutstanding = 8;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // Residues and scores
  localparam int unsigned ResW = 5;
  localparam int unsigned NucResW = 3;
  localparam int unsigned AlphaMax = 32;
  localparam int unsigned AlphaSizeW = 6;
  localparam int unsigned SubW = 6;
  localparam int unsigned ScoreW = 10;
  localparam logic [ScoreW-1:0] ScoreMax = '1;
  localparam int unsigned GapW = 6;
  localparam int unsigned QueryLenW = 14;
  localparam int unsigned QueryLenMax = 8192;
  localparam int unsigned SeqLenW = 16;
  localparam int unsigned ColW = 16;
  localparam int unsigned RowW = 14;
  localparam int unsigned DbIndexW = 32;
  localparam int unsigned SegCountW = 16;
  localparam int unsigned RingSizeW = 24;
  localparam int unsigned TagW = 32;
  localparam int unsigned TopK = 64;
  localparam int unsigned RankW = $clog2(TopK);
  localparam int unsigned StripW = 7;

  // Packed jobs. The array is cut into QueryGroups groups of equal size for
  // the queries of a packed job, independent of the ArrayGroupPes copies of
  // the job constants.
  localparam int unsigned MaxQueries = 8;
  localparam int unsigned QueryIdxW = $clog2(MaxQueries);
  localparam int unsigned PackedCountW = QueryIdxW + 1;
  localparam int unsigned QueryGroups = MaxQueries;
  localparam int unsigned QueryEntryBytes = 16;
  localparam int unsigned QueryEntryLenW = 16;

  typedef logic [QueryIdxW-1:0] uv_query_idx_t;

  // Group bits of a packed pass, loaded by the profile loader and all clear in
  // an unpacked job. A group that starts a query gates the links into its
  // first element (groups 1 to 7), and a group that ends one has its exit tap
  // on and reports results for the query given here.
  typedef struct packed {
    logic          start;
    logic          finish;
    logic          last_active;
    uv_query_idx_t query;
  } uv_group_cfg_t;

  // A tap result names its sequence by the position of its side store entry
  // in the stream, which every tap and the store count alike from the pass
  // start
  localparam int unsigned SideStoreDepth = 32;
  localparam int unsigned SeqPosW = $clog2(SideStoreDepth);

  // Result of one query for one sequence from an exit tap
  typedef struct packed {
    uv_query_idx_t      query;
    logic               stream;
    logic [SeqPosW-1:0] seq_pos;
    logic [ScoreW-1:0]  score;
    logic [ColW-1:0]    end_col;
  } uv_tap_result_t;

  function automatic int unsigned query_group_pes(uv_build_e build);
    return build_pes(build) / QueryGroups;
  endfunction

  // Query row width entering the array's row chain
  function automatic int unsigned row_bits(uv_build_e build);
    return (build == BUILD_NUCLEOTIDE) ? 1 + NucResW : 1 + AlphaMax * SubW;
  endfunction

  // Nucleotide codes
  localparam logic [NucResW-1:0] NucA = 3'd0;
  localparam logic [NucResW-1:0] NucC = 3'd1;
  localparam logic [NucResW-1:0] NucG = 3'd2;
  localparam logic [NucResW-1:0] NucT = 3'd3;
  localparam logic [NucResW-1:0] NucN = 3'd4;

  // Traceback engine
  localparam int unsigned TbPes = 32;
  localparam int unsigned TbScoreW = 16;
  localparam int unsigned TbBandMargin = 16;
  localparam int unsigned TbRunW = 14;
  localparam int unsigned TbOpsPerRecord = 15;
  localparam int unsigned TbPeIdxW = $clog2(TbPes);
  // A band's low edge is at least -(8,191 + 16) diagonals from the end cell and
  // its width at most 65,534 + 32, so both fit 17 bits
  localparam int unsigned TbBandW = 17;
  localparam int unsigned TbDirW = 4;
  localparam int unsigned TbDirDepth = 2048;
  localparam int unsigned TbRowBeats = 128;
  localparam int unsigned TbRowBeatW = ColW - 2;
  localparam int unsigned TbFeedStages = 2;
  localparam logic [TbRunW-1:0] TbRunMax = '1;
  localparam logic signed [TbScoreW-1:0] TbScoreLimit = 16'sh7fff;
  localparam logic signed [TbScoreW-1:0] TbScoreMin = 16'sh8000;

  // Unreachable cells of the anchored passes sit at this floor. It is far
  // enough below zero that no subtract of a gap cost from it wraps, and no
  // path through it can climb back to the exact score.
  localparam logic signed [TbScoreW-1:0] TbFloor = -16'sd16384;

  // Queues and ring formats
  localparam int unsigned NumQueues = 4;
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned QueueIdxW = 16;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBeats = DescBytes / BeatBytes;
  localparam int unsigned RecBytes = 32;
  localparam int unsigned RecW = RecBytes * 8;
  localparam int unsigned RecBeats = RecBytes / BeatBytes;
  localparam int unsigned SegEntryBytes = 16;
  localparam int unsigned SpillEntryBytes = 4;

  // Completion and error codes
  typedef enum logic [7:0] {
    ERR_NONE            = 8'h00,
    ERR_BAD_DESCRIPTOR  = 8'h01,
    ERR_BAD_LENGTH      = 8'h02,
    ERR_INVALID_RESIDUE = 8'h03,
    ERR_BUS             = 8'h04,
    ERR_SPILL_OVERFLOW  = 8'h05,
    ERR_RING_OVERFLOW   = 8'h06,
    ERR_ABORTED         = 8'h07
  } uv_err_e;

  // Bus clients, also the failing-client field of the error capture
  typedef enum logic [3:0] {
    CLIENT_CMD       = 4'd0,
    CLIENT_PROFILE   = 4'd1,
    CLIENT_STREAM_HD = 4'd2,
    CLIENT_STREAM_A  = 4'd3,
    CLIENT_STREAM_B  = 4'd4,
    CLIENT_REFILL    = 4'd5,
    CLIENT_TB_READ   = 4'd6,
    CLIENT_SPILL     = 4'd8,
    CLIENT_TB_WRITE  = 4'd9,
    CLIENT_RESULT    = 4'd10
  } uv_client_e;

  // DMA client ports, index is the ARID or AWID
  localparam int unsigned NumRdClients = 7;
  localparam int unsigned RdCmd = 0;
  localparam int unsigned RdProfile = 1;
  localparam int unsigned RdStreamHd = 2;
  localparam int unsigned RdStreamA = 3;
  localparam int unsigned RdStreamB = 4;
  localparam int unsigned RdRefill = 5;
  localparam int unsigned RdTraceback = 6;

  // Landing region of the profile loader, in beats. The loader checks its
  // worst case against it.
  localparam int unsigned ProfileLandingBeats = 32;

  localparam int unsigned NumWrClients = 3;
  localparam int unsigned WrSpill = 0;
  localparam int unsigned WrScratch = 1;
  localparam int unsigned WrResult = 2;

  // Write clients that learn a burst's length only after its beats are
  // staged. Their beats carry no last flag, and each request takes the
  // client's oldest staged beats.
  localparam logic [NumWrClients-1:0] WrLateLength = NumWrClients'(1) << WrResult;

  // Units that report errors and idle state to the command processor; the
  // lowest index wins when several report an error in one cycle
  localparam int unsigned UnitProfile = 0;
  localparam int unsigned UnitStream = 1;
  localparam int unsigned UnitBoundary = 2;
  localparam int unsigned UnitHitFilter = 3;
  localparam int unsigned UnitResult = 4;
  localparam int unsigned UnitDma = 5;
  localparam int unsigned UnitTraceback = 6;
  localparam int unsigned NumUnits = 7;

  // Traceback selection and strands
  typedef enum logic [1:0] {
    TB_NONE    = 2'd0,
    TB_HITS    = 2'd1,
    TB_TOPLIST = 2'd2,
    TB_INVALID = 2'd3
  } uv_tb_sel_e;

  typedef enum logic {
    STRAND_FWD = 1'b0,
    STRAND_REV = 1'b1
  } uv_strand_e;

  // Record types in the result ring
  typedef enum logic [7:0] {
    REC_HIT        = 8'h01,
    REC_LIST       = 8'h02,
    REC_TRANSCRIPT = 8'h03,
    REC_OPS        = 8'h04,
    REC_COMPLETION = 8'h80
  } uv_rec_type_e;

  typedef enum logic [1:0] {
    OP_MATCH  = 2'd0,
    OP_INSERT = 2'd1,
    OP_DELETE = 2'd2
  } uv_tb_op_e;

  // Job descriptor as laid out in memory, 512 bits, byte 0 in bits 7:0
  typedef struct packed {
    logic [103:0]            rsvd_408;
    logic [RingSizeW-1:0]    ring_size;
    logic [15:0]             rsvd_368;
    logic [AddrW-1:0]        ring_base;
    logic [15:0]             rsvd_304;
    logic [AddrW-1:0]        matrix_addr;
    logic [SegCountW-1:0]    seg_count;
    logic [AddrW-1:0]        seg_addr;
    logic [11:0]             rsvd_180;
    logic [PackedCountW-1:0] query_count;
    logic [AddrW-1:0]        query_addr;
    logic [TagW-1:0]         tag;
    logic [9:0]              rsvd_86;
    logic [SubW-1:0]         n_score;
    logic [1:0]              rsvd_78;
    logic [SubW-1:0]         mismatch;
    logic [1:0]              rsvd_70;
    logic [SubW-1:0]         match;
    logic [5:0]              rsvd_58;
    logic [ScoreW-1:0]       threshold;
    logic [1:0]              rsvd_46;
    logic [GapW-1:0]         gap_ext;
    logic [1:0]              rsvd_38;
    logic [GapW-1:0]         gap_open;
    logic [1:0]              rsvd_30;
    logic [QueryLenW-1:0]    query_len;
    logic [1:0]              rsvd_14;
    logic [AlphaSizeW-1:0]   alpha_size;
    logic [2:0]              rsvd_5;
    logic                    query_packed;
    logic                    strand_rev;
    logic                    strand_fwd;
    uv_tb_sel_e              tb_sel;
  } uv_desc_t;

  // Query table entry of a packed job as laid out in memory
  typedef struct packed {
    logic [21:0]               rsvd_106;
    logic [ScoreW-1:0]         threshold;
    logic [15:0]               rsvd_80;
    logic [QueryEntryLenW-1:0] len;
    logic [15:0]               rsvd_48;
    logic [AddrW-1:0]          addr;
  } uv_query_entry_t;

  // Segment list entry as laid out in memory
  typedef struct packed {
    logic [31:0]      rsvd_96;
    logic [31:0]      bytes;
    logic [15:0]      rsvd_48;
    logic [AddrW-1:0] addr;
  } uv_seg_entry_t;

  // Hit and list record as laid out in the result ring
  typedef struct packed {
    logic [31:0]         rsvd_224;
    logic [TagW-1:0]     tag;
    logic [15:0]         rsvd_176;
    logic [AddrW-1:0]    seq_addr;
    logic [23:0]         rsvd_104;
    logic [7:0]          rank;
    logic [SeqLenW-1:0]  seq_len;
    logic [ColW-1:0]     end_col;
    logic [DbIndexW-1:0] db_index;
    logic [5:0]          rsvd_26;
    logic [ScoreW-1:0]   score;
    logic                rsvd_15;
    uv_query_idx_t       query;
    logic [1:0]          rsvd_10;
    logic                saturated;
    uv_strand_e          strand;
    uv_rec_type_e        rec_type;
  } uv_hit_rec_t;

  // Transcript header record
  typedef struct packed {
    logic [31:0]         rsvd_224;
    logic [TagW-1:0]     tag;
    logic [31:0]         rsvd_160;
    logic [31:0]         op_count;
    logic [1:0]          rsvd_126;
    logic [RowW-1:0]     end_row;
    logic [1:0]          rsvd_110;
    logic [RowW-1:0]     start_row;
    logic [ColW-1:0]     end_col;
    logic [ColW-1:0]     start_col;
    logic [DbIndexW-1:0] db_index;
    logic [TbScoreW-1:0] score;
    logic                rsvd_15;
    uv_query_idx_t       query;
    logic                rsvd_11;
    logic                score_limit;
    logic                band_exit;
    uv_strand_e          strand;
    uv_rec_type_e        rec_type;
  } uv_tx_rec_t;

  typedef struct packed {
    uv_tb_op_e         op;
    logic [TbRunW-1:0] run;
  } uv_tb_run_t;

  // Transcript operations record, run k in bits 16+16k
  typedef struct packed {
    uv_tb_run_t [TbOpsPerRecord-1:0] runs;
    logic [7:0] count;
    uv_rec_type_e rec_type;
  } uv_ops_rec_t;

  // Completion entry in slot 0
  typedef struct packed {
    logic [111:0]         rsvd_144;
    logic [QueueIdxW-1:0] desc_index;
    logic [31:0]          hit_count;
    logic [31:0]          rec_count;
    logic [TagW-1:0]      tag;
    logic [13:0]          rsvd_18;
    logic [QueueW-1:0]    queue;
    uv_err_e              code;
    uv_rec_type_e         rec_type;
  } uv_cmpl_rec_t;

  // Traceback H source of a cell
  typedef enum logic [1:0] {
    TB_SRC_DIAG = 2'd0,
    TB_SRC_E    = 2'd1,
    TB_SRC_F    = 2'd2
  } uv_tb_src_e;

  // Traceback direction bits of one cell
  typedef struct packed {
    uv_tb_src_e h_src;
    logic       e_extend;
    logic       f_extend;
  } uv_tb_dir_t;

  // Traceback column slot between elements. A border column is the one left
  // of a strip's window, whose cells stay at the floor and whose top-row H
  // only feeds the diagonal of the next column. The column number is counted
  // where it is needed rather than carried.
  typedef struct packed {
    logic                       valid;
    logic [ResW-1:0]            code;
    logic                       border;
    logic signed [TbScoreW-1:0] h;
    logic signed [TbScoreW-1:0] f;
    logic signed [TbScoreW-1:0] best;
    logic [TbPeIdxW-1:0]        best_row;
  } uv_tb_slot_t;

  // Traceback read stream: beats from addr up, or down from the beat below addr
  localparam int unsigned TbBeatCountW = 17;

  typedef struct packed {
    logic [AddrW-1:0]        addr;
    logic [TbBeatCountW-1:0] beats;
    logic                    down;
  } uv_tb_read_cmd_t;

  // Traced pair, from a hit or list record of the work list
  typedef struct packed {
    logic                selected;
    uv_query_idx_t       query;
    uv_strand_e          strand;
    logic [SeqLenW-1:0]  seq_len;
    logic [DbIndexW-1:0] db_index;
    logic [AddrW-1:0]    seq_addr;
  } uv_tb_pair_t;

  // Traceback residue unpacking of one read stream command
  localparam int unsigned TbLaneW = 5;

  typedef struct packed {
    logic [TbLaneW-1:0]      lane;
    logic [TbBeatCountW-1:0] count;
    logic                    down;
    logic                    complement;
  } uv_tb_unpack_cmd_t;

  // Pages of one traceback checkpoint row, 4 bytes for each of at most 65,536 columns
  localparam int unsigned TbCkptPagesW = 7;

  // One traceback pass over a rectangle of rows and columns. A rerun of the
  // banded pass starts at start_strip, whose first word is start_word and
  // whose checkpoint is start_ckpt, and the first run starts at strip 0.
  // A pass has at most 256 strips of 65,535 + 67 words, 16,794,112 in all.
  localparam int unsigned TbWordW = 25;
  localparam int unsigned TbStripW = QueryLenW - TbPeIdxW + 1;

  typedef struct packed {
    logic                      anchored;
    logic [QueryLenW-1:0]      rows;
    logic [ColW-1:0]           cols;
    logic                      band_en;
    logic signed [TbBandW-1:0] band_lo;
    logic [TbBandW-1:0]        band_width;
    logic [QueryLenW-1:0]      query_first;
    logic                      query_down;
    logic [SeqLenW-1:0]        seq_first;
    logic                      seq_down;
    logic                      complement;
    logic [AddrW-1:0]          seq_base;
    logic                      dir_en;
    logic [TbWordW-1:0]        win_lo;
    logic [TbWordW-1:0]        win_hi;
    logic [TbStripW-1:0]       start_strip;
    logic [TbWordW-1:0]        start_word;
    logic [TbStripW-1:0]       start_ckpt;
  } uv_tb_pass_t;

  // Geometry of one strip of a pass
  typedef struct packed {
    logic [QueryLenW-1:0] base_row;
    logic [TbPeIdxW:0]    rows;
    logic [ColW-1:0]      first_col;
    logic [ColW-1:0]      last_col;
    logic [ColW-1:0]      prev_last_col;
    logic                 first;
    logic                 last;
  } uv_tb_strip_t;

  function automatic uv_tb_strip_t tb_strip(uv_tb_pass_t pass, logic [TbStripW-1:0] strip);
    return tb_strip_of(pass.rows, pass.cols, pass.band_en, pass.band_lo, pass.band_width, strip);
  endfunction

  function automatic uv_tb_strip_t tb_strip_of(logic [QueryLenW-1:0] rows, logic [ColW-1:0] cols,
                                               logic band_en, logic signed [TbBandW-1:0] band_lo,
                                               logic [TbBandW-1:0] band_width,
                                               logic [TbStripW-1:0] strip);
    uv_tb_strip_t                 geometry;
    logic signed  [  TbBandW+1:0] base;
    logic signed  [  TbBandW+1:0] low;
    logic signed  [  TbBandW+1:0] high;
    logic signed  [  TbBandW+1:0] prev_high;
    logic signed  [  TbBandW+1:0] last;
    logic         [QueryLenW-1:0] left;

    geometry.base_row = QueryLenW'(strip) << TbPeIdxW;
    left = rows - geometry.base_row;
    geometry.rows = (left >= QueryLenW'(TbPes)) ? (TbPeIdxW + 1)'(TbPes) : (TbPeIdxW + 1)'(left);
    geometry.first = (strip == '0);
    geometry.last = (left <= QueryLenW'(TbPes));

    base = $signed({1'b0, (TbBandW + 1)'(geometry.base_row)});
    last = $signed({1'b0, (TbBandW + 1)'(cols)});
    low = base + (TbBandW + 2)'(band_lo);
    high = low + $signed({2'b0, band_width}) + $signed({1'b0, (TbBandW + 1)'(geometry.rows)});
    prev_high = low + $signed({2'b0, band_width});

    if (band_en) begin
      geometry.first_col = (low <= 0) ? '0 : ColW'(low);
      geometry.last_col = (high >= last) ? cols : ColW'(high);
      geometry.prev_last_col = (prev_high >= last) ? cols : ColW'(prev_high);
    end else begin
      geometry.first_col = '0;
      geometry.last_col = cols;
      geometry.prev_last_col = cols;
    end
    return geometry;
  endfunction

  // Job configuration, held stable by the command processor for the whole job
  typedef struct packed {
    logic [QueueW-1:0]       queue;
    logic [QueueIdxW-1:0]    desc_index;
    logic [TagW-1:0]         tag;
    uv_tb_sel_e              tb_sel;
    logic                    strand_fwd;
    logic                    strand_rev;
    logic [AlphaSizeW-1:0]   alpha_size;
    logic                    query_packed;
    logic [PackedCountW-1:0] query_count;
    logic [QueryLenW-1:0]    query_len;
    logic [StripW-1:0]       num_strips;
    logic [GapW-1:0]         gap_open;
    logic [GapW-1:0]         gap_ext;
    logic [ScoreW-1:0]       threshold;
    logic [SubW-1:0]         match;
    logic [SubW-1:0]         mismatch;
    logic [SubW-1:0]         n_score;
    logic [AddrW-1:0]        query_addr;
    logic [AddrW-1:0]        seg_addr;
    logic [SegCountW-1:0]    seg_count;
    logic [AddrW-1:0]        matrix_addr;
    logic [AddrW-1:0]        ring_base;
    logic [RingSizeW-1:0]    ring_size;
    logic [AddrW-1:0]        spill_base;
    logic [AddrW-1:0]        spill_size;
    logic [AddrW-1:0]        scratch_base;
    logic [AddrW-1:0]        scratch_size;
  } uv_job_cfg_t;

  // Per-queue ring configuration from the registers
  typedef struct packed {
    logic [AddrW-1:0]     base;
    logic [QueueIdxW-1:0] size;
    logic [QueueIdxW-1:0] tail;
  } uv_queue_cfg_t;

  // Per-queue state reported to the registers
  typedef struct packed {
    logic [QueueIdxW-1:0] head;
    logic                 halted;
    uv_err_e              halt_code;
    logic [QueueIdxW-1:0] halt_index;
  } uv_queue_state_t;

  // Job end reported to the registers
  typedef struct packed {
    logic [QueueW-1:0]    queue;
    uv_err_e              code;
    uv_client_e           client;
    logic [QueueIdxW-1:0] desc_index;
    logic                 reg_only;
  } uv_job_end_t;

  // Error report from a unit to the command processor
  typedef struct packed {
    logic       valid;
    uv_err_e    code;
    uv_client_e client;
  } uv_unit_err_t;

  // DMA client bundles
  typedef struct packed {
    logic [AddrW-1:0]     addr;
    logic [BurstLenW-1:0] len;
  } uv_dma_req_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic             last;
    logic             err;
  } uv_dma_rdata_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic             last;
  } uv_dma_wdata_t;

  typedef struct packed {logic err;} uv_dma_wresp_t;

  // Streamer to boundary: one residue of one stream
  typedef struct packed {
    logic [ResW-1:0] code;
    logic            first;
    logic            last;
  } uv_res_t;

  // Streamer to boundary: one sequence of one stream, sent before its first residue
  typedef struct packed {
    logic [DbIndexW-1:0] db_index;
    uv_strand_e          strand;
    logic [SeqLenW-1:0]  seq_len;
    logic [AddrW-1:0]    seq_addr;
    logic [AddrW-1:0]    spill_addr;
  } uv_seq_info_t;

  // Boundary to array, element 0 input slot
  typedef struct packed {
    logic              valid;
    logic              first;
    logic [ResW-1:0]   code;
    logic [ScoreW-1:0] h;
    logic [ScoreW-1:0] f;
  } uv_slot_in_t;

  // Array to boundary, element P-1 output slot
  typedef struct packed {
    logic              valid;
    logic              first;
    logic [ScoreW-1:0] h;
    logic [ScoreW-1:0] f;
    logic [ScoreW-1:0] col_max;
  } uv_slot_out_t;

  // Query row entering the array's row chain
  typedef struct packed {
    logic                          active;
    logic [AlphaMax-1:0][SubW-1:0] scores;
  } uv_prot_row_t;

  typedef struct packed {
    logic               active;
    logic [NucResW-1:0] code;
  } uv_nuc_row_t;

  // Boundary to hit filter: final result of one query, sequence and strand
  typedef struct packed {
    uv_query_idx_t       query;
    logic [DbIndexW-1:0] db_index;
    uv_strand_e          strand;
    logic [ScoreW-1:0]   score;
    logic                saturated;
    logic [ColW-1:0]     end_col;
    logic [SeqLenW-1:0]  seq_len;
    logic [AddrW-1:0]    seq_addr;
  } uv_result_t;

  // Record to the result writer, memory layout of one ring slot
  typedef logic [RecW-1:0] uv_rec_t;

  // Completion request from the command processor to the result writer
  typedef struct packed {uv_err_e code;} uv_cmpl_req_t;

  // Performance events, one cycle each
  typedef struct packed {
    logic                           busy;
    logic                           in_pass;
    logic                           advance;
    logic                           stall_in;
    logic                           stall_out;
    logic [$clog2(PesNucleotide):0] cells;
    logic                           seq_done;
    logic                           hit;
    logic                           tb_busy;
  } uv_perf_t;

  // Boundary manager. Spill regions are kept as beat offsets from the spill
  // base, which is 4 KB aligned with a size below 4 GB.
  localparam int unsigned SpillOffW = 32 - BeatOffW;

  typedef struct packed {
    logic [DbIndexW-1:0]  db_index;
    uv_strand_e           strand;
    logic [SeqLenW-1:0]   seq_len;
    logic [AddrW-1:0]     seq_addr;
    logic [SpillOffW-1:0] spill_off;
  } uv_bnd_entry_t;

endpackage
