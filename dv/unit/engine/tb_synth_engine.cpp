// =============================================================================
// tb_synth_engine.cpp : unit testbench of tk_synth_engine
// =============================================================================
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_synth_engine.h"
#include "tk_bits.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Layouts of engine_job_t and engine_result_t, least significant field first
// -----------------------------------------------------------------------------
constexpr int kSlotW     = 4;
constexpr int kSlots     = 1 << kSlotW;
constexpr int kRowsW     = 4;
constexpr int kLenW      = 6;
constexpr int kJobSlot   = 0;
constexpr int kJobRows   = kJobSlot + kSlotW;
constexpr int kJobSeqLen = kJobRows + kRowsW;

constexpr int kResSlot      = 0;
constexpr int kResCapacity  = kResSlot + kSlotW;
constexpr int kResAmbiguous = kResCapacity + 1;
constexpr int kResLen       = kResAmbiguous + 1;
constexpr int kResLambda    = kResLen + kLenW;

using Rows = std::vector<std::vector<uint8_t>>;

struct Job {
  int id = 0;
  int slot = 0;
  int rows = 0;
  Rows seqs;
  std::vector<std::array<uint8_t, 32>> words;
  int steps = 0;
  bool filler = false;
  tkm::SynthResult want;
  long last_word_cycle = -1;
  long first_valid_cycle = -1;
  long blocked = 0;
};

struct Options {
  unsigned seed = 1;
  int jobs = 2000;
  int ready_pct = 70;
  int gap_pct = 30;
  bool stalls = true;
  bool ambiguous = true;
  long watchdog = 5000;
};

std::mt19937_64 rng;

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int pct) { return uniform(0, 99) < pct; }
uint8_t any_symbol() { return static_cast<uint8_t>(uniform(0, 255)); }
uint8_t nonzero_symbol() { return static_cast<uint8_t>(uniform(1, 255)); }

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
void error_pattern_job(Job& job, bool full_parity) {
  const int n = uniform(32, 255);
  const int t = uniform(1, std::min(33, n));
  std::vector<int> cols;
  while (static_cast<int>(cols.size()) < t) {
    const int c = uniform(0, n - 1);
    if (std::find(cols.begin(), cols.end(), c) == cols.end()) cols.push_back(c);
  }
  for (int r = 0; r < job.rows; r++) {
    const int parity = full_parity ? 32 : uniform(1, 32);
    std::vector<uint8_t> row(n, 0);
    const bool hit = uniform(0, 4) != 0;
    for (int c : cols) row[c] = hit ? nonzero_symbol() : 0;
    job.seqs[r] = tkm::syndromes(row, n - parity);
  }
}

// Rows that are multiples of one error pattern, whole or cut short, so the
// shortest register is often not unique
void proportional_job(Job& job) {
  const int n = uniform(32, 255);
  const int parity = uniform(1, 32);
  const int t = uniform(1, std::min(16, parity));
  std::vector<uint8_t> row(n, 0);
  int placed = 0;
  while (placed < t) {
    const int c = uniform(0, n - 1);
    if (row[c]) continue;
    row[c] = nonzero_symbol();
    placed++;
  }
  const std::vector<uint8_t> base = tkm::syndromes(row, n - parity);
  for (auto& s : job.seqs) {
    const uint8_t factor = nonzero_symbol();
    const int len = chance(50) ? parity : uniform(0, parity);
    s.clear();
    for (int i = 0; i < len; i++) s.push_back(tkm::gf_mul(factor, base[i]));
  }
}

