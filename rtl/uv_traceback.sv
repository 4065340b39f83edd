// Traceback engine
`include "uv_assert.svh"

// Reads the job's hit or list records back from the result ring and traces
// each selected pair in three passes: an exact forward pass for the score and
// end cell, a pass backward from the end cell for the start cell, and a banded
// backward pass that keeps direction bits for the walk that produces the
// transcript. In a packed job the pair's query comes from its table entry,
// read before the first pass. All passes share one element chain, and all
// reads share the traceback read client, with the bursts of the five read
// streams told apart by the order they were issued in.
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

  localparam int unsigned Streams = 5;
  localparam int unsigned ListIdx = 3;
  localparam int unsigned EntryIdx = 4;
  localparam logic [TbWordW-1:0] WordsAll = '1;
  localparam int unsigned PageW = $clog2(PageBytes);
  localparam int unsigned BoundPagesW = SeqLenW + 3 - PageW + 1;
  localparam int unsigned CkptColShift = PageW - 2;
  localparam int unsigned SeekPagesW = TbStripW + TbCkptPagesW;
  localparam int unsigned NeedPagesW = SeekPagesW + 1;

  typedef enum logic [4:0] {
    StIdle,
    StNext,
    StCheck,
    StEntry,
    StEntryWait,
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

  // Read client: five streams, bursts told apart by issue order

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

  // Work list and the pair being traced

  logic        list_start;
  logic        pair_next;
  logic        pair_taken;
  logic        list_empty;
  logic        list_idle;
  uv_tb_pair_t pair;

  uv_traceback_list u_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .start_i     (list_start),
      .rec_count_i (rec_count_i),
      .rec_idle_i  (rec_idle_i),
      .ring_base_i (job_cfg_i.ring_base),
      .tb_sel_i    (job_cfg_i.tb_sel),
      .next_i      (pair_next),
      .taken_o     (pair_taken),
      .empty_o     (list_empty),
      .pair_o      (pair),
      .req_valid_o (stream_req_valid[ListIdx]),
      .req_ready_i (stream_req_ready[ListIdx]),
      .req_held_i  (stream_req_held[ListIdx]),
      .req_o       (stream_req[ListIdx]),
      .land_valid_i(stream_land[ListIdx]),
      .land_data_i (rd_data_i.data),
      .idle_o      (list_idle)
  );

  state_e                               state_q;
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
  logic                                 limit_q;
  logic                                 band_q;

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
  logic                                 scored;
  logic                                 walked;
  logic                                 scratch_short;
  logic        [             AddrW-1:0] scratch_need;
  logic                                 reverse;

  logic                                 dir_we;
  logic        [$clog2(TbDirDepth)-1:0] dir_wr_addr;
  uv_tb_dir_t  [             TbPes-1:0] dir_wr_data;
  logic                                 dir_re;
  logic        [$clog2(TbDirDepth)-1:0] dir_rd_addr;
  uv_tb_dir_t  [             TbPes-1:0] dir_rd_data;

  assign reverse = (Build == BUILD_NUCLEOTIDE) && (pair.strand == STRAND_REV);
  assign list_start = (state_q == StIdle) && start_i && !flush;
  assign pair_next = (state_q == StNext) && !header_q && !flush;

  // Query of the pair

  logic                        entry_done;
  logic                        entry_failed;
  logic                        entry_idle;
  logic        [    AddrW-1:0] query_addr;
  logic        [QueryLenW-1:0] query_len;
  uv_job_cfg_t                 pair_cfg;

  uv_traceback_entry #(
      .Build(Build)
  ) u_entry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .packed_i       (job_cfg_i.query_packed),
      .table_addr_i   (job_cfg_i.query_addr),
      .job_query_len_i(job_cfg_i.query_len),
      .start_i        ((state_q == StEntry) && !flush),
      .query_i        (pair.query),
      .done_o         (entry_done),
      .failed_o       (entry_failed),
      .query_addr_o   (query_addr),
      .query_len_o    (query_len),
      .req_valid_o    (stream_req_valid[EntryIdx]),
      .req_ready_i    (stream_req_ready[EntryIdx]),
      .req_held_i     (stream_req_held[EntryIdx]),
      .req_o          (stream_req[EntryIdx]),
      .land_valid_i   (stream_land[EntryIdx]),
      .land_data_i    (rd_data_i.data),
      .land_err_i     (rd_data_i.err),
      .idle_o         (entry_idle)
  );

  // The sweep reads the query through the job configuration
  always_comb begin
    pair_cfg = job_cfg_i;
    pair_cfg.query_addr = query_addr;
    pair_cfg.query_len = query_len;
  end

  // Scratch need of the pair: 8 bytes per residue, whole 4 KB pages
  assign scratch_need = ((AddrW'(pair.seq_len) << 3) + AddrW'(PageBytes - 1)) &
      ~AddrW'(PageBytes - 1);
  assign scratch_short = (scratch_need > job_cfg_i.scratch_size);

  logic [ BoundPagesW-1:0] bound_pages;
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
  logic                    rerun_go;

  // Checkpoint area of the pair, from the scratch base plus the boundary rows.
  // A row of 4 x (L + 1) bytes takes floor(L / 1024) + 1 pages.
  assign bound_pages = BoundPagesW'(scratch_need[AddrW-1:PageW]);

  always_ff @(posedge clk_i) begin
    if (state_q == StCheck) begin
      ckpt_pages_q <= TbCkptPagesW'(pair.seq_len[SeqLenW-1:CkptColShift]) + 1'b1;
    end
    ckpt_base_q <= {
      job_cfg_i.scratch_base[AddrW-1:PageW] + (AddrW - PageW)'(bound_pages), PageW'(0)
    };
  end

  // Pass rectangle. The band pass covers the rows and columns that the
  // reverse pass counted back to the start cell, so its band follows from
  // their difference, the change of diagonal between start and end.
  logic                        pass_anchored_q;
  logic                        pass_band_q;
  logic        [QueryLenW-1:0] pass_rows_q;
  logic        [     ColW-1:0] pass_cols_q;
  logic signed [  TbBandW-1:0] band_lo_q;
  logic        [  TbBandW-1:0] band_width_q;
  logic signed [  TbBandW-1:0] diag_change;
  logic                        pass_load;
  uv_tb_pass_t                 pass;
  uv_tb_pass_t                 sweep_pass;

  assign diag_change = $signed(TbBandW'(best_col)) - $signed(TbBandW'(best_row));
  assign pass_load   = (state_q == StForward) || (state_q == StReverse) || (state_q == StScratch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_anchored_q <= 1'b0;
      pass_band_q     <= 1'b0;
    end else if (pass_load) begin
      pass_anchored_q <= (state_q != StForward);
      pass_band_q     <= (state_q == StScratch);
    end
  end

  // Rectangles, the end cell and the band
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StForward: begin
        pass_rows_q <= query_len;
        pass_cols_q <= pair.seq_len;
      end
      StForwardWait: begin
        score_q   <= best;
        end_row_q <= best_row;
        end_col_q <= best_col;
      end
      StReverse: begin
        pass_rows_q <= end_row_q;
        pass_cols_q <= end_col_q;
      end
      StScratch: begin
        pass_rows_q <= best_row;
        pass_cols_q <= best_col;
        band_lo_q <= ((diag_change < 0) ? diag_change : '0) - TbBandW'(TbBandMargin);
        band_width_q <= TbBandW'((diag_change < 0) ? -diag_change : diag_change) +
            TbBandW'(2 * TbBandMargin);
      end
      default: ;
    endcase
  end

  // Forward over the pair, then backward from the end cell
  always_comb begin
    pass = '0;
    pass.anchored = pass_anchored_q;
    pass.rows = pass_rows_q;
    pass.cols = pass_cols_q;
    pass.band_lo = band_lo_q;
    pass.band_width = band_width_q;
    pass.seq_base = pair.seq_addr + AddrW'(BeatBytes);
    pass.complement = reverse;
    pass.win_hi = WordsAll;
    if (pass_anchored_q) begin
      pass.query_first = end_row_q - 1'b1;
      pass.query_down = 1'b1;
      pass.seq_first = reverse ? pair.seq_len - end_col_q : end_col_q - 1'b1;
      pass.seq_down = !reverse;
    end else begin
      pass.seq_first = reverse ? pair.seq_len - 1'b1 : '0;
      pass.seq_down  = reverse;
    end
    if (pass_band_q) begin
      pass.band_en = 1'b1;
      pass.dir_en  = 1'b1;
    end
  end

  // A rerun of the banded pass keeps only its window and starts at the strip
  // that holds the window's first word. The sweep takes the pass at its start
  // only, so the fields come straight from the seek and the walk.
  always_comb begin
    sweep_pass = pass;
    if (rerun_busy_q) begin
      sweep_pass.win_lo = rerun_lo;
      sweep_pass.win_hi = rerun_hi;
      sweep_pass.start_strip = seek_strip;
      sweep_pass.start_word = seek_word;
      sweep_pass.start_ckpt = seek_ckpts;
    end
  end

  // The pass starts a cycle after its state, from the registers above, so
  // the first strip's geometry no longer starts at the end row
  logic sweep_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_start_q <= 1'b0;
    end else begin
      sweep_start_q <= !flush && ((state_q == StForward) || (state_q == StReverse) ||
                                  (state_q == StBand) || rerun_go);
    end
  end

  assign sweep_start = sweep_start_q && !flush;

  // The array keeps its own copies of the scoring constants, one register
  // per group of elements, so the job configuration goes in as it is
  uv_traceback_sweep #(
      .Build(Build)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .job_cfg_i       (pair_cfg),
      .start_i         (sweep_start),
      .pass_i          (sweep_pass),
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

  assign rerun_go = seek_done && rerun_busy_q;

  uv_traceback_seek u_seek (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .start_i     (seek_start_q && !flush),
      .find_i      (rerun_busy_q),
      .pass_i      (pass),
      .target_i    (rerun_lo),
      .pages_i     (ckpt_pages_q),
      .done_o      (seek_done),
      .busy_o      (seek_busy),
      .ckpts_o     (seek_ckpts),
      .ckpt_pages_o(seek_pages),
      .strip_o     (seek_strip),
      .word_o      (seek_word)
  );

  // Scratch need with the checkpoints of the banded pass, in pages
  assign need_pages = NeedPagesW'(bound_pages) + NeedPagesW'(seek_pages);
  assign ckpt_short = ((AddrW - PageW)'(need_pages) > job_cfg_i.scratch_size[AddrW-1:PageW]);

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

  // The sweep's word count and the pass hold until the walk's first rerun
  uv_traceback_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .start_i     (walk_start),
      .pass_i      (pass),
      .words_i     (words),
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

  // Transcript header. Only a pair that scored and stayed in the band was
  // walked, and the walk keeps its run count until the next walk.
  assign scored = !limit_q && (score_q > 0);
  assign walked = scored && !band_q;

  always_comb begin
    header = '0;
    header.rec_type = REC_TRANSCRIPT;
    header.strand = pair.strand;
    header.query = pair.query;
    header.db_index = pair.db_index;
    header.tag = job_cfg_i.tag;
    header.score_limit = limit_q;
    header.band_exit = band_q;
    header.op_count = walked ? walk_runs : '0;
    if (limit_q) begin
      header.score = TbScoreLimit;
    end else if (scored) begin
      header.score = score_q;
      header.start_col = end_col_q - pass_cols_q + 1'b1;
      header.end_col = end_col_q;
      header.start_row = end_row_q - pass_rows_q + 1'b1;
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

  // Errors, the first of a job
  logic         err_sent_q;
  uv_unit_err_t err_q;
  logic         read_err;
  logic         done_q;

  assign read_err = beat_take && rd_data_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      limit_q      <= 1'b0;
      band_q       <= 1'b0;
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
        if (read_err || sweep_wr_err || (state_q == StCheck && pair.selected && scratch_short) ||
            (state_q == StScratchWait && seek_done && ckpt_short)) begin
          err_sent_q   <= 1'b1;
          err_q.valid  <= 1'b1;
          err_q.code   <= (read_err || sweep_wr_err) ? ERR_BUS : ERR_SPILL_OVERFLOW;
          err_q.client <= read_err ? CLIENT_TB_READ : CLIENT_TB_WRITE;
        end
      end

      if (flush) begin
        header_q <= 1'b0;
        fill_q   <= 1'b0;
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
              state_q    <= StNext;
              err_sent_q <= 1'b0;
            end
          end

          // The header is built from the pair, so it goes out before the next one
          StNext: begin
            if (!header_q && list_empty) begin
              state_q <= StFinish;
            end else if (pair_taken) begin
              state_q <= StCheck;
            end
          end
          StCheck: begin
            limit_q <= 1'b0;
            band_q  <= 1'b0;
            if (!pair.selected) begin
              state_q <= StNext;
            end else if (scratch_short) begin
              state_q <= StError;
            end else if (job_cfg_i.query_packed) begin
              state_q <= StEntry;
            end else begin
              state_q <= StForward;
            end
          end

          // An error response on the entry is reported like any read error,
          // and the pair waits for the job stop
          StEntry: state_q <= StEntryWait;
          StEntryWait: begin
            if (entry_done) begin
              state_q <= entry_failed ? StError : StForward;
            end
          end

          StForward: state_q <= StForwardWait;
          StForwardWait: begin
            if (sweep_done) begin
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

          // The reverse pass's best cell gives the start, and the banded
          // pass takes its rows and columns in StScratch
          StReverse: state_q <= StReverseWait;
          StReverseWait: begin
            if (sweep_done) begin
              state_q <= StScratch;
            end
          end

          // The scratch need with checkpoints is checked before the banded
          // pass writes anything
          StScratch: state_q <= StScratchWait;
          StScratchWait: begin
            if (seek_done) begin
              state_q <= ckpt_short ? StError : StBand;
            end
          end

          StBand: state_q <= StBandWait;
          StBandWait: begin
            if (sweep_done) begin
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
            if (!header_q && walk_idle && sweep_idle && list_idle && entry_idle &&
                (tag_count == '0)) begin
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

      if (state_q == StStop && sweep_idle && walk_idle && list_idle && entry_idle &&
          (tag_count == '0)) begin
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
  assign idle_o = (state_q == StIdle) && sweep_idle && walk_idle && list_idle && entry_idle &&
      !seek_busy && (tag_count == '0) && !header_q;

  logic unused;
  assign unused = ^{job_cfg_i, pair};

  `UV_ASSERT(RecordsApart, $onehot0({rec_reserve_o, walk_rec_valid, header_q}))
  `UV_ASSERT(StartWhenIdle, start_i |-> (state_q == StIdle))
  `UV_ASSERT(SeekForScratch, seek_done |-> (state_q == StScratchWait) || rerun_busy_q)
  `UV_ASSERT(RerunOneAtATime, rerun |-> !rerun_busy_q)
  // The seek and the walk read the band pass from these registers
  `UV_ASSERT(
      BandPassHeld,
      (state_q inside {StScratchWait, StBand, StBandWait, StReserve, StWalk, StWalkWait}) |=> $stable
      (pass))
  `UV_ASSERT(PairHeld, (state_q != StIdle) && (state_q != StNext) |=> $stable(pair))
  `UV_ASSERT(
      QueryInTable,
      (state_q == StCheck) && pair.selected |-> (job_cfg_i.query_packed ? 32'(pair.query) < 32'(job_cfg_i.query_count) : pair.query == '0))
  `UV_ASSERT(EntryOnlyPacked, (state_q inside {StEntry, StEntryWait}) |-> job_cfg_i.query_packed)
  // The passes and the header read the pair's query from the entry registers
  `UV_ASSERT(
      QueryHeld,
      (state_q inside {StForward, StForwardWait, StReverse, StReverseWait, StScratch, StScratchWait, StBand, StBandWait, StReserve, StWalk, StWalkWait}) |=> $stable
      ({query_addr, query_len}))
  // The direction RAM has one port, and writes land a cycle after the sweep makes them
  `UV_ASSERT_MUTEX(DirPortShared, dir_we, dir_re)
  `UV_ASSERT(NoErrorAfterDone, done_o |=> !err_o.valid)
  `UV_ASSERT_HANDSHAKE_STOP(RecHandshake, rec_valid_o, rec_ready_i, rec_o, job_stop_i)

endmodule
