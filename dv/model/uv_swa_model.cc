// Transaction-level reference model of the Ulva-SWA database search

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <map>
#include <vector>

extern "C" void uv_model_run(int handle);

namespace {

constexpr int kScoreMax = 1023;
constexpr int kExactLimit = 32767;
constexpr int kTopK = 64;
constexpr int kNucN = 4;

// Packed jobs
constexpr int kPackedGroups = 8;
constexpr int kCodeBadDescriptor = 1;
constexpr int kCodeBadLength = 2;
constexpr int kCodeInvalidResidue = 3;

struct Result {
  int index;
  int strand;
  int score;      // clamped as the block reports it
  int sat;
  int end_col;
  int64_t exact;  // unclamped best score
  int max_columns;  // columns that hold the best score
  int len;
  uint64_t addr;
  int is_hit;
};

struct Sequence {
  int index;
  uint64_t addr;
  std::vector<uint8_t> residues;
};

struct Job {
  int nucleotide = 0;
  int gap_open = 0;
  int gap_ext = 0;
  int threshold = 0;
  int fwd = 1;
  int rev = 0;
  int score[32][32] = {};
  std::vector<uint8_t> query;
  std::vector<Sequence> sequences;
  std::vector<Result> results;
  std::vector<int> list;

  // A packed job keeps one job per table entry, run against its database.
  // Its results are theirs in table order, each with its query and local index.
  int packed = 0;
  std::vector<int> members;
  std::vector<std::vector<int>> raw_queries;
  std::vector<long long> query_addrs;
  std::vector<int> result_query;
  std::vector<int> result_local;
};

std::map<int, Job> jobs;
int next_handle = 1;

Job &job_of(int handle) { return jobs.at(handle); }

// Result k of a packed job is result_local[k] of the job of its query
void resolve(int *handle, int *k) {
  auto found = jobs.find(*handle);
  if (found == jobs.end() || !found->second.packed) return;
  const Job &job = found->second;
  if (*k < 0 || *k >= int(job.result_local.size())) return;
  *handle = job.members[job.result_query[*k]];
  *k = job.result_local[*k];
}

std::vector<uint8_t> reverse_complement(const std::vector<uint8_t> &seq) {
  std::vector<uint8_t> out(seq.rbegin(), seq.rend());
  for (auto &r : out)
    if (r < kNucN) r = 3 - r;
  return out;
}

// Clamped pass: the recurrences of the block, 1023 clamp inside the loop
void clamped_pass(const Job &job, const std::vector<uint8_t> &db, int *best, int *end_col, int *max_columns) {
  const int m = job.query.size();
  const int n = db.size();
  const int o = job.gap_open;
  const int e = job.gap_ext;
  std::vector<int> h_up(n + 1, 0), f_up(n + 1, 0), h_row(n + 1, 0), f_row(n + 1, 0);
  std::vector<int> col_best(n + 1, 0);
  for (int i = 1; i <= m; i++) {
    const int *w = job.score[job.query[i - 1]];
    int e_left = 0;
    h_row[0] = 0;
    for (int j = 1; j <= n; j++) {
      int ev = std::max({0, e_left - e, h_row[j - 1] - o});
      int fv = std::max({0, f_up[j] - e, h_up[j] - o});
      int hv = std::max({0, ev, fv, h_up[j - 1] + w[db[j - 1]]});
      hv = std::min(kScoreMax, hv);
      h_row[j] = hv;
      f_row[j] = fv;
      e_left = ev;
      col_best[j] = std::max(col_best[j], hv);
    }
    std::swap(h_up, h_row);
    std::swap(f_up, f_row);
  }
  *best = 0;
  *end_col = 0;
  *max_columns = 0;
  for (int j = 1; j <= n; j++)
    if (col_best[j] > *best) {
      *best = col_best[j];
      *end_col = j;
      *max_columns = 1;
    } else if (col_best[j] == *best && *best > 0) {
      (*max_columns)++;
    }
}

// Exact pass without the clamp. The end cell is the cell with the maximum H of
// lowest column, and among those of lowest row, as the traceback defines it.
struct ExactEnd {
  int64_t score = 0;
  int row = 0;
  int col = 0;
};

ExactEnd exact_pass(const Job &job, const std::vector<uint8_t> &db) {
  const int m = job.query.size();
  const int n = db.size();
  const int64_t o = job.gap_open;
  const int64_t e = job.gap_ext;
  std::vector<int64_t> h_up(n + 1, 0), f_up(n + 1, 0), h_row(n + 1, 0), f_row(n + 1, 0);
  ExactEnd end;
  for (int i = 1; i <= m; i++) {
    const int *w = job.score[job.query[i - 1]];
    int64_t e_left = 0;
    h_row[0] = 0;
    for (int j = 1; j <= n; j++) {
      int64_t ev = std::max({int64_t(0), e_left - e, h_row[j - 1] - o});
      int64_t fv = std::max({int64_t(0), f_up[j] - e, h_up[j] - o});
      int64_t hv = std::max({int64_t(0), ev, fv, h_up[j - 1] + w[db[j - 1]]});
      h_row[j] = hv;
      f_row[j] = fv;
      e_left = ev;
      if (hv > end.score || (hv == end.score && hv > 0 && (j < end.col || (j == end.col && i < end.row)))) {
        end.score = hv;
        end.row = i;
        end.col = j;
      }
    }
    std::swap(h_up, h_row);
    std::swap(f_up, f_row);
  }
  return end;
}

bool list_before(const Result &a, const Result &b) {
  if (a.score != b.score) return a.score > b.score;
  if (a.index != b.index) return a.index < b.index;
  if (a.end_col != b.end_col) return a.end_col < b.end_col;
  return a.strand < b.strand;
}

// Each query of a packed job is searched on its own, and the results and lists
// are concatenated in table order
void run_packed(Job &job) {
  job.results.clear();
  job.list.clear();
  job.result_query.clear();
  job.result_local.clear();
  for (int q = 0; q < int(job.members.size()); q++) {
    Job &member = job_of(job.members[q]);
    std::copy(&job.score[0][0], &job.score[0][0] + 32 * 32, &member.score[0][0]);
    member.sequences = job.sequences;
    uv_model_run(job.members[q]);
    const int first = job.results.size();
    for (int k = 0; k < int(member.results.size()); k++) {
      job.results.push_back(member.results[k]);
      job.result_query.push_back(q);
      job.result_local.push_back(k);
    }
    for (int k : member.list) job.list.push_back(first + k);
  }
}

}  // namespace

