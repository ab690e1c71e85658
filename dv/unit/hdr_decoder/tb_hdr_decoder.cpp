// =============================================================================
// tb_hdr_decoder.cpp : header decoder against galois-generated cases
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_hdr_decoder.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

constexpr int kHeaderLength = 32;
constexpr int kLanes        = 16;
constexpr int kRows         = 8;
constexpr int kCauseNone    = 0;
constexpr int kCauseHeader  = 12;
constexpr int kStartReset   = 3;
constexpr int kDrainSlack   = 20;
constexpr int kReportLimit  = 25;
constexpr int kMaxLatency   = 64;
constexpr int kStartTimeout = 1000;
constexpr int kStageOneIn   = 2;
constexpr int kShortOneIn   = 4;

// hdr_cfg_t and profile_t bit positions (tk_pkg)
constexpr int kCfgEnable   = 0;
constexpr int kCfgCap      = 1;
constexpr int kCfgErasure  = 7;
constexpr int kCfgPolicy   = 8;
constexpr int kProfRows    = 0;
constexpr int kProfLength  = 4;
constexpr int kProfCap     = 12;
constexpr int kProfErasure = 18;
constexpr int kProfPolicy  = 19;
constexpr int kProfDims    = 21;
constexpr int kTrialErase  = 2;
constexpr int kTrialCap    = 20;
constexpr int kTrialField  = 6;

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
struct Case {
  int index = 0;
  std::string kind;
  int errors = 0;
  int wait = 0;
  int gap = 1;
  int reset = 0;
  int reset_at = 0;
  int reset_len = 0;
  int hold = 1;
  int cap = 0;
  int erasure_en = 0;
  int policy = 0;
  uint8_t received[kHeaderLength] = {};
  std::string received_hex;
  int cause = 0;
  int fixed = 0;
  int rows = 0;
  int length = 0;
  int applied_cap = 0;
  int dims[kRows] = {};
  int miscorrected = 0;
};

bool parse_hex(const std::string& text, uint8_t* out, int count) {
  if (static_cast<int>(text.size()) != 2 * count) return false;
  for (int i = 0; i < count; i++) {
    char* end = nullptr;
    std::string pair = text.substr(2 * i, 2);
    out[i] = static_cast<uint8_t>(std::strtoul(pair.c_str(), &end, 16));
    if (*end != '\0') return false;
  }
  return true;
}

