// Reference model against a full-matrix evaluation of the score recurrences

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
int uv_model_num_list(int handle);
int uv_model_list_result(int handle, int rank);
void uv_model_get_result(int handle, int k, int *index, int *strand, int *score, int *sat, int *end_col,
                         long long *exact, int *max_columns, int *len, long long *addr, int *is_hit);
void uv_model_exact_end(int handle, int k, int *score, int *limit, int *end_row, int *end_col);
void uv_model_clear_runs();
void uv_model_add_run(int op, int len);
int uv_model_rescore(int handle, int k, int start_row, int start_col, int end_row, int end_col, int band_margin,
                     int *score);
void uv_model_row_state(int handle, int k, int rows);
int uv_model_row_h(int j);
int uv_model_row_f(int j);
void uv_model_row_best(int *score, int *col);
}

int check_traceback(int *checks);
int check_packed(int *checks);

namespace {

using Matrix = std::vector<std::vector<int64_t>>;

struct Expected {
  int index, strand, score, sat, end_col, hit;
  int64_t exact;
  int exact_row, exact_col;
};

// Full H matrix of the Scores section, with or without the clamp
Matrix full_matrix(const std::vector<int> &q, const std::vector<int> &d, const int w[32][32], int o, int e,
                   bool clamp) {
  const size_t m = q.size(), n = d.size();
  Matrix h(m + 1, std::vector<int64_t>(n + 1, 0)), ev = h, fv = h;
  for (size_t i = 1; i <= m; i++)
    for (size_t j = 1; j <= n; j++) {
      ev[i][j] = std::max<int64_t>({0, ev[i][j - 1] - e, h[i][j - 1] - o});
      fv[i][j] = std::max<int64_t>({0, fv[i - 1][j] - e, h[i - 1][j] - o});
      int64_t v = std::max<int64_t>({0, ev[i][j], fv[i][j], h[i - 1][j - 1] + w[q[i - 1]][d[j - 1]]});
      h[i][j] = clamp ? std::min<int64_t>(1023, v) : v;
    }
  return h;
}

// Maximum, and its cell of lowest column and then lowest row
void best_cell(const Matrix &h, int64_t *best, int *row, int *col) {
  *best = 0;
  *row = 0;
  *col = 0;
  for (size_t j = 1; j < h[0].size(); j++)
    for (size_t i = 1; i < h.size(); i++)
      if (h[i][j] > *best) {
        *best = h[i][j];
        *row = i;
        *col = j;
      }
}

// The query split into strips of the given number of rows. Each strip starts
// from the 10-bit H and F of the previous strip's last row, tracks its own best
// from zero and merges it by higher score, then lower column.
struct Strips {
  int score = 0;
  int end_col = 0;
  std::vector<int> boundary_h, boundary_f;
  int boundary_best = 0;
  int boundary_col = 0;
};

Strips strip_pass(const std::vector<int> &q, const std::vector<int> &d, const int w[32][32], int o, int e,
                  int rows) {
  const int m = q.size(), n = d.size();
  Strips out;
  std::vector<int> spill_h(n + 1, 0), spill_f(n + 1, 0);
  for (int top = 0; top < m; top += rows) {
    std::vector<int> h_up = spill_h, f_up = spill_f, h_row(n + 1, 0), f_row(n + 1, 0);
    int best = 0, col = 0;
    for (int i = top + 1; i <= std::min(m, top + rows); i++) {
      int e_left = 0;
      for (int j = 1; j <= n; j++) {
        const int ev = std::max({0, e_left - e, h_row[j - 1] - o});
        const int fv = std::max({0, f_up[j] - e, h_up[j] - o});
        const int hv = std::min(1023, std::max({0, ev, fv, h_up[j - 1] + w[q[i - 1]][d[j - 1]]}));
        h_row[j] = hv;
        f_row[j] = fv;
        e_left = ev;
        if (hv > best || (hv == best && hv > 0 && j < col)) {
          best = hv;
          col = j;
        }
      }
      std::swap(h_up, h_row);
      std::swap(f_up, f_row);
    }
    if (best > out.score || (best == out.score && best > 0 && col < out.end_col)) {
      out.score = best;
      out.end_col = col;
    }
    if (top + rows < m) {
      for (int j = 1; j <= n; j++) {
        spill_h[j] = h_up[j] & 1023;
        spill_f[j] = f_up[j] & 1023;
      }
      out.boundary_h = spill_h;
      out.boundary_f = spill_f;
      out.boundary_best = out.score;
      out.boundary_col = out.end_col;
    }
  }
  return out;
}

}  // namespace

