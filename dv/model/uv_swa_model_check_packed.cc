// Packed jobs of the model against the same queries run one by one

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

extern "C" {
int uv_model_new_job(int nucleotide, int gap_open, int gap_ext, int threshold, int fwd, int rev);
int uv_model_new_packed_job(int nucleotide, int gap_open, int gap_ext, int fwd, int rev);
int uv_model_add_packed_query(int handle, int threshold);
void uv_model_set_query_addr(int handle, int q, long long addr);
int uv_model_num_queries(int handle);
int uv_model_packed_code(int handle, int pes, int alpha, long long table_addr);
void uv_model_free_job(int handle);
void uv_model_set_score(int handle, int query_res, int db_res, int score);
void uv_model_set_nucleotide_scores(int handle, int match, int mismatch, int nscore);
void uv_model_add_query_residue(int handle, int residue);
void uv_model_begin_sequence(int handle, int index, long long addr);
void uv_model_add_sequence_residue(int handle, int residue);
void uv_model_run(int handle);
int uv_model_num_results(int handle);
int uv_model_num_hits(int handle);
int uv_model_num_list(int handle);
int uv_model_list_result(int handle, int rank);
int uv_model_result_query(int handle, int k);
int uv_model_query_num_list(int handle, int q);
int uv_model_query_list_result(int handle, int q, int rank);
void uv_model_get_result(int handle, int k, int *index, int *strand, int *score, int *sat, int *end_col,
                         long long *exact, int *max_columns, int *len, long long *addr, int *is_hit);
void uv_model_exact_end(int handle, int k, int *score, int *limit, int *end_row, int *end_col);
int uv_model_traceback(int handle, int k, int *score, int *limit, int *band, int *start_row, int *start_col,
                       int *end_row, int *end_col);
long long uv_model_scratch_need(int handle, int k);
void uv_model_clear_runs();
void uv_model_add_run(int op, int len);
int uv_model_rescore(int handle, int k, int start_row, int start_col, int end_row, int end_col, int band_margin,
                     int *score);
}

namespace {

constexpr int kGroups = 8;

struct Scoring {
  bool nucleotide = false;
  int pes = 128;
  int alpha = 20;
  int o = 0, e = 0, fwd = 1, rev = 0;
  int match = 0, mismatch = 0, nscore = 0;
  int w[32][32] = {};
};

struct Sequence {
  long long addr;
  std::vector<int> residues;
};

void set_scores(int handle, const Scoring &s) {
  if (s.nucleotide) {
    uv_model_set_nucleotide_scores(handle, s.match, s.mismatch, s.nscore);
    return;
  }
  for (int a = 0; a < 32; a++)
    for (int b = 0; b < 32; b++) uv_model_set_score(handle, a, b, s.w[a][b]);
}

void add_database(int handle, const std::vector<Sequence> &db) {
  for (size_t k = 0; k < db.size(); k++) {
    uv_model_begin_sequence(handle, k, db[k].addr);
    for (int r : db[k].residues) uv_model_add_sequence_residue(handle, r);
  }
}

int packed_job(const Scoring &s, const std::vector<std::vector<int>> &queries, const std::vector<int> &thresholds,
               const std::vector<Sequence> &db) {
  const int handle = uv_model_new_packed_job(s.nucleotide, s.o, s.e, s.fwd, s.rev);
  set_scores(handle, s);
  for (size_t q = 0; q < queries.size(); q++) {
    uv_model_add_packed_query(handle, thresholds[q]);
    for (int r : queries[q]) uv_model_add_query_residue(handle, r);
  }
  add_database(handle, db);
  return handle;
}

struct Fields {
  int index, strand, score, sat, end_col, max_columns, len, hit;
  long long exact, addr;
  bool operator==(const Fields &o) const {
    return index == o.index && strand == o.strand && score == o.score && sat == o.sat && end_col == o.end_col &&
           max_columns == o.max_columns && len == o.len && hit == o.hit && exact == o.exact && addr == o.addr;
  }
};

Fields fields(int handle, int k) {
  Fields f;
  uv_model_get_result(handle, k, &f.index, &f.strand, &f.score, &f.sat, &f.end_col, &f.exact, &f.max_columns,
                      &f.len, &f.addr, &f.hit);
  return f;
}

struct Trace {
  int status, score, limit, band, is, js, ie, je;
  long long scratch;
  bool operator==(const Trace &o) const {
    return status == o.status && score == o.score && limit == o.limit && band == o.band && is == o.is &&
           js == o.js && ie == o.ie && je == o.je && scratch == o.scratch;
  }
};

Trace trace(int handle, int k) {
  Trace t;
  t.status = uv_model_traceback(handle, k, &t.score, &t.limit, &t.band, &t.is, &t.js, &t.ie, &t.je);
  t.scratch = uv_model_scratch_need(handle, k);
  return t;
}

}  // namespace

