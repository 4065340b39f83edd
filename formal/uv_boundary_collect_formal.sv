// Formal harness of the packed pass collector and the side store counts
module uv_boundary_collect_formal
  import uv_pkg::*;
#(
    parameter  int unsigned Taps        = 3,
    parameter  int unsigned Depth       = 4,
    parameter  int unsigned ResultDepth = 4,
    parameter  bit          CheckWait   = 1'b1,
    localparam int unsigned SeqW        = $clog2(Depth) + 2,
    localparam int unsigned PtrW        = $clog2(Depth),
    localparam int unsigned FifoCountW  = $clog2(ResultDepth + 1),
    localparam int unsigned TapIdxW     = $clog2(Taps),
    localparam int unsigned TapDepth    = 3,
    localparam int unsigned TapCountW   = $clog2(TapDepth + 1)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            job_stop_i,
    input logic            push_i,
    input logic            push_stream_i,
    input logic            advance_i,
    input logic [Taps-1:0] finish_i,
    input logic [Taps-1:0] finish_stream_i,
    input logic            result_ready_i
);

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Expected payload of the result of tap g for sequence k
  function automatic logic [ScoreW-1:0] score_of(int unsigned g, logic [SeqW-1:0] k);
    return ScoreW'({TapIdxW'(g), k});
  endfunction

  function automatic logic [ColW-1:0] col_of(int unsigned g, logic [SeqW-1:0] k);
    return ColW'({k, TapIdxW'(g)}) + ColW'(1);
  endfunction

  // Streamer: sequence k of stream s gets db_index k
  logic          [1:0]           store_full;
  logic          [1:0]           store_empty;
  logic          [1:0]           retire;
  logic                          push;
  uv_bnd_entry_t                 push_data;
  logic          [1:0][SeqW-1:0] pushed_q;
  logic          [1:0][SeqW-1:0] retired_q;

  assign push = push_i && !store_full[push_stream_i] && !job_stop_i;
  assign push_data = '{
          db_index: DbIndexW'(pushed_q[push_stream_i]),
          strand: uv_strand_e'(push_stream_i),
          seq_len: '0,
          seq_addr: '0,
          spill_off: '0
      };

  // Array advance, decided a cycle ahead with the taps' room. A tap has room
  // while its FIFO holds at most TapDepth - 2 entries, from its count alone.
  logic                                               advance_q;
  logic           [Taps-1:0]                          tap_push;
  logic           [Taps-1:0]                          tap_pop;
  logic           [Taps-1:0]                          tap_valid;
  logic           [Taps-1:0]                          tap_ready;
  uv_tap_result_t [Taps-1:0]                          tap;
  logic           [Taps-1:0][TapCountW-1:0]           tap_count_q;
  logic           [Taps-1:0][ TapDepth-1:0][  SeqW:0] tap_entry_q;
  logic           [Taps-1:0][          1:0][SeqW-1:0] produced_q;
  logic           [Taps-1:0][          1:0][SeqW-1:0] taken_q;
  logic           [Taps-1:0][          1:0][SeqW-1:0] delivered_q;
  logic                                               room;

  always_comb begin
    room = 1'b1;
    for (int g = 0; g < Taps; g++) begin
      if (tap_count_q[g] > TapCountW'(TapDepth - 2)) begin
        room = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= advance_i && room && !job_stop_i;
    end
  end

  // Exit taps. A tap ends a sequence of a stream on an advance, in order, and
  // only one that the store holds and the tap has not ended yet.
  for (genvar g = 0; g < Taps; g++) begin : gen_tap
    logic            stream;
    logic [SeqW-1:0] head_seq;
    logic            head_stream;

    assign stream = finish_stream_i[g];
    assign tap_push[g] = advance_q && finish_i[g] && !job_stop_i &&
        (produced_q[g][stream] != pushed_q[stream]);
    assign tap_valid[g] = (tap_count_q[g] != '0);
    assign tap_pop[g] = tap_valid[g] && tap_ready[g];
    assign {head_stream, head_seq} = tap_entry_q[g][0];
    assign tap[g] = '{
            query: uv_query_idx_t'(g),
            stream: head_stream,
            seq_pos: SeqPosW'(head_seq[PtrW-1:0]),
            score: score_of(g, head_seq),
            end_col: col_of(g, head_seq)
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tap_count_q[g] <= '0;
        produced_q[g]  <= '0;
        taken_q[g]     <= '0;
      end else if (job_stop_i) begin
        tap_count_q[g] <= '0;
        produced_q[g]  <= '0;
        taken_q[g]     <= '0;
      end else begin
        tap_count_q[g] <= tap_count_q[g] + TapCountW'(tap_push[g]) - TapCountW'(tap_pop[g]);
        if (tap_push[g]) begin
          produced_q[g][stream] <= produced_q[g][stream] + 1'b1;
        end
        if (tap_pop[g]) begin
          taken_q[g][head_stream] <= taken_q[g][head_stream] + 1'b1;
        end
      end
    end

    // Entries shift towards the head on a pop, and a push lands behind the
    // last entry that stays
    always_ff @(posedge clk_i) begin
      if (tap_pop[g]) begin
        for (int e = 0; e < TapDepth - 1; e++) begin
          tap_entry_q[g][e] <= tap_entry_q[g][e+1];
        end
      end
      if (tap_push[g]) begin
        tap_entry_q[g][tap_count_q[g]-TapCountW'(tap_pop[g])] <= {stream, produced_q[g][stream]};
      end
    end
  end

  // Design under proof
  logic                           collect;
  logic                           collect_stream;
  logic          [   SeqPosW-1:0] collect_pos;
  uv_query_idx_t                  collect_query;
  uv_bnd_entry_t                  entry;
  logic                           result_push;
  uv_result_t                     result;
  logic                           busy;
  logic          [FifoCountW-1:0] result_count_q;

  uv_boundary_store #(
      .Width  ($bits(uv_bnd_entry_t)),
      .Depth  (Depth),
      .Counted(1'b1),
      .OwedW  (PackedCountW)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (job_stop_i),
      .push_i          (push),
      .push_stream_i   (push_stream_i),
      .push_data_i     (push_data),
      .read_i          (1'b0),
      .read_stream_i   (1'b0),
      .pop_i           (2'b00),
      .head_o          (entry),
      .full_o          (store_full),
      .empty_o         (store_empty),
      .pop_o           (retire),
      .count_on_i      (1'b1),
      .owed_i          (PackedCountW'(Taps)),
      .collect_i       (collect),
      .collect_stream_i(collect_stream),
      .collect_pos_i   (collect_pos[PtrW-1:0]),
      .collect_query_i (collect_query)
  );

  uv_boundary_collect #(
      .Taps       (Taps),
      .ResultDepth(ResultDepth)
  ) u_collect (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_stop_i      (job_stop_i),
      .tap_valid_i     (tap_valid),
      .tap_ready_o     (tap_ready),
      .tap_i           (tap),
      .collect_o       (collect),
      .collect_stream_o(collect_stream),
      .collect_pos_o   (collect_pos),
      .collect_query_o (collect_query),
      .entry_i         (entry),
      .fifo_count_i    (result_count_q),
      .push_o          (result_push),
      .result_o        (result),
      .busy_o          (busy)
  );

  // Result FIFO fill and the streamer's counts
  logic result_pop;

  assign result_pop = result_ready_i && (result_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_count_q <= '0;
      pushed_q <= '0;
      retired_q <= '0;
    end else if (job_stop_i) begin
      result_count_q <= '0;
      pushed_q <= '0;
      retired_q <= '0;
    end else begin
      result_count_q <= result_count_q + FifoCountW'(result_push) - FifoCountW'(result_pop);
      if (push) begin
        pushed_q[push_stream_i] <= pushed_q[push_stream_i] + 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        if (retire[s]) begin
          retired_q[s] <= retired_q[s] + 1'b1;
        end
      end
    end
  end

  // Results delivered per tap and stream, and how long a tap waits while the
  // FIFO has room for the whole pipeline
  logic [Taps-1:0][1:0] wait_q;
  logic                 roomy;

  assign roomy = 32'(result_count_q) + 1 < ResultDepth;

  for (genvar g = 0; g < Taps; g++) begin : gen_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delivered_q[g] <= '0;
        wait_q[g] <= '0;
      end else if (job_stop_i) begin
        delivered_q[g] <= '0;
        wait_q[g] <= '0;
      end else begin
        if (result_push && result.query == uv_query_idx_t'(g)) begin
          delivered_q[g][result.strand] <= delivered_q[g][result.strand] + 1'b1;
        end
        if (!tap_valid[g] || tap_ready[g]) begin
          wait_q[g] <= '0;
        end else if (roomy) begin
          wait_q[g] <= wait_q[g] + 1'b1;
        end
      end
    end
  end

  // Some tap still owes the oldest entry of each stream
  logic [1:0] owing;

  always_comb begin
    owing = '0;
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < Taps; g++) begin
        if (taken_q[g][s] == retired_q[s]) begin
          owing[s] = 1'b1;
        end
      end
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q && !job_stop_i) begin
      // No FIFO overflows
      assert (!result_push || result_count_q < FifoCountW'(ResultDepth));
      for (int g = 0; g < Taps; g++) begin
        assert (!tap_push[g] || tap_count_q[g] < TapCountW'(TapDepth));
        if (CheckWait) begin
          assert (wait_q[g] < 2'(Taps));
        end
      end

      // Each result is the next one of its tap and stream, with its own entry
      if (result_push) begin
        assert (32'(result.query) < Taps);
        for (int g = 0; g < Taps; g++) begin
          if (result.query == uv_query_idx_t'(g)) begin
            assert (result.db_index[SeqW-1:0] == delivered_q[g][result.strand]);
            assert (result.score == score_of(g, delivered_q[g][result.strand]));
            assert (result.end_col == col_of(g, delivered_q[g][result.strand]));
            assert (delivered_q[g][result.strand] != produced_q[g][result.strand]);
          end
        end
        assert (result.saturated == (result.score == ScoreMax));
      end

      for (int s = 0; s < 2; s++) begin
        // Store fill matches the sequences pushed and retired
        assert (store_empty[s] == (pushed_q[s] == retired_q[s]));
        assert (store_full[s] == (SeqW'(pushed_q[s] - retired_q[s]) == SeqW'(Depth)));

        // An entry retires once every tap's result for it has been taken
        if (retire[s]) begin
          for (int g = 0; g < Taps; g++) begin
            assert (taken_q[g][s] != retired_q[s]);
          end
        end

        // and no later than that, once the pipeline is empty
        if (!busy && pushed_q[s] != retired_q[s]) begin
          assert (owing[s]);
        end
      end

      cover (retire[0] && store_full[1] && tap_count_q[0] == TapCountW'(TapDepth) &&
             result_count_q == FifoCountW'(ResultDepth - 1));
      cover (retire[1] && retired_q[1] == SeqW'(Depth + 1));
    end
  end

  // Invariants that make the proof inductive. They tie the store, the RAM,
  // the tap FIFOs and the collector's pipeline to the counts above.
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic                                    last_valid;
  logic                                    last_stream;
  uv_query_idx_t                           last_query;
  logic          [SeqW-1:0]                last_seq;
  logic          [Taps-1:0][1:0][SeqW-1:0] counted;

  assign last_valid  = u_collect.push_q;
  assign last_query  = u_collect.push_query_q;
  assign last_stream = entry.strand;

  // Results the store has counted, a cycle behind the takes
  always_comb begin
    last_seq = '0;
    for (int g = 0; g < Taps; g++) begin
      if (last_query == uv_query_idx_t'(g)) begin
        last_seq = delivered_q[g][last_stream];
      end
    end
    for (int g = 0; g < Taps; g++) begin
      for (int t = 0; t < 2; t++) begin
        counted[g][t] = taken_q[g][t] - SeqW'(u_store.g_owed.report_q &&
            u_store.g_owed.report_query_q == 3'(g) && u_store.g_owed.report_stream_q == 1'(t));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q && !job_stop_i) begin
      assert (32'(result_count_q) + 32'(last_valid) <= ResultDepth);

      // The pipeline stage holds the next result of its tap and stream, and
      // the store counts it
      assert (u_store.g_owed.report_q == last_valid);
      if (last_valid) begin
        assert (u_store.g_owed.report_query_q == last_query);
        assert (u_store.g_owed.report_stream_q == last_stream);
        assert (u_store.g_owed.report_pos_q == last_seq[PtrW-1:0]);
        assert (32'(last_query) < Taps);
        assert (entry.db_index[SeqW-1:0] == last_seq);
        assert (u_collect.push_score_q == score_of(32'(last_query), last_seq));
        assert (u_collect.push_col_q == col_of(32'(last_query), last_seq));
      end

      for (int s = 0; s < 2; s++) begin
        // Store pointers follow the counts
        assert (SeqW'(pushed_q[s] - retired_q[s]) <= SeqW'(Depth));
        assert (u_store.count_q[s] == CountW'(SeqW'(pushed_q[s] - retired_q[s])));
        assert (u_store.wr_ptr_q[s] == pushed_q[s][PtrW-1:0]);
        assert (u_store.rd_ptr_q[s] == retired_q[s][PtrW:0]);

        // Some tap has not been counted for the oldest entry yet
        if (pushed_q[s] != retired_q[s]) begin
          logic behind;

          behind = 1'b0;
          for (int g = 0; g < Taps; g++) begin
            if (counted[g][s] == retired_q[s]) begin
              behind = 1'b1;
            end
          end
          assert (behind);
        end

        // Occupied entries hold their sequence
        for (int e = 0; e < Depth; e++) begin
          logic [PtrW-1:0] offset;
          logic [SeqW-1:0] seq;
          uv_bnd_entry_t word;

          offset = PtrW'(e) - u_store.rd_ptr_q[s][PtrW-1:0];
          seq = retired_q[s] + SeqW'(offset);
          word = u_store.u_ram.g_model.mem_q[{1'(s), PtrW'(e)}];
          if (CountW'(offset) < u_store.count_q[s]) begin
            assert (word.db_index[SeqW-1:0] == seq);
            assert (word.strand == uv_strand_e'(s));
          end
        end

        for (int g = 0; g < Taps; g++) begin
          // Each tap's next position in the store is the count of its results
          // counted
          assert (u_store.g_owed.next_q[s][g] == counted[g][s][PtrW:0]);

          // Counts stay in order: retired, counted, taken, produced, pushed
          assert (SeqW'(counted[g][s] - retired_q[s]) <= SeqW'(taken_q[g][s] - retired_q[s]));
          assert (SeqW'(taken_q[g][s] - retired_q[s]) <= SeqW'(produced_q[g][s] - retired_q[s]));
          assert (SeqW'(produced_q[g][s] - retired_q[s]) <= SeqW'(pushed_q[s] - retired_q[s]));
          assert (taken_q[g][s] - delivered_q[g][s] ==
                  SeqW'(last_valid && last_query == uv_query_idx_t'(g) && last_stream == 1'(s)));
        end
      end

      // Tap FIFOs hold each tap's next results in order. An advance in flight
      // was decided with at most TapDepth - 2 entries, and a push since.
      for (int g = 0; g < Taps; g++) begin
        assert (tap_count_q[g] <= TapCountW'(TapDepth));
        if (advance_q) begin
          assert (tap_count_q[g] <= TapCountW'(TapDepth - 1));
        end
        for (int s = 0; s < 2; s++) begin
          int unsigned held;

          held = 0;
          for (int e = 0; e < TapDepth; e++) begin
            logic            entry_stream;
            logic [SeqW-1:0] entry_seq;

            {entry_stream, entry_seq} = tap_entry_q[g][e];
            if (TapCountW'(e) < tap_count_q[g] && entry_stream == 1'(s)) begin
              assert (entry_seq == taken_q[g][s] + SeqW'(held));
              held++;
            end
          end
          assert (32'(SeqW'(produced_q[g][s] - taken_q[g][s])) == held);
        end
      end
    end
  end

endmodule
