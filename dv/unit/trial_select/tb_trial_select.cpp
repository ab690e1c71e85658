// =============================================================================
// tb_trial_select.cpp : unit testbench of tk_trial_select
// =============================================================================
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <iterator>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_trial_select.h"
#include "tk_bits.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Layouts of the packed ports, least significant field first
// -----------------------------------------------------------------------------
constexpr int kLanes     = 16;
constexpr int kSlots     = 16;
constexpr int kSlotW     = 4;
constexpr int kLenW      = 6;
constexpr int kRelW      = 3;
constexpr int kMaxParity = 32;
constexpr int kTrials    = 3;

// frame_desc_t
constexpr int kDescSlot     = 0;
constexpr int kDescVerdict  = 14;
constexpr int kDescRows     = 37;
constexpr int kDescLength   = 41;
constexpr int kDescErasure  = 55;
constexpr int kDescHeader   = 122;
constexpr int kDescBits     = 131;

// lane_t
constexpr int kLaneCol   = 0;
constexpr int kLaneRow   = 8;
constexpr int kLaneValid = 11;
constexpr int kLaneBits  = 12;

// trial_cfg_t
constexpr int kCfgCount = 0;
constexpr int kCfgErase = 2;
constexpr int kCfgCap   = 20;

// trial_list_t
constexpr int kListCol   = 0;
constexpr int kListLevel = 256;
constexpr int kListTaken = 320;

enum Verdict { kOk = 0, kShort = 1, kLong = 2, kProfile = 3 };

struct Frame {
  int id = 0;
  int slot = 0;
  int rows = 1;
  int length = 32;
  bool erasure = false;
  Verdict verdict = kOk;
  int beats = 0;        // beats sent
  int close_delay = 0;  // clocks from the last beat to the close of a long frame
  tkm::TrialCfg cfg;
  tkm::Rows rel;
  std::vector<std::vector<bool>> flag;
  tkm::TrialList want;
  long close_cycle = -1;
  long list_cycle = -1;
};

struct Options {
  unsigned seed = 1;
  int scale = 1;
  long watchdog = 4000;
};

std::mt19937_64 rng;

// Frames that reach the corner cases, counted as they are made
int ties_at_cut = 0;
int short_of_candidates = 0;

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int pct) { return uniform(0, 99) < pct; }

int frame_beats(int rows, int length) { return (rows * length + kLanes - 1) / kLanes; }

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
enum class RelKind { kRandom, kEqual, kTies, kLowSet };

struct Shape {
  int rows = 0;    // 0: random
  int length = 0;  // 0: random
  int flag_pct = -1;
  int erasure = -1;
  int trials = -1;
  bool errors = false;  // short, long and profile-error frames mixed in
  int sweep = 0;        // frames at each N from 32 to 255 in turn, 0 for none
  bool switches = false;  // runs of 1 to 4 frames of the extreme profiles
};

// Largest and shortest frames, whose switches load the score ring most
const int kExtremes[][2] = {{1, 255}, {1, 224}, {1, 32}, {1, 33}, {1, 47}, {1, 65}, {2, 32},
                            {2, 255}, {8, 255}, {3, 32}};

tkm::TrialCfg random_cfg(int trials) {
  tkm::TrialCfg cfg;
  cfg.count = trials;
  // Strictly increasing counts from 1 to 32, sometimes packed at either end
  std::vector<int> picks;
  const int mode = uniform(0, 3);
  while (static_cast<int>(picks.size()) < trials) {
    int e = uniform(1, kMaxParity);
    if (mode == 1) e = uniform(1, 4);
    if (mode == 2) e = uniform(29, kMaxParity);
    if (std::find(picks.begin(), picks.end(), e) == picks.end()) picks.push_back(e);
  }
  std::sort(picks.begin(), picks.end());
  for (int k = 0; k < kTrials; k++) {
    cfg.erase[k] = k < trials ? picks[k] : uniform(0, 63);
    cfg.cap[k] = uniform(0, 63);
  }
  return cfg;
}