Job make_job(int id) {
  Job job;
  job.id = id;
  job.rows = uniform(1, 8);
  job.seqs.resize(job.rows);
  const int kind = id < 42 ? id % 7 : uniform(0, 6);

  if (kind == 6) {
    proportional_job(job);
  } else if (kind == 0 || kind == 5) {
    error_pattern_job(job, kind == 5);
  } else if (kind == 1) {
    // Random symbols, unequal lengths
    for (auto& s : job.seqs) {
      s.resize(uniform(0, 32));
      for (auto& v : s) v = any_symbol();
    }
  } else if (kind == 2) {
    // Zero-length and sparse rows
    for (auto& s : job.seqs) {
      s.resize(uniform(0, 3) == 0 ? 0 : uniform(1, 32));
      for (auto& v : s) v = chance(15) ? nonzero_symbol() : 0;
    }
  } else if (kind == 3) {
    // Full load, 8 rows of 32
    job.rows = 8;
    job.seqs.assign(8, std::vector<uint8_t>(32));
    for (auto& s : job.seqs) {
      for (auto& v : s) v = any_symbol();
    }
  } else {
    // Geometric sequences of one length
    const int len = uniform(0, 32);
    for (auto& s : job.seqs) {
      s.resize(len);
      uint8_t v = nonzero_symbol();
      const uint8_t x = nonzero_symbol();
      for (auto& e : s) {
        e = v;
        v = tkm::gf_mul(v, x);
      }
    }
  }

  // Half of the jobs carry filler above the sequence length
  job.filler = chance(50);
  job.words.resize(job.rows);
  for (int r = 0; r < job.rows; r++) {
    const int len = static_cast<int>(job.seqs[r].size());
    job.steps += len;
    for (int i = 0; i < 32; i++) {
      job.words[r][i] = i < len ? job.seqs[r][i] : (job.filler ? any_symbol() : 0);
    }
  }
  job.want = tkm::synthesize(job.seqs);
  return job;
}

std::string hex_poly(const std::vector<uint8_t>& p) {
  std::string s;
  char buf[4];
  for (uint8_t v : p) {
    std::snprintf(buf, sizeof buf, "%02x", v);
    s += buf;
  }
  return s;
}

std::string describe(const Job& job) {
  std::string s = "rows " + std::to_string(job.rows) + " lens";
  for (const auto& q : job.seqs) s += " " + std::to_string(q.size());
  s += job.filler ? " filler" : " zero-fill";
  return s;
}

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(VerilatedContext* ctx, const Options& opt)
      : opt_(opt), dut_(new Vtk_synth_engine(ctx, "dut")) {}
  ~Bench() { dut_->final(); }
  int run();

 private:
  void tick() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    cycle_++;
  }
  void error(const std::string& what) {
    if (errors_ < 10) std::printf("error: cycle %ld: %s\n", cycle_, what.c_str());
    if (errors_ == 0) first_error_ = what;
    errors_++;
  }
  void check_result(Job& job, const uint32_t* words);

  Options opt_;
  std::unique_ptr<Vtk_synth_engine> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  std::string first_error_;
  long worst_margin_ = 1 << 30;
  int checked_exhaustive_ = 0;
  int overlapped_ = 0;
  int reordered_ = 0;
  int ambiguous_jobs_ = 0;
  int unique_jobs_ = 0;
};

