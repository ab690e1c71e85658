// =============================================================================
// tb_ctx_store.cpp : unit testbench of tk_ctx_store regions and ports
// =============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_ctx_store.h"
#include "tk_bits.h"
#include "verilated.h"

namespace {

constexpr int kSlots   = 16;
constexpr int kRows    = 8;
constexpr int kSymbols = 32;

enum Kind { kSyn = 0, kMod = 1, kErased = 2, kTrial = 3, kKinds = 4 };
const char* const kKindName[kKinds] = {"CTX_SYN", "CTX_MOD", "CTX_ERASED", "CTX_TRIAL"};

using Word = std::array<uint8_t, kSymbols>;

std::mt19937_64 rng;

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int pct) { return uniform(0, 99) < pct; }

Word random_word() {
  Word w;
  for (auto& s : w) s = static_cast<uint8_t>(uniform(0, 255));
  return w;
}

struct Access {
  int slot = 0;
  int row = 0;
  int kind = 0;
  Word word{};  // data of a write, expected data of a read
};

Access random_access(int kind_pct_trial) {
  Access a;
  a.slot = uniform(0, kSlots - 1);
  a.kind = chance(kind_pct_trial) ? kTrial : uniform(kSyn, kErased);
  a.row = a.kind == kTrial ? uniform(0, 1) : uniform(0, kRows - 1);
  return a;
}

struct Phase {
  std::string name;
  long clocks = 0;
  int write_pct = 0;
  int eval_pct = 0;
  int load_pct = 0;
  int trial_pct = 25;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* ctx) : ctx_(ctx), dut_(new Vtk_ctx_store(ctx, "dut")) {}
  ~Bench() { dut_->final(); }

  void reset();
  void fill();
  void run(const Phase& phase);
  int errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }
  long cycles() const { return cycle_; }
  long reads(int port, int kind, int modified) const { return reads_[port][kind][modified]; }
  long writes(int kind) const { return writes_[kind]; }
  long write_over_eval() const { return write_over_eval_; }
  long eval_over_load() const { return eval_over_load_; }

 private:
  void fail(const std::string& why) {
    if (errors_ == 0) first_error_ = "clock " + std::to_string(cycle_) + ": " + why;
    if (errors_ < 5) std::printf("ERROR clock %ld: %s\n", cycle_, why.c_str());
    errors_++;
  }
  void tick() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }
  void step(const Phase& phase, bool fill_only = false);
  Word expected(int port, const Access& a) const;
  void check_response(int port, bool valid, const uint32_t* word);

  VerilatedContext* ctx_;
  std::unique_ptr<Vtk_ctx_store> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  std::string first_error_;

  // Model
  Word mem_[kKinds][kSlots][kRows] = {};
  bool modified_[kSlots][kRows] = {};

  // Requests held until taken, and reads in flight with their answer clock
  bool eval_held_ = false;
  bool load_held_ = false;
  Access eval_req_;
  Access load_req_;
  std::deque<std::pair<long, Access>> pending_[2];  // [0] evaluator, [1] tracker
  long reads_[2][kKinds][2] = {};
  long writes_[kKinds] = {};
  long write_over_eval_ = 0;
  long eval_over_load_ = 0;

  // Initial contents: every word of every region in turn
  int fill_next_ = 0;
};

void Bench::reset() {
  dut_->wr_valid_i = 0;
  dut_->eval_req_valid_i = 0;
  dut_->load_req_valid_i = 0;
  dut_->rst_ni = 0;
  dut_->clk_i = 0;
  dut_->eval();
  for (int i = 0; i < 3; i++) tick();
  dut_->rst_ni = 1;
  dut_->eval();
}