bool load_cases(const std::string& path, std::vector<Case>& cases) {
  std::ifstream in(path);
  if (!in) {
    std::printf("cannot open %s\n", path.c_str());
    return false;
  }
  std::string line;
  int line_no = 0;
  while (std::getline(in, line)) {
    line_no++;
    if (line.empty()) continue;
    std::istringstream fields(line);
    std::string tag, dims_hex;
    Case c;
    fields >> tag >> c.index >> c.kind >> c.errors >> c.wait >> c.gap >> c.reset >> c.reset_at >>
        c.reset_len >> c.hold >> c.cap >> c.erasure_en >> c.policy >> c.received_hex >> c.cause >>
        c.fixed >> c.rows >> c.length >> c.applied_cap >> dims_hex >> c.miscorrected;
    uint8_t dims[kRows];
    std::string rest;
    if (tag != "h" || fields.fail() || (fields >> rest) ||
        !parse_hex(c.received_hex, c.received, kHeaderLength) ||
        !parse_hex(dims_hex, dims, kRows)) {
      std::printf("%s:%d: unparsed line\n", path.c_str(), line_no);
      return false;
    }
    for (int r = 0; r < kRows; r++) c.dims[r] = dims[r];
    cases.push_back(c);
  }
  return true;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
struct Expected {
  int case_index;
  uint64_t due;
};

struct Seen {
  int cause = 0;
  int fixed = 0;
  int rows = 0;
  int length = 0;
  int cap = 0;
  int erasure_en = 0;
  int policy = 0;
  int dims[kRows] = {};
};

uint32_t prof_bits(const VlWide<3>& word, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((word[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

class Bench {
 public:
  Bench(VerilatedContext* context, const std::vector<Case>& cases, uint64_t seed)
      : context_(context), cases_(cases), rng_(seed), top_(new Vtb_hdr_decoder{context}) {}

  int run();

 private:
  void set_idle();
  void drive_beat(const Case& c, bool second);
  void eval() { top_->eval(); }
  void clock();
  void check_cycle();
  void check_result(const Case& c);
  void fail(const std::string& category, const std::string& text);
  void reset_assert();
  uint16_t cfg_word(const Case& c) const;
  tkm::TrialCfg trial_of(const Case& c) const;
  uint64_t trial_word(const Case& c) const;
  std::string describe(const Case& c) const;

  VerilatedContext* context_;
  const std::vector<Case>& cases_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_hdr_decoder> top_;

  uint64_t cycle_ = 0;
  uint64_t latency_ = 0;
  uint64_t gap_ = 0;
  bool erasure_build_ = true;
  bool in_reset_ = false;
  bool open_ = false;
  bool short_last_ = false;
  bool have_beat0_ = false;
  uint64_t last_beat0_ = 0;
  uint16_t held_cfg_ = 0;
  uint64_t held_trial_ = 0;
  int trial_ok_ = 0;
  int trial_refused_ = 0;
  std::deque<Expected> pending_;

  // Tallies
  std::map<std::string, int> failures_;
  int reports_ = 0;
  int sent_ = 0;
  int completed_ = 0;
  int lost_ = 0;
  int checked_ = 0;
  int corrected_headers_ = 0;
  long corrected_symbols_ = 0;
  int uncorrectable_ = 0;
  int miscorrections_ = 0;
  int resets_ = 0;
  int back_to_back_ = 0;
  int early_starts_ = 0;
  int staged_other_ = 0;
  int staged_short_ = 0;
  int short_before_beat0_ = 0;
  int open_idle_ = 0;
  std::map<int, int> causes_;
};

uint16_t Bench::cfg_word(const Case& c) const {
  return static_cast<uint16_t>((1u << kCfgEnable) | (c.cap << kCfgCap) |
                               (c.erasure_en << kCfgErasure) | (c.policy << kCfgPolicy));
}

// HDR_TRIAL of a case, near the rules of a header code so that both
// outcomes are common. It depends on the case alone.
tkm::TrialCfg Bench::trial_of(const Case& c) const {
  std::mt19937 rng(static_cast<uint32_t>(c.index) * 2654435761u + 17u);
  tkm::TrialCfg t;
  t.count = static_cast<int>(rng() % 4);
  int erase = 0;
  for (int k = 0; k < tkm::kMaxTrials; k++) {
    erase += (rng() % 8 == 0) ? 0 : 1 + static_cast<int>(rng() % 6);
    t.erase[k] = (rng() % 16 == 0) ? static_cast<int>(rng() % 64) : erase % 64;
    t.cap[k] = (rng() % 8 == 0) ? static_cast<int>(rng() % 64) : static_cast<int>(rng() % 6);
  }
  return t;
}

uint64_t Bench::trial_word(const Case& c) const {
  const tkm::TrialCfg t = trial_of(c);
  uint64_t word = static_cast<uint64_t>(t.count);
  for (int k = 0; k < tkm::kMaxTrials; k++) {
    word |= static_cast<uint64_t>(t.erase[k]) << (kTrialErase + kTrialField * k);
    word |= static_cast<uint64_t>(t.cap[k]) << (kTrialCap + kTrialField * k);
  }
  return word;
}

std::string Bench::describe(const Case& c) const {
  char text[512];
  std::snprintf(text, sizeof(text),
                "case %d (%s, %d errors): received %s, cfg cap %d erasure %d policy %d; "
                "expected cause %d fixed %d",
                c.index, c.kind.c_str(), c.errors, c.received_hex.c_str(), c.cap, c.erasure_en,
                c.policy, c.cause, c.fixed);
  std::string out = text;
  if (c.cause == kCauseNone) {
    std::snprintf(text, sizeof(text), " rows %d length %d cap %d dims", c.rows, c.length,
                  c.applied_cap);
    out += text;
    for (int r = 0; r < kRows; r++) out += " " + std::to_string(c.dims[r]);
  }
  return out;
}

void Bench::fail(const std::string& category, const std::string& text) {
  failures_[category]++;
  if (reports_++ < kReportLimit) {
    std::printf("FAIL cycle %llu [%s] %s\n", static_cast<unsigned long long>(cycle_),
                category.c_str(), text.c_str());
  }
}

// Garbage on every input that is not valid. With no header open, the
// ingress may stage beats of other frames, among them the first beat of a
// header frame that ends on it, which carries its own cfg_i and trial_i.
void Bench::set_idle() {
  top_->beat_valid_i = 0;
  top_->beat_second_i = rng_() & 1;
  for (int w = 0; w < 4; w++) top_->beat_data_i[w] = static_cast<uint32_t>(rng_());
  top_->cfg_i = held_cfg_;
  top_->trial_i = held_trial_;
  const bool free = !open_ && !in_reset_;
  top_->stage_valid_i = free && rng_() % kStageOneIn == 0;
  top_->stage_header_i = top_->stage_valid_i && rng_() % kShortOneIn == 0;
  if (top_->stage_header_i) {
    top_->cfg_i = static_cast<uint16_t>(rng_() & 0x3FF);
    top_->trial_i = rng_() & ((1ull << 38) - 1);
  }
}

void Bench::drive_beat(const Case& c, bool second) {
  top_->stage_valid_i = 1;
  top_->stage_header_i = !second;
  top_->beat_valid_i = 1;
  top_->beat_second_i = second;
  open_ = !second;
  for (int w = 0; w < 4; w++) top_->beat_data_i[w] = 0;
  int base = second ? kLanes : 0;
  for (int lane = 0; lane < kLanes; lane++) {
    top_->beat_data_i[lane / 4] |= static_cast<uint32_t>(c.received[base + lane])
                                   << (8 * (lane % 4));
  }
  top_->cfg_i = second ? held_cfg_ : cfg_word(c);
  top_->trial_i = second ? held_trial_ : trial_word(c);
}

void Bench::clock() {
  const bool short_frame = top_->stage_header_i && !top_->beat_valid_i;
  if (!in_reset_) {
    if (short_frame) staged_short_++;
    if (top_->stage_valid_i && !top_->beat_valid_i && !short_frame) staged_other_++;
    if (open_ && !top_->stage_valid_i) open_idle_++;
    if (short_last_ && top_->beat_valid_i && !top_->beat_second_i) short_before_beat0_++;
  }
  short_last_ = short_frame;
  top_->clk_i = 1;
  eval();
  top_->clk_i = 0;
  eval();
  cycle_++;
  if (context_->gotError()) {
    fail("assertion", "a concurrent assertion of the harness failed");
    context_->gotError(false);
  }
}

void Bench::reset_assert() {
  top_->rst_ni = 0;
  in_reset_ = true;
  open_ = false;
  set_idle();
  top_->beat_valid_i = 0;
  eval();
  lost_ += static_cast<int>(pending_.size());
  pending_.clear();
  have_beat0_ = false;
}

void Bench::check_result(const Case& c) {
  Seen s;
  s.cause = top_->result_cause_o;
  s.fixed = top_->result_fixed_o;
  const VlWide<3>& prof = top_->result_prof_o;
  s.rows = prof_bits(prof, kProfRows, 4);
  s.length = prof_bits(prof, kProfLength, 8);
  s.cap = prof_bits(prof, kProfCap, 6);
  s.erasure_en = prof_bits(prof, kProfErasure, 1);
  s.policy = prof_bits(prof, kProfPolicy, 2);
  for (int r = 0; r < kRows; r++) s.dims[r] = prof_bits(prof, kProfDims + 8 * r, 8);

  checked_++;
  causes_[s.cause]++;
  char text[256];
  if (s.cause != c.cause) {
    std::snprintf(text, sizeof(text), "; seen cause %d fixed %d", s.cause, s.fixed);
    fail("cause", describe(c) + text);
    return;
  }
  if (c.cause == kCauseHeader) {
    uncorrectable_++;
    if (s.fixed != 0) {
      std::snprintf(text, sizeof(text), "; seen fixed %d on an uncorrectable header", s.fixed);
      fail("fixed-uncorrectable", describe(c) + text);
    }
    return;
  }
  if (s.fixed != c.fixed) {
    std::snprintf(text, sizeof(text), "; seen fixed %d", s.fixed);
    fail("fixed", describe(c) + text);
    return;
  }
  if (c.fixed > 0) {
    corrected_headers_++;
    corrected_symbols_ += c.fixed;
  }
  miscorrections_ += c.miscorrected;
  if (c.cause != kCauseNone) return;

  int erasure = c.erasure_en & (erasure_build_ ? 1 : 0);
  bool good = s.rows == c.rows && s.length == c.length && s.cap == c.applied_cap &&
              s.erasure_en == erasure && s.policy == c.policy;
  for (int r = 0; r < c.rows; r++) good = good && s.dims[r] == c.dims[r];
  if (!good) {
    std::string seen = "; seen rows " + std::to_string(s.rows) + " length " +
                       std::to_string(s.length) + " cap " + std::to_string(s.cap) + " erasure " +
                       std::to_string(s.erasure_en) + " policy " + std::to_string(s.policy) +
                       " dims";
    for (int r = 0; r < kRows; r++) seen += " " + std::to_string(s.dims[r]);
    fail("profile", describe(c) + seen);
    return;
  }
  for (int r = c.rows; r < kRows; r++) {
    if (s.dims[r] != 0) {
      std::string seen = "; seen dims";
      for (int q = 0; q < kRows; q++) seen += " " + std::to_string(s.dims[q]);
      fail("dims-past-l", describe(c) + seen);
      return;
    }
  }

  // HDR_TRIAL against the decoded code, as the model checks it
  tkm::Profile code;
  code.rows = c.rows;
  code.length = c.length;
  for (int r = 0; r < c.rows; r++) code.dim[r] = c.dims[r];
  code.trial = trial_of(c);
  const int expect_ok = tkm::check_trials(code) == 0 ? 1 : 0;
  (expect_ok ? trial_ok_ : trial_refused_)++;
  if (top_->result_trial_ok_o != expect_ok) {
    std::snprintf(text, sizeof(text), "; trial word 0x%010llx, seen trial ok %d, expected %d",
                  static_cast<unsigned long long>(trial_word(c)), top_->result_trial_ok_o,
                  expect_ok);
    fail("trial", describe(c) + text);
  }
}

// Outputs of the current clock, before its rising edge
void Bench::check_cycle() {
  if (in_reset_) {
    if (top_->result_valid_o) fail("reset", "result_valid_o high in reset");
    return;
  }
  if ((!have_beat0_ || cycle_ >= last_beat0_ + gap_) && !top_->start_ready_o) {
    char text[128];
    std::snprintf(text, sizeof(text), "start_ready_o low %llu clocks after beat 0",
                  static_cast<unsigned long long>(have_beat0_ ? cycle_ - last_beat0_ : 0));
    fail("start_ready", have_beat0_ ? text : "start_ready_o low with no header in flight");
  }
  while (!pending_.empty() && pending_.front().due < cycle_) {
    fail("timing", "result not checked in its clock");
    pending_.pop_front();
  }
  bool due = !pending_.empty() && pending_.front().due == cycle_;
  if (top_->result_valid_o) {
    if (!due) {
      std::string when = "with no header outstanding";
      if (!pending_.empty()) {
        const Expected& next = pending_.front();
        when = "for case " + std::to_string(cases_[next.case_index].index) + " due at cycle " +
               std::to_string(next.due);
      }
      fail("timing", "result_valid_o " + when);
      return;
    }
    check_result(cases_[pending_.front().case_index]);
    pending_.pop_front();
  } else if (due) {
    fail("timing", "no result for " + describe(cases_[pending_.front().case_index]));
    pending_.pop_front();
  }
}

int Bench::run() {
  top_->clk_i = 0;
  top_->rst_ni = 0;
  set_idle();
  eval();
  latency_ = top_->latency_o;
  gap_ = top_->gap_o;
  erasure_build_ = top_->erasure_build_o != 0;
  std::printf("HDR_LATENCY %llu, HDR_GAP %llu, ERASURE_EN %d, %zu cases\n",
              static_cast<unsigned long long>(latency_), static_cast<unsigned long long>(gap_),
              erasure_build_ ? 1 : 0, cases_.size());

  if (latency_ == 0 || latency_ > kMaxLatency) {
    std::printf("TEST hdr_decoder: FAIL HDR_LATENCY %llu is not 1 to %d\n",
                static_cast<unsigned long long>(latency_), kMaxLatency);
    return 1;
  }

  // Reset at start, then the first header in the first clock after it
  in_reset_ = true;
  for (int i = 0; i < kStartReset; i++) {
    set_idle();
    eval();
    check_cycle();
    clock();
  }
  bool release = true;

  for (size_t i = 0; i < cases_.size(); i++) {
    const Case& c = cases_[i];
    uint64_t ready_from = cycle_;

    // Beat 0
    int wait = release ? 0 : c.wait;
    for (;;) {
      if (release) {
        top_->rst_ni = 1;
        in_reset_ = false;
      }
      set_idle();
      eval();
      if (wait == 0 && top_->start_ready_o) break;
      if (wait > 0) wait--;
      if (cycle_ > ready_from + kStartTimeout) {
        std::printf("TEST hdr_decoder: FAIL start_ready_o low for %d clocks\n", kStartTimeout);
        return 1;
      }
      check_cycle();
      clock();
      release = false;
    }
    release = false;
    if (have_beat0_ && cycle_ == ready_from && cycle_ == last_beat0_ + gap_) back_to_back_++;
    if (have_beat0_ && cycle_ < last_beat0_ + gap_) early_starts_++;
    drive_beat(c, false);
    held_cfg_ = c.hold ? cfg_word(c) : static_cast<uint16_t>(rng_() & 0x3FF);
    held_trial_ = c.hold ? trial_word(c) : (rng_() & ((1ull << 38) - 1));
    eval();
    check_cycle();
    have_beat0_ = true;
    last_beat0_ = cycle_;
    uint64_t beat0 = cycle_;
    sent_++;
    clock();

    // Reset in place of beat 1
    if (c.reset == 1) {
      while (cycle_ < beat0 + c.reset_at) {
        set_idle();
        eval();
        check_cycle();
        clock();
      }
      reset_assert();
      lost_++;
      resets_++;
      for (int k = 0; k < c.reset_len; k++) {
        check_cycle();
        clock();
      }
      release = true;
      continue;
    }

    // Beat 1
    while (cycle_ < beat0 + c.gap) {
      set_idle();
      eval();
      check_cycle();
      clock();
    }
    drive_beat(c, true);
    eval();
    check_cycle();
    pending_.push_back({static_cast<int>(i), cycle_ + latency_});
    uint64_t beat1 = cycle_;
    completed_++;
    clock();

    // Reset while the result is outstanding
    if (c.reset == 2) {
      while (cycle_ < beat1 + 1 + c.reset_at) {
        set_idle();
        eval();
        check_cycle();
        clock();
      }
      reset_assert();
      resets_++;
      for (int k = 0; k < c.reset_len; k++) {
        check_cycle();
        clock();
      }
      release = true;
    }
  }

  // Drain
  if (release) {
    top_->rst_ni = 1;
    in_reset_ = false;
  }
  uint64_t end = cycle_ + latency_ + kDrainSlack;
  while (cycle_ < end) {
    set_idle();
    eval();
    check_cycle();
    clock();
  }
  if (!pending_.empty()) fail("timing", "results outstanding at the end");
  top_->final();

  // Counts
  std::printf("headers: %d sent, %d completed, %d lost to %d resets, %d results checked, "
              "%d starts at HDR_GAP, %d sooner\n",
              sent_, completed_, lost_, resets_, checked_, back_to_back_, early_starts_);
  std::printf("corrected: %d headers with errors, %ld symbols; uncorrectable: %d; "
              "miscorrections agreed with galois: %d\n",
              corrected_headers_, corrected_symbols_, uncorrectable_, miscorrections_);
  std::string tally = "causes seen:";
  for (const auto& [cause, count] : causes_) {
    tally += " " + std::to_string(cause) + ":" + std::to_string(count);
  }
  std::printf("%s\n", tally.c_str());
  std::printf("trial words: %d pass the rules of their header, %d fail\n", trial_ok_,
              trial_refused_);
  if (trial_ok_ == 0 || trial_refused_ == 0) fail("trial", "both trial outcomes must be seen");
  std::printf("staged beats with no header open: %d of other frames, %d header frames ending "
              "on beat 0 (%d just before a beat 0); %d unstaged clocks inside a header\n",
              staged_other_, staged_short_, short_before_beat0_, open_idle_);
  if (staged_other_ == 0 || short_before_beat0_ == 0 || open_idle_ == 0) {
    fail("stage", "every kind of staged and unstaged clock must be seen");
  }
  int total = 0;
  std::string summary;
  for (const auto& [category, count] : failures_) {
    total += count;
    summary += " " + category + " " + std::to_string(count);
  }
  if (checked_ == 0) {
    std::printf("TEST hdr_decoder: FAIL no result checked\n");
    return 1;
  }
  if (total) {
    std::printf("TEST hdr_decoder: FAIL %d mismatches (%s)\n", total, summary.c_str() + 1);
    return 1;
  }
  std::printf("TEST hdr_decoder: PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string path;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+cases=", 7) == 0) path = argv[i] + 7;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  std::vector<Case> cases;
  if (path.empty() || !load_cases(path, cases) || cases.empty()) {
    std::printf("TEST hdr_decoder: FAIL no cases\n");
    return 1;
  }
  Bench bench(context.get(), cases, seed);
  return bench.run();
}
