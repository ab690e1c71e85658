// =============================================================================
// tb_engine_smoke.cpp : synthesis engine smoke test
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_synth_engine.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
constexpr int kMaxRows   = 8;
constexpr int kMaxParity = 32;
constexpr int kTaps      = kMaxParity + 1;
constexpr int kLenW      = 6;
constexpr int kSlotW     = 4;
constexpr int kRowsW     = 4;
constexpr int kSlots     = 16;
constexpr int kFieldPoly = 0x11d;

constexpr uint64_t kWatchdog = 20000;

// -----------------------------------------------------------------------------
// GF(2^8)
// -----------------------------------------------------------------------------
struct Field {
  uint8_t exp[512];
  uint8_t log[256];

  Field() {
    int value = 1;
    for (int e = 0; e < 255; e++) {
      exp[e] = static_cast<uint8_t>(value);
      log[value] = static_cast<uint8_t>(e);
      value <<= 1;
      if (value & 0x100) value ^= kFieldPoly;
    }
    for (int e = 255; e < 512; e++) exp[e] = exp[e - 255];
    log[0] = 0;
  }

  uint8_t mul(uint8_t a, uint8_t b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }

  uint8_t inv(uint8_t a) const { return exp[255 - log[a]]; }

  uint8_t pow_alpha(int e) const { return exp[((e % 255) + 255) % 255]; }
};

const Field gf;

// -----------------------------------------------------------------------------
// Reference synthesis, right-aligned varying-length multi-sequence
// -----------------------------------------------------------------------------
struct Job {
  int slot = 0;
  int rows = 0;
  int directed = 0;  // +1 must be ambiguous, -1 must not, 0 random
  std::vector<int> len;
  std::vector<std::vector<uint8_t>> seq;
};

struct Synthesis {
  std::vector<uint8_t> lambda;
  int length = 0;
  bool capacity = false;
  bool ambiguous = false;
};

Synthesis synthesize(const Job& job) {
  const int size = 2 * kTaps + 2;
  Synthesis out;
  out.lambda.assign(size, 0);
  out.lambda[0] = 1;

  std::vector<std::vector<uint8_t>> aux(job.rows, std::vector<uint8_t>(size, 0));
  std::vector<uint8_t> stored(job.rows, 1);
  std::vector<int> position(job.rows, -1);
  std::vector<int> excess(job.rows, -1);

  int longest = 0;
  for (int r = 0; r < job.rows; r++) longest = std::max(longest, job.len[r]);

  // Largest T - L_T, with L_T the length at the start of time T
  int spread = 0;
  for (int tau = 0; tau < longest; tau++) {
    spread = std::max(spread, tau - out.length);
    for (int r = 0; r < job.rows; r++) {
      const int n = tau - (longest - job.len[r]);
      if (n < 0 || n < out.length) continue;

      uint8_t d = 0;
      for (int j = 0; j <= out.length; j++) d ^= gf.mul(out.lambda[j], job.seq[r][n - j]);
      if (d == 0) continue;

      const uint8_t scale = gf.mul(d, gf.inv(stored[r]));
      const int shift = n - position[r];
      std::vector<uint8_t> next = out.lambda;
      for (int i = 0; i + shift < size; i++) next[i + shift] ^= gf.mul(scale, aux[r][i]);

      if (n - excess[r] > out.length) {
        const int old_excess = excess[r];
        aux[r] = out.lambda;
        stored[r] = d;
        position[r] = n;
        excess[r] = n - out.length;
        out.length = n - old_excess;
        if (out.length > kMaxParity) {
          out.capacity = true;
          return out;
        }
      }
      out.lambda = next;
    }
  }
  out.lambda.resize(kTaps);
  out.ambiguous = longest > 0 && spread >= longest - out.length;
  return out;
}

