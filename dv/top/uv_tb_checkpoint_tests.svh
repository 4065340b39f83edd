// Traceback tests of the staircase band, its checkpoints and the scratch need

localparam int StripRows = 32;
localparam int DirectionWindow = 2048;
localparam int StripExtraWords = 67;
localparam longint Unreached = -(64'sd1 <<< 40);

typedef enum int {
  BandDiagonal,
  BandStaircase,
  BandWidened
} band_kind_e;

typedef struct {
  int is;
  int js;
  int ie;
  int je;
  int dl;
  int dh;
} band_t;

function automatic bit checkpoint_test(string name);
  string tests[] = '{
      "traceback_staircase",
      "traceback_checkpoints",
      "traceback_checkpoint_abort",
      "traceback_checkpoint_write_errors",
      "traceback_checkpoint_read_errors",
      "traceback_scratch_need",
      "traceback_long_transcript"
  };
  foreach (tests[k]) if (tests[k] == name) return 1'b1;
  return 1'b0;
endfunction

// Band rules
function automatic band_t band_of(int is, int js, int ie, int je);
  band_t b;
  b.is = is;
  b.js = js;
  b.ie = ie;
  b.je = je;
  b.dl = (js - is < je - ie ? js - is : je - ie) - BandMargin;
  b.dh = (js - is > je - ie ? js - is : je - ie) + BandMargin;
  return b;
endfunction

function automatic int band_strips(band_t b);
  return (b.ie - b.is) / StripRows + 1;
endfunction

function automatic int band_top(band_t b, int t);
  int top = b.ie - StripRows * t - (StripRows - 1);
  return top > b.is ? top : b.is;
endfunction

function automatic int band_first(band_t b, int t);
  int first = band_top(b, t) + b.dl;
  return first > b.js ? first : b.js;
endfunction

function automatic int band_last(band_t b, int t, int widen = 0);
  int last = b.ie - StripRows * t + b.dh + widen;
  return last < b.je ? last : b.je;
endfunction

function automatic bit band_holds(band_t b, band_kind_e kind, int i, int j);
  int t;
  if (i < b.is || i > b.ie || j < b.js || j > b.je) return 1'b0;
  if (kind == BandDiagonal) return j - i >= b.dl && j - i <= b.dh;
  t = (b.ie - i) / StripRows;
  return j >= band_first(b, t) - (kind == BandWidened) && j <= band_last(b, t, kind == BandWidened);
endfunction

// Checkpoint strips of the banded pass, and its direction words
function automatic int band_checkpoints(band_t b, output int words);
  int count = 0;
  words = 0;
  for (int t = 0; t < band_strips(b); t++) begin
    int span = band_last(b, t) - band_first(b, t) + 1 + StripExtraWords;
    int next_multiple = (words + DirectionWindow - 1) / DirectionWindow * DirectionWindow;
    if (t > 0 && next_multiple <= words + span - 1) count++;
    words += span;
  end
  return count;
endfunction

function automatic longint unsigned pages_of(longint unsigned bytes);
  return (bytes + 4095) / 4096 * 4096;
endfunction