// Random packed jobs against their queries run alone, and the codes of bad
// tables. Returns the failures and adds the comparisons to checks.
int check_packed(int *checks) {
  std::mt19937 rng(20261222);
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  int failures = 0;
  int compared = 0, traced = 0, tagged_hits = 0, full_tables = 0, split_groups = 0;
  auto fail = [&](const char *what, int trial) {
    std::printf("%%Error: packed trial %d: %s\n", trial, what);
    failures++;
  };

  for (int trial = 0; trial < 120; trial++) {
    Scoring s;
    s.nucleotide = pick(0, 1);
    s.pes = s.nucleotide ? 512 : 128;
    const int group = s.pes / kGroups;
    s.o = pick(0, 12);
    s.e = pick(0, s.o);
    if (s.nucleotide) {
      const int strands = pick(1, 3);
      s.fwd = strands & 1;
      s.rev = strands >> 1;
      s.alpha = 5;
      s.match = pick(1, 31);
      s.mismatch = pick(-31, 0);
      s.nscore = pick(-5, 2);
    } else {
      s.alpha = pick(2, 32);
      for (int a = 0; a < 32; a++)
        for (int b = 0; b < 32; b++) s.w[a][b] = a == b ? pick(4, 31) : pick(-6, 2);
    }

    // Queries in whole groups up to eight, with lengths at and around the group edges
    std::vector<std::vector<int>> queries;
    std::vector<int> thresholds;
    const int count = pick(1, kGroups);
    int groups_left = kGroups;
    for (int q = 0; q < count && groups_left > count - q - 1; q++) {
      const int most = (groups_left - (count - q - 1)) * group;
      int len;
      switch (pick(0, 5)) {
        case 0: len = 1; break;
        case 1: len = std::min(most, group); break;
        case 2: len = std::min(most, std::max(1, group - 1)); break;
        case 3: len = std::min(most, group + 1); break;
        default: len = pick(1, most);
      }
      groups_left -= (len + group - 1) / group;
      split_groups += len % group != 0;
      std::vector<int> query(len);
      for (int &r : query) r = pick(0, s.alpha - 1);
      queries.push_back(query);
      thresholds.push_back(pick(0, 3) == 0 ? 0 : pick(1, 60));
    }
    full_tables += groups_left == 0;

    // Random sequences, copies of queries and two queries back to back
    std::vector<Sequence> db(pick(1, 10));
    for (size_t k = 0; k < db.size(); k++) {
      db[k].addr = 0x1000 + 0x100 * k;
      db[k].residues.resize(pick(1, 160));
      for (int &r : db[k].residues) r = pick(0, s.alpha - 1);
      if (pick(0, 2) == 0) {
        std::vector<int> copy = queries[pick(0, queries.size() - 1)];
        const std::vector<int> &next = queries[pick(0, queries.size() - 1)];
        if (pick(0, 1)) copy.insert(copy.end(), next.begin(), next.end());
        const size_t at = pick(0, db[k].residues.size() - 1);
        for (size_t j = 0; j < copy.size() && at + j < db[k].residues.size(); j++) db[k].residues[at + j] = copy[j];
      }
    }

    const int packed = packed_job(s, queries, thresholds, db);
    uv_model_run(packed);
    if (uv_model_num_queries(packed) != int(queries.size()) ||
        uv_model_packed_code(packed, s.pes, s.alpha, 0x2000) != 0)
      fail("a good table gets a code or the wrong query count", trial);

    // The same queries, one job each, built from calls of their own
    int offset = 0, hits = 0, listed = 0;
    std::vector<int> lists;
    for (size_t q = 0; q < queries.size(); q++) {
      const int alone = uv_model_new_job(s.nucleotide, s.o, s.e, thresholds[q], s.fwd, s.rev);
      set_scores(alone, s);
      for (int r : queries[q]) uv_model_add_query_residue(alone, r);
      add_database(alone, db);
      uv_model_run(alone);
      hits += uv_model_num_hits(alone);
      listed += uv_model_num_list(alone);

      const int results = uv_model_num_results(alone);
      for (int k = 0; k < results; k++) {
        const int g = offset + k;
        compared++;
        if (g >= uv_model_num_results(packed) || uv_model_result_query(packed, g) != int(q) ||
            !(fields(packed, g) == fields(alone, k))) {
          fail("a result differs from its query run alone", trial);
          continue;
        }
        int a[4], b[4];
        uv_model_exact_end(packed, g, &a[0], &a[1], &a[2], &a[3]);
        uv_model_exact_end(alone, k, &b[0], &b[1], &b[2], &b[3]);
        if (!std::equal(a, a + 4, b)) fail("an exact end differs from its query run alone", trial);
        if (fields(alone, k).hit) {
          tagged_hits += q != 0;
          const Trace t = trace(alone, k);
          if (!(trace(packed, g) == t)) fail("a traceback header differs from its query run alone", trial);
          traced++;

          // A one-run transcript rescores alike through either handle
          int score_packed, score_alone;
          uv_model_clear_runs();
          uv_model_add_run(0, 1);
          const int v_packed = uv_model_rescore(packed, g, t.ie, t.je, t.ie, t.je, 16, &score_packed);
          const int v_alone = uv_model_rescore(alone, k, t.ie, t.je, t.ie, t.je, 16, &score_alone);
          if (v_packed != v_alone || score_packed != score_alone) fail("a rescore differs", trial);
        }
      }
      if (uv_model_query_num_list(packed, q) != uv_model_num_list(alone)) {
        fail("a query's list differs in length", trial);
      } else {
        for (int rank = 0; rank < uv_model_num_list(alone); rank++)
          if (uv_model_query_list_result(packed, q, rank) != offset + uv_model_list_result(alone, rank))
            fail("a query's list differs", trial);
      }
      for (int rank = 0; rank < uv_model_num_list(alone); rank++)
        lists.push_back(offset + uv_model_list_result(alone, rank));
      offset += results;
      uv_model_free_job(alone);
    }
    if (offset != uv_model_num_results(packed) || hits != uv_model_num_hits(packed) ||
        listed != uv_model_num_list(packed))
      fail("the job's totals are not the sums over its queries", trial);
    for (int rank = 0; rank < int(lists.size()) && rank < uv_model_num_list(packed); rank++)
      if (uv_model_list_result(packed, rank) != lists[rank]) fail("the job's lists are not in table order", trial);
    uv_model_free_job(packed);
  }

  // Codes of bad tables: one case each, expected by construction
  struct Case {
    const char *name;
    bool nucleotide;
    std::vector<int> lengths;
    long long table_addr;
    int bad_query;
    int code;
    int misaligned = -1;
  };
  const std::vector<Case> cases = {
      {"no query", false, {}, 0x2000, -1, 1},
      {"nine queries", false, {1, 1, 1, 1, 1, 1, 1, 1, 1}, 0x2000, -1, 1},
      {"nine queries, one of length 0", true, {1, 1, 0, 1, 1, 1, 1, 1, 1}, 0x2000, -1, 1},
      {"table 8 bytes off", false, {16, 16}, 0x2008, -1, 1},
      {"table 8 bytes off, length 0", true, {0}, 0x2008, -1, 1},
      {"length 0", false, {16, 0, 5}, 0x2000, -1, 2},
      {"nine groups", false, {17, 16, 16, 16, 16, 16, 16, 16}, 0x2000, -1, 2},
      {"nine groups", true, {65, 64, 64, 64, 64, 64, 64, 64}, 0x2000, -1, 2},
      {"P + 1 residues", false, {129}, 0x2000, -1, 2},
      {"P + 1 residues", true, {513}, 0x2000, -1, 2},
      {"invalid residue in query 3", false, {16, 15, 1, 17, 2}, 0x2000, 3, 3},
      {"invalid residue in query 7", true, {64, 64, 64, 64, 64, 64, 64, 64}, 0x2000, 7, 3},
      {"entry 3 ADDR 8 bytes off", false, {16, 16, 16, 16}, 0x2000, -1, 1, 3},
      {"entry 1 LEN 0 ahead of entry 3 ADDR off", true, {64, 0, 64, 64}, 0x2000, -1, 2, 3},
      {"entry 1 ADDR off ahead of entry 2 LEN 0", false, {16, 16, 0}, 0x2000, -1, 1, 1},
      {"eight groups, then entry 1 ADDR off", false, {128, 1}, 0x2000, -1, 1, 1},
      {"entry 2 ADDR off with an invalid residue in entry 0", true, {64, 64, 64}, 0x2000, 0, 1, 2},
      {"eight groups of P residues", false, {128}, 0x2000, -1, 0},
      {"eight groups of P residues", true, {512}, 0x2000, -1, 0},
      {"eight groups in eight queries", false, {16, 15, 1, 16, 9, 16, 16, 16}, 0x2010, -1, 0},
  };
  int codes = 0;
  for (const Case &c : cases) {
    Scoring s;
    s.nucleotide = c.nucleotide;
    s.pes = c.nucleotide ? 512 : 128;
    s.alpha = c.nucleotide ? 5 : 20;
    std::vector<std::vector<int>> queries;
    for (size_t q = 0; q < c.lengths.size(); q++) {
      std::vector<int> query(c.lengths[q]);
      for (int &r : query) r = pick(0, s.alpha - 1);
      if (int(q) == c.bad_query && !query.empty())
        query[pick(0, query.size() - 1)] = c.nucleotide ? pick(5, 15) : pick(s.alpha, 255);
      queries.push_back(query);
    }
    const int handle = packed_job(s, queries, std::vector<int>(queries.size(), 1), {{0x1000, {0, 1, 2}}});
    for (size_t q = 0; q < queries.size(); q++)
      uv_model_set_query_addr(handle, q, 0x3000 + 0x400 * q + (int(q) == c.misaligned ? 8 : 0));
    const int code = uv_model_packed_code(handle, s.pes, s.alpha, c.table_addr);
    codes++;
    if (code != c.code) {
      std::printf("%%Error: packed table \"%s\" (%s) gives code %d, expected %d\n", c.name,
                  c.nucleotide ? "nucleotide" : "protein", code, c.code);
      failures++;
    }
    uv_model_free_job(handle);
  }

  std::printf(
      "model_check: packed, %d results compared with their queries run alone, %d traced, %d hits of queries after "
      "the first, %d tables of eight groups, %d queries ending inside a group, %d table codes\n",
      compared, traced, tagged_hits, full_tables, split_groups, codes);
  if (tagged_hits == 0 || full_tables == 0 || split_groups == 0) {
    std::printf("%%Error: packed stimulus misses a case\n");
    failures++;
  }
  *checks += compared + codes;
  return failures;
}
