// =============================================================================
// tk_syndrome_tb.cpp : random frames against direct syndrome, erasure and trial models
// =============================================================================
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_syndrome_tb.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Field arithmetic, x^8 + x^4 + x^3 + x^2 + 1
// -----------------------------------------------------------------------------
constexpr int kFieldPoly = 0x11d;
constexpr int kLanes = 16;
constexpr int kMaxRows = 8;
constexpr int kMaxParity = 32;
constexpr int kSlots = 16;

uint8_t exp_table[512];
int log_table[256];

void build_field() {
  int value = 1;
  for (int e = 0; e < 255; e++) {
    exp_table[e] = static_cast<uint8_t>(value);
    exp_table[e + 255] = static_cast<uint8_t>(value);
    log_table[value] = e;
    value <<= 1;
    if (value & 0x100) value ^= kFieldPoly;
  }
}

uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return exp_table[log_table[a] + log_table[b]];
}

uint8_t alpha_pow(long e) { return exp_table[e % 255]; }

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
enum Verdict { kOk = 0, kShort = 1, kLong = 2, kProfile = 3 };
enum Region { kSyn = 0, kMod = 1, kErased = 2, kRegions = 3, kTrial = 3 };
enum RelMode { kRelRandom, kRelEqual, kRelTies, kRelFewLow, kRelModes };
enum FlagMode { kNoFlags, kSparse, kTargets, kAtLimit, kAllFlags };

using Word = std::array<uint8_t, kMaxParity>;

struct Frame {
  int slot = 0;
  int seq = 0;
  int profile = 0;
  int rows = 1;
  int length = 32;
  int cap = 0;
  int dims[kMaxRows] = {};
  bool erasure_en = true;
  Verdict verdict = kOk;
  int beats = 0;       // beats of the profile
  int beats_sent = 0;  // beats the ingress forwards
  std::vector<std::vector<uint8_t>> symbols;  // [row][column]
  std::vector<std::vector<uint8_t>> flags;    // [row][column]
  std::vector<std::vector<uint8_t>> rel;      // [row][column]
  tkm::TrialCfg trial;

  // Expected
  std::vector<Word> words[kRegions];  // [region][row]
  int erased[kMaxRows] = {};
  int erasures = 0;
  bool overflow = false;
  bool fast = false;
  bool any_erased = false;
  tkm::TrialList list;
  bool has_list = false;  // a list with columns, written to CTX_TRIAL
  Word trial_words[2] = {};
  int trial_writes = 0;

  bool tried = false;  // CTX_MOD of every row rewritten by a trial

  // Progress
  int writes[kMaxRows][kRegions] = {};
  int reads_left = 0;
  long last_beat_cycle = -1;
};

// Direct evaluation from the received rows and flags, never from the design:
// S_i = y(alpha^(K + i)), the erased columns in stream order, Psi as the
// product of (1 + alpha^c x) and T_i = sum_m Psi_m S_(i+e-m).
void reference(Frame& f, bool erasure_build) {
  for (auto& region : f.words) region.assign(f.rows, Word{});
  f.fast = true;
  f.overflow = false;
  f.erasures = 0;
  f.any_erased = false;
  for (int r = 0; r < kMaxRows; r++) f.erased[r] = 0;
  for (int r = 0; r < f.rows; r++) {
    int k = f.dims[r];
    int parity = f.length - k;
    Word& s = f.words[kSyn][r];
    for (int i = 0; i < parity; i++) {
      uint8_t sum = 0;
      for (int c = 0; c < f.length; c++) {
        sum ^= gf_mul(f.symbols[r][c], alpha_pow(static_cast<long>(k + i) * c));
      }
      s[i] = sum;
      if (sum != 0) f.fast = false;
    }
    std::vector<int> list;
    if (erasure_build && f.erasure_en) {
      for (int c = f.length - 1; c >= 0; c--) {
        if (f.flags[r][c]) list.push_back(c);
      }
    }
    int count = static_cast<int>(list.size());
    int e = std::min(count, parity);
    if (count > parity) f.overflow = true;
    f.erased[r] = e;
    f.erasures += e;
    if (e > 0) f.any_erased = true;
    std::vector<uint8_t> psi{1};
    for (int p = 0; p < e; p++) {
      f.words[kErased][r][p] = static_cast<uint8_t>(list[p]);
      uint8_t root = alpha_pow(list[p]);
      std::vector<uint8_t> next(psi.size() + 1, 0);
      for (size_t m = 0; m < psi.size(); m++) {
        next[m] ^= psi[m];
        next[m + 1] ^= gf_mul(psi[m], root);
      }
      psi = next;
    }
    for (int i = 0; i < parity - e; i++) {
      uint8_t sum = 0;
      for (int m = 0; m <= e; m++) sum ^= gf_mul(psi[m], s[i + e - m]);
      f.words[kMod][r][i] = sum;
    }
  }
  if (f.overflow) f.fast = false;
}

// T_i = sum_m Psi_m S_(i+e-m) for the columns cols, zero from N - K - e on
Word modified_word(const Word& s, int parity, const std::vector<int>& cols) {
  std::vector<uint8_t> psi{1};
  for (int c : cols) {
    uint8_t root = alpha_pow(c);
    std::vector<uint8_t> next(psi.size() + 1, 0);
    for (size_t m = 0; m < psi.size(); m++) {
      next[m] ^= psi[m];
      next[m + 1] ^= gf_mul(psi[m], root);
    }
    psi = next;
  }
  const int e = static_cast<int>(cols.size());
  Word t{};
  for (int i = 0; i < parity - e; i++) {
    uint8_t sum = 0;
    for (int m = 0; m <= e; m++) sum ^= gf_mul(psi[m], s[i + e - m]);
    t[i] = sum;
  }
  return t;
}

