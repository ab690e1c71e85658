// =============================================================================
// tb_erasure.cpp : unit testbench of tk_erasure with trial rows
// =============================================================================
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_erasure.h"
#include "tk_bits.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Sizes and layouts of the packed ports, least significant field first
// -----------------------------------------------------------------------------
constexpr int kMaxParity = 32;
constexpr int kMaxRows   = 8;
constexpr int kJobs      = 8;
constexpr int kReserved  = 4;
constexpr int kTags      = 8;
constexpr int kFirstTrialSlot = 8;
constexpr int kSlots     = 16;

// trial_row_t
constexpr int kRowSlot      = 0;
constexpr int kRowRow       = 4;
constexpr int kRowLast      = 7;
constexpr int kRowCount     = 8;
constexpr int kRowParity    = 14;
constexpr int kRowSyndromes = 20;
constexpr int kRowColumns   = 276;
constexpr int kRowBits      = 532;

enum Kind { kSyn = 0, kMod = 1, kErased = 2 };

struct Options {
  unsigned seed = 1;
  int scale = 1;
};

std::mt19937_64 rng;

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int pct) { return uniform(0, 99) < pct; }

// -----------------------------------------------------------------------------
// Rows
// -----------------------------------------------------------------------------
// A row of either source. The syndrome unit sends rows with erasures, the
// tracker sends the rows of a trial job in order.
struct Row {
  bool trial = false;
  int slot = 0;
  int row = 0;
  int tag = 0;
  bool last = false;
  int parity = 0;
  int count = 0;
  std::vector<uint8_t> syn;  // S_0 .. S_(parity-1)
  std::vector<int> cols;     // count columns
  std::array<uint8_t, kMaxParity> mod{};
  int writes = 0;
  long accepted = -1;
  int groups() const { return (count + 3) / 4; }
};

// Shapes of the rows of a phase
enum class Size { kAny, kShort, kFull };

Row make_row(bool trial, int slot, int row, Size size) {
  Row r;
  r.trial = trial;
  r.slot = slot;
  r.row = row;
  switch (size) {
    case Size::kShort:
      r.parity = uniform(1, kMaxParity);
      r.count = uniform(1, std::min(4, r.parity));
      break;
    case Size::kFull:
      r.parity = kMaxParity;
      r.count = chance(50) ? kMaxParity : uniform(24, kMaxParity);
      break;
    default:
      r.parity = chance(40) ? kMaxParity : uniform(1, kMaxParity);
      r.count = chance(15) ? r.parity : uniform(1, r.parity);
      break;
  }
  r.syn.resize(r.parity);
  for (auto& s : r.syn) s = static_cast<uint8_t>(uniform(0, 255));
  std::vector<int> pool(255);
  for (int c = 0; c < 255; c++) pool[c] = 254 - c;
  std::shuffle(pool.begin(), pool.end(), rng);
  r.cols.assign(pool.begin(), pool.begin() + r.count);
  std::sort(r.cols.rbegin(), r.cols.rend());
  const std::vector<uint8_t> t = tkm::modified_syndromes(r.syn, r.cols);
  for (size_t i = 0; i < t.size(); i++) r.mod[i] = t[i];
  return r;
}

// -----------------------------------------------------------------------------
// Phases
// -----------------------------------------------------------------------------
struct Phase {
  std::string name;
  long clocks = 0;
  int frame_pct = 0;   // new frame of the syndrome unit in an idle clock
  int job_pct = 100;   // a waiting job is offered
  int trial_pct = 0;   // new trial job in an idle clock
  int row_gap_pct = 0;  // idle clock between the rows of a trial job
  int ready_pct = 100;
  bool stalls = false;  // stretches of the write port held off
  Size size = Size::kAny;
  long reset_every = 0;
};

struct Coverage {
  long trial_behind_job = 0;    // trial row offered while syndrome rows wait
  long trial_beside_job = 0;    // trial row and syndrome job offered in one clock
  long trial_no_room = 0;       // trial row offered with four or more entries held
  long trial_at_limit = 0;      // trial row taken with three entries held
  long job_with_trials = 0;     // syndrome job taken while trial rows are held
  long queue_full = 0;          // all eight entries held
  long trial_done = 0;
  long job_done = 0;
  long trial_rows = 0;
  long job_rows = 0;
  long empty_trial_rows = 0;    // f_r + e_k equal to the parity count
};

