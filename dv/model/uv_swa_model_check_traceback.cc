// Traceback model against full matrices and, for tiny pairs, every alignment

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

extern "C" {
int uv_model_new_job(int nucleotide, int gap_open, int gap_ext, int threshold, int fwd, int rev);
void uv_model_free_job(int handle);
void uv_model_set_score(int handle, int query_res, int db_res, int score);
void uv_model_set_nucleotide_scores(int handle, int match, int mismatch, int nscore);
void uv_model_add_query_residue(int handle, int residue);
void uv_model_begin_sequence(int handle, int index, long long addr);
void uv_model_add_sequence_residue(int handle, int residue);
void uv_model_run(int handle);
int uv_model_num_results(int handle);
void uv_model_clear_runs();
void uv_model_add_run(int op, int len);
int uv_model_rescore(int handle, int k, int start_row, int start_col, int end_row, int end_col, int band_margin,
                     int *score);
int uv_model_traceback(int handle, int k, int *score, int *limit, int *band, int *start_row, int *start_col,
                       int *end_row, int *end_col);
int uv_model_band_strips(int is, int js, int ie, int je);
void uv_model_band_window(int is, int js, int ie, int je, int t, int *top, int *bottom, int *first_col,
                          int *last_col);
int uv_model_band_strip_word(int is, int js, int ie, int je, int t);
int uv_model_band_checkpoint(int is, int js, int ie, int je, int t);
int uv_model_band_checkpoints(int is, int js, int ie, int je);
long long uv_model_scratch_bytes(int seq_len, int checkpoints);
long long uv_model_scratch_need(int handle, int k);
}

bool uv_model_in_band(int is, int js, int ie, int je, int margin, int i, int j);

namespace {

constexpr int64_t kNone = INT64_MIN / 4;

struct Case {
  std::vector<int> query;
  std::vector<int> db;
  int w[32][32];
  int o, e;
};

struct Header {
  int64_t score = 0;
  int limit = 0, band = 0, start_row = 0, start_col = 0, end_row = 0, end_col = 0;
  std::vector<std::pair<int, int>> runs;
};

struct Counts {
  int pairs = 0, limits = 0, bands = 0, tied_starts = 0, gapped = 0, enumerated = 0, failures = 0;
};

// Column window of every row of the staircase band, walking its strips of 32
// rows up from the end row. Rows outside the pair get an empty window.
struct Staircase {
  std::vector<int> lo, hi;

  Staircase(int is, int js, int ie, int je) : lo(ie + 2, 1), hi(ie + 2, 0) {
    const int dl = std::min(js - is, je - ie) - 16, dh = std::max(js - is, je - ie) + 16;
    for (int bottom = ie; bottom >= is; bottom -= 32) {
      const int top = std::max(is, bottom - 31);
      for (int i = top; i <= bottom; i++) {
        lo[i] = std::max(js, top + dl);
        hi[i] = std::min(je, bottom + dh);
      }
    }
  }
  bool inside(int i, int j) const { return i >= 0 && i < int(lo.size()) && j >= lo[i] && j <= hi[i]; }
};

// Direction words of the banded pass, word by word: the strip of every word
// and the checkpoint strips, from the staircase's rows
struct Words {
  std::vector<int> width, first, checkpoints;
  int total = 0;

