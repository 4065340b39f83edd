// Alignment array testbench
module tb_array;
  import uv_pkg::*;

  parameter bit Nucleotide = 1'b0;

  localparam uv_build_e Build = Nucleotide ? BUILD_NUCLEOTIDE : BUILD_PROTEIN;
  localparam int unsigned Pes = build_pes(Build);
  localparam int unsigned Latency = array_latency(Pes);
  localparam int unsigned RowBits = row_bits(Build);
  localparam string Name = Nucleotide ? "array_nucleotide" : "array_protein";
  localparam int unsigned CycleLimit = 1_000_000;
  localparam int unsigned QueryPes = Pes / QueryGroups;

  `include "array_model.svh"

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Boundary-side registers driving the array
  logic                                       advance_q = 1'b0;
  logic                                       row_shift_q = 1'b0;
  uv_slot_in_t                                slot_q;
  logic           [    RowBits-1:0]           row_q;
  logic           [       GapW-1:0]           gap_open_q;
  logic           [       GapW-1:0]           gap_ext_q;
  logic           [       SubW-1:0]           match_q;
  logic           [       SubW-1:0]           mismatch_q;
  logic           [       SubW-1:0]           n_score_q;
  uv_slot_out_t                               slot_out;

  // Packed pass: group bits, taps and the collector side
  uv_group_cfg_t  [QueryGroups-1:0]           group_cfg_q = '0;
  logic                                       tap_on_q = 1'b0;
  logic                                       tap_stream_q = 1'b0;
  logic           [QueryGroups-1:0]           tap_ready_q = '1;
  logic           [QueryGroups-1:0]           tap_valid;
  uv_tap_result_t [QueryGroups-1:0]           tap_out;
  logic                                       tap_room;

  // Traceback side of the selects
  logic                                       tb_sel_q = 1'b0;
  logic           [      TbPes-1:0][ResW-1:0] tb_sel_code_q;
  logic           [      TbPes-1:0][SubW-1:0] tb_sub;
  bit                                         tb_check = 1'b0;
  int unsigned                                tb_looks = 0;
  int unsigned                                tb_looks_active = 0;

  uv_array #(
      .Build(Build)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .advance_i    (advance_q),
      .slot_i       (slot_q),
      .slot_o       (slot_out),
      .row_shift_i  (row_shift_q),
      .row_i        (row_q),
      .gap_open_i   (gap_open_q),
      .gap_ext_i    (gap_ext_q),
      .match_i      (match_q),
      .mismatch_i   (mismatch_q),
      .n_score_i    (n_score_q),
      .tb_sel_i     (tb_sel_q),
      .tb_sel_code_i(tb_sel_code_q),
      .tb_sub_o     (tb_sub),
      .group_cfg_i  (group_cfg_q),
      .tap_on_i     (tap_on_q),
      .tap_stream_i (tap_stream_q),
      .tap_valid_o  (tap_valid),
      .tap_ready_i  (tap_ready_q),
      .tap_o        (tap_out),
      .tap_room_o   (tap_room)
  );

  // Expected output of every advance, oldest first
  typedef struct {
    bit valid;
    bit first;
    bit check_hf;
    int h;
    int f;
    int col_max;
  } expect_t;

  expect_t     expected             [$];
  int unsigned advances_issued = 0;
  int unsigned advances_checked = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycles = 0;
  string       scenario = "reset";

  // Scenario knobs
  int unsigned len_min              [2];
  int unsigned len_max              [2];
  int unsigned budget               [2];
  int unsigned idle_percent;
  int unsigned idle_max;
  int unsigned stall_percent;
  int unsigned alpha;
  int unsigned n_percent;
  int unsigned motif_len;
  bit          strip_top;
  bit          last_row_active;

  // Coverage counts, per scenario
  int unsigned odd_stalls;
  int unsigned even_stalls;
  int unsigned idle_slots;
  int unsigned sequences;
  int unsigned single_sequences;
  int unsigned max_col_max;

  array_model  strip_model;
  array_model  upper_model;

  // Packed pass: one model per query, run alone, and the results each tap
  // owes per stream, oldest first
  typedef struct {
    int query;
    int seq_pos;
    int score;
    int end_col;
  } tap_expect_t;

  bit          packed_pass = 1'b0;
  int unsigned query_count;
  int unsigned query_len                [ MaxQueries];
  int unsigned query_group              [ MaxQueries];
  int unsigned query_tap                [ MaxQueries];
  array_model  query_model              [ MaxQueries];
  bit          packed_last_active;
  int          track_cols               [ MaxQueries] [2];
  int          track_best               [ MaxQueries] [2];
  int          track_end                [ MaxQueries] [2];
  bit          track_last_row           [ MaxQueries] [2];
  int unsigned seq_started              [          2];
  int unsigned seq_index                [          2];
  tap_expect_t tap_expected             [QueryGroups] [2] [$];
  int unsigned copy_percent;
  int unsigned ready_percent;
  int unsigned collector_stall_rate;
  int unsigned collector_stall_left = 0;

  // Tap counts, per scenario
  int unsigned tap_results;
  int unsigned tap_results_of           [QueryGroups];
  int unsigned room_low_cycles;
  int unsigned room_waits;
  int unsigned last_row_bests;
  int unsigned top_results;

  // Stream state
  int          seq_codes                [          2] [$];
  int unsigned seq_pos                  [          2];
  int unsigned idle_left                [          2];
  int unsigned stall_left;
  int          motif                    [          $];

  function automatic int signed_score(logic [SubW-1:0] bits);
    return bits[SubW-1] ? int'(bits) - (1 << SubW) : int'(bits);
  endfunction

  function automatic int random_code();
    if (motif_len != 0) return motif[$urandom_range(0, motif_len-1)];
    if (Nucleotide) return ($urandom_range(0, 99) < n_percent) ? 4 : $urandom_range(0, 3);
    return $urandom_range(0, alpha - 1);
  endfunction

  // Output checker, sampled half a cycle before the advancing edge
  always @(negedge clk) begin
    if (rst_n && advance_q) begin
      if (advances_checked >= Latency) begin
        expect_t exp;
        bit ok;
        exp = expected.pop_front();
        ok  = (slot_out.valid == exp.valid) && (slot_out.first == exp.first);
        if (exp.valid) begin
          ok &= (int'(slot_out.col_max) == exp.col_max);
          if (exp.check_hf) begin
            ok &= (int'(slot_out.h) == exp.h) && (int'(slot_out.f) == exp.f);
          end
        end
        if (ok) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 20) begin
            $display("%s: %s advance %0d: got valid %0b first %0b h %0d f %0d col_max %0d, ", Name,
                     scenario, advances_checked, slot_out.valid, slot_out.first, slot_out.h,
                     slot_out.f, slot_out.col_max,
                     "expected valid %0b first %0b h %0d f %0d col_max %0d (h/f checked %0b)",
                     exp.valid, exp.first, exp.h, exp.f, exp.col_max, exp.check_hf);
          end
        end
      end else begin
        if (slot_out.valid !== 1'b0) begin
          failed++;
          $display("%s: valid slot out of an empty array at advance %0d", Name, advances_checked);
        end else begin
          passed++;
        end
      end
      advances_checked++;
    end
  end

  // Traceback scores, checked in every cycle with the selects held by the
  // traceback. Only protein elements 0 to 31 answer, and an inactive row or
  // the nucleotide build gives 0.
  always @(negedge clk) begin
    if (rst_n && tb_check) begin
      for (int e = 0; e < TbPes; e++) begin
        int expected_sub;
        int index;
        expected_sub = 0;
        index = e * 32 + int'(tb_sel_code_q[e]);
        if (!Nucleotide && strip_model.active[e]) begin
          expected_sub = strip_model.matrix[index];
          tb_looks_active++;
        end
        tb_looks++;
        if (signed_score(tb_sub[e]) == expected_sub) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 20) begin
            $display("%s: %s traceback select of element %0d code %0d: got %0d, expected %0d",
                     Name, scenario, e, tb_sel_code_q[e], signed_score(tb_sub[e]), expected_sub);
          end
        end
      end
    end
  end

  // Tap results against the models, checked on the cycle they are taken.
  // The taps are quiet while they are off. Their room follows the FIFO count,
  // so it may stay low in the first cycle off and never holds the array after.
  bit tap_off_before = 1'b1;

  always @(negedge clk) begin
    if (rst_n) begin
      if (!tap_on_q && (tap_valid != '0 || (tap_off_before && !tap_room))) begin
        failed++;
        $display("%s: %s taps off but valid %b room %b", Name, scenario, tap_valid, tap_room);
      end
      tap_off_before = !tap_on_q;
      if (tap_on_q && !tap_room) room_low_cycles++;
      for (int g = 0; g < QueryGroups; g++) begin
        if (tap_valid[g] && tap_ready_q[g]) check_tap(g, tap_out[g]);
      end
    end
  end

  task automatic check_tap(int g, uv_tap_result_t result);
    tap_expect_t exp;
    int stream = int'(result.stream);
    if (tap_expected[g][stream].size() == 0) begin
      failed++;
      $display("%s: %s tap %0d gave query %0d stream %0d seq_pos %0d score %0d end_col %0d, ",
               Name, scenario, g, result.query, result.stream, result.seq_pos, result.score,
               result.end_col, "none expected");
      return;
    end
    exp = tap_expected[g][stream].pop_front();
    tap_results++;
    tap_results_of[g]++;
    if (int'(result.query) == exp.query && int'(result.seq_pos) == exp.seq_pos
        && int'(result.score) == exp.score && int'(result.end_col) == exp.end_col) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("%s: %s tap %0d stream %0d: got query %0d seq_pos %0d score %0d end_col %0d, ",
                 Name, scenario, g, stream, result.query, result.seq_pos, result.score,
                 result.end_col, "expected query %0d seq_pos %0d score %0d end_col %0d", exp.query,
                 exp.seq_pos, exp.score, exp.end_col);
      end
    end
  endtask

  // Collector: random ready per tap, and now and then every tap held for a while
  always @(posedge clk) begin
    if (!packed_pass) begin
      tap_ready_q <= '1;
    end else if (collector_stall_left != 0) begin
      collector_stall_left--;
      tap_ready_q <= '0;
    end else if ($urandom_range(0, 999) < collector_stall_rate) begin
      collector_stall_left = $urandom_range(4, 80);
      tap_ready_q <= '0;
    end else begin
      for (int g = 0; g < QueryGroups; g++) begin
        tap_ready_q[g] <= ($urandom_range(0, 99) < ready_percent);
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > CycleLimit) begin
      $display("%s: %0d passed, %0d failed", Name, passed, failed + 1);
      $fatal(1, "%s: cycle limit reached in %s", Name, scenario);
    end
  end

  // One cycle with nothing asked of the array
  task automatic idle_cycle();
    @(posedge clk);
    advance_q <= 1'b0;
    row_shift_q <= 1'b0;
    slot_q <= uv_slot_in_t'({$urandom(), $urandom()});
    row_q <= {(RowBits + 31) / 32{$urandom()}};
  endtask

  // Hold the next advance until the taps have room, decided in the cycle
  // before it as the boundary manager does
  task automatic wait_room();
    @(negedge clk);
    while (!tap_room) begin
      room_waits++;
      idle_cycle();
      @(negedge clk);
    end
  endtask

  // Random stalls, counted by parity of their length
  task automatic maybe_stall();
    if (stall_left == 0 && $urandom_range(0, 99) < stall_percent) begin
      case ($urandom_range(
          0, 9
      ))
        0: stall_left = $urandom_range(20, 41);
        1, 2, 3, 4: stall_left = 1 + 2 * $urandom_range(0, 3);
        default: stall_left = 2 + 2 * $urandom_range(0, 3);
      endcase
      if (stall_left % 2 == 1) odd_stalls++;
      else even_stalls++;
    end
    while (stall_left != 0) begin
      idle_cycle();
      stall_left--;
    end
  endtask

  // Next slot of one stream, with its expected output
  task automatic next_slot(int stream, output uv_slot_in_t slot, output expect_t exp);
    slot = uv_slot_in_t'({$urandom(), $urandom()});
    exp  = '{default: 0};

    // At a sequence boundary, either a run of idle slots or the next sequence
    if (seq_pos[stream] >= seq_codes[stream].size() && idle_left[stream] == 0
        && budget[stream] != 0) begin
      if (idle_percent != 0 && $urandom_range(0, 99) < idle_percent) begin
        idle_left[stream] = $urandom_range(1, idle_max);
      end else begin
        int unsigned len = $urandom_range(len_min[stream], len_max[stream]);
        if (len > budget[stream]) len = budget[stream];
        seq_codes[stream].delete();
        if (copy_percent != 0 && $urandom_range(0, 99) < copy_percent) begin
          // A query with a few random residues either side
          int q = $urandom_range(0, query_count - 1);
          repeat ($urandom_range(0, 3)) seq_codes[stream].push_back(random_code());
          for (int i = 0; i < query_len[q]; i++) begin
            seq_codes[stream].push_back(query_model[q].query_code[i]);
          end
          repeat ($urandom_range(0, 3)) seq_codes[stream].push_back(random_code());
          len = seq_codes[stream].size();
        end else begin
          for (int i = 0; i < len; i++) seq_codes[stream].push_back(random_code());
        end
        seq_pos[stream] = 0;
        budget[stream] -= (len > budget[stream]) ? budget[stream] : len;
        seq_index[stream] = seq_started[stream];
        seq_started[stream]++;
        sequences++;
        if (len == 1) single_sequences++;
      end
    end

    if (seq_pos[stream] < seq_codes[stream].size()) begin
      int code = seq_codes[stream][seq_pos[stream]];
      int h_top = 0;
      int f_top = 0;
      int h;
      int f;
      int col_max;
      bit first = (seq_pos[stream] == 0);
      if (packed_pass) begin
        packed_column(stream, first, code, h, f, col_max);
      end else begin
        if (strip_top) begin
          upper_model.column(stream, first, code, 0, 0, h_top, f_top, col_max);
        end
        strip_model.column(stream, first, code, h_top, f_top, h, f, col_max);
      end
      slot.valid = 1'b1;
      slot.first = first;
      slot.code = ResW'(code);
      slot.h = ScoreW'(h_top);
      slot.f = ScoreW'(f_top);
      exp = '{
          valid: 1'b1,
          first: first,
          check_hf: packed_pass ? packed_last_active : last_row_active,
          h: h,
          f: f,
          col_max: col_max
      };
      if (col_max > max_col_max) max_col_max = col_max;
      seq_pos[stream]++;
    end else begin
      if (idle_left[stream] != 0) idle_left[stream]--;
      slot.valid = 1'b0;
      exp.valid  = 1'b0;
      exp.first  = slot.first;
      idle_slots++;
    end
  endtask

  // One advance; the stream is the parity of the advance count
  task automatic advance_once(bit drain);
    uv_slot_in_t slot;
    expect_t exp;
    maybe_stall();
    wait_room();
    if (drain) begin
      slot = uv_slot_in_t'({$urandom(), $urandom()});
      slot.valid = 1'b0;
      exp = '{default: 0};
      exp.first = slot.first;
    end else begin
      next_slot(advances_issued % 2, slot, exp);
    end
    @(posedge clk);
    advance_q <= 1'b1;
    row_shift_q <= 1'b0;
    tap_stream_q <= 1'(advances_issued % 2);
    slot_q <= slot;
    row_q <= {(RowBits + 31) / 32{$urandom()}};
    expected.push_back(exp);
    advances_issued++;
  endtask

  // Rows for the array and the model, shifted in last element first
  task automatic load_rows(int unsigned active_rows, bit all_max, bit all_negative);
    logic [RowBits-1:0] rows[Pes];
    for (int r = 0; r < Pes; r++) begin
      bit active = (r < active_rows);
      strip_model.active[r] = active;
      if (Nucleotide) begin
        uv_nuc_row_t row;
        int code = active ? random_code() : $urandom_range(0, 7);
        if (all_max && active) code = 0;
        row.active = active;
        row.code = NucResW'(code);
        strip_model.query_code[r] = code;
        rows[r] = RowBits'(row);
      end else begin
        uv_prot_row_t row;
        row.active = active;
        for (int d = 0; d < AlphaMax; d++) begin
          logic [SubW-1:0] bits = SubW'($urandom());
          if (all_max) bits = SubW'(31);
          if (all_negative) bits = SubW'(-$urandom_range(1, 32));
          if (motif_len != 0) bits = (d == motif[r%motif_len]) ? SubW'(2) : SubW'(-1);
          row.scores[d] = bits;
          strip_model.matrix[r*32+d] = signed_score(bits);
        end
        rows[r] = RowBits'(row);
      end
    end
    last_row_active = strip_model.active[Pes-1];
    shift_rows(rows);
  endtask

  // Rows into the array, last element first, with random gaps
  task automatic shift_rows(logic [RowBits-1:0] rows[Pes]);
    for (int t = 0; t < Pes; t++) begin
      int unsigned gap = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
      repeat (gap) idle_cycle();
      @(posedge clk);
      advance_q <= 1'b0;
      row_shift_q <= 1'b1;
      row_q <= rows[Pes-1-t];
      slot_q <= uv_slot_in_t'({$urandom(), $urandom()});
    end
  endtask

  // Idle array with the selects handed to the traceback: random codes, a new
  // set every cycle or held for a few. The nucleotide traceback never takes
  // the selects, so there only the tied-off scores are checked.
  task automatic traceback_selects(int unsigned cycles);
    int unsigned looks_before = tb_looks;
    int unsigned active_before = tb_looks_active;
    repeat ($urandom_range(1, 3)) idle_cycle();
    tb_sel_q <= !Nucleotide;
    for (int t = 0; t < cycles; t++) begin
      for (int e = 0; e < TbPes; e++) begin
        if (t == 0 || $urandom_range(0, 3) != 0) tb_sel_code_q[e] <= ResW'($urandom());
      end
      @(posedge clk);
      tb_check = 1'b1;
    end
    @(negedge clk);
    tb_check = 1'b0;
    @(posedge clk);
    tb_sel_q <= 1'b0;
    tb_sel_code_q <= {TbPes{ResW'($urandom())}};
    $display("%s: %-14s %0d traceback look-ups checked, %0d of an active row", Name, scenario,
             tb_looks - looks_before, tb_looks_active - active_before);
  endtask

  // Random rows for the upper strip of a two-strip query
  task automatic fill_upper_model();
    for (int r = 0; r < Pes; r++) begin
      upper_model.active[r] = 1'b1;
      upper_model.query_code[r] = random_code();
      for (int d = 0; d < AlphaMax; d++) begin
        upper_model.matrix[r*32+d] = signed_score(SubW'($urandom()));
      end
    end
  endtask

  task automatic set_job(int open, int ext, int match, int mismatch, int n);
    gap_open_q <= GapW'(open);
    gap_ext_q <= GapW'(ext);
    match_q <= SubW'(match);
    mismatch_q <= SubW'(mismatch);
    n_score_q <= SubW'(n);
    strip_model.gap_open = open;
    strip_model.gap_ext = ext;
    strip_model.match = match;
    strip_model.mismatch = mismatch;
    strip_model.n_score = n;
    upper_model.gap_open = open;
    upper_model.gap_ext = ext;
    upper_model.match = match;
    upper_model.mismatch = mismatch;
    upper_model.n_score = n;
  endtask

  task automatic random_job();
    int open = ($urandom_range(0, 4) == 0) ? $urandom_range(0, 63) : $urandom_range(1, 16);
    int ext = $urandom_range(0, open);
    set_job(open, ext, $urandom_range(1, 31), -$urandom_range(0, 32), -$urandom_range(0, 32));
  endtask

  // Reset the knobs to a plain random scenario
  task automatic default_knobs(string name);
    scenario = name;
    for (int s = 0; s < 2; s++) begin
      len_min[s] = 1;
      len_max[s] = 60;
      budget[s]  = 1200;
      seq_codes[s].delete();
      seq_pos[s]   = 0;
      idle_left[s] = 0;
    end
    idle_percent = 5;
    idle_max = 4;
    stall_percent = 8;
    alpha = $urandom_range(1, 4) == 1 ? AlphaMax : $urandom_range(2, AlphaMax);
    n_percent = 10;
    motif_len = 0;
    strip_top = 1'b0;
    odd_stalls = 0;
    even_stalls = 0;
    idle_slots = 0;
    sequences = 0;
    single_sequences = 0;
    max_col_max = 0;
    strip_model.exact_top = 0;
    strip_model.over_top = 0;
    strip_model.ties = 0;
    copy_percent = 0;
    seq_started = '{0, 0};
    seq_index = '{0, 0};
    tap_results = 0;
    tap_results_of = '{default: 0};
    room_low_cycles = 0;
    room_waits = 0;
    last_row_bests = 0;
    top_results = 0;
  endtask

  // Feed both streams until their budgets are spent, then drain the array
  task automatic run_streams();
    int unsigned failed_before = failed;
    int unsigned passed_before = passed;
    while (budget[0] != 0 || budget[1] != 0
           || seq_pos[0] < seq_codes[0].size() || seq_pos[1] < seq_codes[1].size()) begin
      advance_once(1'b0);
    end
    repeat (Latency) advance_once(1'b1);
    while (advances_checked < advances_issued) idle_cycle();
    idle_cycle();
    $display("%s: %-14s %0d slots checked, %0d failed; %0d sequences (%0d of length 1), ", Name,
             scenario, passed + failed - passed_before - failed_before, failed - failed_before,
             sequences, single_sequences,
             "%0d idle slots, %0d odd and %0d even stalls, highest col_max %0d, ", idle_slots,
             odd_stalls, even_stalls, max_col_max,
             "%0d cells at exactly 1023 and %0d above before the clamp, %0d ties",
             strip_model.exact_top, strip_model.over_top, strip_model.ties);
  endtask

  // One column of every query of a packed pass, each query alone. The output
  // of element P-1 is that of the last query, whose rows reach it.
  task automatic packed_column(int stream, bit first, int code, output int h, output int f,
                               output int col_max);
    for (int q = 0; q < query_count; q++) begin
      int qh;
      int qf;
      int qmax;
      query_model[q].column(stream, first, code, 0, 0, qh, qf, qmax);
      if (first) begin
        track_cols[q][stream] = 0;
        track_best[q][stream] = 0;
        track_end[q][stream] = 0;
        track_last_row[q][stream] = 1'b0;
      end
      track_cols[q][stream]++;
      if (qmax > track_best[q][stream]) begin
        track_best[q][stream] = qmax;
        track_end[q][stream] = track_cols[q][stream];
        track_last_row[q][stream] = query_model[q].last_row_best;
      end
      if (q == query_count - 1) begin
        h = qh;
        f = qf;
        col_max = qmax;
      end
    end

    // Last column of the sequence: every query's result is owed
    if (seq_pos[stream] + 1 == seq_codes[stream].size()) begin
      for (int q = 0; q < query_count; q++) begin
        tap_expect_t exp;
        exp.query   = q;
        exp.seq_pos = int'(seq_index[stream] % SideStoreDepth);
        exp.score   = track_best[q][stream];
        exp.end_col = track_end[q][stream];
        tap_expected[query_tap[q]][stream].push_back(exp);
        if (exp.score > 0 && track_last_row[q][stream]) last_row_bests++;
        if (exp.score == 1023) top_results++;
      end
    end
  endtask

  // Queries for a packed pass, in whole groups from group 0 in table order.
  // Lengths: 0 random, 1 exact multiples of G, 2 a mix with single rows.
  // Scores: 0 random, 1 a bonus for the query's own residue, 2 all at the top.
  task automatic setup_packed(int unsigned queries, int unsigned length_mode,
                              int unsigned score_mode, bit fill = 1'b0);
    int unsigned group = 0;
    uv_group_cfg_t [QueryGroups-1:0] cfgs = '0;
    query_count = queries;
    for (int q = 0; q < queries; q++) begin
      int unsigned   spare = QueryGroups - group - (queries - q);
      int unsigned   groups = 1;
      int unsigned   mode = length_mode;
      uv_group_cfg_t cfg;
      if (fill && q == queries - 1) groups += spare;
      else if (q == queries - 1 || $urandom_range(0, 1) == 0) groups += $urandom_range(0, spare);
      if (mode == 2) mode = ($urandom_range(0, 5) == 0) ? 3 : $urandom_range(0, 1);
      case (mode)
        1: query_len[q] = groups * QueryPes;
        3: query_len[q] = 1 + (groups - 1) * QueryPes;
        default: query_len[q] = $urandom_range((groups - 1) * QueryPes + 1, groups * QueryPes);
      endcase
      query_group[q] = group;
      query_tap[q] = group + groups - 1;
      query_model[q] = new(query_len[q], Nucleotide);
      query_model[q].gap_open = strip_model.gap_open;
      query_model[q].gap_ext = strip_model.gap_ext;
      query_model[q].match = strip_model.match;
      query_model[q].mismatch = strip_model.mismatch;
      query_model[q].n_score = strip_model.n_score;
      for (int r = 0; r < query_len[q]; r++) begin
        query_model[q].active[r] = 1'b1;
        query_model[q].query_code[r] = random_code();
        for (int d = 0; d < 32; d++) begin
          int value = signed_score(SubW'($urandom()));
          if (score_mode == 1) value = (d == query_model[q].query_code[r]) ? 5 : -3;
          if (score_mode == 2) value = 31;
          query_model[q].matrix[r*32+d] = value;
        end
      end
      for (int k = 0; k < groups; k++) begin
        cfg = '0;
        cfg.start = (k == 0);
        cfg.finish = (k == groups - 1);
        cfg.last_active = cfg.finish && (query_len[q] == groups * QueryPes);
        cfg.query = QueryIdxW'(q);
        cfgs[group+k] = cfg;
      end
      group += groups;
    end
    group_cfg_q <= cfgs;
    packed_last_active = (group == QueryGroups) && (query_len[queries-1] % QueryPes == 0);
  endtask

  // Rows of the packed queries, group by group, the rest inactive
  task automatic load_packed_rows();
    logic [RowBits-1:0] rows[Pes];
    int row_query[Pes];
    int row_local[Pes];
    for (int r = 0; r < Pes; r++) row_query[r] = -1;
    for (int q = 0; q < query_count; q++) begin
      for (int i = 0; i < query_len[q]; i++) begin
        row_query[query_group[q]*QueryPes+i] = q;
        row_local[query_group[q]*QueryPes+i] = i;
      end
    end
    for (int r = 0; r < Pes; r++) begin
      bit active = (row_query[r] >= 0);
      if (Nucleotide) begin
        uv_nuc_row_t row;
        row.active = active;
        row.code = active ? NucResW'(query_model[row_query[r]].query_code[row_local[r]])
            : NucResW'($urandom_range(0, 7));
        rows[r] = RowBits'(row);
      end else begin
        uv_prot_row_t row;
        row.active = active;
        for (int d = 0; d < AlphaMax; d++) begin
          row.scores[d] = active ? SubW'(query_model[row_query[r]].matrix[row_local[r]*32+d])
              : SubW'($urandom());
        end
        rows[r] = RowBits'(row);
      end
    end
    shift_rows(rows);
  endtask

  // One packed pass: taps on before the first slot, every result collected
  // after the drain, taps off
  task automatic run_packed();
    int unsigned failed_before = failed;
    int unsigned owed = 0;
    int unsigned waited = 0;
    string lengths = "";
    string per_tap = "";
    load_packed_rows();
    idle_cycle();
    packed_pass = 1'b1;
    tap_on_q <= 1'b1;
    idle_cycle();
    run_streams();

    // The last sequence of a stream ends at tap 7 when the idle slot behind it
    // leaves the array, two advances after the drain
    repeat (2) advance_once(1'b1);
    while (advances_checked < advances_issued) idle_cycle();
    for (int g = 0; g < QueryGroups; g++)
      owed += tap_expected[g][0].size() + tap_expected[g][1].size();
    while (owed != 0 && waited < 4000) begin
      idle_cycle();
      waited++;
      owed = 0;
      for (int g = 0; g < QueryGroups; g++) begin
        owed += tap_expected[g][0].size() + tap_expected[g][1].size();
      end
    end
    if (owed != 0) begin
      failed += owed;
      $display("%s: %s %0d tap results never came", Name, scenario, owed);
    end
    finish_packed(1'b1);
    for (int q = 0; q < query_count; q++) lengths = {lengths, $sformatf(" %0d", query_len[q])};
    for (int g = 0; g < QueryGroups; g++) per_tap = {per_tap, $sformatf(" %0d", tap_results_of[g])};
    $display("%s: %-14s query lengths%s, %0d tap results checked (per tap%s), ", Name, scenario,
             lengths, tap_results, per_tap, "%0d best scores in a last row, %0d at 1023, ",
             last_row_bests, top_results, "%0d cycles without room, %0d advances held, %0d failed",
             room_low_cycles, room_waits, failed - failed_before);
  endtask

  task automatic finish_packed(bit clear_groups);
    idle_cycle();
    tap_on_q <= 1'b0;
    if (clear_groups) group_cfg_q <= '0;
    packed_pass = 1'b0;
    for (int g = 0; g < QueryGroups; g++) begin
      tap_expected[g][0].delete();
      tap_expected[g][1].delete();
    end
    repeat (2) idle_cycle();
  endtask

  // Taps turned off mid-pass. Nothing may come out while they are off, and
  // the array is drained with idle slots as after a job stop.
  task automatic packed_stop();
    int unsigned waiting;
    int unsigned advances_before = advances_issued;
    int unsigned failed_before = failed;
    load_packed_rows();
    idle_cycle();
    packed_pass = 1'b1;
    tap_on_q <= 1'b1;
    idle_cycle();
    repeat ($urandom_range(2 * Latency, 4 * Latency)) advance_once(1'b0);
    @(negedge clk);
    waiting = $countones(tap_valid);
    finish_packed(1'b0);
    // The group bits stay until the next job, so the slots in flight still
    // leave as the model has them
    repeat (Latency) advance_once(1'b1);
    while (advances_checked < advances_issued) idle_cycle();
    idle_cycle();
    group_cfg_q <= '0;
    idle_cycle();
    $display("%s: %-14s taps off after %0d advances with %0d tap FIFOs holding results, ", Name,
             scenario, advances_issued - advances_before, waiting,
             "%0d tap results checked, %0d failed", tap_results, failed - failed_before);
  endtask

  task automatic packed_knobs(string name);
    default_knobs(name);
    random_job();
    ready_percent = $urandom_range(30, 90);
    collector_stall_rate = 10;
  endtask

  // Long sequences of one matching code in the nucleotide build, so scores
  // reach the top
  task automatic saturation_knobs(string name);
    packed_knobs(name);
    len_min = '{20, 20};
    len_max = '{300, 300};
    budget = '{600, 600};
    n_percent = 0;
    if (Nucleotide) begin
      motif_len = 1;
      motif = '{0};
      set_job($urandom_range(0, 20), 0, 31, -1, 31);
    end
  endtask

  initial begin
    strip_model = new(Pes, Nucleotide);
    upper_model = new(Pes, Nucleotide);
    slot_q = '0;
    row_q = '0;
    gap_open_q = '0;
    gap_ext_q = '0;
    match_q = '0;
    mismatch_q = '0;
    n_score_q = '0;
    tb_sel_code_q = '0;
    stall_left = 0;

    // Reset with a falling edge, since the gated flops see no clock in reset
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) idle_cycle();

    // Advances out of reset, before any row is loaded
    default_knobs("empty");
    budget[0] = 0;
    budget[1] = 0;
    repeat (Latency + 8) advance_once(1'b1);

    // Random rows, scores and sequences
    default_knobs("random");
    random_job();
    load_rows(Pes, 1'b0, 1'b0);
    traceback_selects(40);
    run_streams();
    traceback_selects(40);

    // Back-to-back sequences of length 1 to 3 on both streams
    default_knobs("short");
    for (int s = 0; s < 2; s++) begin
      len_max[s] = ($urandom_range(0, 1) == 0) ? 1 : 3;
      budget[s]  = 1500;
    end
    idle_percent = 0;
    random_job();
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();

    // One long sequence against many short ones
    default_knobs("unequal");
    len_min[0] = 1500;
    len_max[0] = 1500;
    budget[0]  = 1500;
    len_max[1] = 4;
    budget[1]  = 1500;
    random_job();
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();

    // Heavy stalls of odd and even length
    default_knobs("stalls");
    stall_percent = 45;
    random_job();
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();

    // Every score at the top, so H reaches 1023 exactly (33 x 31) and beyond
    default_knobs("saturation");
    len_min[0] = 20;
    len_min[1] = 20;
    len_max[0] = 400;
    len_max[1] = 400;
    if (Nucleotide) begin
      n_percent = 0;
      motif_len = 1;
      motif = '{0};
      set_job($urandom_range(0, 20), 0, 31, -1, 31);
    end else begin
      set_job($urandom_range(0, 20), 0, 31, 31, 31);
    end
    load_rows(Pes, 1'b1, 1'b0);
    run_streams();

    // Saturation with gaps: large positive scores, cheap gaps
    default_knobs("saturation_gaps");
    len_min[0] = 50;
    len_min[1] = 50;
    len_max[0] = 300;
    len_max[1] = 300;
    n_percent  = 0;
    set_job(2, 1, 31, 20, 25);
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();

    // No positive score anywhere
    default_knobs("negative");
    if (Nucleotide) set_job(5, 1, -1, -3, -32);
    else set_job(5, 1, 1, 1, 1);
    load_rows(Pes, 1'b0, 1'b1);
    run_streams();

    // Repeats of a short motif, so equal scores meet in the maxima
    default_knobs("ties");
    motif_len = 3;
    motif = Nucleotide ? '{0, 1, 2} : '{1, 5, 9};
    len_min[0] = 10;
    len_min[1] = 10;
    set_job(3, 1, 2, -1, -1);
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();

    // Query shorter than the array, down to a single row
    default_knobs("inactive_rows");
    random_job();
    load_rows($urandom_range(2, Pes - 1), 1'b0, 1'b0);
    run_streams();

    // A traceback strip of fewer than 32 rows, then a search strip on rows
    // the traceback had borrowed
    default_knobs("traceback_rows");
    random_job();
    load_rows($urandom_range(1, TbPes - 1), 1'b0, 1'b0);
    traceback_selects(60);
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();
    traceback_selects(20);
    default_knobs("single_row");
    budget[0] = 300;
    budget[1] = 300;
    random_job();
    load_rows(1, 1'b0, 1'b0);
    run_streams();

    // Second strip of a two-strip query, H and F above from the first strip
    default_knobs("strip_top");
    strip_top = 1'b1;
    random_job();
    set_job(strip_model.gap_open, strip_model.gap_ext, 20, -2, -3);
    fill_upper_model();
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();
    default_knobs("strip_top_short");
    strip_top = 1'b1;
    random_job();
    fill_upper_model();
    load_rows($urandom_range(1, Pes - 1), 1'b0, 1'b0);
    run_streams();

    // Idle slots between most sequences, long idle runs
    default_knobs("idle_mix");
    idle_percent = 60;
    idle_max = 40;
    budget[1] = 300;
    random_job();
    load_rows(Pes, 1'b0, 1'b0);
    run_streams();

    // Packed passes: random queries in whole groups, random stalls and a
    // collector that takes the tap results at random
    for (int round = 0; round < 3; round++) begin
      packed_knobs("packed_random");
      budget = '{600, 600};
      setup_packed($urandom_range(1, MaxQueries), 2, 0);
      run_packed();
    end

    // Every query a multiple of G long, and sequences that hold the queries,
    // so that many best scores lie in a query's last row
    packed_knobs("packed_exact");
    copy_percent = 70;
    budget = '{800, 800};
    set_job($urandom_range(1, 12), $urandom_range(0, 2), 5, -3, -3);
    setup_packed(MaxQueries, 1, 1);
    run_packed();
    packed_knobs("packed_exact_few");
    copy_percent = 70;
    budget = '{800, 800};
    set_job($urandom_range(1, 12), $urandom_range(0, 2), 5, -3, -3);
    setup_packed($urandom_range(1, 4), 1, 1);
    run_packed();

    // Single-column sequences back to back, heavy stalls, a slow collector
    packed_knobs("packed_short");
    len_max = '{1, 1};
    budget = '{500, 500};
    idle_percent = 0;
    stall_percent = 30;
    ready_percent = 10;
    collector_stall_rate = 40;
    setup_packed($urandom_range(1, MaxQueries), 2, 0);
    run_packed();
    packed_knobs("packed_short_mix");
    len_max = '{3, 3};
    budget = '{500, 500};
    idle_percent = 0;
    setup_packed($urandom_range(4, MaxQueries), 2, 0);
    run_packed();

    // Scores at the top, with one query over the whole array and with three
    saturation_knobs("packed_saturation");
    setup_packed(1, 1, 2, 1'b1);
    run_packed();
    saturation_knobs("packed_saturation_mix");
    setup_packed(3, 0, 2);
    run_packed();

    // Long idle runs between sequences
    packed_knobs("packed_idle");
    idle_percent = 60;
    idle_max = 40;
    budget = '{400, 200};
    setup_packed($urandom_range(1, MaxQueries), 2, 0);
    run_packed();

    // A job stop in the middle of a pass, with results waiting in the taps,
    // then a clean pass
    packed_knobs("packed_stop");
    ready_percent = 5;
    setup_packed($urandom_range(2, MaxQueries), 2, 0);
    packed_stop();
    packed_knobs("packed_after_stop");
    budget = '{300, 300};
    setup_packed($urandom_range(1, MaxQueries), 2, 0);
    run_packed();

    // Single-column sequences back to back with every result taken at once.
    // Each tap then ends a sequence on every advance and must never hold one.
    packed_knobs("packed_short_rate");
    len_max = '{1, 1};
    budget = '{500, 500};
    idle_percent = 0;
    ready_percent = 100;
    collector_stall_rate = 0;
    setup_packed($urandom_range(1, MaxQueries), 2, 0);
    run_packed();
    if (room_waits != 0) begin
      failed++;
      $display("%s: %s taps held %0d advances with every result taken at once", Name, scenario,
               room_waits);
    end

    $display("%s: %0d passed, %0d failed", Name, passed, failed);
    if (failed != 0) $fatal(1, "%s: failures", Name);
    $finish;
  end

endmodule