// The evaluator's port follows the modified flag for CTX_MOD and
// CTX_ERASED. The tracker's follows it for CTX_MOD alone.
Word Bench::expected(int port, const Access& a) const {
  const bool modified = modified_[a.slot][a.row];
  switch (a.kind) {
    case kMod:
      return modified ? mem_[kMod][a.slot][a.row] : mem_[kSyn][a.slot][a.row];
    case kErased:
      if (port == 0 && !modified) return Word{};
      return mem_[kErased][a.slot][a.row];
    default:
      return mem_[a.kind][a.slot][a.row];
  }
}

void Bench::check_response(int port, bool valid, const uint32_t* word) {
  const char* name = port == 0 ? "evaluator" : "tracker";
  std::deque<std::pair<long, Access>>& q = pending_[port];
  const bool due = !q.empty() && q.front().first == cycle_;
  if (valid != due) {
    fail(std::string(name) + (valid ? " response without a read two clocks before"
                                    : " read not answered two clocks after it was taken"));
    if (due) q.pop_front();
    return;
  }
  if (!due) return;
  const Access a = q.front().second;
  q.pop_front();
  for (int i = 0; i < kSymbols; i++) {
    const int seen = static_cast<int>(tkm::get_bits(word, 8 * i, 8));
    if (seen != a.word[i]) {
      char text[160];
      std::snprintf(text, sizeof text, "%s read of %s slot %d row %d, symbol %d: %02x, expected %02x",
                    name, kKindName[a.kind], a.slot, a.row, i, seen, a.word[i]);
      fail(text);
      return;
    }
  }
}

void Bench::step(const Phase& phase, bool fill_only) {
  // Write port, always ready
  dut_->wr_valid_i = 0;
  Access wr;
  bool write = false;
  if (fill_only) {
    const int kind = fill_next_ / (kSlots * kRows);
    const int index = fill_next_ % (kSlots * kRows);
    wr.kind = kind;
    wr.slot = index / kRows;
    wr.row = index % kRows;
    write = kind != kTrial || wr.row < 2;
    fill_next_++;
  } else if (chance(phase.write_pct)) {
    wr = random_access(phase.trial_pct);
    write = true;
  }
  if (write) {
    wr.word = random_word();
    dut_->wr_valid_i = 1;
    dut_->wr_slot_i = wr.slot;
    dut_->wr_row_i = wr.row;
    dut_->wr_kind_i = wr.kind;
    uint32_t* data = dut_->wr_word_i.data();
    for (int i = 0; i < kSymbols; i++) tkm::set_bits(data, 8 * i, 8, wr.word[i]);
  }

  // Read requests, held until taken
  if (!fill_only && !eval_held_ && chance(phase.eval_pct)) {
    eval_req_ = random_access(phase.trial_pct);
    eval_held_ = true;
  }
  if (!fill_only && !load_held_ && chance(phase.load_pct)) {
    load_req_ = random_access(phase.trial_pct);
    if (chance(40)) load_req_.kind = kMod;
    load_held_ = true;
  }
  dut_->eval_req_valid_i = eval_held_;
  dut_->eval_req_slot_i = eval_req_.slot;
  dut_->eval_req_row_i = eval_req_.row;
  dut_->eval_req_kind_i = eval_req_.kind;
  dut_->load_req_valid_i = load_held_;
  dut_->load_req_slot_i = load_req_.slot;
  dut_->load_req_row_i = load_req_.row;
  dut_->load_req_kind_i = load_req_.kind;
  dut_->eval();

  // Responses of the reads taken two clocks ago
  check_response(0, dut_->eval_rsp_valid_o, dut_->eval_rsp_word_o.data());
  check_response(1, dut_->load_rsp_valid_o, dut_->load_rsp_word_o.data());

  // Arbitration: writes, then the evaluator, then the tracker
  if (!dut_->wr_ready_o) fail("write refused");
  if (static_cast<bool>(dut_->eval_req_ready_o) != !write) fail("evaluator ready against a write");
  if (static_cast<bool>(dut_->load_req_ready_o) != (!write && !eval_held_)) {
    fail("tracker ready against the other ports");
  }
  if (write && eval_held_) write_over_eval_++;
  if (!write && eval_held_ && load_held_) eval_over_load_++;

  // Reads are served from the contents before this clock's write, which
  // never falls in the same clock as a read
  if (eval_held_ && dut_->eval_req_ready_o) {
    Access a = eval_req_;
    reads_[0][a.kind][modified_[a.slot][a.row]]++;
    a.word = expected(0, a);
    pending_[0].push_back({cycle_ + 2, a});
    eval_held_ = false;
  }
  if (load_held_ && dut_->load_req_ready_o) {
    Access a = load_req_;
    reads_[1][a.kind][modified_[a.slot][a.row]]++;
    a.word = expected(1, a);
    pending_[1].push_back({cycle_ + 2, a});
    load_held_ = false;
  }
  if (write) {
    mem_[wr.kind][wr.slot][wr.row] = wr.word;
    if (wr.kind == kSyn) modified_[wr.slot][wr.row] = false;
    if (wr.kind == kMod) modified_[wr.slot][wr.row] = true;
    writes_[wr.kind]++;
  }

  tick();
  if (ctx_->gotError()) {
    fail("assertion failed");
    ctx_->gotError(false);
  }
  cycle_++;
}

