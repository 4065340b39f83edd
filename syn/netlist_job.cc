// Directed search job for the netlist simulation, with its expected result ring

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

extern "C" {
int uv_model_new_job(int nucleotide, int gap_open, int gap_ext, int threshold, int fwd, int rev);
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
void uv_model_get_result(int handle, int k, int *index, int *strand, int *score, int *sat, int *end_col,
                         long long *exact, int *max_columns, int *len, long long *addr, int *is_hit);
}

namespace {

// Memory map, shared with the testbench
constexpr uint64_t kSqBase = 0x1000;
constexpr uint64_t kRing = 0x2000;
constexpr int kRingSlots = 64;
constexpr uint64_t kQuery = 0x3000;
constexpr uint64_t kMatrix = 0x3400;
constexpr uint64_t kSegs = 0x3800;
constexpr uint64_t kDatabase = 0x4000;
constexpr uint64_t kMemoryBytes = 0x40000;
constexpr uint32_t kTag = 0x5eed0001;

constexpr int kQueryLen = 40;
const int kSequenceLens[] = {1, 7, 16, 33, 50, 12, 64};

std::vector<uint8_t> memory(kMemoryBytes, 0);

void put_bits(std::vector<uint8_t> &bytes, size_t offset, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    const size_t bit = size_t(lsb) + b;
    uint8_t &byte = bytes[offset + bit / 8];
    byte = uint8_t((byte & ~(1u << (bit % 8))) | (((value >> b) & 1u) << (bit % 8)));
  }
}

void pack(uint64_t addr, const std::vector<int> &residues, bool nucleotide) {
  for (size_t k = 0; k < residues.size(); k++) {
    if (nucleotide)
      put_bits(memory, addr, int(4 * k), 4, residues[k]);
    else
      memory[addr + k] = uint8_t(residues[k]);
  }
}