Frame make_frame(int id, const Shape& shape) {
  Frame f;
  f.id = id;
  f.rows = shape.rows ? shape.rows : uniform(1, 8);
  f.length = shape.length ? shape.length : (chance(20) ? (chance(50) ? 32 : 255) : uniform(32, 255));
  f.erasure = shape.erasure >= 0 ? shape.erasure != 0 : chance(60);
  f.cfg = random_cfg(shape.trials >= 0 ? shape.trials : uniform(0, 3));

  const int n = f.length;
  f.rel.assign(f.rows, std::vector<uint8_t>(n, 0));
  f.flag.assign(f.rows, std::vector<bool>(n, false));
  const int kind = uniform(0, 9);
  const RelKind rel_kind = kind < 5 ? RelKind::kRandom
                           : kind < 6 ? RelKind::kEqual
                           : kind < 8 ? RelKind::kTies
                                      : RelKind::kLowSet;
  const uint8_t level = static_cast<uint8_t>(uniform(0, 7));
  for (int c = 0; c < n; c++) {
    // Ties: every column at one score but a few one step below or above
    const int step = chance(10) ? -1 : chance(10) ? 1 : 0;
    for (int r = 0; r < f.rows; r++) {
      switch (rel_kind) {
        case RelKind::kRandom:
          f.rel[r][c] = static_cast<uint8_t>(uniform(0, 7));
          break;
        case RelKind::kEqual:
          f.rel[r][c] = level;
          break;
        case RelKind::kTies:
          f.rel[r][c] = static_cast<uint8_t>(std::clamp(3 + (r == 0 ? step : 0), 0, 7));
          break;
        case RelKind::kLowSet:
          f.rel[r][c] = static_cast<uint8_t>(chance(8) ? uniform(0, 1) : uniform(5, 7));
          break;
      }
    }
  }

  const int flag_pct = shape.flag_pct >= 0
                           ? shape.flag_pct
                           : std::vector<int>{0, 0, 1, 5, 20, 60}[uniform(0, 5)];
  for (int r = 0; r < f.rows; r++) {
    for (int c = 0; c < n; c++) f.flag[r][c] = chance(flag_pct);
  }

  f.verdict = kOk;
  if (shape.errors) {
    const int pick = uniform(0, 99);
    f.verdict = pick < 4 ? kShort : pick < 7 ? kLong : pick < 10 ? kProfile : kOk;
  }
  const int beats = frame_beats(f.rows, n);
  f.beats = f.verdict == kShort ? uniform(1, beats - 1) : f.verdict == kProfile ? 0 : beats;
  f.close_delay = f.verdict == kLong ? uniform(1, 3) : 0;

  if (f.verdict == kOk) {
    std::vector<bool> candidate(n, true);
    for (int c = 0; c < n; c++) {
      for (int r = 0; r < f.rows; r++) {
        if (f.erasure && f.flag[r][c]) candidate[c] = false;
      }
    }
    f.want = tkm::select_trials(f.rel, candidate, f.rows, n, f.cfg);

    std::vector<int> scores;
    for (int c = 0; c < n; c++) {
      if (!candidate[c]) continue;
      int score = 0;
      for (int r = 0; r < f.rows; r++) score += f.rel[r][c];
      scores.push_back(score);
    }
    std::sort(scores.begin(), scores.end());
    const int size = static_cast<int>(scores.size());
    for (int k = 0; k < f.cfg.count; k++) {
      const int e = f.cfg.erase[k];
      if (e < size && scores[e - 1] == scores[e]) ties_at_cut++;
      if (e > size) short_of_candidates++;
    }
  }
  return f;
}

std::string describe(const Frame& f) {
  char text[160];
  std::snprintf(text, sizeof text, "frame %d (slot %d, l=%d N=%d, erasure %d, verdict %d, trials %d: %d %d %d)",
                f.id, f.slot, f.rows, f.length, f.erasure ? 1 : 0, static_cast<int>(f.verdict),
                f.cfg.count, f.cfg.erase[0], f.cfg.erase[1], f.cfg.erase[2]);
  return text;
}

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
struct Phase {
  std::string name;
  int frames = 0;
  Shape shape;
  int gap_pct = 0;    // idle clocks between beats and frames
  int ready_pct = 100;
  bool stalls = false;  // long stretches of list_ready_i low
  bool rate = false;    // a held first beat is an error
  int reset_every = 0;  // frames between resets in mid-frame
  int latency_class = -1;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, const Options& opt)
      : opt_(opt), dut_(new Vtk_trial_select(ctx, "dut")) {}
  ~Bench() { dut_->final(); }
  void reset(int clocks);
  void run(const Phase& phase);
  int errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }
  long cycles() const { return cycle_; }
  int checked() const { return checked_; }
  int lists_with_entries() const { return lists_with_entries_; }
  int resets() const { return resets_; }
  int pair_starts() const { return pair_starts_; }
  long latency(int cls) const { return max_latency_[cls]; }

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
  void idle_inputs();
  void drive_first(const Frame& f);
  void drive_beat(const Frame& f, int beat);
  void drive_close(const Frame& f);
  void check_list(const Frame& f, const uint32_t* words);

  Options opt_;
  std::unique_ptr<Vtk_trial_select> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  std::string first_error_;
  int checked_ = 0;
  int lists_with_entries_ = 0;
  int resets_ = 0;
  int pair_starts_ = 0;
  int next_id_ = 0;
  long max_latency_[3] = {0, 0, 0};
};