void Bench::check_result(Job& job, const uint32_t* words) {
  const std::string tag = "job " + std::to_string(job.id) + " (" + describe(job) + ")";
  const bool capacity = tkm::get_bits(words, kResCapacity, 1);
  const int len = static_cast<int>(tkm::get_bits(words, kResLen, kLenW));
  std::vector<uint8_t> lambda(tkm::kTaps);
  for (int i = 0; i < tkm::kTaps; i++) {
    lambda[i] = static_cast<uint8_t>(tkm::get_bits(words, kResLambda + 8 * i, 8));
  }
  std::vector<uint8_t> want = job.want.lambda;
  want.resize(tkm::kTaps, 0);

  const bool ambiguous = tkm::get_bits(words, kResAmbiguous, 1);
  if (capacity != job.want.capacity) error(tag + ": capacity flag");
  if (!job.want.capacity && opt_.ambiguous) {
    job.want.ambiguous ? ambiguous_jobs_++ : unique_jobs_++;
    if (ambiguous != job.want.ambiguous) {
      error(tag + ": ambiguous " + std::to_string(ambiguous) + " want " +
            std::to_string(job.want.ambiguous) + " (L " + std::to_string(job.want.L) + ")");
    }
  }
  if (len != job.want.L) {
    error(tag + ": L " + std::to_string(len) + " want " + std::to_string(job.want.L));
  } else {
    if (!tkm::generates(lambda, len, job.seqs)) {
      error(tag + ": Lambda does not generate the sequences, lambda " + hex_poly(lambda));
    }
    if (lambda != want) error(tag + ": lambda " + hex_poly(lambda) + " want " + hex_poly(want));
  }
  if (job.steps <= 96) {
    checked_exhaustive_++;
    if (tkm::shortest_lfsr_exhaustive(job.seqs, nullptr) != len) error(tag + ": L not minimal");
  }
  // Clocks in which another context's result held the port do not count
  const long latency = job.first_valid_cycle - job.last_word_cycle - job.blocked;
  const long budget = 2L * job.steps + 8;
  worst_margin_ = std::min(worst_margin_, budget - latency);
  if (latency > budget) {
    error(tag + ": result " + std::to_string(latency) + " clocks after the last word, budget " +
          std::to_string(budget) + (job.blocked ? " (port busy " + std::to_string(job.blocked) +
          " clocks, not counted)" : ""));
  }
}