int main() {
  std::mt19937 rng(20261220);
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  int failures = 0;
  int saturated = 0;
  int compared = 0;
  int strip_checks = 0;

  for (int trial = 0; trial < 300; trial++) {
    const bool nucleotide = pick(0, 4) < 2;
    const int o = pick(0, 12), e = pick(0, o), threshold = pick(0, 40);
    int fwd = 1, rev = 0, alpha = 5;
    int w[32][32];
    if (nucleotide) {
      const int strands = pick(1, 3);
      fwd = strands & 1;
      rev = strands >> 1;
      const int match = pick(-5, 31), mismatch = pick(-31, 3), nscore = pick(-5, 5);
      for (int a = 0; a < 32; a++)
        for (int b = 0; b < 32; b++) w[a][b] = (a == 4 || b == 4) ? nscore : (a == b ? match : mismatch);
    } else {
      const bool high = pick(0, 9) < 3;
      alpha = pick(1, 32);
      for (int a = 0; a < 32; a++)
        for (int b = 0; b < 32; b++)
          w[a][b] = pick(0, 4) == 0 ? pick(-32, 31) : (a == b ? pick(high ? 10 : 2, high ? 31 : 11) : pick(-5, 2));
    }
    const int handle = uv_model_new_job(nucleotide, o, e, threshold, fwd, rev);
    if (nucleotide) {
      uv_model_set_nucleotide_scores(handle, w[0][0], w[0][1], w[0][4]);
    } else {
      for (int a = 0; a < 32; a++)
        for (int b = 0; b < 32; b++) uv_model_set_score(handle, a, b, w[a][b]);
    }
    std::vector<int> query(pick(0, 1) ? pick(1, 60) : pick(60, 110));
    for (int &r : query) r = pick(0, alpha - 1);
    for (int r : query) uv_model_add_query_residue(handle, r);

    std::vector<Expected> expected;
    std::vector<Strips> strips;
    std::vector<int> strip_rows;
    const int sequences = pick(1, 12);
    for (int s = 0; s < sequences; s++) {
      std::vector<int> seq(pick(1, 130));
      for (int &r : seq) r = pick(0, alpha - 1);
      if (pick(0, 1) && seq.size() > 5) {
        const size_t at = pick(0, seq.size() - 1);
        for (size_t k = 0; at + k < seq.size() && k < query.size(); k++) seq[at + k] = query[k];
      }
      uv_model_begin_sequence(handle, s, 0);
      for (int r : seq) uv_model_add_sequence_residue(handle, r);
      for (int strand = 0; strand < 2; strand++) {
        if ((strand == 0 && !fwd) || (strand == 1 && !rev)) continue;
        std::vector<int> db = seq;
        if (strand) {
          std::reverse(db.begin(), db.end());
          for (int &r : db)
            if (r < 4) r = 3 - r;
        }
        Expected x{};
        x.index = s;
        x.strand = strand;
        int64_t best;
        int row;
        best_cell(full_matrix(query, db, w, o, e, true), &best, &row, &x.end_col);
        x.score = best;
        x.sat = best == 1023;
        x.hit = best > 0 && best >= threshold;
        best_cell(full_matrix(query, db, w, o, e, false), &x.exact, &x.exact_row, &x.exact_col);
        expected.push_back(x);
        strip_rows.push_back(pick(1, std::max<int>(1, query.size() / 2)));
        strips.push_back(strip_pass(query, db, w, o, e, strip_rows.back()));
      }
    }
    uv_model_run(handle);

    if (uv_model_num_results(handle) != int(expected.size())) {
      std::printf("%%Error: trial %d: %d results, expected %zu\n", trial, uv_model_num_results(handle),
                  expected.size());
      failures++;
      continue;
    }
    for (size_t k = 0; k < expected.size(); k++) {
      const Expected &x = expected[k];
      int index, strand, score, sat, end_col, max_columns, len, hit, xscore, limit, xrow, xcol;
      long long exact, addr;
      uv_model_get_result(handle, k, &index, &strand, &score, &sat, &end_col, &exact, &max_columns, &len, &addr,
                          &hit);
      uv_model_exact_end(handle, k, &xscore, &limit, &xrow, &xcol);
      compared++;
      saturated += sat;
      if (index != x.index || strand != x.strand || score != x.score || sat != x.sat || end_col != x.end_col ||
          exact != x.exact || hit != x.hit || xscore != x.exact || xrow != x.exact_row || xcol != x.exact_col) {
        std::printf("%%Error: trial %d result %zu: model %d/%d/%d/%lld, full matrix %d/%d/%d/%lld\n", trial, k,
                    score, sat, end_col, exact, x.score, x.sat, x.end_col, (long long)x.exact);
        failures++;
      }

      // Strips give the single pass, and the model's row state is the last spill
      const Strips &split = strips[k];
      if (split.score != score || split.end_col != end_col) {
        std::printf("%%Error: trial %d result %zu: strips of %d rows give %d at %d, model %d at %d\n", trial, k,
                    strip_rows[k], split.score, split.end_col, score, end_col);
        failures++;
      }
      if (!split.boundary_h.empty()) {
        const int rows = (int(query.size()) - 1) / strip_rows[k] * strip_rows[k];
        int row_best, row_col;
        bool same = true;
        uv_model_row_state(handle, k, rows);
        uv_model_row_best(&row_best, &row_col);
        for (size_t j = 1; j < split.boundary_h.size(); j++)
          same = same && uv_model_row_h(j) == split.boundary_h[j] && uv_model_row_f(j) == split.boundary_f[j];
        if (!same || row_best != split.boundary_best || row_col != split.boundary_col) {
          std::printf("%%Error: trial %d result %zu: row %d state differs from the last spill\n", trial, k, rows);
          failures++;
        }
        strip_checks++;
      }
    }
    std::vector<size_t> list;
    for (size_t k = 0; k < expected.size(); k++)
      if (expected[k].hit) list.push_back(k);
    std::stable_sort(list.begin(), list.end(), [&](size_t a, size_t b) {
      const Expected &x = expected[a], &y = expected[b];
      if (x.score != y.score) return x.score > y.score;
      if (x.index != y.index) return x.index < y.index;
      if (x.end_col != y.end_col) return x.end_col < y.end_col;
      return x.strand < y.strand;
    });
    if (list.size() > 64) list.resize(64);
    bool same = int(list.size()) == uv_model_num_list(handle);
    for (size_t r = 0; same && r < list.size(); r++) same = uv_model_list_result(handle, r) == int(list[r]);
    if (!same) {
      std::printf("%%Error: trial %d: top-64 list differs\n", trial);
      failures++;
    }
    uv_model_free_job(handle);
  }

  // Rescoring of a hand-made transcript: 3 pairs, 2 insertions, 1 pair
  {
    const int handle = uv_model_new_job(1, 5, 2, 1, 1, 0);
    uv_model_set_nucleotide_scores(handle, 3, -2, -1);
    for (int r : {0, 1, 2, 3, 3, 0}) uv_model_add_query_residue(handle, r);
    uv_model_begin_sequence(handle, 0, 0);
    for (int r : {0, 1, 2, 0}) uv_model_add_sequence_residue(handle, r);
    uv_model_run(handle);
    uv_model_clear_runs();
    uv_model_add_run(0, 3);
    uv_model_add_run(1, 2);
    uv_model_add_run(0, 1);
    int score;
    const int violations = uv_model_rescore(handle, 0, 1, 1, 6, 4, 16, &score);
    if (violations != 0 || score != 3 * 3 - 5 - 2 + 3) {
      std::printf("%%Error: rescoring gives %d with violations %x, expected 5\n", score, violations);
      failures++;
    }
    uv_model_clear_runs();
    uv_model_add_run(1, 1);
    uv_model_add_run(0, 3);
    if (uv_model_rescore(handle, 0, 1, 1, 4, 3, 16, &score) == 0) {
      std::printf("%%Error: rescoring accepts a transcript that starts with a gap\n");
      failures++;
    }
    uv_model_free_job(handle);
  }

  int traceback_checks = 0;
  failures += check_traceback(&traceback_checks);
  int packed_checks = 0;
  failures += check_packed(&packed_checks);

  std::printf("model_check: %d results compared, %d saturated, %d split into strips\n", compared, saturated,
              strip_checks);
  if (strip_checks < 100) {
    std::printf("%%Error: only %d results split into more than one strip\n", strip_checks);
    failures++;
  }
  std::printf("model_check: %d passed, %d failed\n", compared + 2 + traceback_checks + packed_checks - failures,
              failures);
  return failures != 0;
}