void Bench::idle_inputs() {
  dut_->beat_valid_i = 0;
  dut_->beat_first_i = 0;
  dut_->close_valid_i = 0;
  // Fields outside a first beat or a close carry noise
  for (int w = 0; w < static_cast<int>(sizeof(dut_->beat_desc_i) / 4); w++) {
    dut_->beat_desc_i[w] = static_cast<uint32_t>(rng());
    dut_->close_desc_i[w] = static_cast<uint32_t>(rng());
  }
  tkm::set_bits(dut_->beat_desc_i.data(), kDescBits, 32 - kDescBits % 32, 0);
  tkm::set_bits(dut_->close_desc_i.data(), kDescBits, 32 - kDescBits % 32, 0);
  for (int w = 0; w < static_cast<int>(sizeof(dut_->beat_lane_i) / 4); w++) {
    dut_->beat_lane_i[w] = static_cast<uint32_t>(rng());
  }
  dut_->beat_flags_i = static_cast<uint16_t>(rng());
  dut_->beat_rel_i = rng() & ((1ull << (kLanes * kRelW)) - 1);
  dut_->beat_trial_i = rng() & ((1ull << 38) - 1);
}

void set_desc(uint32_t* words, const Frame& f, int verdict) {
  tkm::set_bits(words, kDescSlot, kSlotW, f.slot);
  tkm::set_bits(words, kDescVerdict, 3, verdict);
  tkm::set_bits(words, kDescRows, 4, f.rows);
  tkm::set_bits(words, kDescLength, 8, f.length);
  tkm::set_bits(words, kDescErasure, 1, f.erasure ? 1 : 0);
  tkm::set_bits(words, kDescHeader, 1, 0);
}

void Bench::drive_first(const Frame& f) {
  dut_->beat_first_i = 1;
  set_desc(dut_->beat_desc_i.data(), f, kOk);
  uint64_t cfg = 0;
  tkm::set_bits64(&cfg, kCfgCount, 2, f.cfg.count);
  for (int k = 0; k < kTrials; k++) {
    tkm::set_bits64(&cfg, kCfgErase + kLenW * k, kLenW, f.cfg.erase[k]);
    tkm::set_bits64(&cfg, kCfgCap + kLenW * k, kLenW, f.cfg.cap[k]);
  }
  dut_->beat_trial_i = cfg;
}

// Lane k of beat b holds stream symbol 16b + k: row s mod l, column N-1-s/l
void Bench::drive_beat(const Frame& f, int beat) {
  dut_->beat_valid_i = 1;
  if (beat == 0) drive_first(f);
  uint16_t flags = 0;
  uint64_t rel = 0;
  for (int k = 0; k < kLanes; k++) {
    const int s = beat * kLanes + k;
    uint32_t* lane = dut_->beat_lane_i.data();
    if (s < f.rows * f.length) {
      const int row = s % f.rows;
      const int col = f.length - 1 - s / f.rows;
      tkm::set_bits(lane, k * kLaneBits + kLaneCol, 8, col);
      tkm::set_bits(lane, k * kLaneBits + kLaneRow, 3, row);
      tkm::set_bits(lane, k * kLaneBits + kLaneValid, 1, 1);
      if (f.flag[row][col]) flags |= static_cast<uint16_t>(1u << k);
      rel |= static_cast<uint64_t>(f.rel[row][col]) << (kRelW * k);
    } else {
      // Padding: row and column 0, flag and REL noise
      tkm::set_bits(lane, k * kLaneBits, kLaneBits, 0);
      if (chance(50)) flags |= static_cast<uint16_t>(1u << k);
      rel |= static_cast<uint64_t>(uniform(0, 7)) << (kRelW * k);
    }
  }
  dut_->beat_flags_i = flags;
  dut_->beat_rel_i = rel;
}

