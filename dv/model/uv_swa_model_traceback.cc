// Traceback reference: exact score and end cell, anchored start cell and band

#include <algorithm>
#include <cstdint>
#include <vector>

bool uv_model_pair_inputs(int handle, int k, std::vector<uint8_t> *query, std::vector<uint8_t> *db,
                          int score[32][32], int *gap_open, int *gap_ext);

extern "C" void uv_model_exact_end(int handle, int k, int *score, int *limit, int *end_row, int *end_col);

namespace {

constexpr int64_t kNone = INT64_MIN / 4;

constexpr int kStripRows = 32;
constexpr int kStripExtraWords = 67;
constexpr int kWindowWords = 2048;
constexpr int64_t kPageBytes = 4096;

// Staircase band of a pair: strips of 32 rows counted up from the end row, each
// with its own window of columns
struct Band {
  int is, js, ie, je, dl, dh;

  Band(int is_, int js_, int ie_, int je_, int margin = 16) : is(is_), js(js_), ie(ie_), je(je_) {
    dl = std::min(js - is, je - ie) - margin;
    dh = std::max(js - is, je - ie) + margin;
  }
  int strips() const { return (ie - is) / kStripRows + 1; }
  int top(int t) const { return std::max(is, ie - kStripRows * t - (kStripRows - 1)); }
  int bottom(int t) const { return ie - kStripRows * t; }
  int first_col(int t) const { return std::max(js, top(t) + dl); }
  int last_col(int t) const { return std::min(je, bottom(t) + dh); }
  int width(int t) const { return last_col(t) - first_col(t) + 1; }
  int words(int t) const { return width(t) + kStripExtraWords; }
  bool checkpoint(int t, int first_word) const {
    return t > 0 && (first_word + words(t) - 1) / kWindowWords != (first_word - 1) / kWindowWords;
  }
  bool inside(int i, int j) const {
    if (i < is || i > ie) return false;
    const int t = (ie - i) / kStripRows;
    return j >= first_col(t) && j <= last_col(t);
  }
};

struct Pair {
  std::vector<uint8_t> query;
  std::vector<uint8_t> db;
  int score[32][32];
  int64_t o = 0;
  int64_t e = 0;

  int64_t w(int i, int j) const { return score[query[i - 1]][db[j - 1]]; }
};

// Reverse pass from the end cell. After a step into point (i, j), x and y are
// the best rest of the alignment when that step was an insertion or a deletion,
// and d is the best alignment that starts with the aligned pair at (i, j). The
// start is the cell with d equal to s of highest column, then highest row.
void start_cell(const Pair &p, int64_t s, int ie, int je, int *is, int *js, bool *over) {
  auto minus = [](int64_t v, int64_t cost) { return v == kNone ? kNone : v - cost; };
  std::vector<int64_t> x_below(je + 2, kNone), d_below(je + 2, kNone);
  std::vector<int64_t> x_row(je + 2, kNone), y_row(je + 2, kNone), d_row(je + 2, kNone);
  *is = 0;
  *js = 0;
  *over = false;
  for (int i = ie; i >= 1; i--) {
    y_row[je + 1] = kNone;
    d_row[je + 1] = kNone;
    for (int j = je; j >= 1; j--) {
      const int64_t diagonal = d_below[j + 1];
      const int64_t insert_next = x_below[j];
      const int64_t delete_next = y_row[j + 1];
      const int64_t m =
          (i == ie && j == je) ? 0 : std::max({diagonal, minus(insert_next, p.o), minus(delete_next, p.o)});
      x_row[j] = std::max({minus(insert_next, p.e), diagonal, minus(delete_next, p.o)});
      y_row[j] = std::max({minus(delete_next, p.e), diagonal, minus(insert_next, p.o)});
      d_row[j] = m == kNone ? kNone : m + p.w(i, j);
      if (d_row[j] > s) *over = true;
      if (d_row[j] == s && (j > *js || (j == *js && i > *is))) {
        *is = i;
        *js = j;
      }
    }
    std::swap(x_below, x_row);
    std::swap(d_below, d_row);
  }
}

// Best alignment from the aligned pair at (is, js) to the aligned pair at
// (ie, je) whose every cell lies inside the band
int64_t banded_score(const Pair &p, int is, int js, int ie, int je) {
  const Band band(is, js, ie, je);
  auto inside = [&](int i, int j) { return band.inside(i, j); };
  auto minus = [](int64_t v, int64_t cost) { return v == kNone ? kNone : v - cost; };
  const int width = je - js + 1;
  std::vector<int64_t> a_up(width + 1, kNone), e_up(width + 1, kNone), f_up(width + 1, kNone);
  std::vector<int64_t> a_row(width + 1, kNone), e_row(width + 1, kNone), f_row(width + 1, kNone);
  for (int i = is; i <= ie; i++) {
    for (int j = js; j <= je; j++) {
      const int c = j - js + 1;
      if (!inside(i, j)) {
        a_row[c] = e_row[c] = f_row[c] = kNone;
        continue;
      }
      int64_t a;
      if (i == is && j == js) {
        a = p.w(i, j);
      } else {
        const int64_t before = (c > 1 && i > is) ? std::max({a_up[c - 1], e_up[c - 1], f_up[c - 1]}) : kNone;
        a = before == kNone ? kNone : before + p.w(i, j);
      }
      const int64_t left_a = c > 1 ? a_row[c - 1] : kNone;
      const int64_t left_e = c > 1 ? e_row[c - 1] : kNone;
      const int64_t left_f = c > 1 ? f_row[c - 1] : kNone;
      const int64_t up_a = i > is ? a_up[c] : kNone;
      const int64_t up_e = i > is ? e_up[c] : kNone;
      const int64_t up_f = i > is ? f_up[c] : kNone;
      a_row[c] = a;
      e_row[c] = std::max({minus(left_a, p.o), minus(left_e, p.e), minus(left_f, p.o)});
      f_row[c] = std::max({minus(up_a, p.o), minus(up_f, p.e), minus(up_e, p.o)});
    }
    std::swap(a_up, a_row);
    std::swap(e_up, e_row);
    std::swap(f_up, f_row);
  }
  return a_up[width];
}

}  // namespace