function automatic longint unsigned boundary_bytes(int len);
  return pages_of(8 * longint'(len));
endfunction

function automatic longint unsigned checkpoint_bytes(int len);
  return pages_of(4 * (longint'(len) + 1));
endfunction

import "DPI-C" function int uv_model_band_strip_word(
  input int is,
  input int js,
  input int ie,
  input int je,
  input int t
);
import "DPI-C" function int uv_model_band_checkpoints(
  input int is,
  input int js,
  input int ie,
  input int je
);
import "DPI-C" function longint uv_model_scratch_need(
  input int handle,
  input int k
);

// Scratch bytes of one traced pair from the model, and its band. The words,
// checkpoints and bytes worked out here from the band must agree with it.
function automatic longint unsigned pair_need(uv_job job, int k, output band_t b,
                                              output int checkpoints, output int words);
  expected_t x = model_header(job, k);
  int len = job.seqs[job.result_field(k, "index")].len;
  longint need = uv_model_scratch_need(job.model, k);
  longint unsigned own;
  checkpoints = 0;
  words = 0;
  b = band_of(x.start_row, x.start_col, x.end_row, x.end_col);
  if (x.limit || x.score == 0) begin
    own = boundary_bytes(len);
  end else begin
    checkpoints = band_checkpoints(b, words);
    own = boundary_bytes(len) + checkpoints * checkpoint_bytes(len);
    check(checkpoints == uv_model_band_checkpoints(b.is, b.js, b.ie, b.je
          ) && words == uv_model_band_strip_word(b.is, b.js, b.ie, b.je, band_strips(b)), $sformatf(
          "%s: pair (%0d, %0d) to (%0d, %0d) has %0d words and %0d checkpoints, the model %0d and %0d",
          job.name,
          b.is,
          b.js,
          b.ie,
          b.je,
          words,
          checkpoints,
          uv_model_band_strip_word(
              b.is, b.js, b.ie, b.je, band_strips(b)
          ),
          uv_model_band_checkpoints(
              b.is, b.js, b.ie, b.je
          )
          ));
  end
  check(need == longint'(own), $sformatf(
        "%s: scratch need of index %0d is %0d, the model gives %0d",
        job.name,
        job.result_field(
            k, "index"
        ),
        own,
        need
        ));
  return need;
endfunction

// Largest need over the traced pairs of a job
function automatic longint unsigned staircase_need(uv_job job);
  longint unsigned need = 4096;
  uv_trace_check   traced = new(job, job.tb_sel);
  foreach (traced.traced[k]) begin
    band_t b;
    int checkpoints;
    int words;
    longint unsigned bytes = pair_need(job, k, b, checkpoints, words);
    if (bytes > need) need = bytes;
  end
  return need;
endfunction

// The rules above against the example of the scratch area's definition
function automatic void check_band_rules();
  band_t b = band_of(501, 1, 1000, 1000);
  int words;
  int checkpoints = band_checkpoints(b, words);
  int narrowest = 1 << 30;
  int widest = 0;
  for (int t = 0; t < band_strips(b); t++) begin
    int n = band_last(b, t) - band_first(b, t) + 1;
    if (n < narrowest) narrowest = n;
    if (n > widest) widest = n;
  end
  check(b.dl == -516 && b.dh == 16 && band_strips(b
        ) == 16 && narrowest == 536 && widest == 564 && words == 10052 && checkpoints == 4 &&
            boundary_bytes(
        1000) + checkpoints * checkpoint_bytes(1000) == 24 * 1024, $sformatf(
        "band rules: (501, 1) to (1000, 1000) gives dl %0d dh %0d, %0d strips of %0d to %0d columns, %0d words, %0d checkpoints",
        b.dl,
        b.dh,
        band_strips(
            b
        ),
        narrowest,
        widest,
        words,
        checkpoints
        ));
  b = band_of(1, 1, 40, 40);
  check(band_holds(b, BandStaircase, 9, 40) && !band_holds(b, BandDiagonal, 9, 40) && band_holds(
        b, BandStaircase, 8, 24) && !band_holds(b, BandStaircase, 8, 25),
        "band rules: the staircase of (1, 1) to (40, 40) does not hold (9, 40) and (8, 24) alone");
endfunction

// Residues of a traced pair's database side, in the traced strand
function automatic void pair_residues(uv_job job, int k, output byte unsigned db[]);
  uv_sequence seq = job.seqs[job.result_field(k, "index")];
  db = new[seq.len];
  foreach (db[j]) db[j] = seq.residues[j];
  if (job.result_field(k, "strand") == 1) begin
    foreach (db[j]) begin
      db[j] = seq.residues[seq.len-1-j];
      if (db[j] < 4) db[j] = 3 - db[j];
    end
  end
endfunction

function automatic longint less(longint v, longint cost);
  return v <= Unreached ? Unreached : v - cost;
endfunction

function automatic longint best3(longint a, longint b, longint c);
  longint m = a > b ? a : b;
  return m > c ? m : c;
endfunction

// Best alignment from the aligned pair at (is, js) to the aligned pair at
// (ie, je) whose every cell lies in the band of the given kind. A database
// residue b(j) against a gap after a(i) takes cell (i + 1, j), and a query
// residue a(i) against a gap after b(j) takes cell (i, j + 1).
function automatic longint banded_best(uv_job job, int k, band_t b, band_kind_e kind);
  byte unsigned db[];
  int width = b.je - b.js + 1;
  longint a_up[] = new[width + 1];
  longint e_up[] = new[width + 1];
  longint f_up[] = new[width + 1];
  longint a_row[] = new[width + 1];
  longint e_row[] = new[width + 1];
  longint f_row[] = new[width + 1];
  pair_residues(job, k, db);
  foreach (a_up[c]) begin
    a_up[c] = Unreached;
    e_up[c] = Unreached;
    f_up[c] = Unreached;
  end
  for (int i = b.is; i <= b.ie; i++) begin
    for (int c = 0; c <= width; c++) begin
      a_row[c] = Unreached;
      e_row[c] = Unreached;
      f_row[c] = Unreached;
    end
    for (int j = b.js; j <= b.je; j++) begin
      int c = j - b.js + 1;
      longint a = Unreached;
      if (band_holds(b, kind, i, j)) begin
        if (i == b.is && j == b.js) begin
          a = pair_score(job, job.query[i-1], db[j-1]);
        end else begin
          longint incoming = (c > 1 && i > b.is) ? best3(
              a_up[c-1], e_up[c-1], f_up[c-1]
          ) : Unreached;
          if (incoming > Unreached) a = incoming + pair_score(job, job.query[i-1], db[j-1]);
        end
      end
      a_row[c] = a;
      if (band_holds(b, kind, i + 1, j))
        e_row[c] = best3(
            less(
                a_row[c-1], job.gap_open
            ),
            less(
                e_row[c-1], job.gap_ext
            ),
            less(
                f_row[c-1], job.gap_open)
        );
      if (band_holds(b, kind, i, j + 1))
        f_row[c] = best3(
            less(a_up[c], job.gap_open), less(f_up[c], job.gap_ext), less(e_up[c], job.gap_open)
        );
    end
    a_up = a_row;
    e_up = e_row;
    f_up = f_row;
  end
  return a_up[width];
endfunction

// Scores without surprises: one positive diagonal, the rest negative
function automatic void plain_scores(uv_job job);
  if (Nucleotide) begin
    job.match = 5;
    job.mismatch = -4;
    job.nscore = -2;
  end else begin
    job.alpha = 20;
    for (int q = 0; q < 32; q++) for (int d = 0; d < 32; d++) job.set_score(q, d, q == d ? 10 : -4);
  end
endfunction

// Random query without N, so that every residue of a copy scores the match
function automatic void plain_query(uv_job job, int len);
  job.random_query(len);
  if (Nucleotide)
    foreach (job.query[k]) if (job.query[k] == 4) job.query[k] = 8'($urandom_range(3));
endfunction

function automatic uv_sequence add_residues(uv_job job, byte unsigned residues[$]);
  byte unsigned packed_residues[] = new[residues.size()];
  foreach (residues[k]) packed_residues[k] = residues[k];
  return job.add_sequence(packed_residues);
endfunction

// Copy of the query with random flanks and gap random residues after its
// first head residues, so its path has one long deletion
function automatic uv_sequence add_deleted_copy(uv_job job, int lead, int head, int gap, int trail);
  byte unsigned residues[$];
  repeat (lead) residues.push_back(job.random_residue());
  for (int k = 0; k < head; k++) residues.push_back(job.query[k]);
  repeat (gap) residues.push_back(job.random_residue());
  for (int k = head; k < job.qlen; k++) residues.push_back(job.query[k]);
  repeat (trail) residues.push_back(job.random_residue());
  return add_residues(job, residues);
endfunction

function automatic void add_short_sequences(uv_job job, int count);
  repeat (count) void'(job.add_random_sequence(rand_range(1, 60)));
endfunction

// Job of one query copy with a deletion of about gap residues, whose band
// spans the deletion, and a few short sequences that are not hits
function automatic uv_job checkpoint_job(string name, int rows, int gap);
  uv_job job = new_job(name);
  plain_scores(job);
  plain_query(job, rows);
  job.gap_open  = rand_range(4, 10);
  job.gap_ext   = 0;
  job.threshold = 200;
  void'(add_deleted_copy(
      job, rand_range(0, 40), rand_range(rows / 3, 2 * rows / 3), gap, rand_range(0, 40)
  ));
  add_short_sequences(job, 3);
  return job;