// One trial of a frame whose descriptor was taken: every row with its flags
// followed by the trial's columns, as the tracker's trial job sends them
struct TrialJob {
  Frame* frame = nullptr;
  std::vector<std::vector<int>> cols;  // [row]
  std::vector<Word> mod;               // [row]
  int taken = 0;
  int written = 0;
};

// Codeword of the row code with zeros alpha^K .. alpha^(N-1)
std::vector<uint8_t> make_codeword(std::mt19937& rng, int length, int dim) {
  std::vector<uint8_t> gen{1};
  for (int j = dim; j < length; j++) {
    std::vector<uint8_t> next(gen.size() + 1, 0);
    uint8_t root = alpha_pow(j);
    for (size_t t = 0; t < gen.size(); t++) {
      next[t + 1] ^= gen[t];
      next[t] ^= gf_mul(gen[t], root);
    }
    gen = next;
  }
  std::vector<uint8_t> code(length, 0);
  for (int t = 0; t < dim; t++) {
    uint8_t m = static_cast<uint8_t>(rng() & 0xff);
    for (size_t g = 0; g < gen.size(); g++) {
      code[t + g] ^= gf_mul(m, gen[g]);
    }
  }
  return code;
}

// Frame shape for the generators, -1 for a random choice
struct Shape {
  int rows = -1;
  int length = -1;
  int parity = -1;
  int flag_mode = -1;
  int erasure_en = -1;
  Verdict verdict = kOk;
};

// -----------------------------------------------------------------------------
// Harness access
// -----------------------------------------------------------------------------
void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint8_t word_symbol(const uint32_t* words, int index) {
  return static_cast<uint8_t>((words[index / 4] >> (8 * (index % 4))) & 0xff);
}

uint64_t trial_word(const tkm::TrialCfg& t) {
  uint64_t word = static_cast<uint64_t>(t.count);
  for (int k = 0; k < tkm::kMaxTrials; k++) {
    word |= static_cast<uint64_t>(t.erase[k]) << (2 + 6 * k);
    word |= static_cast<uint64_t>(t.cap[k]) << (20 + 6 * k);
  }
  return word;
}

// The list of the selection unit from the model, and its two CTX_TRIAL words
void expect_list(Frame& f, bool erasure_build) {
  f.list = tkm::TrialList{};
  f.has_list = false;
  if (!erasure_build || f.verdict != kOk || f.beats_sent == 0 || f.trial.count == 0) return;
  std::vector<bool> candidate(f.length, true);
  if (f.erasure_en) {
    for (int r = 0; r < f.rows; r++) {
      for (int c = 0; c < f.length; c++) {
        if (f.flags[r][c]) candidate[c] = false;
      }
    }
  }
  f.list = tkm::select_trials(f.rel, candidate, f.rows, f.length, f.trial);
  uint32_t words[2][8] = {};
  for (size_t i = 0; i < f.list.cols.size() && i < static_cast<size_t>(kMaxParity); i++) {
    set_bits(words[0], 8 * static_cast<int>(i), 8, f.list.cols[i]);
    set_bits(words[1], 2 * static_cast<int>(i), 2, f.list.level[i]);
  }
  for (int j = 0; j < tkm::kMaxTrials; j++) {
    set_bits(words[1], 64 + 6 * j, 6, f.list.taken[j]);
    if (f.list.taken[j] != 0) f.has_list = true;
  }
  for (int w = 0; w < 2; w++) {
    for (int i = 0; i < kMaxParity; i++) f.trial_words[w][i] = word_symbol(words[w], i);
  }
}

struct Readback {
  Frame* frame;
  int row;
  int region;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtk_syndrome_tb> top;
  std::mt19937 rng;
  bool erasure_build;
  long cycle = 0;
  std::string failure;

  // Driver
  std::deque<std::unique_ptr<Frame>> frames;  // started, descriptor not seen
  std::vector<std::unique_ptr<Frame>> retired;
  Frame* sending = nullptr;
  int beat_index = 0;
  int close_delay = 0;
  int seq = 0;
  bool slot_busy[kSlots] = {};
  int frames_started = 0;
  int frames_done = 0;

  // Checker
  std::deque<Readback> load_reads;
  std::deque<Readback> eval_reads;
  Readback load_request = {};
  Readback eval_request = {};
  bool load_pending = false;
  bool eval_pending = false;
  std::deque<Readback> load_expect;
  std::deque<Readback> eval_expect;
  long stalls = 0;
  long writes[kRegions] = {};
  long trial_list_writes = 0;
  long lists_taken = 0;
  long lists_with_columns = 0;
  int last_latency = 0;
  int list_due[kSlots] = {};
  std::deque<int> list_order;  // slots of closed frames whose list is not taken
  int max_latency[kMaxRows + 1][2] = {};  // [rows][any erasure], full-rate runs only
  int phase_latency = 0;
  bool full_rate = true;
  int resets = 0;

  // Trial rows, one job at a time in descriptor order
  std::deque<TrialJob> trial_jobs;
  bool trial_offered = false;
  bool trial_last_written = false;
  long trial_rows_written = 0;
  long trial_jobs_done = 0;
  long trial_waits = 0;

  // Knobs
  int trial_job_pct = 0;
  bool check_latency = true;
  int desc_ready_pct = 100;
  int read_pct = 100;
  int gap_pct = 0;
  int beat_gap_pct = 0;
  int trial_pct = 0;

  Bench(uint32_t seed, bool erasures)
      : context(new VerilatedContext), rng(seed), erasure_build(erasures) {
    context->fatalOnError(false);
    top.reset(new Vtk_syndrome_tb{context.get()});
  }