// Band test for the rescoring in the job model
bool uv_model_in_band(int is, int js, int ie, int je, int margin, int i, int j) {
  return Band(is, js, ie, je, margin).inside(i, j);
}

extern "C" {

// Header fields of the transcript of result k. Returns 0, or -1 when the
// pair is unknown or the passes disagree (a start scoring above the exact score).
int uv_model_traceback(int handle, int k, int *score, int *limit, int *band, int *start_row, int *start_col,
                       int *end_row, int *end_col) {
  Pair p;
  int o, e;
  *score = *limit = *band = *start_row = *start_col = *end_row = *end_col = 0;
  if (!uv_model_pair_inputs(handle, k, &p.query, &p.db, p.score, &o, &e)) return -1;
  p.o = o;
  p.e = e;
  uv_model_exact_end(handle, k, score, limit, end_row, end_col);
  if (*limit || *score == 0) return 0;
  bool over;
  start_cell(p, *score, *end_row, *end_col, start_row, start_col, &over);
  if (over || *start_row == 0) return -1;
  *band = banded_score(p, *start_row, *start_col, *end_row, *end_col) != *score;
  return 0;
}

// Strip geometry of the banded pass of a pair traced from (is, js) to (ie, je).
// Strip t has rows top to bottom and the window first_col to last_col.
int uv_model_band_strips(int is, int js, int ie, int je) { return Band(is, js, ie, je).strips(); }

void uv_model_band_window(int is, int js, int ie, int je, int t, int *top, int *bottom, int *first_col,
                          int *last_col) {
  const Band band(is, js, ie, je);
  *top = band.top(t);
  *bottom = band.bottom(t);
  *first_col = band.first_col(t);
  *last_col = band.last_col(t);
}

// First direction word W(t) of strip t, and the total for t = strips
int uv_model_band_strip_word(int is, int js, int ie, int je, int t) {
  const Band band(is, js, ie, je);
  int word = 0;
  for (int s = 0; s < t && s < band.strips(); s++) word += band.words(s);
  return word;
}

// Checkpoint slot of strip t, or -1 when the strip is no checkpoint
int uv_model_band_checkpoint(int is, int js, int ie, int je, int t) {
  const Band band(is, js, ie, je);
  int word = 0, slot = 0;
  for (int s = 0; s < band.strips(); s++) {
    const bool checkpoint = band.checkpoint(s, word);
    if (s == t) return checkpoint ? slot : -1;
    slot += checkpoint;
    word += band.words(s);
  }
  return -1;
}

int uv_model_band_checkpoints(int is, int js, int ie, int je) {
  const Band band(is, js, ie, je);
  int word = 0, slot = 0;
  for (int s = 0; s < band.strips(); s++) {
    slot += band.checkpoint(s, word);
    word += band.words(s);
  }
  return slot;
}

// Scratch bytes B + C x R for a database sequence of seq_len residues and
// checkpoints checkpoints
long long uv_model_scratch_bytes(int seq_len, int checkpoints) {
  auto pages = [](int64_t bytes) { return (bytes + kPageBytes - 1) / kPageBytes * kPageBytes; };
  return pages(8 * int64_t(seq_len)) + checkpoints * pages(4 * (int64_t(seq_len) + 1));
}

// Scratch need of result k: B alone when the pair has no start cell (LIMIT or
// score 0), else B + C x R of its banded pass. Returns -1 for an unknown pair.
long long uv_model_scratch_need(int handle, int k) {
  Pair p;
  int o, e;
  if (!uv_model_pair_inputs(handle, k, &p.query, &p.db, p.score, &o, &e)) return -1;
  int score, limit, band, is, js, ie, je;
  if (uv_model_traceback(handle, k, &score, &limit, &band, &is, &js, &ie, &je) != 0) return -1;
  const int checkpoints = is == 0 ? 0 : uv_model_band_checkpoints(is, js, ie, je);
  return uv_model_scratch_bytes(p.db.size(), checkpoints);
}
}