void Bench::drive_close(const Frame& f) {
  dut_->close_valid_i = 1;
  set_desc(dut_->close_desc_i.data(), f, f.verdict);
}

void Bench::check_list(const Frame& f, const uint32_t* words) {
  const std::string tag = describe(f);
  const int size = static_cast<int>(f.want.cols.size());
  bool entries_ok = true;
  for (int e = 0; e < kMaxParity; e++) {
    const int col = static_cast<int>(tkm::get_bits(words, kListCol + 8 * e, 8));
    const int level = static_cast<int>(tkm::get_bits(words, kListLevel + 2 * e, 2));
    const int want_col = e < size ? f.want.cols[e] : 0;
    const int want_level = e < size ? f.want.level[e] : 0;
    if (col != want_col || level != want_level) {
      if (entries_ok) {
        error(tag + ": entry " + std::to_string(e) + " column " + std::to_string(col) + " level " +
              std::to_string(level) + ", want column " + std::to_string(want_col) + " level " +
              std::to_string(want_level) + " (" + std::to_string(size) + " entries)");
      }
      entries_ok = false;
    }
  }
  for (int k = 0; k < kTrials; k++) {
    const int taken = static_cast<int>(tkm::get_bits(words, kListTaken + kLenW * k, kLenW));
    if (taken != f.want.taken[k]) {
      error(tag + ": taken[" + std::to_string(k) + "] " + std::to_string(taken) + " want " +
            std::to_string(f.want.taken[k]));
    }
  }
  checked_++;
  if (size) lists_with_entries_++;
}

void Bench::reset(int clocks) {
  dut_->rst_ni = 0;
  idle_inputs();
  dut_->list_ready_i = 0;
  dut_->eval();
  for (int i = 0; i < clocks; i++) tick();
  dut_->rst_ni = 1;
  dut_->eval();
}