// Rank over GF(2^8) of the equations L <= n < len_r in Lambda_1 .. Lambda_L.
// The pair is unique exactly when the rank is L.
int equation_rank(const Job& job, int length) {
  std::vector<std::vector<uint8_t>> matrix;
  for (int r = 0; r < job.rows; r++) {
    for (int n = length; n < job.len[r]; n++) {
      std::vector<uint8_t> equation(length);
      for (int j = 1; j <= length; j++) equation[j - 1] = job.seq[r][n - j];
      matrix.push_back(equation);
    }
  }
  int rank = 0;
  for (int col = 0; col < length && rank < static_cast<int>(matrix.size()); col++) {
    int pivot = -1;
    for (int i = rank; i < static_cast<int>(matrix.size()); i++) {
      if (matrix[i][col] != 0) {
        pivot = i;
        break;
      }
    }
    if (pivot < 0) continue;
    std::swap(matrix[rank], matrix[pivot]);
    const uint8_t scale = gf.inv(matrix[rank][col]);
    for (int j = 0; j < length; j++) matrix[rank][j] = gf.mul(matrix[rank][j], scale);
    for (int i = 0; i < static_cast<int>(matrix.size()); i++) {
      if (i == rank || matrix[i][col] == 0) continue;
      const uint8_t factor = matrix[i][col];
      for (int j = 0; j < length; j++) matrix[i][j] ^= gf.mul(factor, matrix[rank][j]);
    }
    rank++;
  }
  return rank;
}

