// Hit filter and top-64 lists. A result at or above its query's threshold (and
// above 0) is taken whenever the heaps are idle, sent on as a hit record and
// offered to its query's binary min-heap of the 64 best hits, worst at the root.
// The eight heaps share one single-port RAM, heap q at entry 64q, and only the
// thresholds and the heap sizes are flops. A hit walks up from the bottom while
// its heap is filling and replaces the root and walks down once it is full. At
// the end of the job the heaps are popped in query order, worst first, so each
// list record's rank is the number of entries left in its heap.
`include "uv_assert.svh"

module uv_hit_filter
  import uv_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  uv_job_cfg_t                job_cfg_i,
    input  logic                       job_start_i,
    input  logic                       job_stop_i,
    input  logic                       result_valid_i,
    output logic                       result_ready_o,
    input  uv_result_t                 result_i,
    input  logic                       threshold_valid_i,
    input  uv_query_idx_t              threshold_query_i,
    input  logic          [ScoreW-1:0] threshold_value_i,
    input  logic                       list_start_i,
    output logic                       list_done_o,
    output logic                       rec_valid_o,
    input  logic                       rec_ready_i,
    output uv_rec_t                    rec_o,
    output logic                       perf_hit_o,
    output logic                       idle_o
);

  localparam int unsigned EntryW = $bits(uv_result_t);
  localparam int unsigned IdxW = $clog2(TopK);
  localparam int unsigned HeapAddrW = QueryIdxW + IdxW;
  localparam int unsigned SizeW = $clog2(TopK + 1);
  localparam int unsigned ChildW = IdxW + 1;
  localparam int unsigned KeyW = ScoreW + DbIndexW + ColW + 1;

  typedef enum logic [3:0] {
    HeapIdle,
    HeapUpRead,
    HeapUpCompare,
    HeapUpMove,
    HeapRootRead,
    HeapRootCompare,
    HeapDownLeft,
    HeapDownRight,
    HeapDownPick,
    HeapDownMove,
    HeapPopRoot,
    HeapPopLast,
    HeapPopLoad,
    HeapPopHold
  } heap_e;

  heap_e                                      state_q;
  heap_e                                      state_d;
  logic          [MaxQueries-1:0][ SizeW-1:0] size_q;
  logic          [MaxQueries-1:0][ScoreW-1:0] thresholds;
  uv_query_idx_t                              query_q;
  logic          [      IdxW-1:0]             hole_q;
  logic                                       child_right_q;
  logic                                       move_q;
  logic                                       list_pending_q;
  logic                                       drain_q;
  logic                                       rec_pending_q;
  logic                                       rec_list_q;
  logic                                       list_done_q;
  logic                                       perf_hit_q;
  uv_result_t                                 x_q;
  uv_result_t                                 child_q;

  logic                                       is_hit;
  logic                                       hit_waiting;
  uv_query_idx_t                              hit_query;
  uv_query_idx_t                              last_query;
  logic          [    ScoreW-1:0]             threshold;
  uv_query_idx_t                              size_query;
  logic          [     SizeW-1:0]             size;
  logic          [     SizeW-1:0]             size_step;
  logic                                       size_write;
  uv_result_t                                 hit_entry;

  logic                                       ram_req;
  logic                                       ram_we;
  logic          [      IdxW-1:0]             ram_addr;
  logic          [ HeapAddrW-1:0]             heap_addr;
  uv_result_t                                 ram_wdata;
  uv_result_t                                 ram_rdata;
  logic          [    EntryW-1:0]             ram_rdata_raw;

  logic          [      IdxW-1:0]             parent;
  logic          [    ChildW-1:0]             left;
  logic          [    ChildW-1:0]             right;
  logic          [      IdxW-1:0]             child_idx;
  logic                                       has_left;
  logic                                       has_right;
  logic                                       take_hit;
  logic                                       start_drain;
  logic                                       hole_done;

  // Sort keys, a smaller key ranks lower. Database index and strand make
  // every key of a job distinct, so there are no ties.
  logic          [      KeyW-1:0]             x_key;
  logic          [      KeyW-1:0]             child_key;
  logic          [      KeyW-1:0]             rdata_key;
  logic                                       rdata_below_x;
  logic                                       rdata_below_child;

  // Queries of the job. An unpacked job has query 0 alone, with the
  // descriptor's threshold.
  assign last_query = job_cfg_i.query_packed ? QueryIdxW'(job_cfg_i.query_count - 1'b1) : '0;
  assign hit_query = job_cfg_i.query_packed ? result_i.query : '0;
  assign threshold = job_cfg_i.query_packed ? thresholds[hit_query] : job_cfg_i.threshold;

  // One count read serves the waiting hit while the heaps are idle and the
  // heap in hand otherwise, and one write adds an insert or removes a pop
  assign size_query = (state_q == HeapIdle) ? hit_query : query_q;
  assign size = size_q[size_query];
  assign size_step = (state_q == HeapIdle) ? SizeW'(1) : '1;
  assign size_write = (take_hit && (size != SizeW'(TopK))) || (state_q == HeapPopLast);

  always_comb begin
    hit_entry       = result_i;
    hit_entry.query = hit_query;
  end

  // Results below the threshold are dropped at once, and a hit waits until
  // the heap is idle and its previous record has been taken
  assign is_hit = (result_i.score >= threshold) && (result_i.score != '0);
  assign hit_waiting = result_valid_i && is_hit;
  assign result_ready_o = !is_hit || take_hit || job_stop_i;

  function automatic logic [KeyW-1:0] rank_key(logic [ScoreW-1:0] score,
                                               logic [DbIndexW-1:0] db_index,
                                               logic [ColW-1:0] end_col, uv_strand_e strand);
    return {score, ~db_index, ~end_col, ~strand};
  endfunction

  assign x_key = rank_key(x_q.score, x_q.db_index, x_q.end_col, x_q.strand);
  assign child_key = rank_key(child_q.score, child_q.db_index, child_q.end_col, child_q.strand);
  assign rdata_key = rank_key(
      ram_rdata.score, ram_rdata.db_index, ram_rdata.end_col, ram_rdata.strand
  );
  assign rdata_below_x = (rdata_key < x_key);
  assign rdata_below_child = (rdata_key < child_key);

  // Heap positions
  assign parent = (hole_q - 1'b1) >> 1;
  assign left = {hole_q, 1'b1};
  assign right = left + 1'b1;
  assign has_left = (SizeW'(left) < size);
  assign has_right = (SizeW'(right) < size);
  assign child_idx = child_right_q ? IdxW'(right) : IdxW'(left);

  assign take_hit = (state_q == HeapIdle) && hit_waiting && !rec_pending_q && !job_stop_i;
  assign start_drain = (state_q == HeapIdle) && list_pending_q && !hit_waiting &&
      !rec_pending_q && !job_stop_i;

  // Walk control and RAM port
  always_comb begin
    state_d   = state_q;
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = hole_q;
    ram_wdata = x_q;
    hole_done = 1'b0;

    unique case (state_q)
      HeapIdle: begin
        if (take_hit) begin
          state_d = (size == SizeW'(TopK)) ? HeapRootRead : HeapUpRead;
        end else if (start_drain) begin
          state_d = HeapPopRoot;
        end
      end

      // Insert into a heap that is not full, from the first free position
      HeapUpRead: begin
        ram_req = 1'b1;
        if (hole_q == '0) begin
          ram_we  = 1'b1;
          state_d = HeapIdle;
        end else begin
          ram_addr = parent;
          state_d  = HeapUpCompare;
        end
      end
      HeapUpCompare: begin
        state_d = HeapUpMove;
      end
      HeapUpMove: begin
        ram_req = 1'b1;
        ram_we  = 1'b1;
        if (move_q) begin
          ram_wdata = child_q;
          state_d   = HeapUpRead;
        end else begin
          state_d = HeapIdle;
        end
      end

      // Full heap: a hit better than the root replaces it
      HeapRootRead: begin
        ram_req  = 1'b1;
        ram_addr = '0;
        state_d  = HeapRootCompare;
      end
      HeapRootCompare: begin
        state_d = rdata_below_x ? HeapDownLeft : HeapIdle;
      end

      // Walk down from the hole, two child reads per level
      HeapDownLeft: begin
        ram_req = 1'b1;
        if (has_left) begin
          ram_addr = IdxW'(left);
          state_d  = HeapDownRight;
        end else begin
          ram_we    = 1'b1;
          hole_done = 1'b1;
        end
      end
      HeapDownRight: begin
        if (has_right) begin
          ram_req  = 1'b1;
          ram_addr = IdxW'(right);
          state_d  = HeapDownPick;
        end else begin
          state_d = HeapDownMove;
        end
      end
      HeapDownPick: begin
        state_d = HeapDownMove;
      end
      HeapDownMove: begin
        ram_req = 1'b1;
        ram_we  = 1'b1;
        if (move_q) begin
          ram_wdata = child_q;
          state_d   = HeapDownLeft;
        end else begin
          hole_done = 1'b1;
        end
      end

      // List drain: emit the root, then move the last entry to the root. An
      // empty heap passes on to the next query's.
      HeapPopRoot: begin
        if (size == '0) begin
          if (query_q == last_query) begin
            state_d = HeapIdle;
          end
        end else begin
          ram_req  = 1'b1;
          ram_addr = '0;
          state_d  = HeapPopLast;
        end
      end
      HeapPopLast: begin
        ram_req  = 1'b1;
        ram_addr = IdxW'(size - 1'b1);
        state_d  = HeapPopLoad;
      end
      HeapPopLoad: begin
        state_d = HeapPopHold;
      end
      HeapPopHold: begin
        if (!rec_pending_q) begin
          state_d = (size == '0) ? HeapPopRoot : HeapDownLeft;
        end
      end

      default: state_d = HeapIdle;
    endcase

    if (hole_done) begin
      state_d = drain_q ? HeapPopRoot : HeapIdle;
    end
  end

  assign heap_addr = {query_q, ram_addr};

  uv_ram_1p #(
      .Width(EntryW),
      .Depth(MaxQueries * TopK)
  ) u_heap_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (heap_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata_raw)
  );

  assign ram_rdata = uv_result_t'(ram_rdata_raw);

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= HeapIdle;
      size_q         <= '0;
      query_q        <= '0;
      hole_q         <= '0;
      child_right_q  <= 1'b0;
      move_q         <= 1'b0;
      list_pending_q <= 1'b0;
      drain_q        <= 1'b0;
      rec_pending_q  <= 1'b0;
      rec_list_q     <= 1'b0;
      list_done_q    <= 1'b0;
      perf_hit_q     <= 1'b0;
    end else begin
      list_done_q <= 1'b0;
      perf_hit_q  <= take_hit;

      if (job_start_i || job_stop_i) begin
        // The record select stays put, so a burst the writer has begun
        // keeps its data while the writer finishes it
        state_q        <= HeapIdle;
        size_q         <= '0;
        list_pending_q <= 1'b0;
        drain_q        <= 1'b0;
        rec_pending_q  <= 1'b0;
      end else begin
        state_q <= state_d;

        if (size_write) begin
          size_q[size_query] <= size + size_step;
        end

        if (list_start_i) begin
          list_pending_q <= 1'b1;
        end

        if (rec_valid_o && rec_ready_i) begin
          rec_pending_q <= 1'b0;
        end

        unique case (state_q)
          HeapIdle: begin
            if (take_hit) begin
              rec_pending_q <= 1'b1;
              rec_list_q    <= 1'b0;
              query_q       <= hit_query;
              if (size != SizeW'(TopK)) begin
                hole_q <= IdxW'(size);
              end
            end else if (start_drain) begin
              list_pending_q <= 1'b0;
              drain_q        <= 1'b1;
              query_q        <= '0;
            end
          end
          HeapUpCompare: begin
            move_q <= !rdata_below_x;
          end
          HeapUpMove: begin
            if (move_q) begin
              hole_q <= parent;
            end
          end
          HeapRootCompare: begin
            hole_q <= '0;
          end
          HeapDownRight: begin
            move_q        <= rdata_below_x;
            child_right_q <= 1'b0;
          end
          HeapDownPick: begin
            if (rdata_below_child) begin
              move_q        <= rdata_below_x;
              child_right_q <= 1'b1;
            end
          end
          HeapDownMove: begin
            if (move_q) begin
              hole_q <= child_idx;
            end
          end
          HeapPopRoot: begin
            if (size == '0) begin
              if (query_q == last_query) begin
                drain_q     <= 1'b0;
                list_done_q <= 1'b1;
              end else begin
                query_q <= query_q + 1'b1;
              end
            end
          end
          HeapPopLast: begin
            rec_pending_q <= 1'b1;
            rec_list_q    <= 1'b1;
          end
          HeapPopHold: begin
            hole_q <= '0;
          end
          default: ;
        endcase
      end
    end
  end

  // Thresholds are data and go without a reset. The profile loader writes the
  // threshold of every query of a packed job before its pass, and an unpacked
  // job reads the descriptor's instead. Each query's threshold is loaded
  // through a clock gate of its own rather than an enable per bit.
  for (genvar q = 0; q < MaxQueries; q++) begin : g_threshold
    logic              threshold_clk;
    logic [ScoreW-1:0] value_q;

    uv_clock_gate u_threshold_gate (
        .clk_i    (clk_i),
        .en_i     (threshold_valid_i && (threshold_query_i == QueryIdxW'(q))),
        .test_en_i(1'b0),
        .clk_o    (threshold_clk)
    );

    always_ff @(posedge threshold_clk) begin
      value_q <= threshold_value_i;
    end

    assign thresholds[q] = value_q;
  end

  // Moving entry and the child being compared, each loaded through a clock
  // gate rather than an enable per bit
  logic x_load;
  logic child_load;
  logic x_clk;
  logic child_clk;

  assign x_load = take_hit || (state_q == HeapPopLoad);
  assign child_load = (state_q inside {HeapUpCompare, HeapDownRight, HeapPopLast}) ||
      ((state_q == HeapDownPick) && rdata_below_child);

  uv_clock_gate u_x_gate (
      .clk_i    (clk_i),
      .en_i     (x_load),
      .test_en_i(1'b0),
      .clk_o    (x_clk)
  );

  uv_clock_gate u_child_gate (
      .clk_i    (clk_i),
      .en_i     (child_load),
      .test_en_i(1'b0),
      .clk_o    (child_clk)
  );

  // Sequence headers are 16-byte aligned and the saturation flag follows
  // from the score, so neither the low address bits nor the flag are kept
  function automatic uv_result_t stored(uv_result_t entry);
    uv_result_t result;
    result = entry;
    result.seq_addr[BeatOffW-1:0] = '0;
    result.saturated = 1'b0;
    return result;
  endfunction

  always_ff @(posedge x_clk) begin
    x_q <= stored(take_hit ? hit_entry : ram_rdata);
  end

  always_ff @(posedge child_clk) begin
    child_q <= stored(ram_rdata);
  end

  // Hit and list records
  uv_result_t  rec_src;
  uv_hit_rec_t rec_fields;

  assign rec_src = rec_list_q ? child_q : x_q;

  always_comb begin
    rec_fields           = '0;
    rec_fields.rec_type  = rec_list_q ? REC_LIST : REC_HIT;
    rec_fields.query     = rec_src.query;
    rec_fields.strand    = rec_src.strand;
    rec_fields.saturated = (rec_src.score == ScoreMax);
    rec_fields.score     = rec_src.score;
    rec_fields.db_index  = rec_src.db_index;
    rec_fields.end_col   = rec_src.end_col;
    rec_fields.seq_len   = rec_src.seq_len;
    rec_fields.rank      = rec_list_q ? 8'(size) : '0;
    rec_fields.seq_addr  = rec_src.seq_addr;
    rec_fields.tag       = job_cfg_i.tag;
  end

  assign rec_valid_o = rec_pending_q;
  assign rec_o = uv_rec_t'(rec_fields);
  assign list_done_o = list_done_q;
  assign perf_hit_o = perf_hit_q;
  assign idle_o = (state_q == HeapIdle) && !rec_pending_q && !list_pending_q;

  logic unused;
  assign unused = ^{job_cfg_i, rec_src.saturated};

  logic walking;
  assign walking = state_q inside {HeapUpRead, HeapUpMove, HeapDownLeft, HeapDownMove};

  // Handshakes
  // Results may be withdrawn when a job stop begins
  `UV_ASSERT_HANDSHAKE_STOP(ResultHandshake, result_valid_i, result_ready_o, result_i, job_stop_i)
  `UV_ASSERT_HANDSHAKE_STOP(RecHandshake, rec_valid_o, rec_ready_i, rec_o, job_stop_i)

  // Heap bounds
  for (genvar q = 0; q < MaxQueries; q++) begin : g_heap_checks
    `UV_ASSERT(SizeBound, size_q[q] <= SizeW'(TopK))
    if (q > 0) begin : g_later
      `UV_ASSERT(OtherHeapsEmpty,
                 (state_q != HeapIdle) && (QueryIdxW'(q) > last_query) |-> (size_q[q] == '0))
    end
  end

  `UV_ASSERT(AccessInHeap, ram_req |-> (SizeW'(ram_addr) < size))
  `UV_ASSERT(HoleInHeap, walking |-> (SizeW'(hole_q) < size))
  `UV_ASSERT(HeapOfJob, (state_q != HeapIdle) |-> (query_q <= last_query))
  `UV_ASSERT(ResultOfJob, result_valid_i |-> (result_i.query <= last_query))

`ifndef SYNTHESIS
  // Every entry read back belongs to the heap it was read from, which shows
  // that each query's heap stays within its own 64 entries
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_req && !ram_we;
    end
  end

  `UV_ASSERT(HeapBase, read_q |-> (ram_rdata.query == query_q))
`endif
  `UV_ASSERT(UpWalkMoves, (state_q == HeapUpMove) && move_q |-> (hole_q != '0))
  `UV_ASSERT(ChildBelowHole, (state_q == HeapDownMove) && move_q |-> (child_idx > hole_q))
  `UV_ASSERT(HitAddrAligned, result_valid_i |-> result_i.seq_addr[BeatOffW-1:0] == '0)
  `UV_ASSERT(SaturatedAtMax, result_valid_i |-> result_i.saturated == (result_i.score == ScoreMax))
  `UV_ASSERT(ListStartOnce, list_start_i |-> !list_pending_q && !drain_q)
  `UV_ASSERT(DrainAfterInput, drain_q && !job_stop_i |-> !hit_waiting)

  `UV_ASSERT_KNOWN(ControlKnown, {result_ready_o, rec_valid_o, list_done_o, perf_hit_o, idle_o})

  `UV_COVER(HeapReplaced, (state_q == HeapRootCompare) && rdata_below_x)
  `UV_COVER(HeapDiscarded, (state_q == HeapRootCompare) && !rdata_below_x)
  `UV_COVER(LaterQueryHit, take_hit && (hit_query != '0))
  `UV_COVER(FullDrain, (state_q == HeapPopLast) && (size == SizeW'(TopK)))

endmodule
