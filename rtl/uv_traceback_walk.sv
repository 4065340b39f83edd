// Traceback walk-back over the direction bits
`include "uv_assert.svh"

// Follows the direction bits of the banded pass from the start cell to the end
// cell, merges the steps into runs and sends every operation record as soon as
// its 15 runs are in. The banded pass runs backward from the end cell, so the
// walk visits the alignment in transcript order. Words of the direction RAM are
// numbered in the order the pass wrote them, and the walk only ever moves to
// lower words. When it needs a word below what the RAM holds, the pass is run
// again for the aligned window of TbDirDepth words that holds it. The pass
// holds for the whole walk, and the word count is taken at the start.
module uv_traceback_walk
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic                      start_i,
    input  uv_tb_pass_t               pass_i,
    input  logic        [TbWordW-1:0] words_i,
    output logic                      done_o,
    output logic        [       31:0] runs_o,

    // Rerun of the banded pass for a window of words
    output logic               rerun_o,
    output logic [TbWordW-1:0] rerun_lo_o,
    output logic [TbWordW-1:0] rerun_hi_o,
    input  logic               rerun_done_i,

    output logic                                dir_re_o,
    output logic       [$clog2(TbDirDepth)-1:0] dir_addr_o,
    input  uv_tb_dir_t [             TbPes-1:0] dir_data_i,

    output logic    rec_valid_o,
    input  logic    rec_ready_i,
    output uv_rec_t rec_o,

    output logic idle_o
);

  localparam int unsigned DirAddrW = $clog2(TbDirDepth);
  localparam logic [TbWordW-1:0] Window = TbWordW'(TbDirDepth);
  localparam int unsigned Drain = 2 * TbPes + TbFeedStages;
  localparam int unsigned SlotW = $clog2(TbOpsPerRecord + 1);
  localparam int unsigned RunsW = $clog2(QueryLenMax + (1 << SeqLenW));
  localparam logic [TbWordW-1:0] EntryOffset = TbWordW'(1 + TbFeedStages - int'(Drain));

  typedef enum logic [3:0] {
    StIdle,
    StGeometry,
    StBase,
    StWord,
    StRerun,
    StRead,
    StSelect,
    StStep,
    StFlush,
    StPad,
    StSend,
    StDone
  } state_e;

  typedef enum logic [1:0] {
    InH,
    InE,
    InF
  } cell_state_e;

  state_e                       state_q;
  cell_state_e                  cell_q;
  logic                         forced_q;
  logic         [ TbStripW-1:0] strip_q;
  logic         [     ColW-1:0] first_col_q;
  logic         [     ColW-1:0] last_col_q;
  logic         [  TbWordW-1:0] word_base_q;
  logic         [QueryLenW-1:0] row_q;
  logic         [     ColW-1:0] col_q;
  logic         [ TbPeIdxW-1:0] pe_q;
  logic         [  TbWordW-1:0] win_lo_q;

  // Run being built and the record being filled
  uv_tb_op_e                    run_op_q;
  logic         [   TbRunW-1:0] run_len_q;
  logic                         run_open_q;
  logic         [    RunsW-1:0] runs_q;
  logic                         run_closed_q;
  logic         [    SlotW-1:0] slot_q;
  logic         [    SlotW-1:0] count_q;
  logic                         send_q;

  logic         [QueryLenW-1:0] base_row;
  uv_tb_strip_t                 geometry;
  logic         [  TbWordW-1:0] word;
  logic         [  TbWordW-1:0] word_q;
  logic         [  TbWordW-1:0] next_word;

  // Compares made in StRead for the step that follows
  logic                         corner_q;
  logic                         top_q;
  logic                         run_full_q;

  logic                         outside;
  logic         [  TbWordW-1:0] window_lo;
  uv_tb_dir_t                   dir_q;
  uv_tb_op_e                    op;
  cell_state_e                  next_cell;
  logic         [QueryLenW-1:0] next_row;
  logic         [     ColW-1:0] next_col;
  logic                         row_moves;
  logic                         finish;
  logic                         strip_up;
  logic                         close_run;
  logic                         step_wait;
  uv_tb_run_t                   closed;
  logic                         run_write;
  logic                         flush_close;
  logic                         shift;
  uv_tb_run_t                   shift_in;
  uv_ops_rec_t                  record;

  assign base_row = QueryLenW'({strip_q, TbPeIdxW'(0)});
  assign geometry = tb_strip(pass_i, strip_q);
  assign word = word_base_q + TbWordW'(col_q - first_col_q) + (TbWordW'(pe_q) << 1) +
      TbWordW'(2 + TbFeedStages);
  assign outside = (word_q < win_lo_q);

  // Aligned window that holds the word
  assign window_lo = {word_q[TbWordW-1:DirAddrW], DirAddrW'(0)};

  // One step from the cell just read
  always_comb begin
    op = OP_MATCH;
    next_cell = InH;
    next_row = row_q - 1'b1;
    next_col = col_q - 1'b1;
    if (!forced_q && ((cell_q == InE) || (cell_q == InH && dir_q.h_src == TB_SRC_E))) begin
      op = OP_DELETE;
      next_cell = dir_q.e_extend ? InE : InH;
      next_row = row_q;
    end else if (!forced_q && ((cell_q == InF) || (cell_q == InH && dir_q.h_src == TB_SRC_F))) begin
      op = OP_INSERT;
      next_cell = dir_q.f_extend ? InF : InH;
      next_col = col_q;
    end
  end

  assign row_moves = (op != OP_DELETE);
  assign finish = (op == OP_MATCH) && corner_q;
  assign strip_up = row_moves && top_q;

  // Inside a strip a column back is one word and a row up two. The three
  // differences are formed ahead of the operation, which only picks one.
  always_comb begin
    unique case (op)
      OP_DELETE: next_word = word_q - TbWordW'(1);
      OP_INSERT: next_word = word_q - TbWordW'(2);
      default:   next_word = word_q - TbWordW'(3);
    endcase
  end

  // A run closes when the operation changes or the run is full
  assign close_run = run_open_q && ((op != run_op_q) || run_full_q);
  assign closed = '{op: run_op_q, run: run_len_q};

  // A closing run waits while the full record is on offer
  assign step_wait = send_q && close_run;
  assign flush_close = (state_q == StFlush) && !send_q;

  assign dir_re_o = (state_q == StRead) && !outside;
  assign dir_addr_o = word_q[DirAddrW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      cell_q       <= InH;
      forced_q     <= 1'b0;
      strip_q      <= '0;
      row_q        <= '0;
      col_q        <= '0;
      pe_q         <= '0;
      run_op_q     <= OP_MATCH;
      run_len_q    <= '0;
      run_open_q   <= 1'b0;
      runs_q       <= '0;
      run_closed_q <= 1'b0;
      slot_q       <= '0;
      count_q      <= '0;
      send_q       <= 1'b0;
    end else if (flush_i) begin
      state_q <= StIdle;
      run_closed_q <= 1'b0;
      send_q <= 1'b0;
    end else begin
      run_closed_q <= (state_q == StStep) && !step_wait && close_run;
      unique case (state_q)
        // The first run of the pass leaves its last words in the RAM, and
        // the word count is the first word past the last strip
        StIdle: begin
          if (start_i) begin
            state_q    <= StGeometry;
            strip_q    <= TbStripW'((pass_i.rows - 1'b1) >> TbPeIdxW);
            row_q      <= pass_i.rows;
            col_q      <= pass_i.cols;
            pe_q       <= TbPeIdxW'(pass_i.rows - 1'b1);
            cell_q     <= InH;
            forced_q   <= 1'b1;
            run_open_q <= 1'b0;
            runs_q     <= '0;
            slot_q     <= '0;
            count_q    <= '0;
          end
        end

        // Geometry of the strip, and its first word from the one below it
        StGeometry: state_q <= StBase;
        StBase: state_q <= StWord;
        StWord: state_q <= StRead;

        StRead: begin
          if (outside) begin
            state_q <= StRerun;
          end else begin
            state_q <= StSelect;
          end
        end
        StSelect: state_q <= StStep;
        StRerun: begin
          if (rerun_done_i) begin
            state_q <= StRead;
          end
        end

        StStep: begin
          if (!step_wait) begin
            forced_q <= 1'b0;
            cell_q   <= next_cell;
            row_q    <= next_row;
            col_q    <= next_col;
            if (row_moves) begin
              pe_q <= pe_q - 1'b1;
            end

            // Runs
            if (close_run) begin
              slot_q  <= slot_q + 1'b1;
              count_q <= count_q + 1'b1;
              if (slot_q == SlotW'(TbOpsPerRecord - 1)) begin
                send_q <= 1'b1;
              end
            end
            if (close_run || !run_open_q) begin
              run_op_q  <= op;
              run_len_q <= TbRunW'(1);
            end else begin
              run_len_q <= run_len_q + 1'b1;
            end
            run_open_q <= 1'b1;

            if (finish) begin
              state_q <= StFlush;
            end else if (strip_up) begin
              // Up into the strip above
              strip_q <= strip_q - 1'b1;
              state_q <= StGeometry;
            end else begin
              state_q <= StRead;
            end
          end
        end

        // Last run, then empty runs until the record is full, because the
        // runs shift in from the top
        StFlush: begin
          if (!send_q) begin
            slot_q  <= slot_q + 1'b1;
            count_q <= count_q + 1'b1;
            state_q <= StPad;
          end
        end
        StPad: begin
          if (slot_q == SlotW'(TbOpsPerRecord)) begin
            send_q  <= 1'b1;
            state_q <= StSend;
          end else begin
            slot_q <= slot_q + 1'b1;
          end
        end
        StSend: begin
          if (!send_q) begin
            state_q <= StDone;
          end
        end
        StDone: begin
          state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase

      // The run count takes a closed run a cycle late, which keeps the
      // direction RAM's read data off its enable
      if (run_closed_q || flush_close) begin
        runs_q <= runs_q + RunsW'(run_closed_q) + RunsW'(flush_close);
      end

      if (send_q && rec_ready_i) begin
        send_q  <= 1'b0;
        slot_q  <= '0;
        count_q <= '0;
      end
    end
  end

  // Strip geometry and words. Every start writes them before they are read.
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          word_base_q <= words_i;
          win_lo_q    <= (words_i > Window) ? words_i - Window : '0;
        end
      end
      // The entry word is the old base less the last column, plus the cell's
      // column and row, built one addend a cycle
      StGeometry: begin
        first_col_q <= geometry.first_col;
        last_col_q  <= geometry.last_col;
        word_q      <= word_base_q + TbWordW'(col_q);
      end
      StBase: begin
        word_base_q <= word_base_q - TbWordW'(last_col_q) + TbWordW'(first_col_q) -
            TbWordW'(1 + Drain);
        word_q <= word_q - TbWordW'(last_col_q);
      end
      StWord: word_q <= word_q + (TbWordW'(pe_q) << 1) + EntryOffset;
      StRead: begin
        if (outside) begin
          win_lo_q <= window_lo;
        end
        corner_q   <= (row_q == QueryLenW'(1)) && (col_q == ColW'(1));
        top_q      <= (pe_q == '0);
        run_full_q <= (run_len_q == TbRunMax);
      end

      // The cell's bits are taken from the RAM word a cycle ahead of the step.
      // Read data, element select and step decode in one cycle missed setup
      // into col_q and word_q after placement.
      StSelect: dir_q <= dir_data_i[pe_q];

      // Moves into the strip above find their word again in StWord
      StStep: begin
        if (!step_wait) begin
          word_q <= next_word;
        end
      end
      default: ;
    endcase
  end

  // Runs shift into the record from the top, under a clock gate, so the
  // record needs neither a slot decode nor a clear
  logic record_clk;
  uv_tb_run_t [TbOpsPerRecord-1:0] ops_q;

  assign run_write = !send_q && (((state_q == StStep) && close_run) || (state_q == StFlush));
  assign shift = run_write || ((state_q == StPad) && (slot_q != SlotW'(TbOpsPerRecord)));
  assign shift_in = (state_q == StPad) ? '0 : closed;

  uv_clock_gate u_record_gate (
      .clk_i    (clk_i),
      .en_i     (shift),
      .test_en_i(1'b0),
      .clk_o    (record_clk)
  );

  always_ff @(posedge record_clk) begin
    ops_q <= {shift_in, ops_q[TbOpsPerRecord-1:1]};
  end

  assign record = '{runs: ops_q, count: 8'(count_q), rec_type: REC_OPS};

  assign rec_valid_o = send_q;
  assign rec_o = uv_rec_t'(record);
  assign rerun_o = (state_q == StRead) && outside;
  assign rerun_lo_o = win_lo_q;
  assign rerun_hi_o = win_lo_q + Window;
  assign done_o = (state_q == StDone);
  assign runs_o = 32'(runs_q);
  assign idle_o = (state_q == StIdle) && !send_q;

  logic unused;
  assign unused = ^{geometry, pass_i};

  `UV_ASSERT_HANDSHAKE_STOP(RecHandshake, rec_valid_o, rec_ready_i, rec_o, flush_i)
  `UV_ASSERT(PassHeld, (state_q != StIdle) |-> $stable(pass_i))
  `UV_ASSERT(InsideRows, (state_q == StStep) |-> (row_q > base_row))
  `UV_ASSERT(WordTracksCell, (state_q == StRead) |-> (word_q == word))
  `UV_ASSERT(PeTracksRow, (state_q != StIdle) |-> (pe_q == TbPeIdxW'(row_q - 1'b1)))
  `UV_ASSERT(StripUpAtBase, (state_q == StStep) |-> (strip_up == (next_row == base_row)))
  `UV_ASSERT(CornerAhead, (state_q == StStep) |-> (corner_q == ((row_q == 1) && (col_q == 1))))
  `UV_ASSERT(TopAhead, (state_q == StStep) |-> (top_q == (pe_q == '0)))
  `UV_ASSERT(FullAhead, (state_q == StStep) |-> (run_full_q == (run_len_q == TbRunMax)))
  `UV_ASSERT(StepsInside, (state_q == StStep) && !finish |-> (next_row != '0) && (next_col != '0))
  `UV_ASSERT(ReadInWindow, dir_re_o |-> ((word_q - win_lo_q) < Window))
  `UV_ASSERT(RunsCounted, done_o |-> !run_closed_q)
  `UV_ASSERT(RecordNotEmpty, rec_valid_o |-> (count_q != '0) && (slot_q == SlotW'(TbOpsPerRecord)))
  `UV_ASSERT(RerunAligned, rerun_o |-> (window_lo[DirAddrW-1:0] == '0))

endmodule