endfunction

// Places a job of one traced pair and returns the pair's band
function automatic int prepare_single_pair(uv_job job, output band_t b, output int checkpoints,
                                           output int words, output longint unsigned need);
  int k;
  prepare_traced(job, 1);
  check(uv_model_num_hits(job.model) == 1, $sformatf(
        "%s: %0d hits, expected the one built pair", job.name, uv_model_num_hits(job.model)));
  k = job.find_result(0, 0);
  need = pair_need(job, k, b, checkpoints, words);
  note($sformatf(
       "%s: pair (%0d, %0d) to (%0d, %0d) of a sequence of %0d, dl %0d dh %0d, %0d strips, %0d words, %0d checkpoints, scratch need %0d",
       job.name,
       b.is,
       b.js,
       b.ie,
       b.je,
       job.seqs[0].len,
       b.dl,
       b.dh,
       band_strips(
           b
       ),
       words,
       checkpoints,
       need
       ));
  return k;
endfunction

// Spill area for a query of several strips
task automatic spill_for(uv_job job);
  if (strips_of(job) > 1) set_spill(spill_fit(job));
endtask

// Writes of a job, up to its completion entry, that land outside its
// scratch area, its ring and, for a query of several strips, the spill area
function automatic void check_writes_inside(
    uv_job job, int unsigned since, longint unsigned scratch_lo, longint unsigned scratch_bytes);
  int unsigned last_cycle = aw_done_cycle.exists(
      job.ring_addr
  ) ? aw_done_cycle[job.ring_addr] : cycle;
  longint unsigned ring_hi = job.ring_addr + SlotBytes * job.ring_size;
  int outside = 0;
  foreach (aw_log[k]) begin
    longint unsigned lo = aw_log[k].addr;
    longint unsigned hi = lo + 16 * aw_log[k].beats;
    if (aw_log[k].cycle < since || aw_log[k].cycle > last_cycle) continue;
    if (lo >= scratch_lo && hi <= scratch_lo + scratch_bytes) continue;
    if (lo >= job.ring_addr && hi <= ring_hi) continue;
    if (strips_of(job) > 1 && lo >= spill_base && hi <= spill_base + spill_size) continue;
    if (outside == 0)
      note($sformatf(
           "%s: write of %0d beats at %h in cycle %0d, scratch area %h to %h",
           job.name,
           aw_log[k].beats,
           lo,
           aw_log[k].cycle,
           scratch_lo,
           scratch_lo + scratch_bytes
           ));
    outside++;
  end
  check(outside == 0, $sformatf(
        "%s: %0d writes outside the scratch area, the ring and the spill area", job.name, outside));