extern "C" {

int uv_model_new_job(int nucleotide, int gap_open, int gap_ext, int threshold, int fwd, int rev) {
  const int handle = next_handle++;
  Job &job = jobs[handle];
  job.nucleotide = nucleotide;
  job.gap_open = gap_open;
  job.gap_ext = gap_ext;
  job.threshold = threshold;
  job.fwd = fwd;
  job.rev = nucleotide ? rev : 0;
  return handle;
}

void uv_model_free_job(int handle) {
  auto found = jobs.find(handle);
  if (found == jobs.end()) return;
  for (int member : found->second.members) jobs.erase(member);
  jobs.erase(found);
}

void uv_model_set_score(int handle, int query_res, int db_res, int score) {
  job_of(handle).score[query_res & 31][db_res & 31] = score;
}

void uv_model_set_nucleotide_scores(int handle, int match, int mismatch, int nscore) {
  Job &job = job_of(handle);
  for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++)
      job.score[q][d] = (q == kNucN || d == kNucN) ? nscore : (q == d ? match : mismatch);
}

// Query and sequences arrive one residue at a time. Codes outside the alphabet
// only reach the model in jobs that must fail, so they are folded into range.
void uv_model_add_query_residue(int handle, int residue) {
  Job &job = job_of(handle);
  if (job.packed) {
    job.raw_queries.back().push_back(residue);
    job_of(job.members.back()).query.push_back(residue & 31);
    return;
  }
  job.query.push_back(residue & 31);
}

// Packed job: the database, scores, gap costs and strands are shared, and each
// table entry adds a query of its own with its own threshold. The queries are
// given in table order, each followed by its residues.
int uv_model_new_packed_job(int nucleotide, int gap_open, int gap_ext, int fwd, int rev) {
  const int handle = uv_model_new_job(nucleotide, gap_open, gap_ext, 0, fwd, rev);
  job_of(handle).packed = 1;
  return handle;
}