class Bench {
 public:
  Bench(VerilatedContext* ctx) : ctx_(ctx), dut_(new Vtk_erasure(ctx, "dut")) {}
  ~Bench() { dut_->final(); }

  void reset(int clocks);
  void run(const Phase& phase);
  int errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }
  long cycles() const { return cycle_; }
  long writes() const { return writes_; }
  int resets() const { return resets_; }
  const Coverage& coverage() const { return cov_; }

 private:
  void fail(const std::string& why);
  void tick() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }
  void clear_state();
  void idle_inputs();
  void drive_job(const Row& r);
  void drive_trial(const Row& r);
  void new_frame(Size size);
  void new_trial_job(Size size);
  void step(const Phase& phase);
  void check_write();

  VerilatedContext* ctx_;
  std::unique_ptr<Vtk_erasure> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  std::string first_error_;
  long writes_ = 0;
  int resets_ = 0;
  Coverage cov_;

  // Sources
  std::deque<Row> jobs_;            // rows of the syndrome unit, in drain order
  std::deque<Row> trial_rows_;      // rows of the tracker, in job order
  bool trial_offered_ = false;
  Row trial_offer_;
  long trial_offered_since_ = 0;
  int next_tag_ = 0;
  bool trial_slot_busy_[kSlots] = {};
  long stall_left_ = 0;

  // Checker
  std::deque<std::unique_ptr<Row>> expect_;  // taken rows in write order
  int held_ = 0;
  int trials_held_ = 0;
  long issue_end_ = -1;  // earliest clock by which every taken row has issued
};

void Bench::fail(const std::string& why) {
  if (errors_ == 0) first_error_ = "clock " + std::to_string(cycle_) + ": " + why;
  if (errors_ < 5) std::printf("ERROR clock %ld: %s\n", cycle_, why.c_str());
  errors_++;
}

void Bench::idle_inputs() {
  dut_->job_valid_i = 0;
  dut_->trial_row_valid_i = 0;
  dut_->wr_ready_i = 1;
}

void Bench::clear_state() {
  jobs_.clear();
  trial_rows_.clear();
  trial_offered_ = false;
  expect_.clear();
  held_ = 0;
  trials_held_ = 0;
  issue_end_ = -1;
  stall_left_ = 0;
  for (bool& busy : trial_slot_busy_) busy = false;
}

void Bench::reset(int clocks) {
  idle_inputs();
  dut_->rst_ni = 0;
  dut_->clk_i = 0;
  dut_->eval();
  for (int i = 0; i < clocks; i++) {
    tick();
    if (dut_->wr_valid_o || dut_->done_valid_o || dut_->trial_done_valid_o) {
      fail("output valid in reset");
    }
  }
  dut_->rst_ni = 1;
  dut_->eval();
  clear_state();
}

void Bench::drive_job(const Row& r) {
  dut_->job_valid_i = 1;
  dut_->job_slot_i = r.slot;
  dut_->job_row_i = r.row;
  dut_->job_count_i = r.count;
  dut_->job_parity_i = r.parity;
  dut_->job_tag_i = r.tag;
  dut_->job_last_i = r.last;
  uint32_t* syn = dut_->job_syndromes_i.data();
  uint32_t* cols = dut_->job_columns_i.data();
  for (int i = 0; i < kMaxParity; i++) {
    tkm::set_bits(syn, 8 * i, 8, i < r.parity ? r.syn[i] : 0);
    tkm::set_bits(cols, 8 * i, 8, i < r.count ? r.cols[i] : 0);
  }
}

void Bench::drive_trial(const Row& r) {
  uint32_t* word = dut_->trial_row_i.data();
  tkm::set_bits(word, kRowSlot, 4, r.slot);
  tkm::set_bits(word, kRowRow, 3, r.row);
  tkm::set_bits(word, kRowLast, 1, r.last);
  tkm::set_bits(word, kRowCount, 6, r.count);
  tkm::set_bits(word, kRowParity, 6, r.parity);
  for (int i = 0; i < kMaxParity; i++) {
    tkm::set_bits(word, kRowSyndromes + 8 * i, 8, i < r.parity ? r.syn[i] : 0);
    tkm::set_bits(word, kRowColumns + 8 * i, 8, i < r.count ? r.cols[i] : 0);
  }
  static_assert(kRowColumns + 8 * kMaxParity == kRowBits, "trial_row_t layout");
  dut_->trial_row_valid_i = 1;
}