endfunction

// Traceback bursts in flight: write addresses up to their B response, read
// addresses up to their last beat, in issue order (one ID each)
longint unsigned tb_writes_open[$];
longint unsigned tb_reads_open[$];
longint unsigned slots_lo;
longint unsigned slots_hi;
int slot_writes_seen;
int slot_reads_seen;

always @(posedge clk) begin
  if (!rst_n) begin
    tb_writes_open.delete();
    tb_reads_open.delete();
  end else begin
    if (awvalid && awready && awid == WrScratch) begin
      tb_writes_open.push_back(awaddr);
      if (awaddr >= slots_lo && awaddr < slots_hi) slot_writes_seen++;
    end
    if (bvalid && bready && bid == WrScratch && tb_writes_open.size() != 0)
      void'(tb_writes_open.pop_front());
    if (arvalid && arready && arid == RdTraceback) begin
      tb_reads_open.push_back(araddr);
      if (araddr >= slots_lo && araddr < slots_hi) slot_reads_seen++;
    end
    if (rvalid && rready && rlast && rid == RdTraceback && tb_reads_open.size() != 0)
      void'(tb_reads_open.pop_front());
  end
end

function automatic int slot_bursts_open(bit write);
  int count = 0;
  if (write) begin
    foreach (tb_writes_open[k])
    if (tb_writes_open[k] >= slots_lo && tb_writes_open[k] < slots_hi) count++;
  end else begin
    foreach (tb_reads_open[k])
    if (tb_reads_open[k] >= slots_lo && tb_reads_open[k] < slots_hi) count++;
  end
  return count;
endfunction

function automatic string channel_name(bit write);
  if (write) return "write";
  return "read";
endfunction

// Checkpoint slots of the pair now being placed, from the scratch base
function automatic void watch_slots(uv_job job, int checkpoints);
  int len = job.seqs[0].len;
  slots_lo = scratch_base + boundary_bytes(len);
  slots_hi = slots_lo + checkpoints * checkpoint_bytes(len);
  slot_writes_seen = 0;
  slot_reads_seen = 0;
endfunction

// Residue against a gap of the query. In the nucleotide build it is N, scored
// far below a mismatch, because random bases leave many paths that come close
// to the built one and spoil the band property.
function automatic byte unsigned filler_residue(uv_job job);
  return Nucleotide ? 8'd4 : job.random_residue();
endfunction

// Copy of the query with a deletion of gap residues after row `row` and an
// insertion of as many rows after aligned more rows, so its path runs gap
// diagonals above the one of its start and end
function automatic uv_sequence add_raised_copy(uv_job job, int row, int gap, int aligned);
  byte unsigned residues[$];
  for (int k = 0; k < row; k++) residues.push_back(job.query[k]);
  repeat (gap) residues.push_back(filler_residue(job));
  for (int k = row; k < row + aligned; k++) residues.push_back(job.query[k]);
  for (int k = row + aligned + gap; k < job.qlen; k++) residues.push_back(job.query[k]);
  return add_residues(job, residues);
endfunction