// Returns the query's index in the table
int uv_model_add_packed_query(int handle, int threshold) {
  Job &job = job_of(handle);
  const int member = uv_model_new_job(job.nucleotide, job.gap_open, job.gap_ext, threshold, job.fwd, job.rev);
  job.members.push_back(member);
  job.raw_queries.emplace_back();
  job.query_addrs.push_back(0);
  return job.members.size() - 1;
}

// ADDR of table entry q, for the alignment check
void uv_model_set_query_addr(int handle, int q, long long addr) { job_of(handle).query_addrs.at(q) = addr; }

int uv_model_num_queries(int handle) {
  const Job &job = job_of(handle);
  return job.packed ? job.members.size() : 1;
}

// Completion code that the descriptor, the table and the queries give: 0, or
// the code of the first failing check. QCOUNT and the table address come
// first, then each entry in table order (ADDR, LEN, the groups so far), and
// the residues last. Each query takes ceil(LEN / G) groups of G = P / 8.
int uv_model_packed_code(int handle, int pes, int alpha, long long table_addr) {
  const Job &job = job_of(handle);
  const int count = job.raw_queries.size();
  const int group = pes / kPackedGroups;
  if (count == 0 || count > kPackedGroups || table_addr % 16 != 0) return kCodeBadDescriptor;
  int groups = 0;
  for (int q = 0; q < count; q++) {
    const int len = job.raw_queries[q].size();
    if (job.query_addrs[q] % 16 != 0) return kCodeBadDescriptor;
    if (len == 0) return kCodeBadLength;
    groups += (len + group - 1) / group;
    if (groups > kPackedGroups) return kCodeBadLength;
  }
  for (const std::vector<int> &query : job.raw_queries)
    for (int residue : query)
      if (job.nucleotide ? (residue < 0 || residue > kNucN) : (residue < 0 || residue >= alpha))
        return kCodeInvalidResidue;
  return 0;
}

void uv_model_begin_sequence(int handle, int index, long long addr) {
  Sequence seq;
  seq.index = index;
  seq.addr = uint64_t(addr);
  job_of(handle).sequences.push_back(std::move(seq));
}

void uv_model_add_sequence_residue(int handle, int residue) {
  job_of(handle).sequences.back().residues.push_back(residue & 31);
}

// Scores every sequence and strand, then forms the hits and the top-64 list
void uv_model_run(int handle) {
  Job &job = job_of(handle);
  if (job.packed) {
    run_packed(job);
    return;
  }
  job.results.clear();
  job.list.clear();
  for (const Sequence &seq : job.sequences) {
    for (int strand = 0; strand < 2; strand++) {
      if (strand == 0 && !job.fwd) continue;
      if (strand == 1 && !job.rev) continue;
      const std::vector<uint8_t> db = strand ? reverse_complement(seq.residues) : seq.residues;
      Result r{};
      r.index = seq.index;
      r.strand = strand;
      r.len = seq.residues.size();
      r.addr = seq.addr;
      clamped_pass(job, db, &r.score, &r.end_col, &r.max_columns);
      r.exact = exact_pass(job, db).score;
      r.sat = r.score == kScoreMax;
      r.is_hit = r.score > 0 && r.score >= job.threshold;
      job.results.push_back(r);
    }
  }
  for (int k = 0; k < int(job.results.size()); k++)
    if (job.results[k].is_hit) job.list.push_back(k);
  std::stable_sort(job.list.begin(), job.list.end(),
                   [&](int a, int b) { return list_before(job.results[a], job.results[b]); });
  if (job.list.size() > size_t(kTopK)) job.list.resize(kTopK);
}

int uv_model_num_results(int handle) { return job_of(handle).results.size(); }

int uv_model_result_query(int handle, int k) {
  const Job &job = job_of(handle);
  return job.packed ? job.result_query.at(k) : 0;
}

// The top-64 list of one query, as results of the whole job. An unpacked job
// has query 0 only.
int uv_model_query_num_list(int handle, int q) {
  const Job &job = job_of(handle);
  if (!job.packed) return q == 0 ? int(job.list.size()) : 0;
  return job_of(job.members.at(q)).list.size();
}