  Words(int is, int js, int ie, int je) {
    const Staircase band(is, js, ie, je);
    for (int bottom = ie; bottom >= is; bottom -= 32) width.push_back(band.hi[bottom] - band.lo[bottom] + 1);
    std::vector<int> owner;
    for (int t = 0; t < int(width.size()); t++) {
      first.push_back(owner.size());
      for (int w = 0; w < width[t] + 67; w++) owner.push_back(t);
    }
    total = owner.size();
    for (int w = 0; w < total; w += 2048)
      if (owner[w] > 0 && (checkpoints.empty() || checkpoints.back() != owner[w])) checkpoints.push_back(owner[w]);
  }
};

// Scratch bytes from the specification's rule, in pages of 4 KB
long long scratch_bytes(long long seq_len, long long checkpoints) {
  const long long b = (8 * seq_len + 4095) / 4096 * 4096, r = (4 * (seq_len + 1) + 4095) / 4096 * 4096;
  return b + checkpoints * r;
}

// Model's strip geometry, words and checkpoints against Words; returns failures
int check_words(int is, int js, int ie, int je) {
  const Staircase band(is, js, ie, je);
  const Words words(is, js, ie, je);
  const int strips = uv_model_band_strips(is, js, ie, je);
  bool same = strips == int(words.width.size()) &&
              uv_model_band_strip_word(is, js, ie, je, strips) == words.total &&
              uv_model_band_checkpoints(is, js, ie, je) == int(words.checkpoints.size());
  for (int t = 0; same && t < strips; t++) {
    int top, bottom, first_col, last_col;
    uv_model_band_window(is, js, ie, je, t, &top, &bottom, &first_col, &last_col);
    const int slot = std::find(words.checkpoints.begin(), words.checkpoints.end(), t) - words.checkpoints.begin();
    same = bottom == ie - 32 * t && (top == is || top == bottom - 31) && top >= is && first_col == band.lo[top] &&
           last_col == band.hi[bottom] && last_col - first_col + 1 == words.width[t] &&
           uv_model_band_strip_word(is, js, ie, je, t) == words.first[t] &&
           uv_model_band_checkpoint(is, js, ie, je, t) == (slot < int(words.checkpoints.size()) ? slot : -1);
  }
  if (same) return 0;
  std::printf("%%Error: traceback: strip words of (%d, %d) to (%d, %d) differ from the word count\n", is, js, ie,
              je);
  return 1;
}

// Anchored alignment from an aligned pair at (is, js) to one at (ie, je), over
// full matrices of the three states, optionally kept inside the band. Gives
// the best score and, when runs is set, one alignment that reaches it.
int64_t anchored(const Case &c, int is, int js, int ie, int je, bool banded,
                 std::vector<std::pair<int, int>> *runs) {
  const Staircase band(is, js, ie, je);
  const int rows = ie - is + 1, cols = je - js + 1;
  std::vector<std::vector<int64_t>> a(rows, std::vector<int64_t>(cols, kNone)), e = a, f = a;
  auto ok = [&](int r, int q) { return !banded || band.inside(r + is, q + js); };
  auto w = [&](int r, int q) { return int64_t(c.w[c.query[is + r - 1]][c.db[js + q - 1]]); };
  auto sub = [](int64_t v, int64_t cost) { return v == kNone ? kNone : v - cost; };
  for (int r = 0; r < rows; r++)
    for (int q = 0; q < cols; q++) {
      if (!ok(r, q)) continue;
      if (r == 0 && q == 0) {
        a[r][q] = w(r, q);
        continue;
      }
      if (r > 0 && q > 0) {
        const int64_t before = std::max({a[r - 1][q - 1], e[r - 1][q - 1], f[r - 1][q - 1]});
        if (before != kNone) a[r][q] = before + w(r, q);
      }
      if (q > 0) e[r][q] = std::max({sub(a[r][q - 1], c.o), sub(e[r][q - 1], c.e), sub(f[r][q - 1], c.o)});
      if (r > 0) f[r][q] = std::max({sub(a[r - 1][q], c.o), sub(f[r - 1][q], c.e), sub(e[r - 1][q], c.o)});
    }
  const int64_t best = a[rows - 1][cols - 1];
  if (runs && best != kNone) {
    // Walk back through states, 0 aligned pair, 1 insertion, 2 deletion
    std::vector<int> ops;
    int r = rows - 1, q = cols - 1, state = 0;
    int64_t value = best;
    while (!(r == 0 && q == 0 && state == 0)) {
      ops.push_back(state);
      int64_t target;
      if (state == 0) {
        target = value - w(r, q);
        r--;
        q--;
      } else if (state == 1) {
        r--;
        target = value;
      } else {
        q--;
        target = value;
      }
      const int64_t cand[3] = {a[r][q], f[r][q], e[r][q]};
      int next = -1;
      for (int s = 0; s < 3 && next < 0; s++) {
        if (cand[s] == kNone) continue;
        int64_t cost = 0;
        if (state == 1) cost = s == 1 ? c.e : c.o;
        if (state == 2) cost = s == 2 ? c.e : c.o;
        if (cand[s] - cost == target) next = s;
      }
      if (next < 0) return kNone;
      state = next;
      value = cand[next];
    }
    ops.push_back(0);
    std::reverse(ops.begin(), ops.end());
    runs->clear();
    for (int op : ops) {
      if (!runs->empty() && runs->back().first == op) runs->back().second++;
      else runs->emplace_back(op, 1);
    }
  }
  return best;
}

// Every alignment from (is, js) to (ie, je), for pairs of a few residues
void enumerate(const Case &c, int i, int j, int last, int64_t score, bool in_band, int is, int js, int ie, int je,
               int64_t *best, int64_t *best_banded) {
  in_band = in_band && Staircase(is, js, ie, je).inside(i, j);
  if (i == ie && j == je && last == 0) {
    *best = std::max(*best, score);
    if (in_band) *best_banded = std::max(*best_banded, score);
    return;
  }
  if (i < ie && j < je)
    enumerate(c, i + 1, j + 1, 0, score + c.w[c.query[i]][c.db[j]], in_band, is, js, ie, je, best, best_banded);
  if (i < ie)
    enumerate(c, i + 1, j, 1, score - (last == 1 ? c.e : c.o), in_band, is, js, ie, je, best, best_banded);
  if (j < je)
    enumerate(c, i, j + 1, 2, score - (last == 2 ? c.e : c.o), in_band, is, js, ie, je, best, best_banded);
}

// Header of the traceback rules, from full matrices
Header reference(const Case &c, bool tiny, Counts *counts) {
  const int m = c.query.size(), n = c.db.size();
  std::vector<std::vector<int64_t>> h(m + 1, std::vector<int64_t>(n + 1, 0)), e = h, f = h;
  for (int i = 1; i <= m; i++)
    for (int j = 1; j <= n; j++) {
      e[i][j] = std::max<int64_t>({0, e[i][j - 1] - c.e, h[i][j - 1] - c.o});
      f[i][j] = std::max<int64_t>({0, f[i - 1][j] - c.e, h[i - 1][j] - c.o});
      h[i][j] = std::max<int64_t>({0, e[i][j], f[i][j], h[i - 1][j - 1] + c.w[c.query[i - 1]][c.db[j - 1]]});
    }
  Header x;
  for (int j = 1; j <= n; j++)
    for (int i = 1; i <= m; i++)
      if (h[i][j] > x.score) {
        x.score = h[i][j];
        x.end_row = i;
        x.end_col = j;
      }
  if (x.score >= 32767) {
    x = Header();
    x.score = 32767;
    x.limit = 1;
    return x;
  }
  if (x.score == 0) return x;

  int ties = 0;
  for (int is = 1; is <= x.end_row; is++)
    for (int js = 1; js <= x.end_col; js++) {
      int64_t s;
      if (tiny) {
        int64_t best = kNone, banded = kNone;
        enumerate(c, is, js, 0, c.w[c.query[is - 1]][c.db[js - 1]], true, is, js, x.end_row, x.end_col, &best,
                  &banded);
        s = best;
        if (best != anchored(c, is, js, x.end_row, x.end_col, false, nullptr)) {
          std::printf("%%Error: traceback: enumeration and anchored matrix disagree at start (%d, %d)\n", is, js);
          counts->failures++;
        }
      } else {
        s = anchored(c, is, js, x.end_row, x.end_col, false, nullptr);
      }
      if (s > x.score) {
        std::printf("%%Error: traceback: start (%d, %d) scores %lld above the maximum %lld\n", is, js,
                    (long long)s, (long long)x.score);
        counts->failures++;
      }
      if (s != x.score) continue;
      ties++;
      if (js > x.start_col || (js == x.start_col && is > x.start_row)) {
        x.start_row = is;
        x.start_col = js;
      }
    }
  counts->tied_starts += ties > 1;
  const int64_t banded = anchored(c, x.start_row, x.start_col, x.end_row, x.end_col, true, &x.runs);
  x.band = banded != x.score;
  if (tiny) {
    int64_t best = kNone, best_banded = kNone;
    enumerate(c, x.start_row, x.start_col, 0, c.w[c.query[x.start_row - 1]][c.db[x.start_col - 1]], true,
              x.start_row, x.start_col, x.end_row, x.end_col, &best, &best_banded);
    if (best_banded != banded) {
      std::printf("%%Error: traceback: banded enumeration %lld, banded matrix %lld\n", (long long)best_banded,
                  (long long)banded);
      counts->failures++;
    }
  }
  return x;
}

// Model against the reference for result k of a one-sequence job
void compare(const char *what, int handle, int k, const Case &c, bool tiny, Counts *counts,
             const Header *expected = nullptr) {
  const Header x = reference(c, tiny, counts);
  Header got;
  int score;
  const int status = uv_model_traceback(handle, k, &score, &got.limit, &got.band, &got.start_row, &got.start_col,
                                        &got.end_row, &got.end_col);
  got.score = score;
  counts->pairs++;
  counts->limits += x.limit;
  counts->bands += x.band;
  bool same = status == 0 && got.score == x.score && got.limit == x.limit && got.band == x.band &&
              got.start_row == x.start_row && got.start_col == x.start_col && got.end_row == x.end_row &&
              got.end_col == x.end_col;
  if (expected)
    same = same && x.score == expected->score && x.limit == expected->limit && x.band == expected->band &&
           x.start_row == expected->start_row && x.start_col == expected->start_col &&
           x.end_row == expected->end_row && x.end_col == expected->end_col;
  if (!same) {
    std::printf("%%Error: traceback %s: model %d S %lld L%d B%d (%d,%d)-(%d,%d), reference S %lld L%d B%d "
                "(%d,%d)-(%d,%d)\n",
                what, status, (long long)got.score, got.limit, got.band, got.start_row, got.start_col,
                got.end_row, got.end_col, (long long)x.score, x.limit, x.band, x.start_row, x.start_col,
                x.end_row, x.end_col);
    counts->failures++;
    return;
  }

  // Scratch need from the reference header
  const long long need = scratch_bytes(
      c.db.size(), x.start_row ? Words(x.start_row, x.start_col, x.end_row, x.end_col).checkpoints.size() : 0);
  if (uv_model_scratch_need(handle, k) != need) {
    std::printf("%%Error: traceback %s: scratch need %lld, reference %lld\n", what, uv_model_scratch_need(handle, k),
                need);
    counts->failures++;
  }

  // The reference transcript must rescore to S, and a changed one must not pass
  if (x.limit || x.score == 0 || x.band) return;
  bool gaps = false;
  uv_model_clear_runs();
  for (auto &run : x.runs) {
    uv_model_add_run(run.first, run.second);
    gaps = gaps || run.first != 0;
  }
  counts->gapped += gaps;
  int rescored;
  int violations = uv_model_rescore(handle, k, x.start_row, x.start_col, x.end_row, x.end_col, 16, &rescored);
  if (violations != 0 || rescored != x.score) {
    std::printf("%%Error: traceback %s: reference transcript rescores to %d with violations %x, S %lld\n", what,
                rescored, violations, (long long)x.score);
    counts->failures++;
  }
  if (x.runs.size() >= 3) {
    uv_model_clear_runs();
    for (size_t r = 0; r < x.runs.size(); r++)
      uv_model_add_run(x.runs[r].first, x.runs[r].second + (r == 1 ? 1 : 0));
    violations = uv_model_rescore(handle, k, x.start_row, x.start_col, x.end_row, x.end_col, 16, &rescored);
    if (violations == 0) {
      std::printf("%%Error: traceback %s: a lengthened run still ends at the end cell\n", what);
      counts->failures++;
    }
  }
}

// One sequence job of the model for a case; strand 1 scores the reverse complement
int model_job(const Case &c, bool nucleotide, int strand, const int nucleotide_scores[3]) {
  const int handle = uv_model_new_job(nucleotide, c.o, c.e, 1, strand == 0, strand == 1);
  if (nucleotide)
    uv_model_set_nucleotide_scores(handle, nucleotide_scores[0], nucleotide_scores[1], nucleotide_scores[2]);
  else
    for (int a = 0; a < 32; a++)
      for (int b = 0; b < 32; b++) uv_model_set_score(handle, a, b, c.w[a][b]);
  for (int r : c.query) uv_model_add_query_residue(handle, r);
  uv_model_begin_sequence(handle, 0, 0);
  std::vector<int> forward = c.db;
  if (strand) {
    std::reverse(forward.begin(), forward.end());
    for (int &r : forward)
      if (r < 4) r = 3 - r;
  }
  for (int r : forward) uv_model_add_sequence_residue(handle, r);
  uv_model_run(handle);
  return handle;
}

void nucleotide_matrix(int w[32][32], int match, int mismatch, int nscore) {
  for (int a = 0; a < 32; a++)
    for (int b = 0; b < 32; b++) w[a][b] = (a == 4 || b == 4) ? nscore : (a == b ? match : mismatch);
}

}  // namespace

