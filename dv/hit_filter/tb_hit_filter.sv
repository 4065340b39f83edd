// Hit filter unit testbench, against a sorted reference of each query's hits
`include "uv_assert.svh"

module tb_hit_filter;
  import uv_pkg::*;

  localparam longint unsigned CycleLimit = 20_000_000;
  localparam logic [ScoreW-1:0] Saturated = '1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  // Filter ports
  uv_job_cfg_t                job_cfg;
  logic                       job_start;
  logic                       job_stop;
  logic                       result_valid;
  logic                       result_ready;
  uv_result_t                 result;
  logic                       threshold_valid;
  uv_query_idx_t              threshold_query;
  logic          [ScoreW-1:0] threshold_value;
  logic                       list_start;
  logic                       list_done;
  logic                       rec_valid;
  logic                       rec_ready;
  uv_rec_t                    rec;
  logic                       perf_hit;
  logic                       filter_idle;

  uv_hit_filter u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_cfg_i        (job_cfg),
      .job_start_i      (job_start),
      .job_stop_i       (job_stop),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_i         (result),
      .threshold_valid_i(threshold_valid),
      .threshold_query_i(threshold_query),
      .threshold_value_i(threshold_value),
      .list_start_i     (list_start),
      .list_done_o      (list_done),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_o            (rec),
      .perf_hit_o       (perf_hit),
      .idle_o           (filter_idle)
  );

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) begin
      $display("[%0d] FAIL: %s", cycle, msg);
    end
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endfunction

  // Job settings the reference uses
  logic        [ScoreW-1:0] thresholds    [MaxQueries];
  int unsigned              query_count;
  bit                       packed_job;

  // Traffic of the running job, sampled at every clock edge
  uv_result_t               offered       [         $];
  uv_result_t               accepted      [         $];
  uv_hit_rec_t              seen          [         $];
  int                       done_at;
  int unsigned              done_pulses;
  int unsigned              hit_pulses;
  int unsigned              gap_max;
  int unsigned              gap_left;
  int unsigned              ready_percent;
  int unsigned              offered_total;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!job_stop && result_valid && result_ready) begin
        accepted.push_back(result);
      end
      if (!job_stop && rec_valid && rec_ready) begin
        seen.push_back(uv_hit_rec_t'(rec));
      end
      if (list_done) begin
        done_pulses++;
        done_at = seen.size();
      end
      if (perf_hit) begin
        hit_pulses++;
      end
    end
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $fatal(1, "cycle limit reached");
    end
  end

  // Result driver: each result waits a random gap and is held until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      gap_left = 0;
    end else if (job_stop) begin
      result_valid <= 1'b0;
      offered.delete();
    end else begin
      if (result_valid && result_ready) begin
        result_valid <= 1'b0;
        gap_left = $urandom_range(0, gap_max);
      end
      if (!(result_valid && !result_ready) && offered.size() != 0) begin
        if (gap_left == 0) begin
          result_valid <= 1'b1;
          result <= offered.pop_front();
        end else begin
          gap_left--;
        end
      end
    end
  end

  // Threshold driver, pulses back to back or apart
  typedef struct {
    uv_query_idx_t     query;
    logic [ScoreW-1:0] value;
  } threshold_t;

  threshold_t threshold_pulses[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_valid <= 1'b0;
    end else begin
      threshold_valid <= 1'b0;
      if (threshold_pulses.size() != 0 && $urandom_range(0, 2) != 0) begin
        threshold_valid <= 1'b1;
        threshold_query <= threshold_pulses[0].query;
        threshold_value <= threshold_pulses[0].value;
        void'(threshold_pulses.pop_front());
      end
    end
  end

  // Record backpressure
  always @(posedge clk) begin
    rec_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Reference: a result is a hit when it reaches its query's threshold and is
  // above 0. The list order is higher score, lower database index, lower end
  // column, forward strand.
  function automatic logic [ScoreW-1:0] threshold_of(int unsigned query);
    return packed_job ? thresholds[query] : job_cfg.threshold;
  endfunction

  function automatic bit hit_of(uv_result_t entry);
    return entry.score != '0 && entry.score >= threshold_of(int'(entry.query));
  endfunction

  function automatic bit ranks_before(uv_result_t a, uv_result_t b);
    if (a.score != b.score) return a.score > b.score;
    if (a.db_index != b.db_index) return a.db_index < b.db_index;
    if (a.end_col != b.end_col) return a.end_col < b.end_col;
    return a.strand == STRAND_FWD && b.strand == STRAND_REV;
  endfunction

  function automatic uv_hit_rec_t record_of(uv_result_t entry, uv_rec_type_e kind,
                                            int unsigned rank);
    uv_hit_rec_t value = '0;
    value.rec_type = kind;
    value.strand = entry.strand;
    value.saturated = (entry.score == Saturated);
    value.query = entry.query;
    value.score = entry.score;
    value.db_index = entry.db_index;
    value.end_col = entry.end_col;
    value.seq_len = entry.seq_len;
    value.rank = 8'(rank);
    value.seq_addr = entry.seq_addr;
    value.tag = job_cfg.tag;
    return value;
  endfunction

  // Expected records: every hit in the order taken, then each query's list
  // from its worst entry to its best
  function automatic void expected_records(output uv_hit_rec_t records[$],
                                           output int unsigned hits);
    records.delete();
    hits = 0;
    foreach (accepted[k]) begin
      if (hit_of(accepted[k])) begin
        records.push_back(record_of(accepted[k], REC_HIT, 0));
        hits++;
      end
    end
    for (int unsigned q = 0; q < query_count; q++) begin
      uv_result_t list[$];
      foreach (accepted[k]) begin
        if (accepted[k].query == uv_query_idx_t'(q) && hit_of(accepted[k])) begin
          int unsigned at = 0;
          while (at < list.size() && ranks_before(list[at], accepted[k])) at++;
          list.insert(at, accepted[k]);
        end
      end
      while (list.size() > TopK) void'(list.pop_back());
      for (int rank = list.size() - 1; rank >= 0; rank--) begin
        records.push_back(record_of(list[rank], REC_LIST, rank));
      end
    end
  endfunction

  function automatic string describe(uv_hit_rec_t value);
    return $sformatf(
        "type %h query %0d score %0d index %0d end %0d strand %0d rank %0d",
        value.rec_type,
        value.query,
        value.score,
        value.db_index,
        value.end_col,
        value.strand,
        value.rank
    );
  endfunction

  // Results of one job. Every sequence gives one or both strands for each
  // query, with scores in a narrow range so that ties are common. A reverse
  // strand often repeats its forward score and end column, and the order
  // within a window of results is shuffled as the collector mixes queries.
  function automatic void make_results(int unsigned sequences, int unsigned score_max,
                                       int unsigned col_max, output uv_result_t results[$]);
    logic [DbIndexW-1:0] db_index = DbIndexW'($urandom_range(0, 1000));
    results.delete();
    for (int unsigned s = 0; s < sequences; s++) begin
      int unsigned strands = $urandom_range(1, 3);
      logic [SeqLenW-1:0] seq_len = SeqLenW'($urandom_range(1, 65535));
      logic [AddrW-1:0] seq_addr = AddrW'({$urandom, $urandom}) & ~AddrW'(BeatBytes - 1);
      db_index += DbIndexW'($urandom_range(1, 3));
      for (int unsigned q = 0; q < query_count; q++) begin
        uv_result_t forward = '0;
        forward.query = uv_query_idx_t'(q);
        forward.db_index = db_index;
        forward.seq_len = seq_len;
        forward.seq_addr = seq_addr;
        forward.score = ($urandom_range(0, 40) == 0) ? Saturated :
            ScoreW'($urandom_range(0, score_max));
        forward.end_col = ColW'($urandom_range(1, col_max));
        for (int unsigned strand = 0; strand < 2; strand++) begin
          uv_result_t entry = forward;
          if (!strands[strand]) continue;
          entry.strand = (strand != 0) ? STRAND_REV : STRAND_FWD;
          if (strand != 0 && $urandom_range(0, 2) != 0) begin
            entry.score = ScoreW'($urandom_range(0, score_max));
            if ($urandom_range(0, 1) != 0) entry.end_col = ColW'($urandom_range(1, col_max));
          end
          entry.saturated = (entry.score == Saturated);
          results.push_back(entry);
        end
      end
    end
    for (int k = 0; k + 1 < results.size(); k++) begin
      int unsigned other = $urandom_range(k, k + 12 < results.size() ? k + 12 : results.size() - 1);
      uv_result_t keep = results[k];
      results[k] = results[other];
      results[other] = keep;
    end
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Job start as the command processor gives it, then the thresholds as the
  // profile loader hands them over, in random order. An unpacked job gets
  // stray thresholds that it must ignore.
  task automatic start_job(bit packed_mode, int unsigned queries, int unsigned threshold_max);
    int unsigned order[$];
    wait (filter_idle);
    @(posedge clk);
    packed_job  = packed_mode;
    query_count = queries;
    job_cfg <= '0;
    job_cfg.query_packed <= packed_mode;
    job_cfg.query_count <= PackedCountW'(packed_mode ? queries : 1);
    job_cfg.threshold <= ScoreW'($urandom_range(0, threshold_max));
    job_cfg.tag <= $urandom;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    accepted.delete();
    seen.delete();
    done_pulses = 0;
    done_at = -1;
    hit_pulses = 0;
    for (int unsigned q = 0; q < (packed_mode ? queries : MaxQueries); q++) order.push_back(q);
    order.shuffle();
    foreach (order[k]) begin
      logic [ScoreW-1:0] value = ScoreW'($urandom_range(0, threshold_max));
      if ($urandom_range(0, 9) == 0) value = Saturated;
      if ($urandom_range(0, 9) == 0) value = '0;
      if (packed_mode) thresholds[order[k]] = value;
      threshold_pulses.push_back('{query: uv_query_idx_t'(order[k]), value: value});
    end
    while (threshold_pulses.size() != 0) @(posedge clk);
    wait_cycles(1);
  endtask

  // All results in, then the list drain, which ends with list_done
  task automatic finish_job(string name, int unsigned start_errors);
    uv_hit_rec_t expected[$];
    int unsigned hits;
    while (accepted.size() < offered_total) @(posedge clk);
    wait_cycles($urandom_range(0, 6));
    list_start <= 1'b1;
    @(posedge clk);
    list_start <= 1'b0;
    while (done_pulses == 0) @(posedge clk);
    wait_cycles(8);

    expected_records(expected, hits);
    check(seen.size() == expected.size(), $sformatf(
          "%s: %0d records, the reference has %0d", name, seen.size(), expected.size()));
    for (int k = 0; k < seen.size() && k < expected.size(); k++) begin
      check(seen[k] == expected[k], $sformatf(
            "%s: record %0d is %s, the reference has %s",
            name,
            k,
            describe(
                seen[k]
            ),
            describe(
                expected[k]
            )
            ));
    end
    check(done_pulses == 1 && done_at == expected.size(), $sformatf(
          "%s: %0d list_done pulses, after record %0d of %0d",
          name,
          done_pulses,
          done_at,
          expected.size()
          ));
    check(hit_pulses == hits, $sformatf("%s: %0d hit events for %0d hits", name, hit_pulses, hits));
    check(filter_idle, $sformatf("%s: not idle after list_done", name));

    if (errors == start_errors) begin
      passed++;
      $display("%s: pass (%0d queries, %0d results, %0d hits, %0d list records)", name,
               query_count, accepted.size(), hits, expected.size() - hits);
    end else begin
      failed++;
      $display("%s: FAIL (%0d errors)", name, errors - start_errors);
    end
  endtask

  task automatic run_job(string name, bit packed_mode, int unsigned queries, int unsigned sequences,
                         int unsigned threshold_max, int unsigned score_max, int unsigned col_max);
    int unsigned start = errors;
    uv_result_t results[$];
    start_job(packed_mode, queries, threshold_max);
    make_results(sequences, score_max, col_max, results);
    offered_total = results.size();
    foreach (results[k]) offered.push_back(results[k]);
    finish_job(name, start);
  endtask

  // A job stopped partway leaves nothing behind for the next one
  task automatic run_stopped(string name, int unsigned queries);
    uv_result_t results[$];
    start_job(1'b1, queries, 20);
    make_results(200, 40, 6, results);
    foreach (results[k]) offered.push_back(results[k]);
    wait_cycles($urandom_range(50, 2000));
    job_stop <= 1'b1;
    wait_cycles($urandom_range(1, 4));
    job_stop <= 1'b0;
    wait_cycles(2);
    check(filter_idle, $sformatf("%s: not idle after the stop", name));
    $display("%s: stopped after %0d results", name, accepted.size());
  endtask

  initial begin
    job_cfg = '0;
    job_start = 1'b0;
    job_stop = 1'b0;
    result = '0;
    threshold_query = '0;
    threshold_value = '0;
    list_start = 1'b0;
    rec_ready = 1'b1;
    ready_percent = 100;
    gap_max = 0;
    foreach (thresholds[q]) thresholds[q] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Directed jobs: one query, eight queries past 64 hits each, one query
    // alone, and high thresholds that leave some queries without hits
    run_job("unpacked", 1'b0, 1, 300, 10, 60, 8);
    ready_percent = 60;
    run_job("packed_eight_full", 1'b1, 8, 150, 8, 50, 4);
    run_job("packed_one", 1'b1, 1, 200, 8, 50, 4);
    gap_max = 3;
    run_job("packed_sparse", 1'b1, 5, 40, 200, 30, 4);
    run_stopped("stopped", 8);
    run_job("after_stop", 1'b1, 3, 120, 10, 40, 4);

    // Random jobs
    for (int j = 0; j < 40; j++) begin
      automatic bit packed_mode = $urandom_range(0, 3) != 0;
      automatic int unsigned queries = packed_mode ? $urandom_range(1, MaxQueries) : 1;
      ready_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(20, 100);
      gap_max = $urandom_range(0, 4);
      if ($urandom_range(0, 9) == 0) begin
        run_stopped($sformatf("random_%0d_stopped", j), queries);
      end
      run_job($sformatf("random_%0d", j), packed_mode, queries, $urandom_range(0, 260),
              $urandom_range(0, 40), $urandom_range(1, 60), $urandom_range(1, 6));
    end

    $display("hit_filter: %0d passed, %0d failed, %0d checks", passed, failed, checks);
    if (failed != 0 || errors != 0) begin
      $fatal(1, "hit_filter: %0d failed", failed);
    end
    $finish;
  end

endmodule