// Copy of the query with an insertion of gap rows after row `row`, then
// aligned more rows, then a deletion of gap residues, so its path runs gap
// diagonals below the one of its start and end
function automatic uv_sequence add_sunk_copy(uv_job job, int row, int gap, int aligned);
  byte unsigned residues[$];
  for (int k = 0; k < row; k++) residues.push_back(job.query[k]);
  for (int k = row + gap; k < row + gap + aligned; k++) residues.push_back(job.query[k]);
  repeat (gap) residues.push_back(filler_residue(job));
  for (int k = row + gap + aligned; k < job.qlen; k++) residues.push_back(job.query[k]);
  return add_residues(job, residues);
endfunction

// Band edges, with pairs of the query of N rows against copies of it whose
// paths leave the diagonal band of (1, 1) to (N, N) by 18 to 30 diagonals
// (24 on the left, so that at least 9 aligned pairs on the far diagonal pay
// for the two gaps and at least 10 rows after them keep the end at (N, N)).
// Right edge: a deletion at the top row of strip 1 and an insertion after
// 46 - gap more rows put the insertion's cells on the last column of strip 1's
// window (N - 16), and one more row puts them a column past. Left edge: an
// insertion after column N - 48 takes cells of column N - 47 in strip 0, whose
// window starts there, and one after column N - 49 takes cells a column before.
task automatic test_traceback_staircase();
  uv_job job;
  string kinds[4] = '{
      "right edge inside",
      "right edge outside",
      "left edge inside",
      "left edge outside"
  };
  int built[4];
  int bands_before;
  int headers_before;
  test_start();
  check_band_rules();
  job = new_job("staircase band edges");
  plain_scores(job);
  plain_query(job, rand_range(80, 120));
  job.gap_open  = Nucleotide ? rand_range(10, 14) : rand_range(4, 8);
  job.gap_ext   = 1;
  job.threshold = 100;
  if (Nucleotide) job.nscore = -10;
  add_short_sequences(job, 2);

  foreach (kinds[p]) begin
    bit outside = p % 2;
    bit found = 1'b0;
    for (int attempt = 0; attempt < 20 && !found; attempt++) begin
      int gap = rand_range(18, p < 2 ? 30 : 24);
      int k;
      band_t b;
      expected_t x;
      longint diagonal;
      longint staircase;
      longint widened;
      if (p < 2) void'(add_raised_copy(job, job.qlen - 63, gap, 46 + outside - gap));
      else void'(add_sunk_copy(job, job.qlen - 48 - outside, gap, rand_range(9, 37 - gap)));
      job.run_model();
      k = job.find_result(job.seqs.size() - 1, 0);
      x = model_header(job, k);
      b = band_of(x.start_row, x.start_col, x.end_row, x.end_col);
      diagonal = banded_best(job, k, b, BandDiagonal);
      staircase = banded_best(job, k, b, BandStaircase);
      widened = banded_best(job, k, b, BandWidened);
      found = x.status == 0 && !x.limit && job.result_is_hit(k) && b.is == 1 && b.js == 1 &&
          b.ie == job.qlen && b.je == job.qlen && diagonal < x.score &&
          (outside ? staircase < x.score && widened == x.score : staircase == x.score);
      if (found) begin
        int edge_row = p < 2 ? job.qlen - 16 - gap + outside : job.qlen - 31;
        int edge_col = p < 2 ? job.qlen - 16 + outside : job.qlen - 47 - outside;
        built[p] = job.seqs.size() - 1;
        note($sformatf(
             "%s: %s, sequence %0d, (1, 1) to (%0d, %0d) through (%0d, %0d), gap %0d, score %0d, best %0d in the diagonal band, %0d in the staircase, %0d with a column more on each side",
             job.name,
             kinds[p],
             built[p],
             job.qlen,
             job.qlen,
             edge_row,
             edge_col,
             gap,
             x.score,
             diagonal,
             staircase,
             widened
             ));
      end else begin
        void'(job.seqs.pop_back());
      end
    end
    check(found, $sformatf("%s: no %s pair in 20 attempts", job.name, kinds[p]));
  end

  prepare_traced(job, 1);
  check(uv_model_num_hits(job.model) == 4, $sformatf(
        "%s: %0d hits, expected the 4 built pairs", job.name, uv_model_num_hits(job.model)));
  foreach (kinds[p]) begin
    expected_t x = model_header(job, job.find_result(built[p], 0));
    check(x.band == p % 2, $sformatf(
          "%s: the model gives BAND %0d to the %s pair (sequence %0d)",
          job.name,
          x.band,
          kinds[p],
          built[p]
          ));
  end
  set_scratch(staircase_need(job));
  bands_before   = uv_trace_check::bands;
  headers_before = uv_trace_check::headers;
  run_traced_job(job, rand_range(0, 3));
  check(
      uv_trace_check::headers - headers_before == 4, $sformatf(
      "%s: %0d transcripts checked, expected 4", job.name, uv_trace_check::headers - headers_before
      ));
  check(uv_trace_check::bands - bands_before == 2, $sformatf(
        "%s: %0d band exits, expected 2", job.name, uv_trace_check::bands - bands_before));
  note($sformatf("traceback cover: %s", trace_cover()));
  check_done_exact(job.name);