// Every equation L <= n < len_r holds
bool generates(const Job& job, const std::vector<uint8_t>& lambda, int length) {
  for (int r = 0; r < job.rows; r++) {
    for (int n = length; n < job.len[r]; n++) {
      uint8_t sum = 0;
      for (int j = 0; j <= length; j++) sum ^= gf.mul(lambda[j], job.seq[r][n - j]);
      if (sum != 0) return false;
    }
  }
  return true;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
enum class Kind { kRandom, kErrors, kZero, kFull, kSparse, kLate, kProportional };

constexpr int kDirected = 16;

class Generator {
 public:
  explicit Generator(uint32_t seed) : rng_(seed) {}

  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  Job make(int slot) {
    Job job;
    job.slot = slot;
    job.rows = range(1, kMaxRows);
    job.len.assign(kMaxRows, 0);
    job.seq.assign(kMaxRows, std::vector<uint8_t>(kMaxParity, 0));

    const Kind kind = static_cast<Kind>(range(0, 6));
    const bool equal = chance(0.3);
    const int common = range(0, kMaxParity);
    for (int r = 0; r < job.rows; r++) {
      job.len[r] = equal ? common : range(0, kMaxParity);
      if (kind == Kind::kFull) job.len[r] = kMaxParity;
    }
    for (int r = 0; r < job.rows; r++) {
      for (int i = 0; i < kMaxParity; i++) job.seq[r][i] = static_cast<uint8_t>(range(0, 255));
    }

    if (kind == Kind::kErrors || kind == Kind::kFull) fill_errors(job);
    if (kind == Kind::kZero) zero_rows(job, 1.0);
    if (kind == Kind::kSparse) zero_rows(job, 0.5);
    if (kind == Kind::kLate) zero_prefixes(job);
    if (kind == Kind::kProportional) fill_proportional(job, range(1, 20), range(0, 254));
    return job;
  }

  // l = 2, three syndromes per row, errors in two columns. Proportional rows
  // leave one equation for two unknowns, independent rows determine Lambda.
  Job pair(int slot, bool proportional) {
    Job job;
    job.slot = slot;
    job.rows = 2;
    job.directed = proportional ? 1 : -1;
    job.len.assign(kMaxRows, 0);
    job.seq.assign(kMaxRows, std::vector<uint8_t>(kMaxParity, 0));
    job.len[0] = 3;
    job.len[1] = 3;
    const int base = range(0, 254);
    const int first = range(0, 254);
    int second = range(0, 254);
    while (second == first) second = range(0, 254);
    const uint8_t a = static_cast<uint8_t>(range(1, 255));
    const uint8_t b = static_cast<uint8_t>(range(1, 255));
    const uint8_t scale = static_cast<uint8_t>(range(1, 255));
    uint8_t c = gf.mul(scale, a);
    uint8_t d = gf.mul(scale, b);
    if (!proportional) {
      // a*d != b*c keeps the two rows independent
      while (gf.mul(a, d) == gf.mul(b, c)) d = static_cast<uint8_t>(range(1, 255));
    }
    const uint8_t value[2][2] = {{a, b}, {c, d}};
    for (int r = 0; r < 2; r++) {
      for (int i = 0; i < 3; i++) {
        job.seq[r][i] = gf.mul(value[r][0], gf.pow_alpha(first * (base + i))) ^
                        gf.mul(value[r][1], gf.pow_alpha(second * (base + i)));
      }
    }
    return job;
  }

 private:
  // s_r[i] = sum over errors of e * X^(b_r + i), past len_r left random
  void fill_errors(Job& job) {
    const int count = range(0, 20);
    std::vector<int> columns;
    while (static_cast<int>(columns.size()) < count) {
      const int c = range(0, 254);
      bool seen = false;
      for (int other : columns) seen |= (other == c);
      if (!seen) columns.push_back(c);
    }
    for (int r = 0; r < job.rows; r++) {
      const int base = range(0, 254);
      std::vector<uint8_t> value(count);
      const bool hit = chance(0.85);
      for (int k = 0; k < count; k++) value[k] = hit ? static_cast<uint8_t>(range(1, 255)) : 0;
      for (int i = 0; i < job.len[r]; i++) {
        uint8_t s = 0;
        for (int k = 0; k < count; k++) s ^= gf.mul(value[k], gf.pow_alpha(columns[k] * (base + i)));
        job.seq[r][i] = s;
      }
    }
  }

  // Every row a multiple of one error vector, on one syndrome base
  void fill_proportional(Job& job, int count, int base) {
    std::vector<int> columns;
    while (static_cast<int>(columns.size()) < count) {
      const int c = range(0, 254);
      bool seen = false;
      for (int other : columns) seen |= (other == c);
      if (!seen) columns.push_back(c);
    }
    std::vector<uint8_t> value(count);
    for (int k = 0; k < count; k++) value[k] = static_cast<uint8_t>(range(1, 255));
    for (int r = 0; r < job.rows; r++) {
      const uint8_t scale = static_cast<uint8_t>(range(0, 255));
      for (int i = 0; i < job.len[r]; i++) {
        uint8_t sum = 0;
        for (int k = 0; k < count; k++) sum ^= gf.mul(value[k], gf.pow_alpha(columns[k] * (base + i)));
        job.seq[r][i] = gf.mul(scale, sum);
      }
    }
  }

  void zero_rows(Job& job, double p) {
    for (int r = 0; r < job.rows; r++) {
      if (!chance(p)) continue;
      for (int i = 0; i < job.len[r]; i++) job.seq[r][i] = 0;
    }
  }

  // Leading zeros make L jump past the element of rows that already hold an
  // auxiliary, which is the only way a skipped step meets a nonzero one
  void zero_prefixes(Job& job) {
    for (int r = 0; r < job.rows; r++) {
      if (!chance(0.5)) continue;
      const int zeros = range(0, job.len[r]);
      for (int i = 0; i < zeros; i++) job.seq[r][i] = 0;
    }
  }

  std::mt19937 rng_;
};

// -----------------------------------------------------------------------------
// Port packing
// -----------------------------------------------------------------------------
uint64_t pack_job(const Job& job) {
  uint64_t bits = static_cast<uint64_t>(job.slot);
  bits |= static_cast<uint64_t>(job.rows) << kSlotW;
  for (int r = 0; r < kMaxRows; r++) {
    bits |= static_cast<uint64_t>(job.len[r]) << (kSlotW + kRowsW + kLenW * r);
  }
  return bits;
}

template <typename Wide>
uint32_t field(const Wide& wide, int low, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    const int bit = low + b;
    value |= ((wide[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

struct Result {
  int slot;
  bool capacity;
  bool ambiguous;
  int length;
  std::vector<uint8_t> lambda;
};

template <typename Wide>
Result unpack_result(const Wide& wide) {
  Result result;
  result.slot = static_cast<int>(field(wide, 0, kSlotW));
  result.capacity = field(wide, kSlotW, 1) != 0;
  result.ambiguous = field(wide, kSlotW + 1, 1) != 0;
  result.length = static_cast<int>(field(wide, kSlotW + 2, kLenW));
  result.lambda.resize(kTaps);
  for (int j = 0; j < kTaps; j++) result.lambda[j] = static_cast<uint8_t>(field(wide, kSlotW + 2 + kLenW + 8 * j, 8));
  return result;
}

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------
struct Pending {
  Job job;
  Synthesis expect;
  int steps = 0;
  uint64_t last_word = 0;
  bool words_done = false;
  bool seen = false;
};

void dump(const Job& job) {
  std::printf("job: slot %d, rows %d\n", job.slot, job.rows);
  for (int r = 0; r < job.rows; r++) {
    std::printf("  row %d len %2d:", r, job.len[r]);
    for (int i = 0; i < job.len[r]; i++) std::printf(" %02x", job.seq[r][i]);
    std::printf("\n");
  }
}

int fail(const std::string& reason) {
  std::printf("TEST engine_smoke: FAIL %s\n", reason.c_str());
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int jobs = 3000;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(arg.substr(7)));
    if (arg.rfind("--jobs=", 0) == 0) jobs = std::stoi(arg.substr(7));
  }

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtk_synth_engine>(context.get());

  Generator gen(seed);
  std::printf("engine_smoke: seed %u, %d jobs\n", seed, jobs);

  // Reset
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->load_valid_i = 0;
  dut->syn_valid_i = 0;
  dut->result_ready_i = 0;
  for (int i = 0; i < 4; i++) {
    dut->clk_i = 0;
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
  }
  dut->clk_i = 0;
  dut->eval();
  dut->rst_ni = 1;
  dut->eval();

  std::map<int, Pending> inflight;
  int loading = -1;
  int next_row = 0;
  int issued = 0;
  int checked = 0;
  int offered = -1;
  bool have_job = false;
  Job job;
  uint64_t cycle = 0;
  uint64_t idle = 0;
  int budget_checks = 0;
  int ambiguous = 0;
  int max_margin = -1000;

  while (checked < jobs) {
    // Backpressure only in the second half, so the first half can time the budget
    const bool timed = checked < jobs / 2;
    const double ready_rate = timed ? 1.0 : (gen.chance(0.5) ? 0.3 : 0.8);

    // Drive load
    if (!have_job && issued < jobs && static_cast<int>(inflight.size()) < 3 && gen.chance(0.6)) {
      // Slots stay unique among jobs in flight, which finish out of order
      int slot = issued % kSlots;
      while (inflight.count(slot) != 0) slot = (slot + 1) % kSlots;
      job = (issued < kDirected) ? gen.pair(slot, issued % 2 == 0) : gen.make(slot);
      have_job = true;
    }
    dut->load_valid_i = have_job ? 1 : 0;
    dut->load_job_i = have_job ? pack_job(job) : 0;

    // Drive words of the job being loaded
    bool word = false;
    if (loading >= 0 && gen.chance(0.7)) {
      const Job& current = inflight[loading].job;
      dut->syn_valid_i = 1;
      dut->syn_row_i = static_cast<uint8_t>(next_row);
      for (int w = 0; w < 8; w++) {
        uint32_t value = 0;
        for (int b = 0; b < 4; b++) value |= static_cast<uint32_t>(current.seq[next_row][4 * w + b]) << (8 * b);
        dut->syn_word_i[w] = value;
      }
      word = true;
    } else {
      dut->syn_valid_i = 0;
      dut->syn_row_i = static_cast<uint8_t>(gen.range(0, 7));
      for (int w = 0; w < 8; w++) dut->syn_word_i[w] = static_cast<uint32_t>(gen.range(0, 0x7fffffff));
    }
    dut->result_ready_i = gen.chance(ready_rate) ? 1 : 0;

    dut->clk_i = 0;
    dut->eval();

    // Sample before the edge
    const bool load_fire = dut->load_valid_i && dut->load_ready_o;
    const bool result_valid = dut->result_valid_o;
    const bool result_fire = result_valid && dut->result_ready_i;
    const Result result = unpack_result(dut->result_o);

    if (result_valid && offered >= 0 && offered != result.slot) {
      return fail("result changed while held, slot " + std::to_string(offered));
    }
    offered = (result_valid && !result_fire) ? result.slot : -1;

    if (result_valid) {
      auto it = inflight.find(result.slot);
      if (it == inflight.end() || !it->second.words_done) {
        return fail("result for slot " + std::to_string(result.slot) + " not loaded");
      }
      Pending& entry = it->second;
      if (!entry.seen && timed) {
        const int waited = static_cast<int>(cycle - entry.last_word);
        const int budget = 2 * entry.steps + 8;
        if (waited > budget) {
          return fail("slot " + std::to_string(result.slot) + " took " + std::to_string(waited) +
                      " clocks, budget " + std::to_string(budget));
        }
        max_margin = std::max(max_margin, waited - 2 * entry.steps);
        budget_checks++;
      }
      entry.seen = true;
    }

    if (result_fire) {
      Pending& entry = inflight[result.slot];
      const Job& done = entry.job;
      const Synthesis& expect = entry.expect;
      const std::string where = "job " + std::to_string(checked) + " slot " + std::to_string(result.slot);
      const bool match = result.capacity == expect.capacity && result.ambiguous == expect.ambiguous &&
                         result.length == expect.length &&
                         result.lambda == expect.lambda;
      if (!match) dump(done);
      if (result.capacity != expect.capacity) return fail(where + " capacity flag");
      if (result.ambiguous != expect.ambiguous) return fail(where + " ambiguous flag");
      if (done.directed != 0 && result.ambiguous != (done.directed > 0)) {
        return fail(where + (done.directed > 0 ? " proportional rows not ambiguous" : " independent rows ambiguous"));
      }
      if (!result.capacity && result.ambiguous == (equation_rank(done, result.length) == result.length)) {
        return fail(where + " ambiguous flag disagrees with the equation rank");
      }
      if (result.ambiguous) ambiguous++;
      if (result.length != expect.length) {
        return fail(where + " L " + std::to_string(result.length) + " expected " + std::to_string(expect.length));
      }
      if (result.lambda[0] != 1) return fail(where + " Lambda_0 not 1");
      for (int j = result.length + 1; j < kTaps; j++) {
        if (result.lambda[j] != 0) return fail(where + " deg Lambda above L");
      }
      if (!generates(done, result.lambda, result.length)) return fail(where + " Lambda does not generate");
      for (int j = 0; j < kTaps; j++) {
        if (result.lambda[j] != expect.lambda[j]) return fail(where + " Lambda_" + std::to_string(j) + " differs");
      }
      inflight.erase(result.slot);
      checked++;
      idle = 0;
    }

    if (load_fire) {
      Pending entry;
      entry.job = job;
      entry.expect = synthesize(job);
      for (int r = 0; r < job.rows; r++) entry.steps += job.len[r];
      inflight[job.slot] = entry;
      loading = job.slot;
      next_row = 0;
      have_job = false;
      issued++;
    }

    // Edge
    dut->clk_i = 1;
    dut->eval();
    context->timeInc(1);
    cycle++;
    idle++;

    if (word) {
      next_row++;
      if (next_row == inflight[loading].job.rows) {
        inflight[loading].words_done = true;
        inflight[loading].last_word = cycle - 1;
        loading = -1;
      }
    }

    if (context->gotError() || context->gotFinish()) return fail("assertion at cycle " + std::to_string(cycle));
    if (idle > kWatchdog) return fail("no result for " + std::to_string(kWatchdog) + " clocks");
  }

  dut->final();
  std::printf("engine_smoke: %d results, %d ambiguous, %llu clocks, %d budget checks, worst 2*steps+%d\n",
              checked, ambiguous, static_cast<unsigned long long>(cycle), budget_checks, max_margin);
  std::printf("TEST engine_smoke: PASS\n");
  return 0;
}