void Bench::run(const Phase& phase) {
  std::deque<Frame> pending;
  int run_left = 0;
  int extreme = 0;
  for (int i = 0; i < phase.frames; i++) {
    Shape shape = phase.shape;
    if (shape.sweep) shape.length = 32 + (i / shape.sweep) % 224;
    if (shape.switches) {
      if (run_left == 0) {
        extreme = uniform(0, static_cast<int>(std::size(kExtremes)) - 1);
        run_left = uniform(1, 4);
      }
      run_left--;
      shape.rows = kExtremes[extreme][0];
      shape.length = kExtremes[extreme][1];
    }
    pending.push_back(make_frame(next_id_++, shape));
  }
  std::deque<Frame> expect;  // closed, in close order
  std::vector<bool> slot_used(kSlots, false);
  int in_flight = 0;
  bool sending = false;
  Frame cur;
  int beat = 0;
  int close_wait = 0;
  bool start_now = false;
  // A first beat goes out only when granted in the clock before it, by
  // start_pair_ready_o when that clock carried a first beat itself
  bool may_start = true;
  bool started_last = false;
  int stall = 0;
  int held_starts = 0;
  int since_reset = 0;
  long last_progress = cycle_;
  bool held = false;
  std::vector<uint32_t> held_words;
  const int list_words = static_cast<int>(sizeof(dut_->list_o) / 4);
  int done = 0;
  int dropped = 0;
  long phase_latency = 0;

  while (done + dropped < phase.frames) {
    idle_inputs();

    // Reset in mid-frame, then a first beat in the first clock after it
    if (phase.reset_every && sending && beat > 0 && since_reset >= phase.reset_every) {
      reset(uniform(1, 3));
      resets_++;
      since_reset = 0;
      dropped += static_cast<int>(expect.size()) + 1;
      for (auto& f : expect) slot_used[f.slot] = false;
      expect.clear();
      slot_used[cur.slot] = false;
      in_flight = 0;
      sending = false;
      held = false;
      start_now = true;
      may_start = true;
      idle_inputs();
      if (pending.empty()) break;
    }

    // Frames: a slot each until the list leaves
    if (!sending && !pending.empty() && in_flight < kSlots && (start_now || !chance(phase.gap_pct))) {
      Frame& next = pending.front();
      const bool needs_start = next.verdict != kProfile;
      if (needs_start && !may_start) {
        held_starts++;
        if (phase.rate) error("first beat held by the start handshake, " + describe(next));
      } else {
        cur = next;
        pending.pop_front();
        int slot = uniform(0, kSlots - 1);
        while (slot_used[slot]) slot = (slot + 1) % kSlots;
        slot_used[slot] = true;
        cur.slot = slot;
        in_flight++;
        since_reset++;
        sending = true;
        beat = 0;
        close_wait = cur.close_delay;
      }
      start_now = false;
    }

    if (sending) {
      if (cur.verdict == kProfile) {
        drive_close(cur);
        sending = false;
      } else if (beat < cur.beats) {
        if (beat == 0 || !chance(phase.gap_pct)) {
          drive_beat(cur, beat);
          beat++;
          if (beat == cur.beats && cur.verdict != kLong) {
            drive_close(cur);
            sending = false;
          }
        }
      } else if (--close_wait <= 0) {
        drive_close(cur);
        sending = false;
      }
      if (!sending) {
        cur.close_cycle = cycle_;
        expect.push_back(cur);
      }
    }

    // List backpressure
    if (stall > 0) {
      stall--;
      dut_->list_ready_i = 0;
    } else if (phase.stalls && chance(1)) {
      stall = uniform(10, 120);
      dut_->list_ready_i = 0;
    } else {
      dut_->list_ready_i = chance(phase.ready_pct);
    }
    dut_->eval();

    const bool valid = dut_->list_valid_o;
    const bool fire = valid && dut_->list_ready_i;
    const uint32_t* words = dut_->list_o.data();
    if (held) {
      if (!valid) {
        error("list_valid_o dropped before the transfer");
      } else if (!std::equal(held_words.begin(), held_words.end(), words)) {
        error("list changed before the transfer");
      }
    }
    held = valid && !fire;
    held_words.assign(words, words + list_words);
    if (valid) {
      if (expect.empty()) {
        error("list with no frame closed");
        break;
      }
      Frame& f = expect.front();
      if (f.list_cycle < 0) f.list_cycle = cycle_;
      if (static_cast<int>(dut_->list_slot_o) != f.slot) {
        error(describe(f) + ": list for slot " + std::to_string(dut_->list_slot_o));
      }
      if (fire) {
        check_list(f, words);
        if (phase.latency_class >= 0 && f.verdict == kOk) {
          const long latency = f.list_cycle - f.close_cycle;
          max_latency_[phase.latency_class] = std::max(max_latency_[phase.latency_class], latency);
        }
        if (f.verdict == kOk) phase_latency = std::max(phase_latency, f.list_cycle - f.close_cycle);
        slot_used[f.slot] = false;
        in_flight--;
        expect.pop_front();
        done++;
        last_progress = cycle_;
      }
    }

    const bool started = dut_->beat_valid_i && dut_->beat_first_i;
    if (started && started_last) pair_starts_++;
    started_last = started;
    may_start = started ? dut_->start_pair_ready_o : dut_->start_ready_o;
    tick();
    if (cycle_ - last_progress > opt_.watchdog) {
      error("watchdog: no list for " + std::to_string(opt_.watchdog) + " clocks, " +
            std::to_string(expect.size()) + " frames waiting");
      break;
    }
    if (errors_ >= 10) break;
  }

  // Drain the inputs so the next phase starts clean
  idle_inputs();
  dut_->list_ready_i = 1;
  dut_->eval();
  std::printf("%-44s %5d frames, %3d dropped by reset, first beats held %d, latency up to %ld\n",
              phase.name.c_str(), done, dropped, held_starts, phase_latency);
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  Options opt;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) opt.seed = std::stoul(arg.substr(6));
    if (arg.rfind("+scale=", 0) == 0) opt.scale = std::max(1, std::stoi(arg.substr(7)));
  }
  rng.seed(opt.seed);
  std::printf("seed %u\n", opt.seed);
  Bench bench(ctx.get(), opt);
  bench.reset(4);

  const int s = opt.scale;
  std::vector<Phase> phases;
  auto add = [&](const std::string& name, int frames, Shape shape, int gap, int ready, bool stalls,
                 bool rate, int reset_every = 0, int latency_class = -1) {
    Phase p;
    p.name = name;
    p.frames = frames * s;
    p.shape = shape;
    p.gap_pct = gap;
    p.ready_pct = ready;
    p.stalls = stalls;
    p.rate = rate;
    p.reset_every = reset_every;
    p.latency_class = latency_class;
    phases.push_back(p);
  };

  // Full rate, output always ready: no first beat may wait
  add("2-beat frames, l = 1, N = 32", 1500, Shape{1, 32, -1, -1, -1, false}, 0, 100, false, true,
      0, 2);
  add("4-beat frames, l = 2, N = 32", 500, Shape{2, 32, -1, -1, -1, false}, 0, 100, false, true);
  add("l = 1, N = 255", 150, Shape{1, 255, -1, -1, -1, false}, 0, 100, false, true, 0, 1);
  add("l = 8, N = 255", 40, Shape{8, 255, -1, -1, -1, false}, 0, 100, false, true, 0, 0);
  for (int rows = 1; rows <= 8; rows++) {
    const int length = uniform(32, 255);
    add("l = " + std::to_string(rows) + ", N = " + std::to_string(length), 60,
        Shape{rows, length, -1, -1, -1, false}, 0, 100, false, true);
  }
  add("l = 1, N = 33", 150, Shape{1, 33, -1, -1, -1, false}, 0, 100, false, true);
  add("l = 1, N = 47", 150, Shape{1, 47, -1, -1, -1, false}, 0, 100, false, true);
  add("l = 1, every N, 6 frames each", 6 * 224, Shape{1, 0, -1, -1, -1, false, 6}, 0, 100, false,
      true);
  add("l = 2, every N, 4 frames each", 4 * 224, Shape{2, 0, -1, -1, -1, false, 4}, 0, 100, false,
      true);
  for (int rows = 3; rows <= 8; rows++) {
    add("l = " + std::to_string(rows) + ", every N, 2 frames each", 2 * 224,
        Shape{rows, 0, -1, -1, -1, false, 2}, 0, 100, false, true);
  }
  add("random profiles at full rate", 600, Shape{}, 0, 100, false, true);
  add("switches between extreme profiles", 1500, Shape{0, 0, -1, -1, -1, false, 0, true}, 0, 100,
      false, true);

  // Directed contents
  add("every trial count, flags off", 300, Shape{0, 0, 0, 0, -1, false}, 10, 80, false, false);
  add("heavy flags, short frames", 300, Shape{0, 32, 60, 1, 3, false}, 10, 80, false, false);
  add("erasure enable off with flags", 200, Shape{0, 0, 40, 0, 3, false}, 10, 80, false, false);

  // Random traffic with errors, gaps and backpressure
  add("random, gaps, backpressure", 1200, Shape{0, 0, -1, -1, -1, true}, 20, 60, true, false);
  add("random, tight, backpressure", 800, Shape{0, 0, -1, -1, -1, true}, 0, 40, true, false);
  add("random with resets in mid-frame", 600, Shape{0, 0, -1, -1, -1, true}, 10, 70, false, false,
      40);

  const auto start = std::chrono::steady_clock::now();
  for (const Phase& p : phases) {
    bench.run(p);
    if (bench.errors() >= 10) break;
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  std::printf("lists checked %d (%d with entries), resets %d, first beats on two clocks in a row "
              "%d, cycles %ld, %.0f cycles/s\n",
              bench.checked(), bench.lists_with_entries(), bench.resets(), bench.pair_starts(),
              bench.cycles(),
              seconds > 0 ? bench.cycles() / seconds : 0.0);
  std::printf("trial cuts inside a tie %d, trials short of candidates %d\n", ties_at_cut,
              short_of_candidates);
  std::printf("close to list, output always ready: l = 8 N = 255 %ld, l = 1 N = 255 %ld, "
              "l = 1 N = 32 %ld clocks\n",
              bench.latency(0), bench.latency(1), bench.latency(2));
  if (bench.errors()) {
    std::printf("TEST trial_select: FAIL %d errors, first: %s\n", bench.errors(),
                bench.first_error().c_str());
    return 1;
  }
  std::printf("TEST trial_select: PASS\n");
  return 0;
}