endtask

// A pair whose banded pass takes several windows of direction words, with
// the scratch area exactly at its need, then one with a page to spare
task automatic test_traceback_checkpoints();
  uv_job job;
  test_start();
  max_cycles = 6_000_000;
  check_band_rules();
  for (int round = 0; round < 2; round++) begin
    band_t b;
    int checkpoints;
    int words;
    longint unsigned need;
    int unsigned since;
    job = checkpoint_job($sformatf("checkpoints, round %0d", round), rand_range(128, 160),
                         rand_range(1000, 1300));
    void'(prepare_single_pair(job, b, checkpoints, words, need));
    check(checkpoints >= 2 && words > 2 * DirectionWindow, $sformatf(
          "%s: %0d words and %0d checkpoints, expected several", job.name, words, checkpoints));
    spill_for(job);
    set_scratch(need + 4096 * round);
    watch_slots(job, checkpoints);
    since = cycle;
    run_traced_job(job, round * 2, 6_000_000);
    check(slot_writes_seen > 0 && slot_reads_seen > 0, $sformatf(
          "%s: %0d writes and %0d reads of the checkpoint slots",
          job.name,
          slot_writes_seen,
          slot_reads_seen
          ));
    check_writes_inside(job, since, scratch_base, need + 4096 * round);
  end
  note($sformatf("traceback cover: %s", trace_cover()));
  check_done_exact("checkpoints");
endtask

// Traced job after an error or an abort, on another queue
task automatic run_checkpoint_follower(string name, int q);
  uv_job job = checkpoint_job(name, rand_range(64, 96), rand_range(1000, 1100));
  band_t b;
  int checkpoints;
  int words;
  longint unsigned need;
  void'(prepare_single_pair(job, b, checkpoints, words, need));
  check(checkpoints >= 1, $sformatf("%s: no checkpoint", job.name));
  spill_for(job);
  set_scratch(need);
  run_traced_job(job, q, 6_000_000);
endtask