// Rows with erasures of one frame, in row order. Slots 0 to 7 belong to the
// syndrome unit and the tag names the frame.
void Bench::new_frame(Size size) {
  const int rows = uniform(1, kMaxRows);
  std::vector<int> erased;
  for (int r = 0; r < rows; r++) {
    if (chance(70)) erased.push_back(r);
  }
  if (erased.empty()) erased.push_back(uniform(0, rows - 1));
  const int tag = next_tag_;
  next_tag_ = (next_tag_ + 1) % kTags;
  for (size_t i = 0; i < erased.size(); i++) {
    Row r = make_row(false, tag, erased[i], size);
    r.tag = tag;
    r.last = (i + 1 == erased.size());
    jobs_.push_back(r);
  }
}

// Every row of a trial job, in order, in a slot from 8 up that has no job
void Bench::new_trial_job(Size size) {
  std::vector<int> free;
  for (int s = kFirstTrialSlot; s < kSlots; s++) {
    if (!trial_slot_busy_[s]) free.push_back(s);
  }
  if (free.empty()) return;
  const int slot = free[uniform(0, static_cast<int>(free.size()) - 1)];
  trial_slot_busy_[slot] = true;
  const int rows = uniform(1, kMaxRows);
  for (int r = 0; r < rows; r++) {
    Row row = make_row(true, slot, r, size);
    row.last = (r + 1 == rows);
    trial_rows_.push_back(row);
  }
}

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------
// Both sources are written in the order their rows were taken, because a
// trial row is taken only when it issues at once and the writer keeps the
// issue order. A syndrome row writes CTX_MOD then CTX_ERASED, a trial row
// CTX_MOD alone.
void Bench::check_write() {
  const bool fire = dut_->wr_valid_o && dut_->wr_ready_i;
  bool job_done = false;
  bool trial_done = false;
  int done_tag = 0;
  int done_slot = 0;
  if (fire) {
    writes_++;
    if (expect_.empty()) {
      fail("write without a row");
      return;
    }
    Row& r = *expect_.front();
    const int kind = dut_->wr_kind_o;
    const int want_kind = r.writes == 0 ? kMod : kErased;
    char text[200];
    std::snprintf(text, sizeof text, "%s row, slot %d row %d (e=%d of %d)",
                  r.trial ? "trial" : "syndrome unit", r.slot, r.row, r.count, r.parity);
    if (static_cast<int>(dut_->wr_slot_o) != r.slot || static_cast<int>(dut_->wr_row_o) != r.row) {
      fail(std::string("write of another row, expected ") + text);
    } else if (kind != want_kind) {
      fail(std::string("write region ") + std::to_string(kind) + ", expected " +
           std::to_string(want_kind) + " for " + text);
    } else {
      const uint32_t* word = dut_->wr_word_o.data();
      for (int i = 0; i < kMaxParity; i++) {
        const int want = kind == kMod ? r.mod[i] : (i < r.count ? r.cols[i] : 0);
        const int seen = static_cast<int>(tkm::get_bits(word, 8 * i, 8));
        if (seen != want) {
          char where[64];
          std::snprintf(where, sizeof where, ", symbol %d: %02x, expected %02x", i, seen, want);
          fail(std::string(kind == kMod ? "CTX_MOD" : "CTX_ERASED") + " mismatch, " + text +
               where);
          break;
        }
      }
    }
    r.writes++;
    const bool finished = r.trial ? r.writes == 1 : r.writes == 2;
    if (finished) {
      if (r.trial) {
        trial_done = r.last;
        done_slot = r.slot;
        trials_held_--;
        if (r.last) trial_slot_busy_[r.slot] = false;
      } else {
        job_done = r.last;
        done_tag = r.tag;
      }
      expect_.pop_front();
      held_--;
    }
  }

  if (static_cast<bool>(dut_->trial_done_valid_o) != trial_done) {
    fail(trial_done ? "no trial done pulse with the write of the last row"
                    : "trial done pulse without the write of a last trial row");
  } else if (trial_done) {
    cov_.trial_done++;
    if (static_cast<int>(dut_->trial_done_slot_o) != done_slot) fail("trial done of another slot");
  }
  if (static_cast<bool>(dut_->done_valid_o) != job_done) {
    fail(job_done ? "no done pulse with the last CTX_ERASED write of a frame"
                  : "done pulse without the last write of a frame");
  } else if (job_done) {
    cov_.job_done++;
    if (static_cast<int>(dut_->done_tag_o) != done_tag) fail("done pulse of another frame");
  }
}

