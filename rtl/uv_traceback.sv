// Traceback engine
`include "uv_assert.svh"

// Reads the job's hit or list records back from the result ring and traces
// each selected pair in three passes: an exact forward pass for the score and
// end cell, a pass backward from the end cell for the start cell, and a banded
// backward pass that keeps direction bits for the walk that produces the
// transcript. All passes share one element chain, and all reads share the
// traceback read client, with the bursts of the four read streams told apart
// by the order they were issued in.
module uv_traceback
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  uv_job_cfg_t                 job_cfg_i,
    input  logic                        job_stop_i,
    input  logic                        start_i,
    output logic                        done_o,
    input  logic        [RingSizeW-1:0] rec_count_i,
    input  logic                        rec_idle_i,

    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output uv_dma_req_t   rd_req_o,
    input  logic          rd_data_valid_i,
    output logic          rd_data_ready_o,
    input  uv_dma_rdata_t rd_data_i,

    output logic          wr_req_valid_o,
    input  logic          wr_req_ready_i,
    output uv_dma_req_t   wr_req_o,
    output logic          wr_data_valid_o,
    input  logic          wr_data_ready_i,
    output uv_dma_wdata_t wr_data_o,
    input  logic          wr_resp_valid_i,
    output logic          wr_resp_ready_o,
    input  uv_dma_wresp_t wr_resp_i,

    // Records, and the transcript header's slot reserved ahead of them
    output logic    rec_valid_o,
    input  logic    rec_ready_i,
    output logic    rec_reserve_o,
    output logic    rec_fill_o,
    output uv_rec_t rec_o,

    // Protein rows borrowed from the array, through the profile loader
    output logic                              tb_row_valid_o,
    input  logic                              tb_row_ready_i,
    output logic        [ ResW-1:0]           tb_row_code_o,
    output logic                              tb_row_active_o,
    input  logic                              tb_row_shifted_i,
    output logic                              tb_sel_o,
    output logic        [TbPes-1:0][ResW-1:0] tb_sel_code_o,
    input  logic signed [TbPes-1:0][SubW-1:0] tb_sub_i,

    output uv_unit_err_t err_o,
    output logic         idle_o,
    output logic         busy_o
);

  localparam int unsigned Streams = 4;
  localparam int unsigned ListIdx = 3;
  localparam int unsigned ListChunk = 1 << (TbBeatCountW - 2);
  localparam logic [TbWordW-1:0] WordsAll = '1;
  localparam int unsigned PageW = $clog2(PageBytes);
  localparam int unsigned BoundPagesW = SeqLenW + 3 - PageW + 1;
  localparam int unsigned CkptColShift = PageW - 2;
  localparam int unsigned SeekPagesW = TbStripW + TbCkptPagesW;
  localparam int unsigned NeedPagesW = SeekPagesW + 1;

  typedef enum logic [4:0] {
    StIdle,
    StWaitRing,
    StNext,
    StCheck,
    StForward,
    StForwardWait,
    StReverse,
    StReverseWait,
    StScratch,
    StScratchWait,
    StBand,
    StBandWait,
    StReserve,
    StWalk,
    StWalkWait,
    StHeader,
    StFinish,
    StError,
    StStop
  } state_e;

  // We take the job stop through a register of our own, so its fan-out into
  // the stream counters starts at a flop, and the engine runs one cycle into
  // the stop. A read issued then is served by the DMA and counted as
  // outstanding, and a record offered then is dropped by the result writer.
  // Idle stays low until the stop is seen, which is early enough because the
  // command processor samples idle from the second cycle of the stop on. A
  // done made in the first cycle is masked by the stop itself.
  logic flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush <= 1'b0;
    end else begin
      flush <= job_stop_i;
    end
  end

  // Read client: four streams, bursts told apart by issue order

  logic        [                      Streams-1:0] stream_req_valid;
  logic        [                      Streams-1:0] stream_req_ready;
  logic        [                      Streams-1:0] stream_req_held;
  uv_dma_req_t [                      Streams-1:0] stream_req;
  logic        [                      Streams-1:0] stream_land;
  logic        [$clog2(MaxReadsOutstanding+1)-1:0] tag_count;
  logic                                            beat_take;

  uv_traceback_read_mux #(
      .Streams(Streams)
  ) u_read_mux (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stream_req_valid_i(stream_req_valid),
      .stream_req_ready_o(stream_req_ready),
      .stream_req_held_o (stream_req_held),
      .stream_req_i      (stream_req),
      .stream_land_o     (stream_land),
      .outstanding_o     (tag_count),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (rd_req_o),
      .rd_data_valid_i   (rd_data_valid_i),
      .rd_data_ready_o   (rd_data_ready_o),
      .rd_data_last_i    (rd_data_i.last)
  );

  assign beat_take = rd_data_valid_i;

  // Work list

  logic                            list_push;
  uv_tb_read_cmd_t                 list_cmd;
  logic                            list_cmd_ready;
  logic                            list_beat_valid;
  logic                            list_beat_ready;
  logic            [    DataW-1:0] list_beat;
  logic                            list_idle;
  logic            [RingSizeW-1:0] list_left_q;
  logic            [    AddrW-1:0] list_addr_q;
  logic            [RingSizeW-1:0] records_q;
  logic            [RingSizeW-1:0] seen_q;
  logic                            half_q;
  logic            [    DataW-1:0] low_q;
  logic                            rec_in_valid;
  uv_hit_rec_t                     rec_in;
  logic                            rec_in_take;
  logic            [RingSizeW-1:0] list_records;

  assign list_records = (list_left_q > RingSizeW'(ListChunk)) ? RingSizeW'(ListChunk) : list_left_q;
  assign list_cmd = '{addr: list_addr_q, beats: TbBeatCountW'(list_records) << 1, down: 1'b0};

  uv_traceback_reader #(
      .Depth(32)
  ) u_list_reader (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .cmd_valid_i (list_push),
      .cmd_ready_o (list_cmd_ready),
      .cmd_i       (list_cmd),
      .limit_en_i  (1'b0),
      .limit_i     ('0),
      .req_valid_o (stream_req_valid[ListIdx]),
      .req_ready_i (stream_req_ready[ListIdx]),
      .req_held_i  (stream_req_held[ListIdx]),
      .req_o       (stream_req[ListIdx]),
      .land_valid_i(stream_land[ListIdx]),
      .land_data_i (rd_data_i.data),
      .beat_valid_o(list_beat_valid),
      .beat_ready_i(list_beat_ready),
      .beat_o      (list_beat),
      .idle_o      (list_idle)
  );

  assign rec_in_valid = list_beat_valid && half_q;
  assign rec_in = uv_hit_rec_t'({list_beat, low_q});
  assign list_beat_ready = !half_q || rec_in_take;

  always_ff @(posedge clk_i) begin
    if (list_beat_valid && !half_q) begin
      low_q <= list_beat;
    end
  end

  // Pair being traced

  state_e                               state_q;
  uv_hit_rec_t                          pair_q;
  uv_tb_pass_t                          pass;
  uv_tb_pass_t                          band_pass_q;
  logic                                 sweep_start;
  logic                                 sweep_done;
  logic signed [          TbScoreW-1:0] best;
  logic        [              ColW-1:0] best_col;
  logic        [         QueryLenW-1:0] best_row;
  logic        [           TbWordW-1:0] words;
  logic                                 sweep_wr_err;
  logic                                 sweep_idle;

  logic signed [          TbScoreW-1:0] score_q;
  logic        [         QueryLenW-1:0] end_row_q;
  logic        [              ColW-1:0] end_col_q;
  logic        [         QueryLenW-1:0] start_row_q;
  logic        [              ColW-1:0] start_col_q;
  logic                                 limit_q;
  logic                                 band_q;
  logic        [           TbWordW-1:0] words_q;
  logic        [                  31:0] runs_q;

  logic                                 walk_start;
  logic                                 walk_done;
  logic        [                  31:0] walk_runs;
  logic                                 rerun;
  logic        [           TbWordW-1:0] rerun_lo;
  logic        [           TbWordW-1:0] rerun_hi;
  logic                                 rerun_busy_q;
  logic                                 rerun_done_q;
  logic                                 walk_idle;
  logic                                 walk_rec_valid;
  uv_rec_t                              walk_rec;

  logic                                 header_q;
  logic                                 fill_q;
  uv_tx_rec_t                           header;
  logic                                 scratch_short;
  logic        [             AddrW-1:0] scratch_need;
  logic                                 reverse;
  logic                                 selected;
  logic signed [           TbBandW-1:0] diag_start;
  logic signed [           TbBandW-1:0] diag_end;
  logic signed [           TbBandW-1:0] band_low;
  logic signed [           TbBandW-1:0] band_high;

  uv_tb_pass_t                          rerun_pass;
  logic                                 dir_we;
  logic        [$clog2(TbDirDepth)-1:0] dir_wr_addr;
  uv_tb_dir_t  [             TbPes-1:0] dir_wr_data;
  logic                                 dir_re;
  logic        [$clog2(TbDirDepth)-1:0] dir_rd_addr;
  uv_tb_dir_t  [             TbPes-1:0] dir_rd_data;

  assign reverse = (Build == BUILD_NUCLEOTIDE) && (pair_q.strand == STRAND_REV);
  assign selected = (job_cfg_i.tb_sel == TB_HITS && pair_q.rec_type == REC_HIT) ||
      (job_cfg_i.tb_sel == TB_TOPLIST && pair_q.rec_type == REC_LIST);

  // Scratch need of the pair: 8 bytes per residue, whole 4 KB pages
  assign scratch_need = ((AddrW'(pair_q.seq_len) << 3) + AddrW'(PageBytes - 1)) &
      ~AddrW'(PageBytes - 1);
  assign scratch_short = (scratch_need > job_cfg_i.scratch_size);

  // Band edges in diagonals j - i of the original matrix
  assign diag_start = $signed(TbBandW'(start_col_q)) - $signed(TbBandW'(start_row_q));
  assign diag_end = $signed(TbBandW'(end_col_q)) - $signed(TbBandW'(end_row_q));
  assign band_low = ((diag_start < diag_end) ? diag_start : diag_end) - TbBandW'(TbBandMargin);
  assign band_high = ((diag_start > diag_end) ? diag_start : diag_end) + TbBandW'(TbBandMargin);

  logic [ BoundPagesW-1:0] bound_pages_q;
  logic [TbCkptPagesW-1:0] ckpt_pages_q;
  logic [       AddrW-1:0] ckpt_base_q;
  logic                    seek_start_q;
  logic                    seek_done;
  logic                    seek_busy;
  logic [    TbStripW-1:0] seek_ckpts;
  logic [  SeekPagesW-1:0] seek_pages;
  logic [    TbStripW-1:0] seek_strip;
  logic [     TbWordW-1:0] seek_word;
  logic [  NeedPagesW-1:0] need_pages;
  logic                    ckpt_short;
  logic [     TbWordW-1:0] rerun_lo_q;
  logic [     TbWordW-1:0] rerun_hi_q;
  logic                    rerun_go;

  // Checkpoint area of the pair, from the scratch base plus the boundary rows.
  // A row of 4 x (L + 1) bytes takes floor(L / 1024) + 1 pages.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_pages_q <= '0;
      ckpt_pages_q  <= '0;
      ckpt_base_q   <= '0;
    end else begin
      if (state_q == StCheck) begin
        bound_pages_q <= BoundPagesW'(scratch_need[AddrW-1:PageW]);
        ckpt_pages_q  <= TbCkptPagesW'(pair_q.seq_len[SeqLenW-1:CkptColShift]) + 1'b1;
      end
      ckpt_base_q <= {
        job_cfg_i.scratch_base[AddrW-1:PageW] + (AddrW - PageW)'(bound_pages_q), PageW'(0)
      };
    end
  end

  // Pass set-up: forward over the pair, then backward from the end cell
  always_comb begin
    pass = '0;
    pass.seq_base = pair_q.seq_addr + AddrW'(BeatBytes);
    pass.win_hi = WordsAll;
    unique case (state_q)
      StForward: begin
        pass.rows = job_cfg_i.query_len;
        pass.cols = pair_q.seq_len;
        pass.seq_first = reverse ? pair_q.seq_len - 1'b1 : '0;
        pass.seq_down = reverse;
        pass.complement = reverse;
      end
      default: begin
        pass.anchored = 1'b1;
        pass.query_first = end_row_q - 1'b1;
        pass.query_down = 1'b1;
        pass.seq_first = reverse ? pair_q.seq_len - end_col_q : end_col_q - 1'b1;
        pass.seq_down = !reverse;
        pass.complement = reverse;
        if (state_q == StReverse) begin
          pass.rows = end_row_q;
          pass.cols = end_col_q;
        end else begin
          pass.rows = end_row_q - start_row_q + 1'b1;
          pass.cols = end_col_q - start_col_q + 1'b1;
          pass.band_en = 1'b1;
          pass.band_lo = diag_end - band_high;
          pass.band_width = TbBandW'(band_high - band_low);
          pass.dir_en = 1'b1;
        end
      end
    endcase
  end

  // Scoring constants fan out to every element, so the sweep takes them from
  // registers of our own. The job configuration holds for the whole job.
  uv_job_cfg_t sweep_cfg;
  logic [GapW-1:0] gap_open_q;
  logic [GapW-1:0] gap_ext_q;
  logic [SubW-1:0] match_q;
  logic [SubW-1:0] mismatch_q;
  logic [SubW-1:0] n_score_q;

  always_ff @(posedge clk_i) begin
    gap_open_q <= job_cfg_i.gap_open;
    gap_ext_q  <= job_cfg_i.gap_ext;
    match_q    <= job_cfg_i.match;
    mismatch_q <= job_cfg_i.mismatch;
    n_score_q  <= job_cfg_i.n_score;
  end

  always_comb begin
    sweep_cfg          = job_cfg_i;
    sweep_cfg.gap_open = gap_open_q;
    sweep_cfg.gap_ext  = gap_ext_q;
    sweep_cfg.match    = match_q;
    sweep_cfg.mismatch = mismatch_q;
    sweep_cfg.n_score  = n_score_q;
  end

  // The pass goes to the sweep from a register, a cycle after its state
  logic        sweep_start_q;
  uv_tb_pass_t sweep_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_start_q <= 1'b0;
    end else begin
      sweep_start_q <= !flush && ((state_q == StForward) || (state_q == StReverse) ||
                                  (state_q == StBand) || rerun_go);
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == StForward) || (state_q == StReverse) || (state_q == StBand) || rerun_go) begin
      sweep_pass_q <= rerun_go ? rerun_pass : pass;
    end
  end

  assign sweep_start = sweep_start_q && !flush;

  uv_traceback_sweep #(
      .Build(Build)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .job_cfg_i       (sweep_cfg),
      .start_i         (sweep_start),
      .pass_i          (sweep_pass_q),
      .done_o          (sweep_done),
      .ckpt_base_i     (ckpt_base_q),
      .ckpt_pages_i    (ckpt_pages_q),
      .best_o          (best),
      .best_col_o      (best_col),
      .best_row_o      (best_row),
      .words_o         (words),
      .rd_req_valid_o  (stream_req_valid[2:0]),
      .rd_req_ready_i  (stream_req_ready[2:0]),
      .rd_req_held_i   (stream_req_held[2:0]),
      .rd_req_o        (stream_req[2:0]),
      .land_valid_i    (stream_land[2:0]),
      .land_data_i     (rd_data_i.data),
      .tb_row_valid_o  (tb_row_valid_o),
      .tb_row_ready_i  (tb_row_ready_i),
      .tb_row_code_o   (tb_row_code_o),
      .tb_row_active_o (tb_row_active_o),
      .tb_row_shifted_i(tb_row_shifted_i),
      .tb_sel_o        (tb_sel_o),
      .tb_sel_code_o   (tb_sel_code_o),
      .tb_sub_i        (tb_sub_i),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_data_valid_o (wr_data_valid_o),
      .wr_data_ready_i (wr_data_ready_i),
      .wr_data_o       (wr_data_o),
      .wr_resp_valid_i (wr_resp_valid_i),
      .wr_resp_ready_o (wr_resp_ready_o),
      .wr_resp_i       (wr_resp_i),
      .dir_we_o        (dir_we),
      .dir_addr_o      (dir_wr_addr),
      .dir_data_o      (dir_wr_data),
      .wr_err_o        (sweep_wr_err),
      .idle_o          (sweep_idle)
  );

  // Strip walk of the banded pass: its checkpoints before it starts, and the
  // strip that holds the first word of a rerun
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seek_start_q <= 1'b0;
    end else begin
      seek_start_q <= !flush && ((state_q == StScratch) || rerun);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rerun) begin
      rerun_lo_q <= rerun_lo;
      rerun_hi_q <= rerun_hi;
    end
  end

  assign rerun_go = seek_done && rerun_busy_q;

  uv_traceback_seek u_seek (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .start_i     (seek_start_q && !flush),
      .find_i      (rerun_busy_q),
      .pass_i      (band_pass_q),
      .target_i    (rerun_lo_q),
      .pages_i     (ckpt_pages_q),
      .done_o      (seek_done),
      .busy_o      (seek_busy),
      .ckpts_o     (seek_ckpts),
      .ckpt_pages_o(seek_pages),
      .strip_o     (seek_strip),
      .word_o      (seek_word)
  );

  // Scratch need with the checkpoints of the banded pass, in pages
  assign need_pages = NeedPagesW'(bound_pages_q) + NeedPagesW'(seek_pages);
  assign ckpt_short = ((AddrW - PageW)'(need_pages) > job_cfg_i.scratch_size[AddrW-1:PageW]);

  // Reruns of the banded pass for the walk keep only their window and start
  // at the strip that holds the window's first word

  always_comb begin
    rerun_pass = band_pass_q;
    rerun_pass.win_lo = rerun_lo_q;
    rerun_pass.win_hi = rerun_hi_q;
    rerun_pass.start_strip = seek_strip;
    rerun_pass.start_word = seek_word;
    rerun_pass.start_ckpt = seek_ckpts;
  end

  // Direction bits

  uv_ram_1p #(
      .Width(TbPes * TbDirW),
      .Depth(TbDirDepth)
  ) u_dir_ram (
      .clk_i  (clk_i),
      .req_i  (dir_we || dir_re),
      .we_i   (dir_we),
      .addr_i (dir_we ? dir_wr_addr : dir_rd_addr),
      .wdata_i(dir_wr_data),
      .rdata_o(dir_rd_data)
  );

  uv_traceback_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .start_i     (walk_start),
      .pass_i      (band_pass_q),
      .words_i     (words_q),
      .done_o      (walk_done),
      .runs_o      (walk_runs),
      .rerun_o     (rerun),
      .rerun_lo_o  (rerun_lo),
      .rerun_hi_o  (rerun_hi),
      .rerun_done_i(rerun_done_q),
      .dir_re_o    (dir_re),
      .dir_addr_o  (dir_rd_addr),
      .dir_data_i  (dir_rd_data),
      .rec_valid_o (walk_rec_valid),
      .rec_ready_i (rec_ready_i),
      .rec_o       (walk_rec),
      .idle_o      (walk_idle)
  );

  assign walk_start = !flush && (state_q == StWalk);

  // Transcript header
  always_comb begin
    header = '0;
    header.rec_type = REC_TRANSCRIPT;
    header.strand = pair_q.strand;
    header.db_index = pair_q.db_index;
    header.tag = job_cfg_i.tag;
    header.score_limit = limit_q;
    header.band_exit = band_q;
    header.op_count = runs_q;
    if (limit_q) begin
      header.score = TbScoreLimit;
    end else if (score_q > 0) begin
      header.score = score_q;
      header.start_col = start_col_q;
      header.end_col = end_col_q;
      header.start_row = start_row_q;
      header.end_row = end_row_q;
    end
  end

  // Records to the result writer: the reservation, the walk's operation
  // records, then the header, which fills the reserved slot when the pair
  // has operations
  assign rec_valid_o = (state_q == StReserve) || walk_rec_valid || header_q;
  assign rec_reserve_o = (state_q == StReserve);
  assign rec_fill_o = header_q && fill_q;
  assign rec_o = walk_rec_valid ? walk_rec : uv_rec_t'(header);

  assign rec_in_take = (state_q == StNext) && !header_q && (seen_q != records_q) && rec_in_valid;
  assign list_push = (state_q != StIdle) && (state_q != StWaitRing) && (state_q != StStop) &&
      !flush && (list_left_q != '0) && list_cmd_ready;

  // Errors, the first of a job
  logic         err_sent_q;
  uv_unit_err_t err_q;
  logic         read_err;
  logic         done_q;

  assign read_err = beat_take && rd_data_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      pair_q       <= '0;
      band_pass_q  <= '0;
      records_q    <= '0;
      seen_q       <= '0;
      list_left_q  <= '0;
      list_addr_q  <= '0;
      half_q       <= 1'b0;
      score_q      <= '0;
      end_row_q    <= '0;
      end_col_q    <= '0;
      start_row_q  <= '0;
      start_col_q  <= '0;
      limit_q      <= 1'b0;
      band_q       <= 1'b0;
      words_q      <= '0;
      runs_q       <= '0;
      header_q     <= 1'b0;
      fill_q       <= 1'b0;
      rerun_busy_q <= 1'b0;
      rerun_done_q <= 1'b0;
      err_sent_q   <= 1'b0;
      err_q        <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q       <= 1'b0;
      rerun_done_q <= 1'b0;
      err_q.valid  <= 1'b0;

      // Errors are reported once per job and never after done
      if (!err_sent_q && state_q != StIdle && state_q != StStop && !flush) begin
        if (read_err || sweep_wr_err || (state_q == StCheck && selected && scratch_short) ||
            (state_q == StScratchWait && seek_done && ckpt_short)) begin
          err_sent_q   <= 1'b1;
          err_q.valid  <= 1'b1;
          err_q.code   <= (read_err || sweep_wr_err) ? ERR_BUS : ERR_SPILL_OVERFLOW;
          err_q.client <= read_err ? CLIENT_TB_READ : CLIENT_TB_WRITE;
        end
      end

      if (list_push) begin
        list_left_q <= list_left_q - list_records;
        list_addr_q <= list_addr_q + (AddrW'(list_records) << 5);
      end
      if (list_beat_valid && list_beat_ready) begin
        half_q <= !half_q;
      end

      if (flush) begin
        header_q <= 1'b0;
        fill_q   <= 1'b0;
        half_q   <= 1'b0;
        if (state_q != StIdle) begin
          state_q <= StStop;
        end
      end else begin
        if (header_q && rec_ready_i) begin
          header_q <= 1'b0;
          fill_q   <= 1'b0;
        end

        unique case (state_q)
          StIdle: begin
            if (start_i) begin
              state_q     <= StWaitRing;
              records_q   <= rec_count_i;
              seen_q      <= '0;
              half_q      <= 1'b0;
              err_sent_q  <= 1'b0;
              list_addr_q <= job_cfg_i.ring_base;
            end
          end

          // The list starts at slot 1. The base was taken at the start, so the
          // ring base port reaches no adder.
          StWaitRing: begin
            if (rec_idle_i) begin
              list_left_q <= records_q;
              list_addr_q <= list_addr_q + AddrW'(RecBytes);
              state_q     <= StNext;
            end
          end

          // The header is built from the pair, so it goes out before the next one
          StNext: begin
            if (!header_q && seen_q == records_q) begin
              state_q <= StFinish;
            end else if (rec_in_take) begin
              seen_q  <= seen_q + 1'b1;
              pair_q  <= rec_in;
              state_q <= StCheck;
            end
          end
          StCheck: begin
            limit_q <= 1'b0;
            band_q  <= 1'b0;
            runs_q  <= '0;
            if (!selected) begin
              state_q <= StNext;
            end else if (scratch_short) begin
              state_q <= StError;
            end else begin
              state_q <= StForward;
            end
          end

          StForward: state_q <= StForwardWait;
          StForwardWait: begin
            if (sweep_done) begin
              score_q   <= best;
              end_row_q <= best_row;
              end_col_q <= best_col;
              if (best == TbScoreLimit) begin
                limit_q <= 1'b1;
                state_q <= StHeader;
              end else if (best <= 0) begin
                state_q <= StHeader;
              end else begin
                state_q <= StReverse;
              end
            end
          end

          StReverse: state_q <= StReverseWait;
          StReverseWait: begin
            if (sweep_done) begin
              start_row_q <= end_row_q - best_row + 1'b1;
              start_col_q <= end_col_q - best_col + 1'b1;
              state_q     <= StScratch;
            end
          end

          // The scratch need with checkpoints is checked before the banded
          // pass writes anything
          StScratch: begin
            band_pass_q <= pass;
            state_q     <= StScratchWait;
          end
          StScratchWait: begin
            if (seek_done) begin
              state_q <= ckpt_short ? StError : StBand;
            end
          end

          StBand: state_q <= StBandWait;
          StBandWait: begin
            if (sweep_done) begin
              words_q <= words;
              if (best != score_q) begin
                band_q  <= 1'b1;
                state_q <= StHeader;
              end else begin
                state_q <= StReserve;
              end
            end
          end

          // One walk sends the operation records, and the header with its
          // run count goes last into the slot reserved here
          StReserve: begin
            if (rec_ready_i) begin
              fill_q  <= 1'b1;
              state_q <= StWalk;
            end
          end
          StWalk: state_q <= StWalkWait;
          StWalkWait: begin
            if (walk_done) begin
              runs_q  <= walk_runs;
              state_q <= StHeader;
            end
          end

          StHeader: begin
            if (!header_q) begin
              header_q <= 1'b1;
              state_q  <= StNext;
            end
          end

          StFinish: begin
            if (!header_q && walk_idle && sweep_idle && list_idle && (tag_count == '0)) begin
              done_q  <= 1'b1;
              state_q <= StIdle;
            end
          end

          // Waits for the job stop that the error brings
          StError: ;

          StStop:  ;
          default: state_q <= StIdle;
        endcase

        // Reruns for the walk
        if (rerun) begin
          rerun_busy_q <= 1'b1;
        end else if (rerun_busy_q && sweep_done) begin
          rerun_busy_q <= 1'b0;
          rerun_done_q <= 1'b1;
        end
      end

      if (state_q == StStop && sweep_idle && walk_idle && list_idle && (tag_count == '0)) begin
        state_q <= StIdle;
      end
      if (flush) begin
        rerun_busy_q <= 1'b0;
      end
    end
  end

  // A done made in the first cycle of a stop is held back
  assign done_o = done_q && !job_stop_i;
  assign err_o = err_q;
  assign busy_o = (state_q != StIdle);
  assign idle_o = (state_q == StIdle) && sweep_idle && walk_idle && list_idle && !seek_busy &&
      (tag_count == '0) && !header_q;

  logic unused;
  assign unused = ^{job_cfg_i, pair_q};

  `UV_ASSERT(RecordsApart, $onehot0({rec_reserve_o, walk_rec_valid, header_q}))
  `UV_ASSERT(StartWhenIdle, start_i |-> (state_q == StIdle))
  `UV_ASSERT(SeekForScratch, seek_done |-> (state_q == StScratchWait) || rerun_busy_q)
  `UV_ASSERT(RerunOneAtATime, rerun |-> !rerun_busy_q)
  `UV_ASSERT(BandPassHeld, (state_q == StScratchWait) |=> $stable(band_pass_q))
  // The direction RAM has one port, and writes land a cycle after the sweep makes them
  `UV_ASSERT_MUTEX(DirPortShared, dir_we, dir_re)
  `UV_ASSERT(NoErrorAfterDone, done_o |=> !err_o.valid)
  `UV_ASSERT_HANDSHAKE(RecHandshake, rec_valid_o && !job_stop_i, rec_ready_i || job_stop_i, rec_o)

endmodule