// Abort while a checkpoint write, then a checkpoint read, is in flight.
// Slow responses on the channel of each round keep the burst open while the
// abort's APB write goes through.
task automatic test_traceback_checkpoint_abort();
  test_start();
  max_cycles = 8_000_000;
  for (int round = 0; round < 2; round++) begin
    bit write = round == 0;
    string what = channel_name(write);
    uv_job job = checkpoint_job(
        $sformatf("abort in a checkpoint %s", what), rand_range(96, 128), rand_range(1000, 1200)
    );
    band_t b;
    int checkpoints;
    int words;
    int q = rand_range(0, 1);
    int open;
    longint unsigned need;
    longint unsigned scratch_lo;
    int unsigned since;
    int unsigned waited;
    int target;
    void'(prepare_single_pair(job, b, checkpoints, words, need));
    check(checkpoints >= 1, $sformatf("%s: no checkpoint", job.name));
    spill_for(job);
    set_scratch(need);
    scratch_lo = scratch_base;
    watch_slots(job, checkpoints);
    if (write) u_mem.set_write_latency(300, 700);
    else u_mem.set_read_latency(200, 500);

    since = cycle;
    note($sformatf("%s: queue %0d", job.name, q));
    submit(job, q);
    done_expected[q]++;
    // The abort follows the handshake of one of the first few slot bursts
    waited = cycle;
    target = rand_range(1, 4);
    while ((write ? slot_writes_seen : slot_reads_seen) < target && cycle - waited < 4_000_000 &&
           !aw_done_cycle.exists(
        job.ring_addr
    ))
    @(posedge clk);
    abort(q);
    open = slot_bursts_open(write);
    check(open > 0, $sformatf(
          "%s: no checkpoint %s in flight when the abort was written (%0d seen)",
          job.name,
          what,
          write ? slot_writes_seen : slot_reads_seen
          ));
    wait_done(q, done_expected[q], 4_000_000);
    check_ring_completion(job, CodeAborted);
    check_err_info(job, CodeAborted);
    check_head(job);
    check_writes_inside(job, since, scratch_lo, need);
    mem_configure(200, 40, 1'b1);

    run_checkpoint_follower($sformatf("traced after the abort in a checkpoint %s", what), 2 + q);
  end
  check_done_exact("abort in checkpoint bursts");
endtask

// SLVERR, then DECERR, on every write or every read of the checkpoint slots
task automatic checkpoint_errors(bit write);
  test_start();
  max_cycles = 6_000_000;
  for (int variant = 0; variant < 2; variant++) begin
    bit decerr = variant == 1;
    string what = {decerr ? "DECERR" : "SLVERR", " on checkpoint ", channel_name(write), "s"};
    uv_job job = checkpoint_job(what, rand_range(96, 128), rand_range(1000, 1200));
    band_t b;
    int checkpoints;
    int words;
    int q = rand_range(0, 1);
    longint unsigned need;
    int unsigned since;
    int unsigned errors_before = bus_error_responses;
    void'(prepare_single_pair(job, b, checkpoints, words, need));
    check(checkpoints >= 1, $sformatf("%s: no checkpoint", job.name));
    spill_for(job);
    set_scratch(need);
    watch_slots(job, checkpoints);
    mem_fault(write, slots_lo, slots_hi, decerr);
    since = cycle;
    run_job(job, q, CodeBusError, 1'b0, write ? ClientTbWrite : ClientTbRead, 4_000_000);
    check((write ? slot_writes_seen : slot_reads_seen) > 0 && bus_error_responses > errors_before,
          $sformatf(
          "%s: %0d bursts to the checkpoint slots, %0d error responses",
          job.name,
          write ? slot_writes_seen : slot_reads_seen,
          bus_error_responses - errors_before
          ));
    check_writes_inside(job, since, scratch_base, need);
    mem_fault_clear();

    run_checkpoint_follower($sformatf("traced after the %s", what), 2 + q);
  end
  check_done_exact({"bus errors on checkpoint ", channel_name(write), "s"});
endtask

task automatic test_traceback_checkpoint_write_errors();
  checkpoint_errors(1'b1);
endtask

task automatic test_traceback_checkpoint_read_errors();
  checkpoint_errors(1'b0);
endtask

// A pair of two strips whose banded pass has two windows and one checkpoint:
// SCR_SIZE a page short of B + R ends the job with SPILL_OVERFLOW, and exactly
// B + R traces it. B alone fits in both.
task automatic test_traceback_scratch_need();
  test_start();
  for (int round = 0; round < 2; round++) begin
    uv_job job;
    band_t b;
    int checkpoints;
    int words;
    int len;
    int q;
    longint unsigned need;
    longint unsigned short_size;
    int unsigned since;
    job = checkpoint_job("scratch a page short", 64, rand_range(1000, 1300));
    void'(prepare_single_pair(job, b, checkpoints, words, need));
    len = job.seqs[0].len;
    check(band_strips(b
          ) == 2 && checkpoints == 1 && words > DirectionWindow && words <= 2 * DirectionWindow,
          $sformatf(
          "%s: %0d strips, %0d words, %0d checkpoints, expected 2 strips, 2 windows and one checkpoint",
          job.name,
          band_strips(
              b
          ),
          words,
          checkpoints
          ));
    short_size = need - 4096;
    check(need == boundary_bytes(len) + checkpoint_bytes(len) && boundary_bytes(len) <= short_size,
          $sformatf("%s: need %0d, B %0d", job.name, need, boundary_bytes(len)));
    set_scratch(short_size);
    q = rand_range(0, 3);
    since = cycle;
    run_job(job, q, CodeSpillOverflow, 1'b0, -1, 4_000_000);
    check_writes_inside(job, since, scratch_base, short_size);
    check(writes_in(scratch_base + boundary_bytes(len), scratch_base + short_size, since) == 0,
          $sformatf("%s: the banded pass wrote a checkpoint slot", job.name));

    job.name = "scratch exactly at the need";
    job.tag = $urandom;
    job.ring_addr = alloc.take(SlotBytes * job.ring_size, 32, 32 * $urandom_range(4));
    job.build_image();
    set_scratch(need);
    since = cycle;
    run_traced_job(job, (q + 1 + round) % NumQueues, 4_000_000);
    check_writes_inside(job, since, scratch_base, need);
  end
  check_done_exact("scratch need");
endtask

// Runs of single insertions and deletions taking turns after every 3 or 4
// aligned pairs
function automatic void zigzag_runs(int gaps, ref int runs_op[$], ref int runs_len[$]);
  runs_op.delete();
  runs_len.delete();
  for (int g = 0; g <= gaps; g++) begin
    runs_op.push_back(0);
    runs_len.push_back(rand_range(3, 4));
    if (g == gaps) break;
    runs_op.push_back(g % 2 ? 2 : 1);
    runs_len.push_back(1);
  end
endfunction

// Copy of the query along the given runs, with random residues against the
// query's gaps. A residue against a gap differs from the query residues on
// either side, and so do neighbours in the query, so that moving or dropping a
// gap always loses a match.
function automatic uv_sequence add_copy_along(uv_job job, int runs_op[$], int runs_len[$]);
  byte unsigned residues[$];
  int row = 0;
  for (int k = 1; k < job.qlen; k++)
  while (job.query[k] == job.query[k-1]) job.query[k] = 8'($urandom_range(Nucleotide ? 3 : 19));
  foreach (runs_op[r]) begin
    for (int step = 0; step < runs_len[r]; step++) begin
      if (runs_op[r] == 0) residues.push_back(job.query[row]);
      if (runs_op[r] == 2) begin
        byte unsigned other;
        do
        other = job.random_residue();
        while ((row > 0 && other == job.query[row-1]) ||
               (row < job.qlen && other == job.query[row]));
        residues.push_back(other);
      end
      if (runs_op[r] != 2) row++;
    end
  end
  check(row == job.qlen, $sformatf("%s: the runs take %0d of %0d rows", job.name, row, job.qlen));
  return add_residues(job, residues);
endfunction

// A transcript of more than 512 runs under random read latency
task automatic test_traceback_long_transcript();
  uv_job job;
  int runs_op[$];
  int runs_len[$];
  int longest_before = uv_trace_check::longest_ops;
  bit found = 1'b0;
  test_start();
  max_cycles = 6_000_000;
  for (int attempt = 0; attempt < 10 && !found; attempt++) begin
    int rows = 0;
    int violations;
    int rescored;
    int k;
    expected_t x;
    job = new_job("transcript of more than 512 runs");
    plain_scores(job);
    job.gap_open  = Nucleotide ? 4 : 6;
    job.gap_ext   = 1;
    job.threshold = 200;
    zigzag_runs(rand_range(270, 300), runs_op, runs_len);
    foreach (runs_op[r]) if (runs_op[r] != 2) rows += runs_len[r];
    plain_query(job, rows);
    void'(add_copy_along(job, runs_op, runs_len));
    job.run_model();
    k = job.find_result(0, 0);
    x = model_header(job, k);
    uv_model_clear_runs();
    foreach (runs_op[r]) uv_model_add_run(runs_op[r], runs_len[r]);
    violations =
        uv_model_rescore(job.model, k, 1, 1, job.qlen, job.seqs[0].len, BandMargin, rescored);
    found = x.status == 0 && !x.limit && !x.band && x.start_row == 1 && x.start_col == 1 &&
        x.end_row == job.qlen && x.end_col == job.seqs[0].len && violations == 0 &&
        rescored == x.score && runs_op.size() > 512;
    note($sformatf(
         "%s: attempt %0d, %0d rows, %0d runs built, score %0d, built alignment rescores to %0d with violations %b, model (%0d, %0d) to (%0d, %0d) BAND %0d",
         job.name,
         attempt,
         job.qlen,
         runs_op.size(),
         x.score,
         rescored,
         violations,
         x.start_row,
         x.start_col,
         x.end_row,
         x.end_col,
         x.band
         ));
  end
  check(found, $sformatf("%s: no optimal zigzag copy in 10 attempts", job.name));
  add_short_sequences(job, 2);
  prepare_traced(job, 1);
  spill_for(job);
  set_scratch(staircase_need(job));
  u_mem.set_read_latency(1, 200);
  uv_trace_check::longest_ops = 0;
  run_traced_job(job, rand_range(0, 3), 6_000_000);
  check(uv_trace_check::longest_ops > 512, $sformatf(
        "%s: longest transcript checked has %0d runs, expected more than 512",
        job.name,
        uv_trace_check::longest_ops
        ));
  if (longest_before > uv_trace_check::longest_ops) uv_trace_check::longest_ops = longest_before;
  note($sformatf("traceback cover: %s", trace_cover()));
  check_done_exact(job.name);
endtask

`UV_TB_TEST(traceback_staircase)
`UV_TB_TEST(traceback_checkpoints)
`UV_TB_TEST(traceback_checkpoint_abort)
`UV_TB_TEST(traceback_checkpoint_write_errors)
`UV_TB_TEST(traceback_checkpoint_read_errors)
`UV_TB_TEST(traceback_scratch_need)
`UV_TB_TEST(traceback_long_transcript)
