// =============================================================================
// tb_stats.cpp : statistics counter unit test
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "Vtk_stats.h"
#include "Vtk_stats___024root.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Register map
// -----------------------------------------------------------------------------
constexpr uint32_t kPageBase   = 0x200;
constexpr uint32_t kPageWords  = 128;
constexpr uint32_t kSymbols    = 0x218;
constexpr uint32_t kErasures   = 0x21C;
constexpr uint32_t kEncFrames  = 0x220;
constexpr uint32_t kEncLenErr  = 0x224;
constexpr uint32_t kHeader     = 0x228;
constexpr uint32_t kTrialFrames = 0x22C;
constexpr uint32_t kTrialsRun  = 0x230;
constexpr uint32_t kFailCause  = 0x240;
constexpr uint32_t kHistT      = 0x280;
constexpr uint32_t kCountMax   = 0xFFFFFFFFu;
constexpr int      kCauses     = 11;
constexpr int      kFrameWords = 13;
constexpr int      kNumCounts  = kFrameWords + kCauses + 33;

constexpr int kOutCorrected = 1;
constexpr int kOutFailed    = 2;
constexpr int kOutProfile   = 5;
constexpr int kOutHeader    = 6;

// Counter offset of the design's counter index, used only to preset counters
uint32_t counter_offset(int index) {
  if (index < kFrameWords) return kPageBase + 4u * index;
  if (index < kFrameWords + kCauses) return kFailCause + 4u * (index - kFrameWords + 1);
  return kHistT + 4u * (index - kFrameWords - kCauses);
}

struct Event {
  bool valid = false;
  int outcome = 0;
  int cause = 0;
  int t = 0;
  int erasures = 0;
  int corrected = 0;
  int seq = 0;
  int profile = 0;
  int trial = 0;
  bool enc_frame = false;
  bool enc_len_err = false;
};

uint64_t pack(const Event &e) {
  uint64_t word = 0;
  word |= uint64_t(e.seq & 0xFFFF);
  word |= uint64_t(e.profile & 0xF) << 16;
  word |= uint64_t(e.outcome & 0x7) << 20;
  word |= uint64_t(e.cause & 0xF) << 24;
  word |= uint64_t(e.t & 0x3F) << 28;
  word |= uint64_t(e.erasures & 0x1FF) << 36;
  word |= uint64_t(e.corrected & 0x1FF) << 48;
  word |= uint64_t(e.trial & 0x3) << 61;
  return word;
}

// -----------------------------------------------------------------------------
// Reference model
// -----------------------------------------------------------------------------
struct Model {
  uint32_t word[kPageWords] = {};
  Event staged;
  bool reached = false;

  uint32_t &at(uint32_t offset) { return word[(offset - kPageBase) >> 2]; }

  void add(uint32_t offset, uint32_t amount) {
    uint32_t &count = at(offset);
    uint64_t sum = uint64_t(count) + amount;
    uint32_t next = sum > kCountMax ? kCountMax : uint32_t(sum);
    if (count != kCountMax && next == kCountMax) reached = true;
    count = next;
  }

  void apply(const Event &e) {
    if (e.valid) {
      add(e.outcome == kOutHeader ? kHeader : kPageBase + 4u * e.outcome, 1);
      add(kSymbols, e.corrected);
      add(kErasures, e.erasures);
      if (e.outcome == kOutFailed && e.cause >= 1 && e.cause <= kCauses) {
        add(kFailCause + 4u * e.cause, 1);
      }
      if (e.outcome == kOutCorrected && e.t <= 32) add(kHistT + 4u * e.t, 1);
      if (e.outcome == kOutCorrected && e.trial > 0) add(kTrialFrames, 1);
      if (e.trial > 0) add(kTrialsRun, uint32_t(e.trial));
    }
    if (e.enc_frame) add(kEncFrames, 1);
    if (e.enc_len_err) add(kEncLenErr, 1);
  }

  // One rising edge, with the event staged one clock like the design
  void edge(const Event &in, bool clear) {
    reached = false;
    if (clear) {
      for (auto &count : word) count = 0;
    } else {
      apply(staged);
    }
    staged = clear ? Event() : in;
  }