// -----------------------------------------------------------------------------
// One clock
// -----------------------------------------------------------------------------
void Bench::step(const Phase& phase) {
  idle_inputs();

  // Entries held by the rows taken so far. The syndrome unit offers a job
  // only with room, as its drain does.
  if (static_cast<bool>(dut_->job_ready_o) != (held_ < kJobs)) {
    fail("job ready with " + std::to_string(held_) + " entries held");
  }
  if (held_ == kJobs) cov_.queue_full++;

  if (jobs_.empty() && chance(phase.frame_pct)) new_frame(phase.size);
  const bool offer_job = !jobs_.empty() && dut_->job_ready_o && chance(phase.job_pct);
  if (offer_job) drive_job(jobs_.front());

  if (trial_rows_.empty() && chance(phase.trial_pct)) new_trial_job(phase.size);
  if (!trial_offered_ && !trial_rows_.empty() && !chance(phase.row_gap_pct)) {
    trial_offer_ = trial_rows_.front();
    trial_rows_.pop_front();
    trial_offered_ = true;
    trial_offered_since_ = cycle_;
  }
  if (trial_offered_) drive_trial(trial_offer_);

  // Write port: random refusals, or long stretches without a write
  if (phase.stalls) {
    if (stall_left_ == 0 && chance(3)) stall_left_ = uniform(5, 60);
    if (stall_left_ > 0) stall_left_--;
    dut_->wr_ready_i = stall_left_ == 0 && chance(phase.ready_pct);
  } else {
    dut_->wr_ready_i = chance(phase.ready_pct);
  }
  dut_->eval();

  // Handshakes of this clock
  const bool job_taken = offer_job && dut_->job_ready_o;
  const bool trial_taken = trial_offered_ && dut_->trial_row_ready_o;
  const bool rows_waiting = cycle_ <= issue_end_;
  if (trial_offered_) {
    if (rows_waiting) cov_.trial_behind_job++;
    if (offer_job) cov_.trial_beside_job++;
    if (held_ >= kJobs - kReserved) cov_.trial_no_room++;
  }
  if (trial_taken) {
    if (offer_job) fail("trial row taken beside a job of the syndrome unit");
    if (rows_waiting) fail("trial row taken while earlier rows still wait to issue");
    if (held_ + 1 + kReserved > kJobs) {
      fail("trial row taken with " + std::to_string(held_) + " entries held");
    }
    if (held_ == kJobs - kReserved - 1) cov_.trial_at_limit++;
    auto row = std::make_unique<Row>(trial_offer_);
    row->accepted = cycle_;
    issue_end_ = cycle_ + row->groups() - 1;
    expect_.push_back(std::move(row));
    held_++;
    trials_held_++;
    trial_offered_ = false;
    cov_.trial_rows++;
    if (trial_offer_.count == trial_offer_.parity) cov_.empty_trial_rows++;
  } else if (trial_offered_ && cycle_ - trial_offered_since_ > 10000) {
    fail("trial row never taken");
    trial_offered_ = false;
  }
  if (job_taken) {
    if (trials_held_ > 0) cov_.job_with_trials++;
    auto row = std::make_unique<Row>(jobs_.front());
    jobs_.pop_front();
    row->accepted = cycle_;
    issue_end_ = std::max(issue_end_, cycle_) + row->groups();
    expect_.push_back(std::move(row));
    held_++;
    cov_.job_rows++;
  }

  check_write();

  tick();
  if (ctx_->gotError()) {
    fail("assertion failed");
    ctx_->gotError(false);
  }
  cycle_++;
}