int Bench::run() {
  // Reset
  dut_->clk_i = 0;
  dut_->rst_ni = 0;
  dut_->load_valid_i = 0;
  dut_->syn_valid_i = 0;
  dut_->result_ready_i = 0;
  dut_->eval();
  for (int i = 0; i < 4; i++) tick();
  dut_->rst_ni = 1;
  dut_->eval();
  for (int i = 0; i < 2; i++) tick();

  std::deque<Job> pending;
  for (int i = 0; i < opt_.jobs; i++) pending.push_back(make_job(i));
  std::map<int, Job> in_flight;
  std::vector<int> free_slots;
  for (int s = 0; s < kSlots; s++) free_slots.push_back(s);
  int sending = -1;
  int next_row = 0;
  bool offering = false;
  int offered_slot = 0;
  int done = 0;
  long last_progress = cycle_;
  bool held = false;
  std::vector<uint32_t> held_words;
  int stall = 0;
  const int res_words = static_cast<int>(sizeof(dut_->result_o) / sizeof(uint32_t));

  const auto start = std::chrono::steady_clock::now();
  while (done < opt_.jobs) {
    // Load, then the words of its rows
    dut_->load_valid_i = 0;
    dut_->syn_valid_i = 0;
    if (sending < 0 && !pending.empty() && !free_slots.empty()) {
      if (!offering && !chance(opt_.gap_pct)) {
        offering = true;
        offered_slot = free_slots[uniform(0, static_cast<int>(free_slots.size()) - 1)];
      }
      if (offering) {
        const Job& job = pending.front();
        uint64_t word = 0;
        tkm::set_bits64(&word, kJobSlot, kSlotW, offered_slot);
        tkm::set_bits64(&word, kJobRows, kRowsW, job.rows);
        for (int r = 0; r < job.rows; r++) {
          tkm::set_bits64(&word, kJobSeqLen + kLenW * r, kLenW, job.seqs[r].size());
        }
        dut_->load_valid_i = 1;
        dut_->load_job_i = word;
      }
    } else if (sending >= 0 && !chance(opt_.gap_pct)) {
      const Job& job = in_flight[sending];
      dut_->syn_valid_i = 1;
      dut_->syn_row_i = next_row;
      for (int i = 0; i < 32; i++) {
        tkm::set_bits(dut_->syn_word_i.data(), 8 * i, 8, job.words[next_row][i]);
      }
    }

    // Result backpressure with occasional long stalls
    if (stall > 0) {
      stall--;
      dut_->result_ready_i = 0;
    } else if (opt_.stalls && chance(1)) {
      stall = uniform(20, 200);
      dut_->result_ready_i = 0;
    } else {
      dut_->result_ready_i = chance(opt_.ready_pct);
    }
    dut_->eval();

    // Sample before the edge
    const bool load_fire = dut_->load_valid_i && dut_->load_ready_o;
    const bool word_fire = dut_->syn_valid_i;
    const bool result_valid = dut_->result_valid_o;
    const bool result_fire = result_valid && dut_->result_ready_i;
    const uint32_t* res = dut_->result_o.data();

    if (held) {
      if (!result_valid) {
        error("result_valid dropped before the transfer");
      } else if (!std::equal(held_words.begin(), held_words.end(), res)) {
        error("result payload changed before the transfer");
      }
    }
    held = false;
    if (result_valid) {
      const int slot = static_cast<int>(tkm::get_bits(res, kResSlot, kSlotW));
      auto it = in_flight.find(slot);
      if (it == in_flight.end() || it->second.last_word_cycle < 0) {
        error("result for slot " + std::to_string(slot) + " before its job was loaded");
        break;
      }
      if (it->second.first_valid_cycle < 0) it->second.first_valid_cycle = cycle_;
      for (auto& entry : in_flight) {
        Job& other = entry.second;
        if (entry.first != slot && other.last_word_cycle >= 0 && other.first_valid_cycle < 0) {
          other.blocked++;
        }
      }
      held = !result_fire;
      held_words.assign(res, res + res_words);
      if (result_fire) {
        for (const auto& entry : in_flight) {
          if (entry.second.id < it->second.id) {
            reordered_++;
            break;
          }
        }
        check_result(it->second, res);
        free_slots.push_back(slot);
        in_flight.erase(it);
        done++;
        last_progress = cycle_;
      }
    }

    if (load_fire) {
      for (const auto& entry : in_flight) {
        if (entry.second.first_valid_cycle < 0) {
          overlapped_++;
          break;
        }
      }
      Job job = pending.front();
      pending.pop_front();
      job.slot = offered_slot;
      free_slots.erase(std::find(free_slots.begin(), free_slots.end(), offered_slot));
      in_flight[offered_slot] = job;
      sending = offered_slot;
      next_row = 0;
      offering = false;
      last_progress = cycle_;
    }
    if (word_fire) {
      next_row++;
      if (next_row == in_flight[sending].rows) {
        in_flight[sending].last_word_cycle = cycle_;
        sending = -1;
      }
    }

    tick();
    if (cycle_ - last_progress > opt_.watchdog) {
      error("watchdog: no progress for " + std::to_string(opt_.watchdog) + " clocks with " +
            std::to_string(in_flight.size()) + " jobs in flight");
      break;
    }
    if (errors_ >= 10) break;
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  std::printf("jobs %d, cycles %ld, %.0f simulated cycles/s, worst budget margin %ld clocks, "
              "%d exhaustive checks, %d overlapped loads, %d results out of load order\n",
              done, cycle_, seconds > 0 ? cycle_ / seconds : 0.0, worst_margin_,
              checked_exhaustive_, overlapped_, reordered_);
  std::printf("ambiguous flag checked on %d unique and %d ambiguous results\n", unique_jobs_,
              ambiguous_jobs_);
  if (errors_) {
    std::printf("TEST engine: FAIL %d errors, first: %s\n", errors_, first_error_.c_str());
    return 1;
  }
  std::printf("TEST engine: PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  Options opt;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) opt.seed = std::stoul(arg.substr(6));
    if (arg.rfind("+jobs=", 0) == 0) opt.jobs = std::stoi(arg.substr(6));
    if (arg.rfind("+ready=", 0) == 0) opt.ready_pct = std::stoi(arg.substr(7));
    if (arg.rfind("+gap=", 0) == 0) opt.gap_pct = std::stoi(arg.substr(5));
    if (arg == "+nostall") opt.stalls = false;
    if (arg == "+noambiguous") opt.ambiguous = false;
  }
  if (!opt.ambiguous) std::printf("ambiguous flag not compared (+noambiguous)\n");
  rng.seed(opt.seed);
  std::printf("seed %u\n", opt.seed);
  Bench bench(ctx.get(), opt);
  return bench.run();
}