int uv_model_query_list_result(int handle, int q, int rank) {
  const Job &job = job_of(handle);
  if (!job.packed) return q == 0 ? job.list.at(rank) : -1;
  int first = 0;
  for (int p = 0; p < q; p++) first += job_of(job.members.at(p)).results.size();
  return first + job_of(job.members.at(q)).list.at(rank);
}

int uv_model_num_hits(int handle) {
  int hits = 0;
  for (const Result &r : job_of(handle).results) hits += r.is_hit;
  return hits;
}

int uv_model_num_list(int handle) { return job_of(handle).list.size(); }

int uv_model_list_result(int handle, int rank) { return job_of(handle).list.at(rank); }

void uv_model_get_result(int handle, int k, int *index, int *strand, int *score, int *sat, int *end_col,
                         long long *exact, int *max_columns, int *len, long long *addr, int *is_hit) {
  const Result &r = job_of(handle).results.at(k);
  *index = r.index;
  *strand = r.strand;
  *score = r.score;
  *sat = r.sat;
  *end_col = r.end_col;
  *exact = r.exact;
  *max_columns = r.max_columns;
  *len = r.len;
  *addr = (long long)r.addr;
  *is_hit = r.is_hit;
}

// Exact score and end cell of one pair, for the transcript header
void uv_model_exact_end(int handle, int k, int *score, int *limit, int *end_row, int *end_col) {
  resolve(&handle, &k);
  Job &job = job_of(handle);
  const Result &r = job.results.at(k);
  const Sequence *seq = nullptr;
  for (const Sequence &s : job.sequences)
    if (s.index == r.index) seq = &s;
  const std::vector<uint8_t> db = r.strand ? reverse_complement(seq->residues) : seq->residues;
  const ExactEnd end = exact_pass(job, db);
  *limit = end.score >= kExactLimit;
  *score = *limit ? kExactLimit : int(end.score);
  *end_row = *limit ? 0 : end.row;
  *end_col = *limit ? 0 : end.col;
}

// Row r of the clamped matrix of result k, and the best H over rows 1 to r
// with its lowest column. This is what a split of the query after row r must
// carry across, read from the same single pass as the scores.
struct RowState {
  std::vector<int> h, f;
  int best = 0;
  int best_col = 0;
};

RowState row_state;

void uv_model_row_state(int handle, int k, int rows) {
  resolve(&handle, &k);
  Job &job = job_of(handle);
  const Result &r = job.results.at(k);
  const Sequence *seq = nullptr;
  for (const Sequence &s : job.sequences)
    if (s.index == r.index) seq = &s;
  const std::vector<uint8_t> db = r.strand ? reverse_complement(seq->residues) : seq->residues;
  const int m = std::min<int>(std::max(rows, 0), job.query.size());
  const int n = db.size();
  const int o = job.gap_open;
  const int e = job.gap_ext;
  std::vector<int> h_up(n + 1, 0), f_up(n + 1, 0), h_row(n + 1, 0), f_row(n + 1, 0);
  row_state = RowState();
  for (int i = 1; i <= m; i++) {
    const int *w = job.score[job.query[i - 1]];
    int e_left = 0;
    h_row[0] = 0;
    for (int j = 1; j <= n; j++) {
      int ev = std::max({0, e_left - e, h_row[j - 1] - o});
      int fv = std::max({0, f_up[j] - e, h_up[j] - o});
      int hv = std::min(kScoreMax, std::max({0, ev, fv, h_up[j - 1] + w[db[j - 1]]}));
      h_row[j] = hv;
      f_row[j] = fv;
      e_left = ev;
      if (hv > row_state.best || (hv == row_state.best && hv > 0 && j < row_state.best_col)) {
        row_state.best = hv;
        row_state.best_col = j;
      }
    }
    std::swap(h_up, h_row);
    std::swap(f_up, f_row);
  }
  row_state.h = h_up;
  row_state.f = f_up;
}

int uv_model_row_h(int j) { return row_state.h.at(j); }