void write_hex(const std::string &path, const std::vector<uint8_t> &bytes, int word_bytes) {
  FILE *file = std::fopen(path.c_str(), "w");
  if (!file) {
    std::perror(path.c_str());
    std::exit(1);
  }
  for (size_t word = 0; word < bytes.size() / word_bytes; word++) {
    for (int b = word_bytes - 1; b >= 0; b--) std::fprintf(file, "%02x", bytes[word * word_bytes + b]);
    std::fprintf(file, "\n");
  }
  std::fclose(file);
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 4 || (std::strcmp(argv[1], "protein") && std::strcmp(argv[1], "nucleotide"))) {
    std::fprintf(stderr, "usage: %s protein|nucleotide <memory.hex> <expected.hex>\n", argv[0]);
    return 1;
  }
  const bool nucleotide = !std::strcmp(argv[1], "nucleotide");
  std::mt19937 random(nucleotide ? 0x6e75636cu : 0x70726f74u);
  auto draw = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(random); };

  // Scores
  const int alpha = 20;
  const int gap_open = 5;
  const int gap_ext = 2;
  const int threshold = nucleotide ? 12 : 24;
  const int match = 3, mismatch = -2, nscore = -1;
  const int codes = nucleotide ? 5 : alpha;
  const int handle = uv_model_new_job(nucleotide, gap_open, gap_ext, threshold, 1, nucleotide);
  if (nucleotide) {
    uv_model_set_nucleotide_scores(handle, match, mismatch, nscore);
  } else {
    for (int q = 0; q < 32; q++)
      for (int d = 0; d < 32; d++) {
        const int score = q == d ? draw(4, 11) : draw(-6, 3);
        memory[kMatrix + 32 * q + d] = uint8_t(score & 0x3f);
        uv_model_set_score(handle, q, d, score);
      }
  }

  // Query
  std::vector<int> query(kQueryLen);
  for (int &r : query) r = draw(0, codes - 1);
  pack(kQuery, query, nucleotide);
  for (int r : query) uv_model_add_query_residue(handle, r);

  // Database: one segment, sequences that copy a stretch of the query with a
  // few changes, so that some of them score above the threshold
  uint64_t addr = kDatabase;
  int index = 0;
  for (int len : kSequenceLens) {
    std::vector<int> seq(len);
    for (int &r : seq) r = draw(0, codes - 1);
    if (len > 8 && index % 2 == 1) {
      const int from = draw(0, kQueryLen - 8);
      const int at = draw(0, len - 8);
      for (int k = 0; k < 8 && at + k < len && from + k < kQueryLen; k++)
        seq[at + k] = draw(0, 5) == 0 ? draw(0, codes - 1) : query[from + k];
    }
    put_bits(memory, addr, 0, 16, len);
    pack(addr + 16, seq, nucleotide);
    uv_model_begin_sequence(handle, index, (long long)addr);
    for (int r : seq) uv_model_add_sequence_residue(handle, r);
    const int data_bytes = nucleotide ? (len + 1) / 2 : len;
    addr += 16 + (data_bytes + 15) / 16 * 16;
    index++;
  }
  put_bits(memory, kSegs, 0, 48, kDatabase);
  put_bits(memory, kSegs, 64, 32, addr - kDatabase);

  // Descriptor in slot 0 of queue 0
  std::vector<uint8_t> desc(64, 0);
  put_bits(desc, 0, 2, 1, 1);
  put_bits(desc, 0, 3, 1, nucleotide);
  put_bits(desc, 0, 8, 6, alpha);
  put_bits(desc, 0, 16, 14, kQueryLen);
  put_bits(desc, 0, 32, 6, gap_open);
  put_bits(desc, 0, 40, 6, gap_ext);
  put_bits(desc, 0, 48, 10, threshold);
  put_bits(desc, 0, 64, 6, match & 0x3f);
  put_bits(desc, 0, 72, 6, mismatch & 0x3f);
  put_bits(desc, 0, 80, 6, nscore & 0x3f);
  put_bits(desc, 0, 96, 32, kTag);
  put_bits(desc, 0, 128, 48, kQuery);
  put_bits(desc, 0, 192, 48, kSegs);
  put_bits(desc, 0, 240, 16, 1);
  put_bits(desc, 0, 256, 48, kMatrix);
  put_bits(desc, 0, 320, 48, kRing);
  put_bits(desc, 0, 384, 24, kRingSlots);
  std::memcpy(&memory[kSqBase], desc.data(), desc.size());

  // Expected records: completion entry first, then every hit and list record
  uv_model_run(handle);
  const int results = uv_model_num_results(handle);
  const int hits = uv_model_num_hits(handle);
  const int listed = uv_model_num_list(handle);
  std::vector<uint8_t> expected(32 * (1 + hits + listed), 0);
  put_bits(expected, 0, 0, 8, 0x80);
  put_bits(expected, 0, 32, 32, kTag);
  put_bits(expected, 0, 64, 32, hits + listed);
  put_bits(expected, 0, 96, 32, hits);
  std::map<int, int> rank_of;
  for (int rank = 0; rank < listed; rank++) rank_of[uv_model_list_result(handle, rank)] = rank;
  size_t slot = 1;
  for (int k = 0; k < results; k++) {
    int seq_index, strand, score, sat, end_col, max_columns, len, is_hit;
    long long exact, header;
    uv_model_get_result(handle, k, &seq_index, &strand, &score, &sat, &end_col, &exact, &max_columns, &len,
                        &header, &is_hit);
    if (!is_hit) continue;
    for (int type = 1; type <= 2; type++) {
      if (type == 2 && !rank_of.count(k)) continue;
      const size_t at = 32 * slot++;
      put_bits(expected, at, 0, 8, type);
      put_bits(expected, at, 8, 1, strand);
      put_bits(expected, at, 9, 1, sat);
      put_bits(expected, at, 16, 10, score);
      put_bits(expected, at, 32, 32, seq_index);
      put_bits(expected, at, 64, 16, end_col);
      put_bits(expected, at, 80, 16, len);
      put_bits(expected, at, 96, 8, type == 2 ? rank_of[k] : 0);
      put_bits(expected, at, 128, 48, uint64_t(header));
      put_bits(expected, at, 192, 32, kTag);
    }
  }
  if (hits == 0 || hits == results) {
    std::fprintf(stderr, "netlist_job: %d of %d results are hits; the job must have both kinds\n", hits,
                 results);
    return 1;
  }

  write_hex(argv[2], memory, 16);
  write_hex(argv[3], expected, 32);
  std::printf("netlist_job: %s, %d results, %d hits, %d list entries\n", argv[1], results, hits, listed);
  return 0;
}