void Bench::run(const Phase& phase) {
  const long start_errors = errors_;
  const long start_writes = writes_;
  const long end = cycle_ + phase.clocks;
  long next_reset = phase.reset_every ? cycle_ + phase.reset_every : end;
  while (cycle_ < end && errors_ < 10) {
    step(phase);
    if (cycle_ >= next_reset) {
      reset(uniform(1, 3));
      resets_++;
      next_reset = cycle_ + uniform(phase.reset_every / 2, phase.reset_every);
    }
  }

  // Let every taken row finish with the port ready
  Phase drain = phase;
  drain.frame_pct = 0;
  drain.trial_pct = 0;
  drain.ready_pct = 100;
  drain.stalls = false;
  long limit = cycle_ + 5000;
  while ((!expect_.empty() || !jobs_.empty() || !trial_rows_.empty() || trial_offered_) &&
         cycle_ < limit && errors_ < 10) {
    step(drain);
  }
  if (!expect_.empty() || !jobs_.empty() || !trial_rows_.empty() || trial_offered_) {
    fail("rows left after the phase: " + phase.name);
  }
  std::printf("%-44s %6ld writes%s\n", phase.name.c_str(), writes_ - start_writes,
              errors_ > start_errors ? "  (errors)" : "");
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  Options opt;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) opt.seed = std::stoul(arg.substr(6));
    if (arg.rfind("+scale=", 0) == 0) opt.scale = std::max(1, std::stoi(arg.substr(7)));
  }
  rng.seed(opt.seed);
  tkm::gf_init(0x11d);
  std::printf("seed %u\n", opt.seed);

  Bench bench(ctx.get());
  bench.reset(4);

  const long s = opt.scale;
  std::vector<Phase> phases;
  auto add = [&](const std::string& name, long clocks, int frame, int job, int trial, int gap,
                 int ready, bool stalls, Size size, long reset_every = 0) {
    Phase p;
    p.name = name;
    p.clocks = clocks * s;
    p.frame_pct = frame;
    p.job_pct = job;
    p.trial_pct = trial;
    p.row_gap_pct = gap;
    p.ready_pct = ready;
    p.stalls = stalls;
    p.size = size;
    p.reset_every = reset_every;
    phases.push_back(p);
  };

  add("syndrome unit rows alone", 20000, 30, 100, 0, 0, 100, false, Size::kAny);
  add("trial rows alone", 20000, 0, 100, 40, 0, 100, false, Size::kAny);
  add("trial rows alone, port refusals", 20000, 0, 100, 40, 20, 50, false, Size::kAny);
  add("both, port ready", 40000, 6, 80, 30, 10, 100, false, Size::kAny);
  add("both, port refusals", 40000, 6, 80, 30, 10, 60, false, Size::kAny);
  add("both, port stalls", 40000, 8, 90, 40, 5, 80, true, Size::kAny);
  add("both, one group a row, port stalls", 40000, 20, 90, 40, 0, 70, true, Size::kShort);
  add("both, full rows, port stalls", 40000, 1, 90, 40, 0, 80, true, Size::kFull);
  add("both, dense syndrome rows", 40000, 15, 100, 50, 0, 90, false, Size::kAny);
  add("both, resets in traffic", 40000, 8, 90, 40, 5, 70, true, Size::kAny, 700);

  const auto start = std::chrono::steady_clock::now();
  for (const Phase& p : phases) {
    bench.run(p);
    if (bench.errors() >= 10) break;
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  const Coverage& c = bench.coverage();
  std::printf("rows: %ld of the syndrome unit, %ld trial rows (%ld with no modified syndrome)\n",
              c.job_rows, c.trial_rows, c.empty_trial_rows);
  std::printf("done pulses: %ld frames, %ld trial jobs; writes %ld, resets %d\n", c.job_done,
              c.trial_done, bench.writes(), bench.resets());
  std::printf("trial row offered: behind waiting rows %ld, beside a job %ld, without room %ld "
              "clocks; taken at the room limit %ld\n",
              c.trial_behind_job, c.trial_beside_job, c.trial_no_room, c.trial_at_limit);
  std::printf("jobs taken beside held trial rows %ld, clocks with all entries held %ld\n",
              c.job_with_trials, c.queue_full);
  std::printf("cycles %ld, %.0f cycles/s\n", bench.cycles(),
              seconds > 0 ? bench.cycles() / seconds : 0.0);

  // Each rule must have been exercised
  const long reached[] = {c.trial_behind_job, c.trial_beside_job, c.trial_no_room,
                          c.trial_at_limit,   c.job_with_trials,  c.queue_full,
                          c.trial_done,       c.job_done,         c.empty_trial_rows};
  const bool all_reached = std::all_of(std::begin(reached), std::end(reached),
                                       [](long n) { return n > 0; });
  if (bench.errors()) {
    std::printf("TEST erasure: FAIL %d errors, first: %s\n", bench.errors(),
                bench.first_error().c_str());
    return 1;
  }
  if (!all_reached) {
    std::printf("TEST erasure: FAIL a case was not reached\n");
    return 1;
  }
  std::printf("TEST erasure: PASS\n");
  return 0;
}