  uint32_t read(uint32_t addr) const {
    uint32_t offset = addr & ~3u;
    if (offset < kPageBase || offset >= kPageBase + 4u * kPageWords) return 0;
    return word[(offset - kPageBase) >> 2];
  }
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    dut_.clk_i = 0;
    dut_.rst_ni = 0;
    idle();
    dut_.eval();
  }

  ~Bench() { dut_.final(); }

  bool failed() const { return !error_.empty(); }
  void fail(const std::string &reason) {
    if (error_.empty()) error_ = reason;
  }
  const std::string &error() const { return error_; }
  uint64_t cycles() const { return cycles_; }

  void reset() {
    idle();
    dut_.rst_ni = 0;
    dut_.eval();
    model_ = Model();
    read_expect_ = 0;
    for (int i = 0; i < 2; i++) tick_raw();
    dut_.rst_ni = 1;
    dut_.eval();
  }

  void idle() {
    dut_.event_valid_i = 0;
    dut_.event_i = 0;
    dut_.enc_frame_i = 0;
    dut_.enc_len_err_i = 0;
    dut_.clear_i = 0;
    dut_.read_i = 0;
    dut_.read_addr_i = 0;
  }

  // One clock with the given inputs, checked against the model
  void step(const Event &e, bool clear, bool read, uint32_t addr) {
    dut_.event_valid_i = e.valid;
    dut_.event_i = pack(e);
    dut_.enc_frame_i = e.enc_frame;
    dut_.enc_len_err_i = e.enc_len_err;
    dut_.clear_i = clear;
    dut_.read_i = read;
    dut_.read_addr_i = addr & 0xFFF;
    if (read) read_expect_ = model_.read(addr);
    model_.edge(e, clear);
    tick_raw();
    check(addr);
    idle();
  }

  void wait(int clocks) {
    for (int i = 0; i < clocks; i++) step(Event(), false, false, 0);
  }

  // Reads every word of the page and a few outside it
  void sweep() {
    for (uint32_t w = 0; w < kPageWords; w++) {
      step(Event(), false, true, kPageBase + 4u * w + (w & 3u));
    }
    for (uint32_t addr : {0x000u, 0x008u, 0x010u, 0x100u, 0x1FCu, 0x400u, 0xA00u, 0xFFCu}) {
      step(Event(), false, true, addr);
    }
  }

  // Presets counter index of the design and the model, with the pipe empty
  void preset(int index, uint32_t value) {
    auto *root = dut_.rootp;
    root->tk_stats__DOT__count_q[index] = value;
    model_.at(counter_offset(index)) = value;
    dut_.eval();
  }

  Event random_event(double event_rate, double enc_rate) {
    Event e;
    e.valid = chance(event_rate);
    e.outcome = pick(0, kOutHeader);
    if (e.outcome == kOutHeader) {
      static const int kHeaderCauses[] = {2, 3, 7, 12, 13};
      e.cause = kHeaderCauses[pick(0, 4)];
    } else if (e.outcome == kOutFailed) {
      e.cause = pick(1, kCauses);
      e.t = pick(0, 33);
    } else if (e.outcome == kOutCorrected) {
      e.t = pick(0, 32);
    }
    if (e.outcome == kOutCorrected || e.outcome == kOutFailed) e.trial = pick(0, 3);
    e.corrected = pick(0, 511);
    e.erasures = pick(0, 511);
    e.seq = pick(0, 0xFFFF);
    e.profile = pick(0, 15);
    e.enc_frame = chance(enc_rate);
    e.enc_len_err = chance(enc_rate);
    return e;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  uint32_t random_addr() {
    if (chance(0.9)) return kPageBase + 4u * uint32_t(pick(0, 65)) + uint32_t(pick(0, 3));
    return uint32_t(pick(0, 0xFFF));
  }

  int saturated_pulses() const { return saturated_pulses_; }
  uint32_t counter(uint32_t offset) const { return model_.read(offset); }

 private:
  // Inputs settle in the time step before the edge, so assertions sample them
  void tick_raw() {
    dut_.eval();
    dut_.contextp()->timeInc(1);
    dut_.clk_i = 1;
    dut_.eval();
    dut_.contextp()->timeInc(1);
    dut_.clk_i = 0;
    dut_.eval();
    cycles_++;
  }

  void check(uint32_t addr) {
    if (failed()) return;
    char text[160];
    if (dut_.read_data_o != read_expect_) {
      std::snprintf(text, sizeof(text), "read 0x%03x gave 0x%08x, expected 0x%08x (cycle %llu)",
                    addr, dut_.read_data_o, read_expect_, (unsigned long long)cycles_);
      error_ = text;
      return;
    }
    if (bool(dut_.saturated_o) != model_.reached) {
      std::snprintf(text, sizeof(text), "saturated %d, expected %d (cycle %llu)",
                    int(dut_.saturated_o), int(model_.reached), (unsigned long long)cycles_);
      error_ = text;
      return;
    }
    if (dut_.saturated_o) saturated_pulses_++;
  }

  Vtk_stats dut_;
  Model model_;
  std::mt19937 rng_;
  uint32_t read_expect_ = 0;
  uint64_t cycles_ = 0;
  int saturated_pulses_ = 0;
  std::string error_;
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
void test_random(Bench &bench, int clocks) {
  for (int i = 0; i < clocks && !bench.failed(); i++) {
    Event e = bench.random_event(0.7, 0.05);
    bool clear = bench.chance(0.002);
    bool read = bench.chance(0.5);
    bench.step(e, clear, read, bench.random_addr());
  }
  bench.sweep();
}

// Trial counters against fixed totals: every TRIAL of corrected and failed
// frames, back to back
void test_trials(Bench &bench) {
  bench.step(Event(), true, false, 0);
  bench.wait(2);
  for (int outcome : {kOutCorrected, kOutFailed}) {
    for (int trial = 0; trial <= 3; trial++) {
      Event e;
      e.valid = true;
      e.outcome = outcome;
      e.cause = outcome == kOutFailed ? 2 : 0;
      e.t = 3;
      e.trial = trial;
      bench.step(e, false, false, 0);
    }
  }
  bench.wait(2);
  bench.step(Event(), false, true, kTrialFrames);
  bench.step(Event(), false, true, kTrialsRun);
  if (bench.counter(kTrialFrames) != 3 || bench.counter(kTrialsRun) != 12) {
    bench.fail("trial counters " + std::to_string(bench.counter(kTrialFrames)) + " and " +
               std::to_string(bench.counter(kTrialsRun)) + ", expected 3 and 12");
  }
  bench.sweep();
}

// A clear in the clock of an event, or while it is staged, leaves 0
void test_clear(Bench &bench) {
  for (int lag = 0; lag < 3 && !bench.failed(); lag++) {
    for (int i = 0; i < 50; i++) bench.step(bench.random_event(1.0, 0.5), false, false, 0);
    Event e = bench.random_event(1.0, 1.0);
    for (int i = 0; i < lag; i++) {
      bench.step(e, false, false, 0);
      e = Event();
    }
    bench.step(e, true, false, 0);
    bench.wait(2);
    bench.sweep();
  }
}

// Every counter is preset below its maximum and driven past it
void test_saturate(Bench &bench) {
  bench.wait(2);
  for (int index = 0; index < kNumCounts; index++) bench.preset(index, kCountMax - 3);
  int before = bench.saturated_pulses();
  for (int i = 0; i < 3000 && !bench.failed(); i++) {
    bench.step(bench.random_event(0.9, 0.3), false, bench.chance(0.5), bench.random_addr());
  }
  bench.sweep();
  if (bench.saturated_pulses() == before) bench.fail("no saturation pulse");
  bench.step(Event(), true, false, 0);
  bench.sweep();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char *plus = Verilated::commandArgsPlusMatch("seed=");
  if (plus && *plus) seed = uint32_t(std::strtoul(plus + 6, nullptr, 10));

  Bench bench(seed);
  bench.reset();
  bench.sweep();
  test_random(bench, 20000);
  if (!bench.failed()) test_trials(bench);
  if (!bench.failed()) test_clear(bench);
  if (!bench.failed()) test_saturate(bench);
  if (!bench.failed()) test_random(bench, 5000);
  if (!bench.failed()) {
    bench.reset();
    bench.sweep();
  }

  std::printf("stats_unit: seed %u, %llu cycles, %d saturation pulses\n", seed,
              (unsigned long long)bench.cycles(), bench.saturated_pulses());
  if (bench.failed()) {
    std::printf("TEST stats_unit: FAIL %s\n", bench.error().c_str());
    return 1;
  }
  std::printf("TEST stats_unit: PASS\n");
  return 0;
}
