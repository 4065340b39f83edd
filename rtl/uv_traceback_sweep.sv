// Traceback pass over a rectangle
`include "uv_assert.svh"

// Runs one pass of the traceback engine strip by strip. The query rows of a
// strip are shifted into the element chain, then every column of the strip
// enters element 0 on one advance with its residue and the boundary row
// above, and the chain drains before the next strip loads. Query, residue and
// boundary fetches run ahead of the chain on strip counters of their own. A
// rerun of the banded pass starts at its start strip from a checkpoint.
module uv_traceback_sweep
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input uv_job_cfg_t job_cfg_i,

    input  logic        start_i,
    input  uv_tb_pass_t pass_i,
    output logic        done_o,

    // Checkpoint slots of the banded pass, held for the whole pair
    input logic [       AddrW-1:0] ckpt_base_i,
    input logic [TbCkptPagesW-1:0] ckpt_pages_i,

    // Largest diagonal term, lowest column first, then lowest row
    output logic signed [ TbScoreW-1:0] best_o,
    output logic        [     ColW-1:0] best_col_o,
    output logic        [QueryLenW-1:0] best_row_o,
    output logic        [  TbWordW-1:0] words_o,

    // Read streams: query, residues, boundary
    output logic        [      2:0] rd_req_valid_o,
    input  logic        [      2:0] rd_req_ready_i,
    input  logic        [      2:0] rd_req_held_i,
    output uv_dma_req_t [      2:0] rd_req_o,
    input  logic        [      2:0] land_valid_i,
    input  logic        [DataW-1:0] land_data_i,

    // Protein rows borrowed from the array
    output logic                              tb_row_valid_o,
    input  logic                              tb_row_ready_i,
    output logic        [ ResW-1:0]           tb_row_code_o,
    output logic                              tb_row_active_o,
    input  logic                              tb_row_shifted_i,
    output logic                              tb_sel_o,
    output logic        [TbPes-1:0][ResW-1:0] tb_sel_code_o,
    input  logic signed [TbPes-1:0][SubW-1:0] tb_sub_i,

    output logic          wr_req_valid_o,
    input  logic          wr_req_ready_i,
    output uv_dma_req_t   wr_req_o,
    output logic          wr_data_valid_o,
    input  logic          wr_data_ready_i,
    output uv_dma_wdata_t wr_data_o,
    input  logic          wr_resp_valid_i,
    output logic          wr_resp_ready_o,
    input  uv_dma_wresp_t wr_resp_i,

    output logic                                dir_we_o,
    output logic       [$clog2(TbDirDepth)-1:0] dir_addr_o,
    output uv_tb_dir_t [             TbPes-1:0] dir_data_o,

    output logic wr_err_o,
    output logic idle_o
);

  localparam bit IsNuc = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned RowBits = row_bits(Build);
  localparam int unsigned DirAddrW = $clog2(TbDirDepth);
  localparam int unsigned StepW = ColW + 2;
  localparam int unsigned Drain = 2 * TbPes + TbFeedStages;

  localparam int unsigned QueryIdx = 0;
  localparam int unsigned ResIdx = 1;
  localparam int unsigned BoundIdx = 2;

  typedef enum logic [2:0] {
    StIdle,
    StPlan,
    StLoad,
    StRun,
    StFinish
  } state_e;

  state_e                state_q;
  logic                  working;
  logic                  abandon_q;
  logic                  dropped_q;
  logic                  fetch_flush;
  logic   [TbStripW-1:0] strips;
  logic   [TbStripW-1:0] strips_q;
  logic                  pass_new_q;
  logic                  pass_settled_q;

  // Fetches run only while strips are being computed, and a rerun that has
  // passed its window drops the fetches it made ahead
  assign working = (state_q == StLoad) || (state_q == StRun);
  assign fetch_flush = flush_i || abandon_q;

  assign strips = TbStripW'((pass_i.rows + QueryLenW'(TbPes - 1)) >> TbPeIdxW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_new_q     <= 1'b0;
      pass_settled_q <= 1'b0;
    end else begin
      pass_new_q     <= start_i;
      pass_settled_q <= pass_new_q;
    end
  end

  // Checkpoint slots, kept as pages past the first slot. A rerun starts at
  // slot start_ckpt, and the product of its number and the slot size is
  // taken once per pass.
  localparam int unsigned PageOffW = $clog2(PageBytes);
  localparam int unsigned SlotOffW = TbStripW + TbCkptPagesW;

  logic [SlotOffW-1:0] slot_offset_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      slot_offset_q <= SlotOffW'(pass_i.start_ckpt) * SlotOffW'(ckpt_pages_i);
    end
  end

  // Read streams

  logic                        query_code_valid;
  logic                        query_code_ready;
  logic         [    ResW-1:0] query_code;
  logic                        res_code_valid;
  logic                        res_code_ready;
  logic         [    ResW-1:0] res_code;
  logic                        codes_idle;
  logic                        bound_beat_valid;
  logic                        bound_beat_ready;
  logic         [   DataW-1:0] bound_beat;
  logic                        bound_idle;
  logic         [TbStripW-1:0] strips_done;
  logic         [    ColW-3:0] acked_end;

  // One strip plan serves the chain and the boundary stream. The chain takes
  // it for a cycle after each strip switch, and the stream waits meanwhile.
  uv_tb_strip_t                plan_geo;
  logic         [      ColW:0] plan_cols;
  logic                        plan_ckpt;
  logic                        plan_chain;
  logic         [TbStripW-1:0] plan_strip;
  logic         [ TbWordW-1:0] plan_word;
  logic         [TbStripW-1:0] bound_strip;
  logic         [ TbWordW-1:0] bound_word;

  uv_traceback_fetch #(
      .Build(Build)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (fetch_flush),
      .start_i           (start_i),
      .start_strip_i     (pass_i.start_strip),
      .pass_i            (pass_i),
      .working_i         (working),
      .strips_i          (strips_q),
      .query_addr_i      (job_cfg_i.query_addr),
      .rd_req_valid_o    (rd_req_valid_o[ResIdx:QueryIdx]),
      .rd_req_ready_i    (rd_req_ready_i[ResIdx:QueryIdx]),
      .rd_req_held_i     (rd_req_held_i[ResIdx:QueryIdx]),
      .rd_req_o          (rd_req_o[ResIdx:QueryIdx]),
      .land_valid_i      (land_valid_i[ResIdx:QueryIdx]),
      .land_data_i       (land_data_i),
      .query_code_valid_o(query_code_valid),
      .query_code_ready_i(query_code_ready),
      .query_code_o      (query_code),
      .res_code_valid_o  (res_code_valid),
      .res_code_ready_i  (res_code_ready),
      .res_code_o        (res_code),
      .idle_o            (codes_idle)
  );

  uv_traceback_boundary_fetch u_boundary_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (fetch_flush),
      .start_i       (start_i),
      .start_strip_i (pass_i.start_strip),
      .start_word_i  (pass_i.start_word),
      .pass_new_i    (pass_new_q),
      .plan_busy_i   (plan_chain),
      .plan_strip_o  (bound_strip),
      .plan_word_o   (bound_word),
      .geo_i         (plan_geo),
      .cols_i        (plan_cols),
      .ckpt_i        (plan_ckpt),
      .working_i     (working),
      .strips_i      (strips_q),
      .scratch_base_i(job_cfg_i.scratch_base),
      .ckpt_base_i   (ckpt_base_i),
      .first_slot_i  (slot_offset_q),
      .ckpt_pages_i  (ckpt_pages_i),
      .strips_done_i (strips_done),
      .acked_end_i   (acked_end),
      .rd_req_valid_o(rd_req_valid_o[BoundIdx]),
      .rd_req_ready_i(rd_req_ready_i[BoundIdx]),
      .rd_req_held_i (rd_req_held_i[BoundIdx]),
      .rd_req_o      (rd_req_o[BoundIdx]),
      .land_valid_i  (land_valid_i[BoundIdx]),
      .land_data_i   (land_data_i),
      .beat_valid_o  (bound_beat_valid),
      .beat_ready_i  (bound_beat_ready),
      .beat_o        (bound_beat),
      .idle_o        (bound_idle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strips_q <= '0;
    end else begin
      strips_q <= strips;
    end
  end


  // Element chain

  uv_tb_strip_t                geo_q;
  uv_tb_strip_t                next_geo;
  logic                        row_idle;
  logic                        advance;
  logic                        row_shift;
  logic         [ RowBits-1:0] row;
  logic signed  [TbScoreW-1:0] floor_value;
  uv_tb_slot_t                 slot_in;
  uv_tb_slot_t                 feed_q;
  uv_tb_slot_t                 chain_q;
  uv_tb_slot_t                 slot_out;
  uv_tb_dir_t   [   TbPes-1:0] dirs;

  assign floor_value = pass_i.anchored ? TbFloor : '0;

  // Two feed registers ahead of element 0, so the array can select element
  // 0's score by a registered code. A stop or a rerun that ends mid-strip can
  // leave columns in the chain, and they must not reach the next pass.
  logic feed_valid_q;
  logic chain_valid_q;
  uv_tb_slot_t feed_data_q;
  uv_tb_slot_t chain_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_valid_q  <= 1'b0;
      chain_valid_q <= 1'b0;
    end else if (flush_i || start_i || abandon_q) begin
      feed_valid_q  <= 1'b0;
      chain_valid_q <= 1'b0;
    end else if (advance) begin
      feed_valid_q  <= slot_in.valid;
      chain_valid_q <= feed_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      feed_data_q  <= slot_in;
      chain_data_q <= feed_data_q;
    end
  end

  always_comb begin
    feed_q        = feed_data_q;
    feed_q.valid  = feed_valid_q;
    chain_q       = chain_data_q;
    chain_q.valid = chain_valid_q;
  end

  uv_traceback_array #(
      .Build(Build)
  ) u_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .advance_i  (advance),
      .clear_i    (flush_i || start_i || abandon_q),
      .row_shift_i(row_shift),
      .row_i      (row),
      .rows_i     (geo_q.rows),
      .feed_code_i(feed_q.code),
      .sel_code_o (tb_sel_code_o),
      .sub_i      (tb_sub_i),
      .anchored_i (pass_i.anchored),
      .gap_open_i (job_cfg_i.gap_open),
      .gap_ext_i  (job_cfg_i.gap_ext),
      .match_i    (job_cfg_i.match),
      .mismatch_i (job_cfg_i.mismatch),
      .n_score_i  (job_cfg_i.n_score),
      .slot_i     (chain_q),
      .slot_o     (slot_out),
      .dir_o      (dirs)
  );

  // Strip sequencing

  logic        [ TbStripW-1:0] strip_q;
  logic        [    StepW-1:0] step_q;
  logic        [    StepW-1:0] cols_q;
  logic        [    StepW-1:0] end_step_q;
  logic        [     ColW-1:0] col_q;
  logic        [  TbWordW-1:0] word_base_q;
  logic                        strip_end;
  logic                        past_window;
  logic                        window_end;
  logic        [  TbWordW-1:0] word;

  logic signed [ TbScoreW-1:0] best_q;
  logic        [     ColW-1:0] best_col_q;
  logic        [QueryLenW-1:0] best_row_q;
  logic                        done_q;

  // Plan of the next strip, long settled when the strip ends. The chain
  // asks for its first strip as the pass starts, and for the next strip two
  // cycles after each switch, once the strip width has settled.
  logic        [  TbWordW-1:0] next_word;
  logic        [          1:0] plan_wait_q;
  logic                        plan_take_q;
  logic                        next_ckpt_q;
  logic                        plan_busy;

  assign next_word  = word_base_q + TbWordW'(cols_q) + TbWordW'(Drain);
  assign plan_chain = start_i || plan_wait_q[1];
  assign plan_strip = start_i ? pass_i.start_strip : (plan_chain ? strip_q + 1'b1 : bound_strip);
  assign plan_word  = start_i ? pass_i.start_word : (plan_chain ? next_word : bound_word);
  assign plan_busy  = (|plan_wait_q) || plan_take_q;

  uv_traceback_plan u_plan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .pass_i (pass_i),
      .strip_i(plan_strip),
      .word_i (plan_word),
      .geo_o  (plan_geo),
      .cols_o (plan_cols),
      .ckpt_o (plan_ckpt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_wait_q <= '0;
      plan_take_q <= 1'b0;
      next_ckpt_q <= 1'b0;
    end else begin
      plan_wait_q <= {plan_wait_q[0], (state_q == StPlan) || strip_end};
      plan_take_q <= plan_wait_q[1];
      if (plan_take_q) begin
        next_ckpt_q <= plan_ckpt;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_take_q) begin
      next_geo <= plan_geo;
    end
  end

  // Strip width a cycle behind the geometry, which is long settled when the
  // row load ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_q     <= '0;
      end_step_q <= '0;
    end else begin
      cols_q     <= StepW'(geo_q.last_col) - StepW'(geo_q.first_col) + 1'b1;
      end_step_q <= StepW'(geo_q.last_col) - StepW'(geo_q.first_col) + StepW'(Drain);
    end
  end

  // A rerun ends in the strip that holds its window's last word, as soon as
  // that word is written. Its bottom row is never needed, since the slot of a
  // checkpoint strip below it already holds the same row from the first run,
  // so the strip writes none and can stop short.
  assign past_window = pass_i.dir_en && (next_word >= pass_i.win_hi);
  assign window_end = past_window && (word[DirAddrW-1:0] == '1) &&
      (word[TbWordW-1:DirAddrW] == pass_i.win_lo[TbWordW-1:DirAddrW]);
  assign strip_end = advance && ((step_q == end_step_q) || window_end);

  // Where the top and bottom rows go. A strip takes the top-row beats from
  // its first up to TbRowBeats of them from the row buffer and the rest from
  // the boundary area, and the strip above writes its bottom row to match.
  // Before a checkpoint strip the whole row also goes to the checkpoint slot,
  // which takes the place of the boundary area. Only the first strip of a
  // rerun reads its whole top row from the slot, since its row buffer holds
  // nothing of it.
  localparam int unsigned BeatW = TbRowBeatW + 1;

  logic                top_slot_q;
  logic [   BeatW-1:0] top_split_q;
  logic [   BeatW-1:0] out_split_q;
  logic [SlotOffW-1:0] chain_slot_q;
  logic [   AddrW-1:0] spill_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_slot_q  <= 1'b0;
      top_split_q <= '0;
      out_split_q <= '0;
    end else begin
      out_split_q <= BeatW'(next_geo.first_col[ColW-1:2]) + BeatW'(TbRowBeats);
      if (start_i) begin
        top_slot_q  <= (pass_i.start_strip != '0);
        top_split_q <= '0;
      end else if (strip_end) begin
        top_slot_q  <= 1'b0;
        top_split_q <= out_split_q;
      end
    end
  end

  // Slot of the next checkpoint strip, one past the start slot in a rerun
  always_ff @(posedge clk_i) begin
    if (pass_settled_q) begin
      chain_slot_q <= slot_offset_q + ((pass_i.start_strip != '0) ? SlotOffW'(ckpt_pages_i) : '0);
    end else if (strip_end && next_ckpt_q) begin
      chain_slot_q <= chain_slot_q + SlotOffW'(ckpt_pages_i);
    end
  end

  assign spill_base = next_ckpt_q ?
      {ckpt_base_i[AddrW-1:PageOffW] + (AddrW - PageOffW)'(chain_slot_q), PageOffW'(0)} :
      job_cfg_i.scratch_base;

  // Row load
  logic load_done;

  uv_traceback_row_load #(
      .Build(Build)
  ) u_row_load (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .load_i            (state_q == StLoad),
      .run_i             (state_q == StRun),
      .clear_i           (start_i || strip_end),
      .rows_i            (geo_q.rows),
      .done_o            (load_done),
      .query_code_valid_i(query_code_valid),
      .query_code_ready_o(query_code_ready),
      .query_code_i      (query_code),
      .row_shift_o       (row_shift),
      .row_o             (row),
      .tb_row_valid_o    (tb_row_valid_o),
      .tb_row_ready_i    (tb_row_ready_i),
      .tb_row_code_o     (tb_row_code_o),
      .tb_row_active_o   (tb_row_active_o),
      .tb_row_shifted_i  (tb_row_shifted_i)
  );

  assign tb_sel_o = !IsNuc && (state_q == StRun);

  // Column slot into element 0
  logic             feeding;
  logic [ ColW-1:0] col;
  logic [ ColW-1:0] out_col;
  logic [      1:0] bound_lane;
  logic             from_memory;
  logic             res_ok;
  logic             top_ok;
  logic             out_ok;
  logic             spill_valid;
  logic             spill_ready;
  logic             spill_idle;
  logic             top_valid;
  logic [DataW-1:0] top_beat;
  logic             top_take;
  logic             top_from_row;
  logic             out_to_row;
  logic             out_to_spill;
  logic             row_beat_valid;
  logic             row_beat_ready;
  logic [DataW-1:0] row_beat;

  assign feeding = (state_q == StRun) && (step_q < cols_q);
  assign col = col_q;
  assign out_col = col - ColW'(Drain);
  assign bound_lane = col[1:0];
  assign from_memory = !geo_q.first && (col <= geo_q.prev_last_col);
  assign res_ok = (col == '0) || res_code_valid;
  assign top_from_row = !top_slot_q && (BeatW'(col[ColW-1:2]) < top_split_q);
  assign top_valid = top_from_row ? row_beat_valid : bound_beat_valid;
  assign top_beat = top_from_row ? row_beat : bound_beat;
  assign top_ok = !from_memory || top_valid;
  assign spill_valid = slot_out.valid && !geo_q.last && !past_window;
  assign out_to_row = (BeatW'(out_col[ColW-1:2]) < out_split_q);
  assign out_to_spill = !out_to_row || next_ckpt_q;
  assign out_ok = !spill_valid || !out_to_spill || spill_ready;
  assign advance = (state_q == StRun) && (!feeding || (res_ok && top_ok)) && out_ok;

  assign res_code_ready = advance && feeding && (col != '0);
  assign top_take = advance && feeding && from_memory &&
      ((bound_lane == 2'd3) || (col == geo_q.last_col) || (col == geo_q.prev_last_col));
  assign bound_beat_ready = top_take && !top_from_row;
  assign row_beat_ready = top_take && top_from_row;

  always_comb begin
    slot_in = '0;
    slot_in.valid = feeding;
    slot_in.code = (col == '0) ? '0 : res_code;
    slot_in.border = (col == geo_q.first_col);
    slot_in.best = TbScoreMin;
    slot_in.best_row = '0;
    if (geo_q.first) begin
      slot_in.h = (col == '0) ? '0 : floor_value;
      slot_in.f = floor_value;
    end else if (from_memory) begin
      slot_in.h = top_beat[bound_lane*32+:TbScoreW];
      slot_in.f = top_beat[bound_lane*32+TbScoreW+:TbScoreW];
    end else begin
      slot_in.h = floor_value;
      slot_in.f = floor_value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      strip_q     <= '0;
      geo_q       <= '0;
      step_q      <= '0;
      col_q       <= '0;
      word_base_q <= '0;
      best_q      <= TbScoreMin;
      best_col_q  <= '0;
      best_row_q  <= '0;
      done_q      <= 1'b0;
      abandon_q   <= 1'b0;
      dropped_q   <= 1'b0;
    end else begin
      done_q    <= 1'b0;
      abandon_q <= 1'b0;
      if (flush_i) begin
        state_q <= StIdle;
      end else begin
        unique case (state_q)
          StIdle: begin
            if (start_i) begin
              state_q     <= StPlan;
              strip_q     <= pass_i.start_strip;
              word_base_q <= pass_i.start_word;
              best_q      <= TbScoreMin;
              best_col_q  <= '0;
              best_row_q  <= '0;
              dropped_q   <= 1'b0;
            end
          end
          StPlan: begin
            state_q <= StLoad;
            geo_q   <= plan_geo;
          end
          StLoad: begin
            if (load_done && !plan_busy) begin
              state_q <= StRun;
              step_q  <= '0;
              col_q   <= geo_q.first_col;
            end
          end
          StRun: begin
            if (advance) begin
              step_q <= step_q + 1'b1;
              col_q  <= col_q + 1'b1;
            end
            if (strip_end) begin
              word_base_q <= next_word;
              strip_q     <= strip_q + 1'b1;
              geo_q       <= next_geo;
              if (geo_q.last || past_window) begin
                state_q   <= StFinish;
                abandon_q <= !geo_q.last || past_window;
                dropped_q <= !geo_q.last || past_window;
              end else begin
                state_q <= StLoad;
              end
            end
          end
          // A rerun that stopped short is done once its writes are in. The
          // beats it dropped may still land, and the streams take the next
          // pass's commands behind them.
          StFinish: begin
            if (spill_idle && row_idle && (dropped_q || (codes_idle && bound_idle))) begin
              state_q <= StIdle;
              done_q  <= 1'b1;
            end
          end
          default: state_q <= StIdle;
        endcase
      end

      // Column maxima of the diagonal term, lowest column then lowest row
      if (advance && slot_out.valid && slot_out.best != TbScoreMin) begin
        if (slot_out.best > best_q || (slot_out.best == best_q && out_col < best_col_q)) begin
          best_q     <= slot_out.best;
          best_col_q <= out_col;
          best_row_q <= geo_q.base_row + QueryLenW'(slot_out.best_row) + 1'b1;
        end
      end
    end
  end

  // Direction bits, one word per advance, kept when inside the window. The
  // write is registered ahead of the RAM macros and lands a cycle late.
  logic                      dir_we_q;
  logic       [DirAddrW-1:0] dir_addr_q;
  uv_tb_dir_t [   TbPes-1:0] dir_data_q;

  assign word = word_base_q + TbWordW'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_we_q <= 1'b0;
    end else begin
      dir_we_q <= advance && pass_i.dir_en && (word >= pass_i.win_lo) && (word < pass_i.win_hi);
    end
  end

  // Address and data are taken every cycle and used only after an advance
  always_ff @(posedge clk_i) begin
    dir_addr_q <= word[DirAddrW-1:0];
    dir_data_q <= dirs;
  end

  assign dir_we_o   = dir_we_q;
  assign dir_addr_o = dir_addr_q;
  assign dir_data_o = dir_data_q;

  // Bottom row on chip, its read-ahead sent once the strip above has drained

  logic                  row_cmd_valid;
  logic                  row_cmd_ready;
  logic                  row_cmd_sent_q;
  logic [      ColW-1:0] row_last_col;
  logic [TbRowBeatW-1:0] row_last_beat;

  assign row_last_col = (geo_q.last_col < geo_q.prev_last_col) ? geo_q.last_col :
      geo_q.prev_last_col;
  assign row_cmd_valid = (state_q == StLoad) && !geo_q.first && !top_slot_q && !row_cmd_sent_q;
  assign row_last_beat = (BeatW'(row_last_col[ColW-1:2]) >= top_split_q) ?
      TbRowBeatW'(top_split_q - 1'b1) : row_last_col[ColW-1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_cmd_sent_q <= 1'b0;
    end else if (start_i || strip_end || flush_i) begin
      row_cmd_sent_q <= 1'b0;
    end else if (row_cmd_valid && row_cmd_ready) begin
      row_cmd_sent_q <= 1'b1;
    end
  end

  uv_traceback_row_buffer u_row_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (fetch_flush),
      .col_valid_i (advance && spill_valid && out_to_row),
      .col_i       (out_col),
      .col_last_i  (out_col == geo_q.last_col),
      .h_i         (slot_out.h),
      .f_i         (slot_out.f),
      .cmd_valid_i (row_cmd_valid),
      .cmd_ready_o (row_cmd_ready),
      .first_beat_i(geo_q.first_col[ColW-1:2]),
      .last_beat_i (row_last_beat),
      .beat_valid_o(row_beat_valid),
      .beat_ready_i(row_beat_ready),
      .beat_o      (row_beat),
      .idle_o      (row_idle)
  );

  // Bottom row to the boundary area or a checkpoint slot

  uv_traceback_spill u_spill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .pass_start_i   (start_i),
      .base_valid_i   (state_q == StRun),
      .base_i         (spill_base),
      .col_valid_i    (advance && spill_valid && out_to_spill),
      .col_ready_o    (spill_ready),
      .col_i          (out_col),
      .col_last_i     (out_col == geo_q.last_col),
      .h_i            (slot_out.h),
      .f_i            (slot_out.f),
      .strips_done_o  (strips_done),
      .acked_end_o    (acked_end),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_resp_valid_i(wr_resp_valid_i),
      .wr_resp_ready_o(wr_resp_ready_o),
      .wr_resp_i      (wr_resp_i),
      .err_o          (wr_err_o),
      .idle_o         (spill_idle)
  );

  assign done_o = done_q;
  assign best_o = best_q;
  assign best_col_o = best_col_q;
  assign best_row_o = best_row_q;
  assign words_o = word_base_q;
  assign idle_o = (state_q == StIdle) && spill_idle && codes_idle && bound_idle && row_idle;

  logic unused;
  assign unused = ^{job_cfg_i, slot_out, row_last_col[1:0], feed_q, plan_cols};

  `UV_ASSERT(StartWhenIdle, start_i |-> (state_q == StIdle))
  `UV_ASSERT(
      StripWidthSettled,
      (state_q == StRun) |-> (cols_q == StepW'(geo_q.last_col) - StepW'(geo_q.first_col) + 1'b1))
  `UV_ASSERT(NextStripSettled, (state_q == StRun) |-> (next_geo == tb_strip(pass_i, strip_q + 1'b1
                               )))
  `UV_ASSERT(ColumnTracksStep, (state_q == StRun) |-> (col_q == geo_q.first_col + ColW'(step_q)))
  `UV_ASSERT(SpillColumnTaken, advance && spill_valid && out_to_spill |-> spill_ready)
  `UV_ASSERT(
      PlanSettled,
      (state_q == StRun) |-> (out_split_q == BeatW'(next_geo.first_col[ColW-1:2]) + BeatW'(TbRowBeats)))
  `UV_ASSERT(
      TopSplitSettled,
      (state_q != StIdle) && (state_q != StPlan) && !top_slot_q && !geo_q.first |-> (top_split_q == BeatW'(geo_q.first_col[ColW-1:2]) + BeatW'(TbRowBeats)))
  `UV_ASSERT(
      RowReadInCommand,
      top_take && top_from_row |-> (col[ColW-1:2] >= geo_q.first_col[ColW-1:2]) && (col[ColW-1:2] <= row_last_beat))
  `UV_ASSERT(
      RerunStart,
      pass_new_q |-> (strip_q == pass_i.start_strip) && (word_base_q == pass_i.start_word) && (top_slot_q == (pass_i.start_strip != '0)))
  `UV_ASSERT(
      RerunOfBandedPass,
      pass_settled_q && (pass_i.start_strip != '0) |-> pass_i.band_en && pass_i.dir_en && !geo_q.first)
  // Only a rerun ends short of the pass, and its window is one RAM depth from an aligned word
  `UV_ASSERT(
      RerunWindow,
      pass_settled_q && pass_i.dir_en && (pass_i.win_hi != '1) |-> (pass_i.win_lo[DirAddrW-1:0] == '0) && (pass_i.win_hi == pass_i.win_lo + TbWordW'(TbDirDepth)))
  // The engine holds the pass from its start to its done
  `UV_ASSERT(PassHeld, (state_q != StIdle) |-> $stable(pass_i))
  `UV_ASSERT(
      SlotHoldsRow,
      advance && spill_valid && next_ckpt_q |-> ((ColW + 1)'(out_col) < {(ColW + 1 - TbCkptPagesW)'(0), ckpt_pages_i} << (PageOffW - 2)))

endmodule
