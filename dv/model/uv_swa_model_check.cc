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
}

int check_traceback(int *checks);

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

}  // namespace

int main() {
  std::mt19937 rng(20261220);
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  int failures = 0;
  int saturated = 0;
  int compared = 0;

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

  std::printf("model_check: %d results compared, %d saturated\n", compared, saturated);
  std::printf("model_check: %d passed, %d failed\n", compared + 2 + traceback_checks - failures, failures);
  return failures != 0;
}