int uv_model_row_f(int j) { return row_state.f.at(j); }

void uv_model_row_best(int *score, int *col) {
  *score = row_state.best;
  *col = row_state.best_col;
}
}  // extern "C"

// Inputs of result k for the traceback model in its own file
bool uv_model_pair_inputs(int handle, int k, std::vector<uint8_t> *query, std::vector<uint8_t> *db,
                          int score[32][32], int *gap_open, int *gap_ext) {
  resolve(&handle, &k);
  auto found = jobs.find(handle);
  if (found == jobs.end() || k < 0 || k >= int(found->second.results.size())) return false;
  const Job &job = found->second;
  const Result &r = job.results[k];
  for (const Sequence &s : job.sequences)
    if (s.index == r.index) *db = r.strand ? reverse_complement(s.residues) : s.residues;
  *query = job.query;
  for (int q = 0; q < 32; q++)
    for (int d = 0; d < 32; d++) score[q][d] = job.score[q][d];
  *gap_open = job.gap_open;
  *gap_ext = job.gap_ext;
  return true;
}

bool uv_model_in_band(int is, int js, int ie, int je, int margin, int i, int j);

extern "C" {

// Transcript runs of one pair, pushed before the rescoring
std::vector<std::pair<int, int>> transcript;

void uv_model_clear_runs() { transcript.clear(); }

void uv_model_add_run(int op, int len) { transcript.emplace_back(op, len); }

// Rescores the pushed transcript of result k. Returns a mask of rule violations
// (0 when the runs form a legal alignment inside the band) and the recomputed
// score. Bits: 0 run length, 1 adjacent runs of one operation, 2 does not start
// or end with an aligned pair, 3 leaves the matrix, 4 does not end at the end
// cell, 5 leaves the band, 6 bad operation code.
int uv_model_rescore(int handle, int k, int start_row, int start_col, int end_row, int end_col, int band_margin,
                     int *score) {
  resolve(&handle, &k);
  Job &job = job_of(handle);
  const Result &r = job.results.at(k);
  const Sequence *seq = nullptr;
  for (const Sequence &s : job.sequences)
    if (s.index == r.index) seq = &s;
  const std::vector<uint8_t> db = r.strand ? reverse_complement(seq->residues) : seq->residues;
  const int m = job.query.size();
  const int n = db.size();
  const int runs = transcript.size();
  int violations = 0;
  int64_t total = 0;
  int i = start_row - 1;
  int j = start_col - 1;
  // Residue position (row, col) after the step, and the band cell that the
  // step takes, which for a gap is one row or column past it
  auto visit = [&](int row, int col, int cell_row, int cell_col) {
    if (row < 1 || row > m || col < 1 || col > n) violations |= 1 << 3;
    if (!uv_model_in_band(start_row, start_col, end_row, end_col, band_margin, cell_row, cell_col))
      violations |= 1 << 5;
  };
  int prev_op = -1;
  int prev_len = 0;
  for (int run = 0; run < runs; run++) {
    const int op = transcript[run].first;
    const int len = transcript[run].second;
    if (len < 1 || len > 16383) violations |= 1 << 0;
    if (op == prev_op && prev_len != 16383) violations |= 1 << 1;
    if ((run == 0 || run == runs - 1) && op != 0) violations |= 1 << 2;
    if (op < 0 || op > 2) {
      violations |= 1 << 6;
      break;
    }
    const bool continues = op == prev_op;
    for (int step = 0; step < len; step++) {
      if (op == 0) {
        i++;
        j++;
        visit(i, j, i, j);
        if (!(violations & (1 << 3))) total += job.score[job.query[i - 1]][db[j - 1]];
      } else if (op == 1) {
        i++;
        visit(i, j, i, j + 1);
        total -= (step == 0 && !continues) ? job.gap_open : job.gap_ext;
      } else {
        j++;
        visit(i, j, i + 1, j);
        total -= (step == 0 && !continues) ? job.gap_open : job.gap_ext;
      }
    }
    prev_op = op;
    prev_len = len;
  }
  if (runs == 0) violations |= 1 << 2;
  if (i != end_row || j != end_col) violations |= 1 << 4;
  *score = int(total);
  return violations;
}
}