// Returns the number of failures and adds the number of checks made
int check_traceback(int *checks) {
  std::mt19937 rng(31415926);
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  Counts counts;

  // Band of the specification's example, (1, 1) to (40, 40), and the model's
  // band against the staircase on random geometries
  {
    const Staircase band(1, 1, 40, 40);
    const bool example = band.lo[9] == 1 && band.hi[9] == 40 && band.lo[40] == 1 && band.hi[40] == 40 &&
                         band.lo[1] == 1 && band.hi[1] == 24 && band.lo[8] == 1 && band.hi[8] == 24;
    if (!example) {
      std::printf("%%Error: traceback: staircase of (1, 1) to (40, 40) differs from the example\n");
      counts.failures++;
    }
  }
  for (int trial = 0; trial < 2000; trial++) {
    const int is = pick(1, 300), js = pick(1, 300);
    const int ie = is + pick(0, trial % 2 ? 40 : 400), je = js + pick(0, trial % 3 ? 40 : 400);
    const Staircase band(is, js, ie, je);
    for (int probe = 0; probe < 200; probe++) {
      const int i = pick(is - 2, ie + 2), j = pick(js - 40, je + 40);
      if (uv_model_in_band(is, js, ie, je, 16, i, j) != band.inside(i, j)) {
        std::printf("%%Error: traceback: band of (%d, %d) to (%d, %d) at cell (%d, %d): model %d, staircase %d\n",
                    is, js, ie, je, i, j, uv_model_in_band(is, js, ie, je, 16, i, j), band.inside(i, j));
        counts.failures++;
        trial = 2000;
        break;
      }
    }
  }

  // Direction words and scratch need of the specification's example, a
  // 1000 x 1000 pair from (501, 1) to (1000, 1000), and of random geometries
  {
    const Words words(501, 1, 1000, 1000);
    const int narrowest = *std::min_element(words.width.begin(), words.width.end());
    const int widest = *std::max_element(words.width.begin(), words.width.end());
    const long long need = uv_model_scratch_bytes(1000, uv_model_band_checkpoints(501, 1, 1000, 1000));
    if (words.width.size() != 16 || narrowest != 536 || widest != 564 || words.total != 10052 ||
        words.checkpoints != std::vector<int>{3, 6, 9, 13} || need != 24 * 1024 ||
        scratch_bytes(1000, 4) != 24 * 1024) {
      std::printf("%%Error: traceback: example from (501, 1) to (1000, 1000) gives %zu strips of %d to %d columns, "
                  "%d words, %zu checkpoints, %lld bytes\n",
                  words.width.size(), narrowest, widest, words.total, words.checkpoints.size(), need);
      counts.failures++;
    }
    counts.failures += check_words(501, 1, 1000, 1000);
    counts.failures += check_words(1, 1, 8192, 65535);
  }
  for (int trial = 0; trial < 400; trial++) {
    const int is = pick(1, 2000), js = pick(1, 2000);
    const int ie = is + pick(0, trial % 2 ? 200 : 3000), je = js + pick(0, trial % 3 ? 300 : 6000);
    counts.failures += check_words(is, js, ie, je);
    const int length = je + pick(0, 5000);
    const int checkpoints = uv_model_band_checkpoints(is, js, ie, je);
    if (uv_model_scratch_bytes(length, checkpoints) != scratch_bytes(length, checkpoints)) {
      std::printf("%%Error: traceback: scratch bytes of length %d with %d checkpoints\n", length, checkpoints);
      counts.failures++;
    }
  }

  // Review examples: ACGG against ATGG, and AA against A
  for (int e = 0; e <= 5; e++) {
    Case c;
    const int scores[3] = {1, -1, -1};
    nucleotide_matrix(c.w, 1, -1, -1);
    c.o = 5;
    c.e = e;
    c.query = {0, 1, 2, 2};
    c.db = {0, 3, 2, 2};
    Header expected;
    expected.score = 2;
    expected.start_row = expected.start_col = 3;
    expected.end_row = expected.end_col = 4;
    const int handle = model_job(c, true, 0, scores);
    compare("ACGG against ATGG", handle, 0, c, true, &counts, &expected);
    uv_model_free_job(handle);
  }
  {
    Case c;
    const int scores[3] = {1, -1, -1};
    nucleotide_matrix(c.w, 1, -1, -1);
    c.o = 5;
    c.e = 1;
    c.query = {0, 0};
    c.db = {0};
    Header expected;
    expected.score = 1;
    expected.start_row = expected.start_col = 1;
    expected.end_row = expected.end_col = 1;
    const int handle = model_job(c, true, 0, scores);
    compare("AA against A", handle, 0, c, true, &counts, &expected);
    uv_model_free_job(handle);
  }

  // Random pairs: tiny ones against every alignment, small ones against full matrices
  for (int trial = 0; trial < 1500; trial++) {
    const bool tiny = trial < 700;
    const bool nucleotide = pick(0, 1);
    Case c;
    c.o = pick(0, 8);
    c.e = pick(0, c.o);
    int scores[3] = {pick(-3, 6), pick(-6, 2), pick(-3, 2)};
    int alpha = 4;
    if (nucleotide) {
      nucleotide_matrix(c.w, scores[0], scores[1], scores[2]);
      alpha = 5;
    } else {
      alpha = pick(1, 32);
      for (int a = 0; a < 32; a++)
        for (int b = 0; b < 32; b++) c.w[a][b] = pick(0, 3) == 0 ? pick(-32, 31) : (a == b ? pick(1, 9) : pick(-6, 2));
    }
    c.query.resize(tiny ? pick(1, 5) : pick(1, 24));
    c.db.resize(tiny ? pick(1, 5) : pick(1, 24));
    for (int &r : c.query) r = pick(0, alpha - 1);
    for (int &r : c.db) r = pick(0, alpha - 1);
    if (!tiny && pick(0, 1)) {
      // A stretch of the query with two residues left out, for tied and gapped alignments
      const int at = pick(0, int(c.db.size()) - 1);
      const int skip = pick(1, int(c.query.size()));
      for (int k = 0, q = 0; at + k < int(c.db.size()) && q < int(c.query.size()); k++, q++) {
        if (q == skip) q += 2;
        if (q < int(c.query.size())) c.db[at + k] = c.query[q];
      }
    }
    const int strand = nucleotide ? pick(0, 1) : 0;
    const int handle = model_job(c, nucleotide, strand, scores);
    compare(tiny ? "tiny pair" : "small pair", handle, 0, c, tiny, &counts);
    uv_model_free_job(handle);
  }

  // Alignments that leave the band: two opposite gaps of 15 to 30 around a
  // strong middle stretch, and a single long gap that stays inside
  for (int trial = 0; trial < 48; trial++) {
    Case c;
    const int scores[3] = {5, -4, -1};
    nucleotide_matrix(c.w, 5, -4, -1);
    c.o = pick(3, 8);
    c.e = pick(0, 1);
    const int shift = 15 + trial % 16;
    std::vector<int> p1(12), p2(24), p3(12), gap_db(shift), gap_query(shift);
    for (auto *v : {&p1, &p2, &p3, &gap_db, &gap_query})
      for (int &r : *v) r = pick(0, 3);
    c.query = p1;
    c.db = p1;
    c.db.insert(c.db.end(), gap_db.begin(), gap_db.end());
    c.db.insert(c.db.end(), p2.begin(), p2.end());
    c.query.insert(c.query.end(), p2.begin(), p2.end());
    if (trial % 3 != 2) c.query.insert(c.query.end(), gap_query.begin(), gap_query.end());
    c.query.insert(c.query.end(), p3.begin(), p3.end());
    c.db.insert(c.db.end(), p3.begin(), p3.end());
    const int handle = model_job(c, true, 0, scores);
    compare("band exit", handle, 0, c, false, &counts);
    uv_model_free_job(handle);
  }

  // Detours along the staircase's edge: a deletion of g, a short strong stretch
  // on diagonal g and an insertion of g back, placed at random rows so that the
  // detour crosses strip boundaries just inside or just outside the windows.
  // Every other pair swaps query and sequence to take the detour below the diagonal.
  const int bands_before_edge = counts.bands;
  for (int trial = 0; trial < 240; trial++) {
    Case c;
    const int scores[3] = {5, -4, -1};
    nucleotide_matrix(c.w, 5, -4, -1);
    c.o = pick(2, 5);
    c.e = 0;
    const int g = pick(14, 34);
    std::vector<int> p1(pick(8, 40)), p2(pick(6, 20)), p3(pick(4, 10)), gap_db(g), gap_query(g);
    for (auto *v : {&p1, &p2, &p3, &gap_db, &gap_query})
      for (int &r : *v) r = pick(0, 3);
    c.query = p1;
    c.db = p1;
    c.db.insert(c.db.end(), gap_db.begin(), gap_db.end());
    c.db.insert(c.db.end(), p2.begin(), p2.end());
    c.query.insert(c.query.end(), p2.begin(), p2.end());
    c.query.insert(c.query.end(), gap_query.begin(), gap_query.end());
    c.query.insert(c.query.end(), p3.begin(), p3.end());
    c.db.insert(c.db.end(), p3.begin(), p3.end());
    if (trial % 2) std::swap(c.query, c.db);
    const int handle = model_job(c, true, 0, scores);
    compare("band edge", handle, 0, c, false, &counts);
    uv_model_free_job(handle);
  }
  const int edge_exits = counts.bands - bands_before_edge;

  // Exact scores at the 16-bit limit: 1056 x 31 = 32736, 1057 x 31 = 32767
  for (int length : {1056, 1057, 1058}) {
    Case c;
    for (int a = 0; a < 32; a++)
      for (int b = 0; b < 32; b++) c.w[a][b] = a == b ? 31 : -5;
    c.o = 11;
    c.e = 1;
    c.query.assign(length, 7);
    c.db.assign(length, 7);
    const int handle = model_job(c, false, 0, nullptr);
    int score, limit, band, sr, sc, er, ec;
    uv_model_traceback(handle, 0, &score, &limit, &band, &sr, &sc, &er, &ec);
    const bool want_limit = length >= 1057;
    counts.pairs++;
    counts.limits += limit;
    if (limit != want_limit || score != (want_limit ? 32767 : 32736) || (limit && (sr | sc | er | ec | band)) ||
        (!limit && (sr != 1 || sc != 1 || er != length || ec != length || band))) {
      std::printf("%%Error: traceback limit case %d: S %d LIMIT %d (%d,%d)-(%d,%d)\n", length, score, limit, sr,
                  sc, er, ec);
      counts.failures++;
    }
    uv_model_free_job(handle);
  }

  std::printf("model_check: traceback %d pairs, %d enumerated tiny, %d at the limit, %d band exits, %d tied "
              "starts, %d gapped transcripts\n",
              counts.pairs, 700, counts.limits, counts.bands, counts.tied_starts, counts.gapped);
  std::printf("model_check: traceback band edge, %d of 240 detours leave the band\n", edge_exits);
  if (edge_exits < 5 || edge_exits > 235) {
    std::printf("%%Error: traceback: band edge detours are all inside or all outside the band\n");
    counts.failures++;
  }
  if (counts.bands < 10 || counts.tied_starts < 20 || counts.gapped < 20 || counts.limits < 1) {
    std::printf("%%Error: traceback: stimulus missed band exits, tied starts, gaps or the limit\n");
    counts.failures++;
  }
  *checks += counts.pairs;
  return counts.failures;
}