  int random(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(int pct) { return random(0, 99) < pct; }

  void fail(const std::string& why) {
    if (failure.empty()) failure = why;
  }

  void idle_inputs() {
    top->beat_valid_i = 0;
    top->beat_first_i = 0;
    top->close_valid_i = 0;
    top->load_req_valid_i = 0;
    top->eval_req_valid_i = 0;
    top->trial_valid_i = 0;
  }

  void reset() {
    idle_inputs();
    top->desc_ready_i = 0;
    top->clk_i = 0;
    top->rst_ni = 0;
    top->eval();
    for (int i = 0; i < 4; i++) {
      top->clk_i = 1;
      top->eval();
      top->clk_i = 0;
      top->eval();
    }
    top->rst_ni = 1;
    top->eval();
  }

  void drive_desc(const Frame& f) {
    top->frame_slot_i = f.slot;
    top->frame_seq_i = f.seq;
    top->frame_profile_i = f.profile;
    top->frame_rows_i = f.rows;
    top->frame_length_i = f.length;
    top->frame_cap_i = f.cap;
    top->frame_erasure_i = f.erasure_en;
    top->frame_trial_i = trial_word(f.trial);
    uint64_t dims = 0;
    for (int r = 0; r < kMaxRows; r++) dims |= static_cast<uint64_t>(f.dims[r]) << (8 * r);
    top->frame_dims_i = dims;
    top->beat_verdict_i = kOk;
    top->close_verdict_i = f.verdict;
  }

  // Beat b in the ingress lane order: symbol s = (N-1-c)*l + r. Padding
  // lanes carry random rows, columns, data and flags.
  void drive_beat(const Frame& f, int b) {
    uint32_t data[4] = {};
    uint32_t cols[4] = {};
    uint64_t rows = 0;
    uint32_t valid = 0;
    uint32_t flags = 0;
    uint64_t rel = 0;
    for (int k = 0; k < kLanes; k++) {
      int s = 16 * b + k;
      int sym;
      int row;
      int col;
      int flag;
      int reliability;
      if (s < f.rows * f.length) {
        row = s % f.rows;
        col = f.length - 1 - s / f.rows;
        sym = f.symbols[row][col];
        flag = f.flags[row][col];
        reliability = f.rel[row][col];
        valid |= 1u << k;
      } else {
        row = random(0, 7);
        col = random(0, 255);
        sym = random(0, 255);
        flag = random(0, 1);
        reliability = random(0, 7);
      }
      rel |= static_cast<uint64_t>(reliability) << (3 * k);
      set_bits(data, 8 * k, 8, sym);
      set_bits(cols, 8 * k, 8, col);
      rows |= static_cast<uint64_t>(row) << (3 * k);
      flags |= static_cast<uint32_t>(flag) << k;
    }
    for (int w = 0; w < 4; w++) {
      top->beat_data_i[w] = data[w];
      top->lane_col_i[w] = cols[w];
    }
    top->lane_row_i = rows;
    top->lane_valid_i = valid;
    top->beat_flags_i = flags;
    top->beat_rel_i = rel;
    top->beat_valid_i = 1;
    top->beat_first_i = (b == 0);
  }

  void make_flags(Frame& f, int mode) {
    f.flags.assign(f.rows, std::vector<uint8_t>(f.length, 0));
    int density = random(1, 25);
    for (int r = 0; r < f.rows; r++) {
      int parity = f.length - f.dims[r];
      int target = 0;
      switch (mode) {
        case kSparse:
          for (int c = 0; c < f.length; c++) f.flags[r][c] = chance(density);
          continue;
        case kAllFlags:
          for (int c = 0; c < f.length; c++) f.flags[r][c] = 1;
          continue;
        case kAtLimit:
          target = parity;
          break;
        case kTargets: {
          int pick = random(0, 5);
          target = pick == 0   ? 0
                   : pick == 1 ? random(1, parity)
                   : pick == 2 ? parity
                   : pick == 3 ? std::min(parity + 1, f.length)
                   : pick == 4 ? random(1, 4)
                               : random(parity, f.length);
          break;
        }
        default:
          continue;
      }
      std::vector<int> cols(f.length);
      for (int c = 0; c < f.length; c++) cols[c] = c;
      std::shuffle(cols.begin(), cols.end(), rng);
      for (int t = 0; t < target; t++) f.flags[r][cols[t]] = 1;
    }
  }

  // REL with ties and equal scores among the cases, and a trial word that
  // keeps the rules the selection unit checks
  void make_trials(Frame& f) {
    int mode = random(0, kRelModes - 1);
    int level = random(0, 7);
    f.rel.assign(f.rows, std::vector<uint8_t>(f.length, 0));
    for (int r = 0; r < f.rows; r++) {
      for (int c = 0; c < f.length; c++) {
        int value = mode == kRelRandom ? random(0, 7)
                    : mode == kRelEqual ? level
                    : mode == kRelTies  ? 6 + random(0, 1)
                                        : (chance(10) ? random(0, 3) : 7);
        f.rel[r][c] = static_cast<uint8_t>(value);
      }
    }
    f.trial = tkm::TrialCfg{};
    if (!erasure_build || !chance(trial_pct)) return;
    f.trial.count = random(1, tkm::kMaxTrials);
    int erase = 0;
    for (int k = 0; k < f.trial.count; k++) {
      erase += chance(20) ? random(1, 3) : random(1, 14);
      if (erase > kMaxParity) {
        f.trial.count = k;
        break;
      }
      f.trial.erase[k] = erase;
    }
    for (int k = 0; k < tkm::kMaxTrials; k++) f.trial.cap[k] = random(0, 63);
  }

  std::unique_ptr<Frame> new_frame(const Shape& shape) {
    std::unique_ptr<Frame> f(new Frame);
    const int lengths[] = {32, 250, 255, 33, 47, 100, 161};
    f->rows = shape.rows > 0 ? shape.rows : random(1, kMaxRows);
    f->length = shape.length > 0 ? shape.length : lengths[random(0, 6)];
    f->verdict = shape.verdict;
    f->seq = seq++ & 0xffff;
    f->profile = random(0, 15);
    f->erasure_en = shape.erasure_en >= 0 ? shape.erasure_en != 0 : chance(85);
    int max_parity = std::min(kMaxParity, f->length - 1);
    for (int r = 0; r < kMaxRows; r++) {
      int parity = shape.parity > 0 ? std::min(shape.parity, max_parity) : random(1, max_parity);
      f->dims[r] = f->length - parity;
    }
    f->cap = random(0, 63);
    f->beats = (f->rows * f->length + 15) / 16;
    f->beats_sent = f->beats;
    if (f->verdict == kShort) f->beats_sent = random(1, f->beats - 1);
    if (f->verdict == kProfile) f->beats_sent = 0;
    f->symbols.assign(f->rows, std::vector<uint8_t>(f->length, 0));
    int mode = random(0, 9);
    for (int r = 0; r < f->rows; r++) {
      if (mode < 3) {
        for (int c = 0; c < f->length; c++) f->symbols[r][c] = random(0, 255);
      } else if (mode < 9) {
        f->symbols[r] = make_codeword(rng, f->length, f->dims[r]);
        int errors = (mode < 6) ? random(0, 3) : 0;
        for (int e = 0; e < errors; e++) f->symbols[r][random(0, f->length - 1)] ^= random(1, 255);
      }
    }
    make_flags(*f, shape.flag_mode >= 0 ? shape.flag_mode : random(kNoFlags, kAllFlags));
    reference(*f, erasure_build);
    make_trials(*f);
    expect_list(*f, erasure_build);
    if (mode >= 6 && !f->overflow && !f->fast) fail("reference model does not zero a codeword");
    return f;
  }

  bool free_slot(int* slot) {
    std::vector<int> free;
    for (int s = 0; s < kSlots; s++) {
      if (!slot_busy[s] && list_due[s] == 0) free.push_back(s);
    }
    if (free.empty()) return false;
    *slot = free[random(0, static_cast<int>(free.size()) - 1)];
    return true;
  }

  Frame* frame_of_slot(int slot) {
    for (auto& f : frames) {
      if (f->slot == slot) return f.get();
    }
    return nullptr;
  }

  // ---------------------------------------------------------------------------
  // Trial rows
  // ---------------------------------------------------------------------------
  // Readbacks of a frame once its context words are final. After a trial the
  // CTX_ERASED word of a row without flags is whatever the slot held before,
  // so it is not read.
  void queue_reads(Frame* f) {
    f->reads_left = 2 * f->rows;
    for (int r = 0; r < f->rows; r++) {
      int region = random(kSyn, kErased);
      if (f->tried && region == kErased && f->erased[r] == 0) region = kSyn;
      load_reads.push_back({f, r, kMod});
      eval_reads.push_back({f, r, region});
    }
  }

  // Trial columns are columns without a taken flag, the same in every row.
  // Returns false when some row has no room for a trial column.
  bool make_trial(Frame* f) {
    int room = kMaxParity;
    for (int r = 0; r < f->rows; r++) {
      room = std::min(room, f->length - f->dims[r] - f->erased[r]);
    }
    std::vector<int> candidates;
    for (int c = f->length - 1; c >= 0; c--) {
      bool flagged = false;
      for (int r = 0; r < f->rows; r++) {
        flagged = flagged || (erasure_build && f->erasure_en && f->flags[r][c]);
      }
      if (!flagged) candidates.push_back(c);
    }
    room = std::min(room, static_cast<int>(candidates.size()));
    if (room < 1) return false;
    int count = random(0, 3) == 0 ? room : random(1, room);
    std::shuffle(candidates.begin(), candidates.end(), rng);
    std::vector<int> picked(candidates.begin(), candidates.begin() + count);
    std::sort(picked.rbegin(), picked.rend());
    TrialJob job;
    job.frame = f;
    for (int r = 0; r < f->rows; r++) {
      std::vector<int> cols;
      for (int p = 0; p < f->erased[r]; p++) cols.push_back(f->words[kErased][r][p]);
      cols.insert(cols.end(), picked.begin(), picked.end());
      job.mod.push_back(modified_word(f->words[kSyn][r], f->length - f->dims[r], cols));
      job.cols.push_back(cols);
    }
    trial_jobs.push_back(job);
    return true;
  }

  // The head job's rows in order, each held until taken. The build without
  // erasures gets rows of no frame on every third clock and must never take
  // one. Neither draws from the generator before the first trial, so the
  // runs without trials see the same frames as before.
  void drive_trial() {
    if (!erasure_build) {
      if (cycle % 3 == 0) {
        top->trial_valid_i = 1;
        top->trial_slot_i = random(0, kSlots - 1);
        top->trial_count_i = 1;
        top->trial_parity_i = 1;
        top->trial_last_i = 1;
      }
      return;
    }
    if (trial_jobs.empty()) return;
    TrialJob& job = trial_jobs.front();
    if (job.taken == job.frame->rows) return;
    if (!trial_offered && chance(20)) return;
    const Frame& f = *job.frame;
    const int r = job.taken;
    uint32_t syn[8] = {};
    uint32_t cols[8] = {};
    for (int i = 0; i < kMaxParity; i++) {
      set_bits(syn, 8 * i, 8, f.words[kSyn][r][i]);
      int c = i < static_cast<int>(job.cols[r].size()) ? job.cols[r][i] : 0;
      set_bits(cols, 8 * i, 8, c);
    }
    for (int w = 0; w < 8; w++) {
      top->trial_syndromes_i[w] = syn[w];
      top->trial_columns_i[w] = cols[w];
    }
    top->trial_slot_i = f.slot;
    top->trial_row_i = r;
    top->trial_last_i = (r + 1 == f.rows);
    top->trial_count_i = static_cast<int>(job.cols[r].size());
    top->trial_parity_i = f.length - f.dims[r];
    top->trial_valid_i = 1;
    trial_offered = true;
  }

  // A write to the slot of the running trial job is one of its rows, in order
  bool check_trial_write(int slot, int row, int region) {
    if (trial_jobs.empty() || trial_jobs.front().frame->slot != slot) return false;
    TrialJob& job = trial_jobs.front();
    char text[160];
    std::snprintf(text, sizeof text, "trial of seq %d row %d region %d (e=%zu of %d)",
                  job.frame->seq, row, region,
                  row < job.frame->rows ? job.cols[row].size() : 0,
                  job.frame->length - job.frame->dims[row % kMaxRows]);
    if (region != kMod || row != job.written || job.written >= job.taken) {
      fail(std::string("trial write out of order or not CTX_MOD, ") + text);
      return true;
    }
    for (int i = 0; i < kMaxParity; i++) {
      if (word_symbol(top->wr_word_o.data(), i) != job.mod[row][i]) {
        fail(std::string("trial write mismatch, ") + text);
        return true;
      }
    }
    job.written++;
    trial_rows_written++;
    trial_last_written = (job.written == job.frame->rows);
    return true;
  }

  void check_trial() {
    if (!erasure_build) {
      if (top->trial_ready_o || top->trial_done_valid_o) fail("trial port live without erasures");
      return;
    }
    if (top->trial_valid_i) {
      if (top->trial_ready_o) {
        trial_jobs.front().taken++;
        trial_offered = false;
      } else {
        trial_waits++;
      }
    }
    if (static_cast<bool>(top->trial_done_valid_o) != trial_last_written) {
      fail(trial_last_written ? "no trial done with the last trial row written"
                              : "trial done without the last trial row written");
    }
    if (trial_last_written) {
      TrialJob& job = trial_jobs.front();
      if (static_cast<int>(top->trial_done_slot_o) != job.frame->slot) fail("trial done slot");
      for (int r = 0; r < job.frame->rows; r++) job.frame->words[kMod][r] = job.mod[r];
      job.frame->tried = true;
      queue_reads(job.frame);
      trial_jobs.pop_front();
      trial_jobs_done++;
      trial_last_written = false;
    }
  }

  // ---------------------------------------------------------------------------
  // One clock
  // ---------------------------------------------------------------------------
  // next_frame supplies a frame when the driver is idle, or null
  template <typename NextFrame>
  void step(NextFrame next_frame) {
    idle_inputs();
    top->desc_ready_i = chance(desc_ready_pct);

    // Readback requests, held until taken
    if (!load_pending && !load_reads.empty() && chance(read_pct)) {
      load_request = load_reads.front();
      load_reads.pop_front();
      load_pending = true;
    }
    if (!eval_pending && !eval_reads.empty() && chance(read_pct)) {
      eval_request = eval_reads.front();
      eval_reads.pop_front();
      eval_pending = true;
    }
    if (load_pending) {
      top->load_req_valid_i = 1;
      top->load_req_slot_i = load_request.frame->slot;
      top->load_req_row_i = load_request.row;
    }
    if (eval_pending) {
      top->eval_req_valid_i = 1;
      top->eval_req_slot_i = eval_request.frame->slot;
      top->eval_req_row_i = eval_request.row;
      top->eval_req_kind_i = eval_request.region;
    }
    drive_trial();
    top->eval();

    // Ingress
    if (sending == nullptr) {
      int slot;
      if (!chance(gap_pct) && free_slot(&slot)) {
        if (!top->start_ready_o) {
          stalls++;
        } else {
          std::unique_ptr<Frame> f = next_frame();
          if (f) {
            f->slot = slot;
            slot_busy[slot] = true;
            sending = f.get();
            beat_index = 0;
            close_delay = random(1, 3);
            frames.push_back(std::move(f));
            frames_started++;
          }
        }
      }
    }
    if (sending != nullptr) {
      Frame& f = *sending;
      drive_desc(f);
      if (beat_index < f.beats_sent) {
        if (beat_index == 0 || !chance(beat_gap_pct)) {
          drive_beat(f, beat_index);
          beat_index++;
          f.last_beat_cycle = cycle;
          bool with_close = (f.verdict == kOk || f.verdict == kShort) && beat_index == f.beats_sent;
          if (with_close) {
            top->close_valid_i = 1;
            note_close(f);
            sending = nullptr;
          }
        }
      } else if (f.verdict == kProfile || --close_delay <= 0) {
        top->close_valid_i = 1;
        note_close(f);
        f.last_beat_cycle = cycle;
        sending = nullptr;
      }
    }
    top->eval();

    check_outputs();

    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
    if (context->gotError()) fail("assertion failed");
    cycle++;
  }

  // Every close gives one list in the selection unit, and the frame keeps its
  // slot until that list is taken
  void note_close(const Frame& f) {
    if (!erasure_build) return;
    list_due[f.slot]++;
    list_order.push_back(f.slot);
  }

  void check_list_take() {
    int slot = top->list_slot_o;
    if (list_order.empty() || list_order.front() != slot || list_due[slot] == 0) {
      fail("trial list out of close order");
      return;
    }
    list_order.pop_front();
    list_due[slot]--;
    lists_taken++;
  }

  void check_trial_write(Frame* f, int row) {
    char text[160];
    std::snprintf(text, sizeof text, "seq %d word %d (l=%d N=%d trials %d)", f->seq, row, f->rows,
                  f->length, f->trial.count);
    if (!f->has_list) {
      fail(std::string("CTX_TRIAL write of a frame without a list, ") + text);
      return;
    }
    if (row != f->trial_writes || row > 1) {
      fail(std::string("CTX_TRIAL words out of order, ") + text);
      return;
    }
    for (int i = 0; i < kMaxParity; i++) {
      if (word_symbol(top->wr_word_o.data(), i) != f->trial_words[row][i]) {
        std::snprintf(text + std::strlen(text), sizeof text - std::strlen(text), " byte %d", i);
        fail(std::string("CTX_TRIAL word mismatch, ") + text);
        return;
      }
    }
    f->trial_writes++;
    trial_list_writes++;
    if (row == 1) lists_with_columns++;
  }

  void check_write() {
    int slot = top->wr_slot_o;
    int row = top->wr_row_o;
    int region = top->wr_kind_o;
    if (check_trial_write(slot, row, region)) return;
    Frame* f = frame_of_slot(slot);
    char text[160];
    if (f == nullptr || f->verdict != kOk || sending == f) {
      fail("write without a closed good frame");
      return;
    }
    if (region == kTrial) {
      check_trial_write(f, row);
      return;
    }
    std::snprintf(text, sizeof text, "seq %d row %d region %d (l=%d N=%d e=%d)", f->seq, row,
                  region, f->rows, f->length, row < f->rows ? f->erased[row] : -1);
    if (row >= f->rows || region >= kRegions) {
      fail(std::string("write outside the frame, ") + text);
      return;
    }
    if (f->writes[row][region] != 0) {
      fail(std::string("second write, ") + text);
      return;
    }
    if (region != kSyn && (f->erased[row] == 0 || f->writes[row][kSyn] == 0)) {
      fail(std::string("erasure write unexpected or ahead of the raw syndromes, ") + text);
      return;
    }
    for (int i = 0; i < kMaxParity; i++) {
      if (word_symbol(top->wr_word_o.data(), i) != f->words[region][row][i]) {
        std::snprintf(text + std::strlen(text), sizeof text - std::strlen(text), " index %d", i);
        fail(std::string("write mismatch, ") + text);
        return;
      }
    }
    f->writes[row][region]++;
    writes[region]++;
  }

  void check_descriptor() {
    if (frames.empty() || frames.front().get() == sending) {
      fail("descriptor without a closed frame");
      return;
    }
    std::unique_ptr<Frame> f = std::move(frames.front());
    frames.pop_front();
    bool kept = (f->verdict == kOk);
    uint64_t dims = 0;
    uint64_t erased = 0;
    for (int r = 0; r < kMaxRows; r++) {
      dims |= static_cast<uint64_t>(f->dims[r]) << (8 * r);
      if (kept) erased |= static_cast<uint64_t>(f->erased[r]) << (6 * r);
    }
    if (top->desc_seq_o != f->seq) fail("descriptor out of order");
    if (top->desc_slot_o != f->slot || top->desc_verdict_o != f->verdict ||
        top->desc_profile_o != f->profile || top->desc_rows_o != f->rows ||
        top->desc_length_o != f->length || top->desc_cap_o != f->cap ||
        top->desc_dims_o != dims) {
      fail("descriptor fields changed");
    }
    char text[160];
    std::snprintf(text, sizeof text, " seq %d (l=%d N=%d)", f->seq, f->rows, f->length);
    if (top->desc_erased_o != erased) fail(std::string("erased counts wrong,") + text);
    if (static_cast<int>(top->desc_erasures_o) != (kept ? f->erasures : 0)) {
      fail(std::string("erasure sum wrong,") + text);
    }
    if (top->desc_overflow_o != (kept && f->overflow)) fail(std::string("overflow wrong,") + text);
    if (top->desc_fast_o != (kept && f->fast)) fail(std::string("fast flag wrong,") + text);
    uint64_t taken = 0;
    if (kept && f->trial.count > 0) {
      for (int j = 0; j < tkm::kMaxTrials; j++) {
        taken |= static_cast<uint64_t>(f->list.taken[j]) << (6 * j);
      }
    }
    if (top->desc_taken_o != taken) fail(std::string("taken counts wrong,") + text);
    if (f->has_list && f->trial_writes != 2) {
      fail(std::string("descriptor ahead of its CTX_TRIAL words,") + text);
    }
    if (kept) {
      for (int r = 0; r < f->rows; r++) {
        bool erased_row = f->erased[r] > 0;
        if (f->writes[r][kSyn] != 1 || f->writes[r][kMod] != erased_row ||
            f->writes[r][kErased] != erased_row) {
          fail(std::string("descriptor before its writes,") + text);
        }
      }
      int latency = static_cast<int>(cycle - f->last_beat_cycle);
      last_latency = latency;
      if (full_rate) {
        int& seen = max_latency[f->rows][f->any_erased];
        seen = std::max(seen, latency);
        phase_latency = std::max(phase_latency, latency);
      }
      if (check_latency) {
        int budget = f->any_erased ? ((f->rows == 1) ? 20 : 100) : (f->rows == 1) ? 4 : 16;
        if (latency > budget) {
          std::snprintf(text, sizeof text, "descriptor later than the budget: %d > %d, l=%d",
                        latency, budget, f->rows);
          fail(text);
        }
      }
    }
    frames_done++;
    if (kept && erasure_build && trial_job_pct > 0 && chance(trial_job_pct) && make_trial(f.get())) {
      // Read back once the trial has rewritten CTX_MOD
    } else if (kept) {
      queue_reads(f.get());
    } else {
      slot_busy[f->slot] = false;
    }
    retired.push_back(std::move(f));
  }

  void check_outputs() {
    if (top->wr_valid_o) check_write();
    if (top->list_taken_o) check_list_take();
    check_trial();
    if (top->desc_valid_o && top->desc_ready_i) check_descriptor();

    // Readback
    if (top->load_req_valid_i && top->load_req_ready_o) {
      load_expect.push_back(load_request);
      load_pending = false;
    }
    if (top->eval_req_valid_i && top->eval_req_ready_o) {
      eval_expect.push_back(eval_request);
      eval_pending = false;
    }
    if (top->load_rsp_valid_o) check_response(&load_expect, top->load_rsp_word_o.data(), "load");
    if (top->eval_rsp_valid_o) check_response(&eval_expect, top->eval_rsp_word_o.data(), "eval");
  }

  void check_response(std::deque<Readback>* expect, const uint32_t* word, const char* port) {
    if (expect->empty()) {
      fail(std::string("unexpected ") + port + " response");
      return;
    }
    Readback rb = expect->front();
    expect->pop_front();
    for (int i = 0; i < kMaxParity; i++) {
      if (word_symbol(word, i) != rb.frame->words[rb.region][rb.row][i]) {
        char text[128];
        std::snprintf(text, sizeof text, "%s readback mismatch, seq %d row %d region %d", port,
                      rb.frame->seq, rb.row, rb.region);
        fail(text);
        break;
      }
    }
    if (--rb.frame->reads_left == 0) slot_busy[rb.frame->slot] = false;
  }

  // Reset in traffic. The frames in flight are lost, so the bench drops them
  // and any later write, descriptor or response of theirs fails.
  void reset_in_traffic() {
    idle_inputs();
    top->desc_ready_i = 0;
    top->rst_ni = 0;
    top->eval();
    for (int i = 0; i < 4; i++) {
      if (top->wr_valid_o || top->desc_valid_o || top->load_rsp_valid_o ||
          top->eval_rsp_valid_o || top->trial_done_valid_o) {
        fail("output valid in reset");
      }
      top->clk_i = 1;
      top->eval();
      top->clk_i = 0;
      top->eval();
    }
    top->rst_ni = 1;
    top->eval();
    if (context->gotError()) fail("assertion failed");

    for (auto& f : frames) retired.push_back(std::move(f));
    frames.clear();
    sending = nullptr;
    load_reads.clear();
    eval_reads.clear();
    load_expect.clear();
    eval_expect.clear();
    load_pending = false;
    eval_pending = false;
    trial_jobs.clear();
    trial_offered = false;
    trial_last_written = false;
    for (bool& busy : slot_busy) busy = false;
    for (int& due : list_due) due = 0;
    list_order.clear();
    resets++;
  }

  // Frames for a fixed number of clocks, with no need to finish them
  template <typename NextFrame>
  void run_for(NextFrame next_frame, long clocks) {
    long stop = cycle + clocks;
    while (failure.empty() && cycle < stop) {
      step([&]() -> std::unique_ptr<Frame> { return next_frame(); });
    }
  }

  bool drained() const {
    return sending == nullptr && frames.empty() && trial_jobs.empty() && load_reads.empty() &&
           eval_reads.empty() && !load_pending && !eval_pending && load_expect.empty() &&
           eval_expect.empty() && list_order.empty();
  }

  template <typename NextFrame>
  void run(NextFrame next_frame, int count, long limit) {
    int target = frames_started + count;
    long stop = cycle + limit;
    while (failure.empty() && cycle < stop) {
      bool more = frames_started < target;
      step([&]() -> std::unique_ptr<Frame> { return more ? next_frame() : nullptr; });
      if (!more && drained()) return;
    }
    if (failure.empty()) fail("frames did not complete");
  }

  // Clocks from the last beat to the descriptor of a lone frame, the most
  // over a few frames, with or without trials in use
  int lone_latency(int rows, bool trials) {
    int saved = trial_pct;
    int most = 0;
    trial_pct = trials ? 100 : 0;
    Shape shape;
    shape.rows = rows;
    shape.length = 255;
    shape.parity = 32;
    shape.flag_mode = kNoFlags;
    for (int i = 0; i < 4 && failure.empty(); i++) {
      run([&]() { return new_frame(shape); }, 1, 20000);
      most = std::max(most, last_latency);
    }
    trial_pct = saved;
    return most;
  }

  // Back to back at full rate: start_ready must stay high throughout
  template <typename NextFrame>
  void run_no_stall(const char* name, NextFrame next_frame, int count) {
    if (!failure.empty()) return;
    long before = stalls;
    phase_latency = 0;
    run(next_frame, count, 600L * count + 10000);
    long seen = stalls - before;
    std::printf("%s: %d frames, start_ready low %ld times, latency up to %d clocks\n", name,
                count, seen, phase_latency);
    if (seen != 0) fail(std::string("start_ready low in ") + name);
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int frames = 3000;
  bool erasures = true;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoul(argv[i] + 7, nullptr, 0);
    if (std::strncmp(argv[i], "--frames=", 9) == 0) frames = std::atoi(argv[i] + 9);
    if (std::strncmp(argv[i], "--erasures=", 11) == 0) erasures = std::atoi(argv[i] + 11) != 0;
  }
  build_field();
  Bench bench(seed, erasures);
  bench.context->commandArgs(argc, argv);
  bench.reset();

  // Back-to-back good frames at every depth without flags, at the latency budget
  const int lengths[] = {32, 250, 255, 33, 47, 100, 161};
  for (int rows = 1; rows <= kMaxRows; rows++) {
    for (int length : lengths) {
      Shape shape;
      shape.rows = rows;
      shape.length = length;
      shape.flag_mode = kNoFlags;
      char name[64];
      std::snprintf(name, sizeof name, "l = %d, N = %d, no flags", rows, length);
      bench.run_no_stall(name, [&]() { return bench.new_frame(shape); }, 6);
    }
  }

  // Every row at its erasure limit, l = 8 and l = 1, N = 255, K = 223
  for (int rows : {8, 1}) {
    Shape shape;
    shape.rows = rows;
    shape.length = 255;
    shape.parity = 32;
    shape.flag_mode = kAtLimit;
    shape.erasure_en = 1;
    bench.run_no_stall(rows == 8 ? "l = 8 at the erasure limit" : "l = 1 at the erasure limit",
                       [&]() { return bench.new_frame(shape); }, rows == 8 ? 12 : 60);
  }

  // N = 255 with a random depth for every frame, and the pairs 8, 1 and 1, 8
  bench.check_latency = false;
  {
    Shape shape;
    shape.length = 255;
    bench.run_no_stall("N = 255, random depth and flags",
                       [&]() {
                         shape.rows = bench.random(1, kMaxRows);
                         shape.parity = bench.chance(50) ? 32 : -1;
                         return bench.new_frame(shape);
                       },
                       frames / 10);
    int turn = 0;
    for (int mode : {static_cast<int>(kNoFlags), static_cast<int>(kAtLimit)}) {
      shape.parity = 32;
      shape.flag_mode = mode;
      shape.erasure_en = 1;
      bench.run_no_stall(mode == kNoFlags ? "pairs 8, 1 without flags" : "pairs 8, 1 at the limit",
                         [&]() {
                           shape.rows = (turn++ % 2) ? 1 : 8;
                           return bench.new_frame(shape);
                         },
                         40);
    }
  }

  // Descriptor delay of a lone frame at N = 255 with trials in use, against
  // G + 6 - l clocks more than without (G = 8 column groups)
  if (erasures) {
    for (int rows : {8, 1}) {
      int without = bench.lone_latency(rows, false);
      int with = bench.lone_latency(rows, true);
      std::printf("l = %d, N = 255, lone frame: descriptor %d clocks after the last beat without "
                  "trials, %d with, Y = %d\n",
                  rows, without, with, with - without);
      if (with - without != std::max(0, 8 + 6 - rows)) bench.fail("descriptor delay Y");
    }
  }

  // Random profiles, verdicts, flags, gaps and backpressure, trials in use
  // for most frames from here on, and trial jobs of frames after their
  // descriptor
  bench.trial_pct = 60;
  bench.full_rate = false;
  bench.trial_job_pct = 30;
  bench.desc_ready_pct = 70;
  bench.read_pct = 60;
  bench.gap_pct = 20;
  bench.beat_gap_pct = 5;
  auto random_frame = [&]() {
    Shape shape;
    int v = bench.random(0, 19);
    shape.verdict = v < 16 ? kOk : v == 16 ? kShort : v == 17 ? kLong : kProfile;
    shape.length = bench.chance(50) ? bench.random(32, 255) : -1;
    return bench.new_frame(shape);
  };
  if (bench.failure.empty()) bench.run(random_frame, frames, 600L * frames + 10000);

  // Tight back-to-back random frames without backpressure. Short frames come
  // faster than the erasure products of deep ones, so start_ready may drop here.
  bench.desc_ready_pct = 100;
  bench.read_pct = 100;
  bench.gap_pct = 0;
  bench.beat_gap_pct = 0;
  long before = bench.stalls;
  if (bench.failure.empty()) bench.run(random_frame, frames / 3, 600L * frames + 10000);

  // Reset after traffic has drained, then resets at random points in traffic
  // with backpressure. Frames after each reset start in its first clock and
  // must check as before.
  {
    Shape shape;
    shape.length = 255;
    shape.parity = 32;
    shape.flag_mode = kAtLimit;
    shape.erasure_en = 1;
    auto limit_frame = [&]() {
      shape.rows = bench.random(1, kMaxRows);
      return bench.new_frame(shape);
    };
    if (bench.failure.empty()) bench.run(limit_frame, 8, 100000);
    bench.reset_in_traffic();
    if (bench.failure.empty()) bench.run(random_frame, 20, 100000);

    bench.desc_ready_pct = 70;
    bench.read_pct = 60;
    bench.beat_gap_pct = 5;
    for (int turn = 0; turn < 40 && bench.failure.empty(); turn++) {
      bool at_limit = bench.chance(50);
      bench.run_for([&]() { return at_limit ? limit_frame() : random_frame(); },
                    bench.random(1, 1500));
      bench.reset_in_traffic();
      if (bench.failure.empty()) bench.run(random_frame, 4, 100000);
    }
    std::printf("%d resets in traffic\n", bench.resets);
  }

  for (int rows = 1; rows <= kMaxRows; rows++) {
    std::printf("rows %d at full rate: latency up to %d clocks without erasures, %d with\n", rows,
                bench.max_latency[rows][0], bench.max_latency[rows][1]);
  }
  std::printf("frames %d, cycles %ld, writes %ld raw %ld modified %ld erased, "
              "%ld stalls in the tight random run\n",
              bench.frames_done, bench.cycle, bench.writes[kSyn], bench.writes[kMod],
              bench.writes[kErased], bench.stalls - before);
  std::printf("trial lists: %ld taken, %ld with columns, %ld CTX_TRIAL writes\n",
              bench.lists_taken, bench.lists_with_columns, bench.trial_list_writes);
  if (erasures && bench.lists_with_columns == 0) bench.fail("no trial list with columns");
  if (!erasures && bench.lists_taken != 0) bench.fail("trial lists without erasures");
  std::printf("trials %ld, trial rows written %ld, clocks a trial row waited %ld\n",
              bench.trial_jobs_done, bench.trial_rows_written, bench.trial_waits);
  if (erasures && bench.failure.empty() && (bench.trial_jobs_done == 0 || bench.trial_waits == 0)) {
    bench.fail("no trial job, or no trial row that waited");
  }
  bench.top->final();
  if (!bench.failure.empty()) {
    std::printf("TEST syndrome: FAIL %s\n", bench.failure.c_str());
    return 1;
  }
  std::printf("TEST syndrome: PASS\n");
  return 0;
}