void Bench::fill() {
  Phase idle;
  while (fill_next_ < kKinds * kSlots * kRows) step(idle, true);
}

void Bench::run(const Phase& phase) {
  const long end = cycle_ + phase.clocks;
  while (cycle_ < end && errors_ < 10) step(phase);
  Phase quiet;
  for (int i = 0; i < 16 && errors_ < 10; i++) {
    if (!eval_held_ && !load_held_ && pending_[0].empty() && pending_[1].empty()) break;
    step(quiet);
  }
  std::printf("%-40s done\n", phase.name.c_str());
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  unsigned seed = 1;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoul(arg.substr(6));
  }
  rng.seed(seed);
  std::printf("seed %u\n", seed);

  Bench bench(ctx.get());
  bench.reset();
  bench.fill();

  const std::vector<Phase> phases = {
      {"reads alone", 20000, 0, 60, 60, 25},
      {"writes and reads", 40000, 30, 50, 50, 25},
      {"busy write port", 40000, 70, 80, 80, 25},
      {"mostly CTX_TRIAL", 20000, 40, 60, 60, 70},
      {"tracker alone", 20000, 30, 0, 80, 25},
  };
  for (const Phase& p : phases) {
    bench.run(p);
    if (bench.errors() >= 10) break;
  }

  std::printf("writes:");
  for (int k = 0; k < kKinds; k++) std::printf(" %s %ld", kKindName[k], bench.writes(k));
  std::printf("\n");
  bool all_reached = bench.write_over_eval() > 0 && bench.eval_over_load() > 0;
  for (int port = 0; port < 2; port++) {
    std::printf("%s reads (flag clear/set):", port == 0 ? "evaluator" : "tracker");
    for (int k = 0; k < kKinds; k++) {
      std::printf(" %s %ld/%ld", kKindName[k], bench.reads(port, k, 0), bench.reads(port, k, 1));
      all_reached = all_reached && bench.reads(port, k, 0) > 0 && bench.reads(port, k, 1) > 0;
    }
    std::printf("\n");
  }
  std::printf("write over evaluator %ld, evaluator over tracker %ld clocks, cycles %ld\n",
              bench.write_over_eval(), bench.eval_over_load(), bench.cycles());

  if (bench.errors()) {
    std::printf("TEST ctx_store: FAIL %d errors, first: %s\n", bench.errors(),
                bench.first_error().c_str());
    return 1;
  }
  if (!all_reached) {
    std::printf("TEST ctx_store: FAIL a case was not reached\n");
    return 1;
  }
  std::printf("TEST ctx_store: PASS\n");
  return 0;
}
