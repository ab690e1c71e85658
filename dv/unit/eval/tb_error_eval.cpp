// =============================================================================
// tb_error_eval.cpp : unit testbench of tk_error_eval
// =============================================================================
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_error_eval.h"
#include "tk_bits.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Layouts, least significant field first
// -----------------------------------------------------------------------------
// Field widths
constexpr int kLenW   = 6;
constexpr int kSlotW  = 4;
constexpr int kSlots  = 1 << kSlotW;
constexpr int kStoreW = 10;
constexpr int kProfW  = 85;
constexpr int kPolyW  = 33 * 8;

// profile_t inside frame_desc_t
constexpr int kProfRows    = 0;
constexpr int kProfLength  = 4;
constexpr int kProfCap     = 12;
constexpr int kProfErasure = 18;
constexpr int kProfPolicy  = 19;
constexpr int kProfDim     = 21;

// trial_cfg_t
constexpr int kTrialCount = 0;
constexpr int kTrialErase = 2;
constexpr int kTrialCap   = kTrialErase + 3 * kLenW;
constexpr int kTrialW     = kTrialCap + 3 * kLenW;

// frame_desc_t inside syn_desc_t
constexpr int kDescSlot      = 0;
constexpr int kDescBase      = kDescSlot + kSlotW;
constexpr int kDescVerdict   = kDescBase + kStoreW;
constexpr int kDescSeq       = kDescVerdict + 3;
constexpr int kDescProfileId = kDescSeq + 16;
constexpr int kDescProf      = kDescProfileId + 4;
// header flag, hdr_fixed and hdr_cause above the profile, left 0 here
constexpr int kDescTrial     = kDescProf + kProfW + 1 + 4 + 4;
constexpr int kDescW         = kDescTrial + kTrialW;

// syn_desc_t
constexpr int kSdFast     = kDescW;
constexpr int kSdOverflow = kSdFast + 1;
constexpr int kSdErased   = kSdOverflow + 1;
constexpr int kSdErasures = kSdErased + 8 * kLenW;
constexpr int kSdTaken    = kSdErasures + 9;
constexpr int kSdW        = kSdTaken + 3 * kLenW;

// eval_job_t
constexpr int kJobLambda = kSdW;
constexpr int kJobLen    = kJobLambda + kPolyW;
constexpr int kJobDecode = kJobLen + kLenW;
constexpr int kJobCause  = kJobDecode + 1;
constexpr int kJobFound  = kJobCause + 4;
constexpr int kJobCols   = kJobFound + kLenW;
constexpr int kJobPass   = kJobCols + 32 * 8;
constexpr int kJobW      = kJobPass + 2;

// verdict_t
constexpr int kFixW         = 72;
constexpr int kVerOutcome   = kSdW;
constexpr int kVerCause     = kVerOutcome + 3;
constexpr int kVerT         = kVerCause + 4;
constexpr int kVerCorrected = kVerT + kLenW;
constexpr int kVerCount     = kVerCorrected + 9;
constexpr int kVerFixes     = kVerCount + kLenW;
constexpr int kVerErasure   = kVerFixes + 32 * kFixW;
constexpr int kVerPass      = kVerErasure + 8 * 32 * 8;
constexpr int kVerW         = kVerPass + 2;

enum Ingress { kIngOk = 0, kIngShort = 1, kIngLong = 2, kIngProfile = 3 };

// Context store regions
enum CtxKind { kCtxSyn = 0, kCtxMod = 1, kCtxErased = 2, kCtxTrial = 3, kCtxKinds = 4 };

using Rows = std::vector<std::vector<uint8_t>>;
using Word = std::array<uint8_t, 32>;

struct Case {
  int id = 0;
  std::string kind;
  tkm::Profile prof;
  int slot = 0;
  std::vector<uint32_t> job;  // eval_job_t
  std::vector<Word> store;    // CTX_SYN rows of the slot
  std::vector<Word> modified; // CTX_MOD rows
  std::vector<Word> erased;   // CTX_ERASED rows
  std::vector<Word> trial;    // CTX_TRIAL words 0 and 1
  std::vector<int> flag_counts;
  int pass = 0;
  tkm::Erasures erasures;
  // Expected verdict
  int outcome = 0;
  int cause = 0;
  int t = 0;
  int corrected = 0;
  bool check_fixes = false;
  std::vector<int> cols;
  Rows values;          // [row][fix]
  Rows erasure_values;  // [row][erased symbol]
  long accept_cycle = -1;
  long first_valid_cycle = -1;
};

struct Options {
  unsigned seed = 1;
  int jobs = 3000;
  long watchdog = 5000;
  bool erasures = true;
};

bool g_erasure_kinds = true;

std::mt19937_64 rng;

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int pct) { return uniform(0, 99) < pct; }
uint8_t any_symbol() { return static_cast<uint8_t>(uniform(0, 255)); }
uint8_t nonzero_symbol() { return static_cast<uint8_t>(uniform(1, 255)); }

std::vector<int> distinct_columns(int count, int length) {
  std::vector<int> all(length);
  for (int c = 0; c < length; c++) all[c] = c;
  std::shuffle(all.begin(), all.end(), rng);
  all.resize(count);
  std::sort(all.rbegin(), all.rend());
  return all;
}

std::vector<uint8_t> locator_of(const std::vector<int>& cols) {
  std::vector<uint8_t> lambda(1, 1);
  for (int c : cols) {
    std::vector<uint8_t> next(lambda.size() + 1, 0);
    for (size_t i = 0; i < lambda.size(); i++) {
      next[i] ^= lambda[i];
      next[i + 1] ^= tkm::gf_mul(lambda[i], tkm::gf_alpha_pow(c));
    }
    lambda = next;
  }
  return lambda;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
tkm::Profile random_profile() {
  for (;;) {
    tkm::Profile p;
    p.rows = uniform(1, 8);
    p.length = uniform(32, 255);
    p.policy = uniform(0, 2);
    int sum = 0;
    int max_dim = 0;
    const bool equal = chance(50);
    const int common = p.length - uniform(1, std::min(32, p.length - 1));
    for (int r = 0; r < p.rows; r++) {
      p.dim[r] = equal ? common : p.length - uniform(1, std::min(32, p.length - 1));
      sum += p.length - p.dim[r];
      max_dim = std::max(max_dim, p.dim[r]);
    }
    p.cap = std::min(sum / (p.rows + 1), p.length - max_dim);
    if (tkm::validate(p) == 0) return p;
  }
}

tkm::Profile budget_profile(int rows) {
  tkm::Profile p;
  p.rows = rows;
  p.length = 255;
  for (int r = 0; r < rows; r++) p.dim[r] = 223;
  p.cap = rows == 1 ? 16 : 28;
  return p;
}

// A frame decoded on pass 0 may still have a trial list, so its taken
// counts are drawn at random and must not matter
void write_sd(Case& c, int verdict, bool fast, bool overflow, int erasure_en = 0,
              const tkm::TrialList* list = nullptr) {
  uint32_t* w = c.job.data();
  const tkm::Profile& p = c.prof;
  tkm::set_bits(w, kDescSlot, kSlotW, c.slot);
  tkm::set_bits(w, kDescBase, kStoreW, uniform(0, (1 << kStoreW) - 1));
  tkm::set_bits(w, kDescVerdict, 2, verdict);
  tkm::set_bits(w, kDescSeq, 16, uniform(0, 0xffff));
  tkm::set_bits(w, kDescProfileId, 4, uniform(0, 15));
  const int prof = kDescProf;
  tkm::set_bits(w, prof + kProfRows, 4, p.rows);
  tkm::set_bits(w, prof + kProfLength, 8, p.length);
  tkm::set_bits(w, prof + kProfCap, 6, p.cap);
  tkm::set_bits(w, prof + kProfErasure, 1, erasure_en);
  tkm::set_bits(w, prof + kProfPolicy, 2, p.policy);
  for (int r = 0; r < tkm::kMaxRows; r++) {
    tkm::set_bits(w, prof + kProfDim + 8 * r, 8, r < p.rows ? p.dim[r] : uniform(0, 255));
  }
  tkm::set_bits(w, kDescTrial + kTrialCount, 2, p.trial.count);
  for (int k = 0; k < tkm::kMaxTrials; k++) {
    tkm::set_bits(w, kDescTrial + kTrialErase + kLenW * k, kLenW, p.trial.erase[k]);
    tkm::set_bits(w, kDescTrial + kTrialCap + kLenW * k, kLenW, p.trial.cap[k]);
  }
  tkm::set_bits(w, kSdFast, 1, fast);
  tkm::set_bits(w, kSdOverflow, 1, overflow);
  c.flag_counts.assign(tkm::kMaxRows, 0);
  for (int r = 0; r < tkm::kMaxRows; r++) {
    int taken = 0;
    if (r < static_cast<int>(c.erasures.cols.size())) {
      taken = std::min(static_cast<int>(c.erasures.cols[r].size()), p.length - p.dim[r]);
    }
    c.flag_counts[r] = taken;
    tkm::set_bits(w, kSdErased + kLenW * r, kLenW, taken);
  }
  tkm::set_bits(w, kSdErasures, 9, c.erasures.count);
  for (int k = 0; k < tkm::kMaxTrials; k++) {
    tkm::set_bits(w, kSdTaken + kLenW * k, kLenW, list ? list->taken[k] : uniform(0, 32));
  }
}

void write_locator(Case& c, const std::vector<uint8_t>& lambda, int len, int cause,
                   const std::vector<int>& cols) {
  uint32_t* w = c.job.data();
  for (int i = 0; i < tkm::kTaps; i++) {
    tkm::set_bits(w, kJobLambda + 8 * i, 8, i < static_cast<int>(lambda.size()) ? lambda[i] : 0);
  }
  tkm::set_bits(w, kJobLen, kLenW, len);
  tkm::set_bits(w, kJobDecode, 1, 1);
  tkm::set_bits(w, kJobCause, 4, cause);
  tkm::set_bits(w, kJobFound, kLenW, cols.size());
  for (int i = 0; i < tkm::kMaxParity; i++) {
    tkm::set_bits(w, kJobCols + 8 * i, 8, i < static_cast<int>(cols.size()) ? cols[i] : 0);
  }
}

// Syndromes of an error pattern into the slot's store rows
Rows fill_store(Case& c, const std::vector<int>& cols, const Rows& vals, bool filler) {
  const tkm::Profile& p = c.prof;
  Rows syn(p.rows);
  c.store.assign(tkm::kMaxRows, Word{});
  for (int r = 0; r < tkm::kMaxRows; r++) {
    for (auto& v : c.store[r]) v = any_symbol();
  }
  for (int r = 0; r < p.rows; r++) {
    std::vector<uint8_t> row(p.length, 0);
    for (size_t j = 0; j < cols.size(); j++) row[cols[j]] = vals[r][j];
    syn[r] = tkm::syndromes(row, p.dim[r]);
    for (int i = 0; i < tkm::kMaxParity; i++) {
      if (i < static_cast<int>(syn[r].size())) {
        c.store[r][i] = syn[r][i];
      } else if (!filler) {
        c.store[r][i] = 0;
      }
    }
  }
  return syn;
}

// Expected verdict of a decode job with the given located columns
void expect_decode(Case& c, const Rows& syn, const std::vector<uint8_t>& lambda, int len,
                   int cause, const std::vector<int>& cols) {
  c.t = len;
  c.outcome = tkm::kOutFailed;
  c.cause = cause;
  if (cause != tkm::kCauseNone) return;
  // The evaluator applies the errata check; these jobs carry no erasures
  for (int r = 0; r < c.prof.rows; r++) {
    if (static_cast<int>(cols.size()) > c.prof.length - c.prof.dim[r]) {
      c.cause = tkm::kCauseErrata;
      return;
    }
  }
  c.cols = cols;
  c.values.assign(c.prof.rows, {});
  int corrected = 0;
  bool zero = false;
  for (int r = 0; r < c.prof.rows; r++) {
    c.values[r] = tkm::error_values(syn[r], c.prof.dim[r], lambda, cols);
  }
  for (size_t i = 0; i < cols.size(); i++) {
    bool all_zero = true;
    for (int r = 0; r < c.prof.rows; r++) {
      if (c.values[r][i]) {
        all_zero = false;
        corrected++;
      }
    }
    zero = zero || all_zero;
  }
  if (zero) {
    c.cause = tkm::kCauseZero;
    return;
  }
  c.outcome = tkm::kOutCorrected;
  c.corrected = corrected;
  c.check_fixes = true;
}

// The root search leaves the errata check to the evaluator, which has the
// erased columns
int search_cause(int cause) { return cause == tkm::kCauseErrata ? tkm::kCauseNone : cause; }

// Context store words of a frame with erasures, and its expected verdict
// from the model's decision
void erasure_store(Case& c, const Rows& syn, bool filler) {
  const tkm::Profile& p = c.prof;
  c.store.assign(tkm::kMaxRows, Word{});
  c.modified.assign(tkm::kMaxRows, Word{});
  c.erased.assign(tkm::kMaxRows, Word{});
  for (int r = 0; r < tkm::kMaxRows; r++) {
    for (auto& v : c.store[r]) v = filler ? any_symbol() : 0;
    if (r >= p.rows) continue;
    for (size_t i = 0; i < syn[r].size(); i++) c.store[r][i] = syn[r][i];
    const std::vector<uint8_t> mod = tkm::modified_syndromes(syn[r], c.erasures.cols[r]);
    for (size_t i = 0; i < mod.size(); i++) c.modified[r][i] = mod[i];
    for (size_t i = 0; i < c.erasures.cols[r].size() && i < 32; i++) {
      c.erased[r][i] = static_cast<uint8_t>(c.erasures.cols[r][i]);
    }
  }
}

void expect_erasure_decode(Case& c, const Rows& syn) {
  const tkm::Profile& p = c.prof;
  const tkm::Decision dec = tkm::decide(p, syn, c.erasures);
  std::vector<int> located;
  const int cause = tkm::check_locator(p, dec.synth, &located, &dec.erased);
  std::vector<int> found;
  if (cause == tkm::kCauseNone || cause == tkm::kCauseErrata) found = located;
  write_locator(c, dec.synth.lambda, dec.synth.L, search_cause(cause), found);
  c.t = dec.t;
  c.outcome = dec.outcome;
  c.cause = dec.cause;
  if (dec.outcome != tkm::kOutCorrected) return;
  c.corrected = dec.corrected;
  c.cols = dec.located;
  c.values = dec.values;
  c.erasure_values = dec.erasure_values;
  c.check_fixes = true;
}

// Errors at shared columns and flagged symbols in every row. "erasure" keeps
// 2t + e_r within every row's redundancy, "erasure_only" has no errors, and
// "consistent" is the design review frame: l = 2, N-K = 4, row 0 erases
// c, e, f and has an unflagged error at d, row 1 has one error at c.
void make_erasure_case(Case& c) {
  tkm::Profile& p = c.prof;
  p.erasure_en = 1;
  Rows rows;
  std::vector<std::vector<int>> flagged;
  if (c.kind == "consistent") {
    p.rows = 2;
    p.length = uniform(32, 255);
    p.dim[0] = p.dim[1] = p.length - 4;
    p.cap = 2;
    const std::vector<int> cols = distinct_columns(4, p.length);
    std::vector<int> pick = cols;
    std::shuffle(pick.begin(), pick.end(), rng);
    const int col_c = pick[0], col_d = pick[1], col_e = pick[2], col_f = pick[3];
    rows.assign(2, std::vector<uint8_t>(p.length, 0));
    rows[0][col_c] = nonzero_symbol();
    rows[0][col_e] = any_symbol();
    rows[0][col_d] = nonzero_symbol();
    rows[1][col_c] = nonzero_symbol();
    std::vector<int> erased = {col_c, col_e, col_f};
    std::sort(erased.rbegin(), erased.rend());
    flagged = {erased, {}};
  } else if (c.kind == "erasure_zero") {
    // An extra located column that carries no error where it is not erased,
    // and is erased in every row in a third of the cases
    int min_parity = 32;
    for (int r = 0; r < p.rows; r++) min_parity = std::min(min_parity, p.length - p.dim[r]);
    const int t = uniform(0, std::max(0, std::min(p.cap, min_parity / 2) - 1));
    const std::vector<int> cols = distinct_columns(t + 1, p.length);
    const int extra = cols[uniform(0, t)];
    const bool everywhere = chance(33);
    rows.assign(p.rows, std::vector<uint8_t>(p.length, 0));
    flagged.assign(p.rows, {});
    for (int r = 0; r < p.rows; r++) {
      for (int col : cols) rows[r][col] = col == extra ? 0 : nonzero_symbol();
      const int room = p.length - p.dim[r] - 2 * (t + 1);
      std::vector<int> erased = distinct_columns(room > 0 ? uniform(0, room) : 0, p.length);
      erased.erase(std::remove(erased.begin(), erased.end(), extra), erased.end());
      if (everywhere || chance(40)) erased.push_back(extra);
      std::sort(erased.rbegin(), erased.rend());
      for (int col : erased) rows[r][col] ^= any_symbol();
      flagged[r] = erased;
    }
    Rows flags(p.rows, std::vector<uint8_t>(p.length, 0));
    for (int r = 0; r < p.rows; r++) {
      for (int col : flagged[r]) flags[r][col] = 1;
    }
    c.erasures = tkm::capture_erasures(p, flags);
    write_sd(c, kIngOk, false, false, 1);
    Rows syn(p.rows);
    for (int r = 0; r < p.rows; r++) syn[r] = tkm::syndromes(rows[r], p.dim[r]);
    erasure_store(c, syn, chance(50));

    tkm::Decision dec;
    dec.synth.lambda = locator_of(cols);
    dec.synth.L = t + 1;
    dec.t = t + 1;
    dec.located = cols;
    dec.erased = c.erasures.cols;
    tkm::evaluate(p, syn, &dec);
    write_locator(c, dec.synth.lambda, dec.synth.L, tkm::kCauseNone, cols);
    c.t = dec.t;
    c.outcome = dec.outcome;
    c.cause = dec.cause;
    if (dec.outcome == tkm::kOutCorrected) {
      c.corrected = dec.corrected;
      c.cols = dec.located;
      c.values = dec.values;
      c.erasure_values = dec.erasure_values;
      c.check_fixes = true;
    }
    return;
  } else {
    const bool only = c.kind == "erasure_only";
    const bool budget = c.kind == "budget8e";
    int min_parity = 32;
    for (int r = 0; r < p.rows; r++) min_parity = std::min(min_parity, p.length - p.dim[r]);
    const int t = only ? 0 : budget ? 8 : uniform(0, std::min(p.cap, min_parity / 2));
    const std::vector<int> cols = distinct_columns(t, p.length);
    rows.assign(p.rows, std::vector<uint8_t>(p.length, 0));
    flagged.assign(p.rows, {});
    for (int r = 0; r < p.rows; r++) {
      const bool hit = budget || chance(70);
      for (int col : cols) rows[r][col] = hit ? nonzero_symbol() : 0;
      const int room = p.length - p.dim[r] - 2 * t;
      const int e = budget ? room : room > 0 ? uniform(0, room) : 0;
      if (budget) {
        // Erasures off the error columns, so every row has 24 errata values
        std::vector<int> free_cols;
        for (int col = 0; col < p.length; col++) {
          if (std::find(cols.begin(), cols.end(), col) == cols.end()) free_cols.push_back(col);
        }
        std::shuffle(free_cols.begin(), free_cols.end(), rng);
        free_cols.resize(e);
        std::sort(free_cols.rbegin(), free_cols.rend());
        flagged[r] = free_cols;
      } else {
        flagged[r] = distinct_columns(e, p.length);
      }
      for (int col : flagged[r]) rows[r][col] = budget || chance(80) ? any_symbol() : 0;
    }

    // A frame without errata is clean and bypasses the decode, so draw again
    bool any = false;
    for (const auto& row : rows) {
      for (uint8_t v : row) any = any || v;
    }
    if (!any) {
      make_erasure_case(c);
      return;
    }
  }

  // Flags as the syndrome unit counts them
  Rows flags(p.rows, std::vector<uint8_t>(p.length, 0));
  for (int r = 0; r < p.rows; r++) {
    for (int col : flagged[r]) flags[r][col] = 1;
  }
  c.erasures = tkm::capture_erasures(p, flags);
  write_sd(c, kIngOk, false, false, 1);

  Rows syn(p.rows);
  for (int r = 0; r < p.rows; r++) syn[r] = tkm::syndromes(rows[r], p.dim[r]);
  erasure_store(c, syn, chance(50));
  expect_erasure_decode(c, syn);
}

// -----------------------------------------------------------------------------
// Frames whose last pass is a trial
// -----------------------------------------------------------------------------
// CTX_TRIAL words of a list: word 0 holds col[i] in bits 8i+7:8i, word 1
// level[i] in bits 2i+1:2i and taken[j] in bits 6j+69:6j+64
std::vector<Word> trial_words(const tkm::TrialList& list) {
  std::vector<Word> words(2, Word{});
  std::array<uint32_t, 8> high{};
  for (size_t i = 0; i < list.cols.size() && i < 32; i++) {
    words[0][i] = static_cast<uint8_t>(list.cols[i]);
    tkm::set_bits(high.data(), 2 * static_cast<int>(i), 2, list.level[i]);
  }
  for (int j = 0; j < tkm::kMaxTrials; j++) {
    tkm::set_bits(high.data(), 64 + kLenW * j, kLenW, list.taken[j]);
  }
  for (int i = 0; i < 32; i++) {
    words[1][i] = static_cast<uint8_t>(tkm::get_bits(high.data(), 8 * i, 8));
  }
  return words;
}

// A profile of l rows with a trial word that keeps the commit rules
tkm::Profile trial_profile(int rows, bool hetero) {
  for (;;) {
    tkm::Profile p;
    p.rows = rows;
    p.length = uniform(40, 255);
    p.policy = uniform(0, 2);
    p.erasure_en = 1;
    const int common = uniform(2, 32);
    int sum = 0;
    int min_parity = 32;
    int max_dim = 0;
    for (int r = 0; r < rows; r++) {
      const int parity = hetero ? uniform(2, 32) : common;
      p.dim[r] = p.length - parity;
      sum += parity;
      min_parity = std::min(min_parity, parity);
      max_dim = std::max(max_dim, p.dim[r]);
    }
    p.cap = std::min(sum / (rows + 1), p.length - max_dim);
    p.trial.count = std::min(uniform(1, 3), min_parity);
    int erase = 0;
    for (int k = 0; k < p.trial.count; k++) {
      const int room = min_parity - erase - (p.trial.count - 1 - k);
      erase += uniform(1, std::max(1, std::min(room, 12)));
      p.trial.erase[k] = erase;
    }
    for (int k = 0; k < p.trial.count; k++) {
      p.trial.cap[k] = uniform(std::max(0, tkm::trial_t_max(p, k + 1) - 2),
                               std::max(0, tkm::trial_t_max(p, k + 1)));
    }
    if (tkm::validate(p) == 0) return p;
  }
}

// Job and expected verdict of trial k of the frame. A nonempty zero_located
// replaces the model's locator by the one of these columns, which include a
// trial column.
bool finish_trial_case(Case& c, const Rows& rows, const tkm::TrialList& list, int k,
                       const std::vector<int>& zero_located) {
  const tkm::Profile& p = c.prof;
  Rows syn(p.rows);
  for (int r = 0; r < p.rows; r++) syn[r] = tkm::syndromes(rows[r], p.dim[r]);
  bool any = false;
  for (const auto& row : syn) {
    for (uint8_t v : row) any = any || v;
  }
  if (!any) return false;

  tkm::Decision dec;
  if (zero_located.empty()) {
    dec = tkm::decide_trial(p, syn, c.erasures, list, k);
  } else {
    tkm::Profile applied = p;
    applied.cap = tkm::trial_frame_radius(p, k, c.erasures);
    dec.trial = k;
    dec.trial_cols = tkm::trial_columns(list, k);
    dec.erased.assign(p.rows, {});
    for (int r = 0; r < p.rows; r++) {
      dec.erased[r] = c.erasures.cols[r];
      dec.erased[r].insert(dec.erased[r].end(), dec.trial_cols.begin(), dec.trial_cols.end());
    }
    dec.synth.lambda = locator_of(zero_located);
    dec.synth.L = static_cast<int>(zero_located.size());
    dec.t = dec.synth.L;
    dec.cause = tkm::check_locator(applied, dec.synth, &dec.located, &dec.erased);
    if (dec.cause != tkm::kCauseNone && dec.cause != tkm::kCauseErrata) return false;
    if (dec.cause == tkm::kCauseNone) {
      tkm::evaluate(applied, syn, &dec);
    } else {
      dec.outcome = tkm::kOutFailed;
    }
    if (dec.outcome == tkm::kOutCorrected) return false;
  }

  write_sd(c, kIngOk, false, false, 1, &list);
  const bool evaluated = dec.cause == tkm::kCauseNone || dec.cause == tkm::kCauseErrata ||
                         dec.cause == tkm::kCauseConsistent || dec.cause == tkm::kCauseZero;
  const std::vector<int> found = evaluated ? dec.located : std::vector<int>{};
  write_locator(c, dec.synth.lambda, dec.synth.L, evaluated ? tkm::kCauseNone : dec.cause, found);
  tkm::set_bits(c.job.data(), kJobPass, 2, k);
  c.pass = k;

  // Rows without flags keep a stale CTX_ERASED word of an earlier frame
  const bool filler = chance(50);
  c.store.assign(tkm::kMaxRows, Word{});
  c.modified.assign(tkm::kMaxRows, Word{});
  c.erased.assign(tkm::kMaxRows, Word{});
  for (int r = 0; r < tkm::kMaxRows; r++) {
    for (auto& v : c.store[r]) v = filler ? any_symbol() : 0;
    for (auto& v : c.modified[r]) v = any_symbol();
    for (auto& v : c.erased[r]) v = static_cast<uint8_t>(uniform(0, 254));
    if (r >= p.rows) continue;
    for (size_t i = 0; i < syn[r].size(); i++) c.store[r][i] = syn[r][i];
    if (c.flag_counts[r] == 0) continue;
    c.erased[r] = Word{};
    for (int i = 0; i < c.flag_counts[r]; i++) {
      c.erased[r][i] = static_cast<uint8_t>(c.erasures.cols[r][i]);
    }
  }
  c.trial = trial_words(list);

  c.t = dec.t;
  c.outcome = dec.outcome;
  c.cause = dec.cause;
  if (dec.outcome != tkm::kOutCorrected) return true;
  c.corrected = dec.corrected;
  c.cols = dec.columns;
  c.values = dec.fixes;
  c.erasure_values = dec.erasure_values;
  for (int r = 0; r < p.rows; r++) c.erasure_values[r].resize(c.flag_counts[r]);
  c.check_fixes = true;
  return true;
}

// Kinds: "trial" at random, "trial_only" with errors in the trial columns
// alone, "trial_flags" with flags in some rows, "trial_located" with located
// columns beside the trial columns, "trial_zero" with a located column that
// is also a trial column, "trial_full" with f_r + e_k = N - K_r in one row,
// "trial_hetero" with K_r drawn per row, "trial_l1" and "trial_l8" at those
// depths, and "budget8t" at l = 8, e_3 = 24 and L = 7.
void make_trial_case(Case& c) {
  const std::string& kind = c.kind;
  const bool budget = kind == "budget8t";
  for (int attempt = 0;; attempt++) {
    const int rows = budget || kind == "trial_l8" ? 8
                     : kind == "trial_l1"         ? 1
                                                  : uniform(1, 8);
    tkm::Profile p;
    if (budget) {
      p = budget_profile(8);
      p.erasure_en = 1;
      p.trial.count = 3;
      p.trial.erase[0] = 8;
      p.trial.erase[1] = 16;
      p.trial.erase[2] = 24;
      for (int k = 0; k < 3; k++) p.trial.cap[k] = tkm::trial_t_max(p, k + 1);
    } else {
      p = trial_profile(rows, kind == "trial_hetero" || (kind == "trial" && chance(50)));
    }
    c.prof = p;
    const int k = budget ? 3 : uniform(1, p.trial.count);
    const int erase = p.trial.erase[k - 1];

    // Flags
    const bool flags_on = kind == "trial_flags" || kind == "trial_full" ||
                          ((kind == "trial" || kind == "trial_zero" || kind == "trial_hetero" ||
                            kind == "trial_l1" || kind == "trial_l8") &&
                           chance(50));
    std::vector<std::vector<int>> flagged(p.rows);
    const int full_row = kind == "trial_full" ? uniform(0, p.rows - 1) : -1;
    for (int r = 0; r < p.rows; r++) {
      const int room = p.length - p.dim[r] - erase;
      int f = 0;
      if (r == full_row) {
        f = room;
      } else if (flags_on && chance(60)) {
        f = uniform(0, std::min(room, 6));
      }
      flagged[r] = distinct_columns(f, p.length);
    }
    Rows flags(p.rows, std::vector<uint8_t>(p.length, 0));
    std::vector<bool> candidate(p.length, true);
    for (int r = 0; r < p.rows; r++) {
      for (int col : flagged[r]) {
        flags[r][col] = 1;
        candidate[col] = false;
      }
    }
    c.erasures = tkm::capture_erasures(p, flags);

    // Reliabilities: the error columns of the budget frame rank lowest
    Rows rel(p.rows, std::vector<uint8_t>(p.length, 0));
    std::vector<int> low;
    if (budget) low = distinct_columns(24, p.length);
    for (int r = 0; r < p.rows; r++) {
      for (int col = 0; col < p.length; col++) {
        rel[r][col] = budget ? (std::find(low.begin(), low.end(), col) != low.end() ? 0 : 7)
                             : static_cast<uint8_t>(uniform(0, 7));
      }
    }
    const tkm::TrialList list = tkm::select_trials(rel, candidate, p.rows, p.length, p.trial);
    if (!tkm::trial_fits(p, c.erasures, list, k)) continue;
    const std::vector<int> trial_cols = tkm::trial_columns(list, k);

    // Located columns off the trial columns
    const int radius = tkm::trial_frame_radius(p, k, c.erasures);
    int located = 0;
    if (budget) {
      located = 7;
    } else if (kind == "trial_zero") {
      located = uniform(0, std::max(0, radius - 1));
    } else if (kind == "trial_located") {
      located = uniform(std::min(1, radius), std::max(1, radius));
    } else if (kind != "trial_only" && kind != "trial_full") {
      located = uniform(0, radius + (chance(20) ? 2 : 0));
    }
    std::vector<int> others;
    for (int col = 0; col < p.length; col++) {
      if (std::find(trial_cols.begin(), trial_cols.end(), col) == trial_cols.end()) {
        others.push_back(col);
      }
    }
    std::shuffle(others.begin(), others.end(), rng);
    others.resize(std::min<size_t>(others.size(), located));
    std::sort(others.rbegin(), others.rend());

    Rows data(p.rows, std::vector<uint8_t>(p.length, 0));
    for (int r = 0; r < p.rows; r++) {
      for (int col : trial_cols) data[r][col] = chance(80) || budget ? nonzero_symbol() : 0;
      for (int col : flagged[r]) data[r][col] = chance(80) ? any_symbol() : 0;
      for (int col : others) data[r][col] = budget || chance(70) ? nonzero_symbol() : 0;
    }
    for (int col : others) {
      bool any = false;
      for (int r = 0; r < p.rows; r++) any = any || data[r][col];
      if (!any) data[uniform(0, p.rows - 1)][col] = nonzero_symbol();
    }

    // The located set takes one trial column in place of an error column
    std::vector<int> zero_located;
    if (kind == "trial_zero") {
      if (trial_cols.empty()) continue;
      zero_located = others;
      zero_located.push_back(trial_cols[uniform(0, static_cast<int>(trial_cols.size()) - 1)]);
      std::sort(zero_located.rbegin(), zero_located.rend());
    }
    if (!finish_trial_case(c, data, list, k, zero_located)) continue;
    if (budget && (c.outcome != tkm::kOutCorrected || c.t != 7) && attempt < 50) continue;
    return;
  }
}

Case make_case(int id, int slot, const std::string& forced = "") {
  Case c;
  c.id = id;
  c.slot = slot;
  c.job.assign((kJobW + 31) / 32, 0);
  static const std::vector<std::string> kTrialKinds = {
      "trial",       "trial_only",   "trial_flags", "trial_located", "trial_zero",
      "trial_full",  "trial_hetero", "trial_l1",    "trial_l8"};
  const int pick = uniform(0, 99);
  std::string kind = forced;
  if (kind.empty() && g_erasure_kinds && chance(20)) {
    kind = kTrialKinds[uniform(0, static_cast<int>(kTrialKinds.size()) - 1)];
  }
  if (kind.empty()) {
    // Without erasure jobs their share goes to plain decode jobs
    kind = pick < 38 || (!g_erasure_kinds && pick < 56) ? "decode"
           : pick < 50 ? "erasure"
           : pick < 53 ? "erasure_only"
           : pick < 55 ? "consistent"
           : pick < 56 ? "erasure_zero"
           : pick < 63 ? "zero"
           : pick < 70 ? "cause"
           : pick < 78 ? "fast"
           : pick < 84 ? "overflow"
           : pick < 89 ? "short"
           : pick < 94 ? "long"
                       : "profile";
  }
  c.kind = kind;
  if (kind.rfind("trial", 0) == 0 || kind == "budget8t") {
    make_trial_case(c);
    return c;
  }
  c.prof = kind == "budget8" || kind == "budget8e" ? budget_profile(8)
           : kind == "budget1"                     ? budget_profile(1)
                                                                    : random_profile();
  const tkm::Profile& p = c.prof;
  c.erasures.cols.assign(p.rows, {});

  if (kind == "erasure" || kind == "erasure_only" || kind == "consistent" ||
      kind == "erasure_zero" || kind == "budget8e") {
    make_erasure_case(c);
    return c;
  }

  if (kind == "overflow") {
    // Flags past N-K in one row, ERASURES counts at most N-K per row
    c.prof.erasure_en = 1;
    const int r = uniform(0, p.rows - 1);
    c.erasures.cols[r] = distinct_columns(p.length - p.dim[r] + 1, p.length);
    c.erasures.overflow = true;
    for (int q = 0; q < p.rows; q++) {
      if (q != r) c.erasures.cols[q] = distinct_columns(uniform(0, p.length - p.dim[q]), p.length);
      c.erasures.count += std::min(static_cast<int>(c.erasures.cols[q].size()),
                                   p.length - p.dim[q]);
    }
  }

  if (kind == "fast" || kind == "overflow" || kind == "short" || kind == "long" ||
      kind == "profile") {
    const int verdict = kind == "short" ? kIngShort : kind == "long" ? kIngLong
                        : kind == "profile"                          ? kIngProfile
                                                                     : kIngOk;
    write_sd(c, verdict, kind == "fast", kind == "overflow", c.prof.erasure_en);
    c.store.assign(tkm::kMaxRows, Word{});
    c.modified.assign(tkm::kMaxRows, Word{});
    c.erased.assign(tkm::kMaxRows, Word{});
    c.outcome = kind == "fast"       ? tkm::kOutClean
                : kind == "overflow" ? tkm::kOutFailed
                : kind == "short"    ? tkm::kOutShort
                : kind == "long"     ? tkm::kOutLong
                                     : tkm::kOutProfile;
    c.cause = kind == "overflow" ? tkm::kCauseOverflow : tkm::kCauseNone;
    return c;
  }

  write_sd(c, kIngOk, false, false);
  const bool filler = chance(50);
  int t;
  if (kind == "budget8") {
    t = 32;
  } else if (kind == "budget1") {
    t = 16;
  } else {
    t = uniform(1, std::min(p.length, kind == "decode" ? p.cap + 3 : std::max(1, p.cap - 1)));
  }
  std::vector<int> cols = distinct_columns(t, p.length);

  // Error values; some rows or entries zero
  Rows vals(p.rows, std::vector<uint8_t>(t, 0));
  for (int r = 0; r < p.rows; r++) {
    const int mode = kind.rfind("budget", 0) == 0 ? 0 : uniform(0, 5);
    for (int j = 0; j < t; j++) {
      vals[r][j] = mode == 1 ? 0 : (mode == 2 && chance(40)) ? 0 : nonzero_symbol();
    }
  }
  // Every column needs a nonzero value in some row for a clean decode case
  for (int j = 0; j < t; j++) {
    bool any = false;
    for (int r = 0; r < p.rows; r++) any = any || vals[r][j];
    if (!any) vals[uniform(0, p.rows - 1)][j] = nonzero_symbol();
  }
  Rows syn = fill_store(c, cols, vals, filler);
  c.modified = c.store;
  c.erased.assign(tkm::kMaxRows, Word{});

  if (kind == "decode") {
    // As the root search forms it
    tkm::SynthResult synth = tkm::synthesize(syn);
    std::vector<int> located;
    const int cause = tkm::check_locator(p, synth, &located);
    std::vector<int> found;
    if (cause == tkm::kCauseNone || cause == tkm::kCauseErrata) found = located;
    write_locator(c, synth.lambda, synth.L, search_cause(cause), found);
    expect_decode(c, syn, synth.lambda, synth.L, search_cause(cause), found);
  } else if (kind == "zero") {
    // One located column carries no error in any row
    int extra;
    do {
      extra = uniform(0, p.length - 1);
    } while (std::find(cols.begin(), cols.end(), extra) != cols.end());
    std::vector<int> located = cols;
    located.push_back(extra);
    std::sort(located.rbegin(), located.rend());
    std::vector<uint8_t> lambda = locator_of(located);
    const int len = static_cast<int>(located.size());
    write_locator(c, lambda, len, tkm::kCauseNone, located);
    expect_decode(c, syn, lambda, len, tkm::kCauseNone, located);
  } else if (kind == "cause") {
    std::vector<uint8_t> lambda = locator_of(cols);
    const int cause = uniform(tkm::kCauseCapacity, tkm::kCauseErrata);
    const int len = cause == tkm::kCauseCapacity ? tkm::kCapacityLen : t;
    write_locator(c, lambda, len, cause, cause >= tkm::kCauseRoots ? cols : std::vector<int>{});
    expect_decode(c, syn, lambda, len, cause, cols);
  } else {
    // Budget cases take the true locator as it stands
    std::vector<uint8_t> lambda = locator_of(cols);
    write_locator(c, lambda, t, tkm::kCauseNone, cols);
    expect_decode(c, syn, lambda, t, tkm::kCauseNone, cols);
  }
  return c;
}

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
struct Response {
  long due;
  Word word;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, const Options& opt)
      : opt_(opt), dut_(new Vtk_error_eval(ctx, "dut")) {}
  ~Bench() { dut_->final(); }
  void reset();
  // Runs the cases; quiet mode has no stalls and one-clock responses
  void run(std::deque<Case> cases, bool quiet, bool one_at_a_time);
  int errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }
  long cycles() const { return cycle_; }
  std::map<std::string, long> worst_latency;
  std::map<std::string, std::vector<long>> verdict_cycles;
  std::map<std::string, int> checked;
  std::array<long, kCtxKinds> region_reads{};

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
  void check_verdict(const Case& c, const uint32_t* v);

  Options opt_;
  std::unique_ptr<Vtk_error_eval> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  std::string first_error_;
};

void Bench::reset() {
  // The field offsets above must span the ports exactly
  if (static_cast<int>(sizeof(dut_->eval_i) / sizeof(uint32_t)) != (kJobW + 31) / 32 ||
      static_cast<int>(sizeof(dut_->verdict_o) / sizeof(uint32_t)) != (kVerW + 31) / 32) {
    error("eval_job_t or verdict_t layout differs from the bench");
  }
  dut_->clk_i = 0;
  dut_->rst_ni = 0;
  dut_->eval_valid_i = 0;
  dut_->ctx_req_ready_i = 0;
  dut_->ctx_rsp_valid_i = 0;
  dut_->verdict_ready_i = 0;
  dut_->eval();
  for (int i = 0; i < 4; i++) tick();
  dut_->rst_ni = 1;
  dut_->eval();
  for (int i = 0; i < 2; i++) tick();
}

void Bench::check_verdict(const Case& c, const uint32_t* v) {
  const std::string tag = "case " + std::to_string(c.id) + " " + c.kind + " (l " +
                          std::to_string(c.prof.rows) + ", N " + std::to_string(c.prof.length) +
                          ", t " + std::to_string(c.cols.size()) + ", erasures " +
                          std::to_string(c.erasures.count) + ")";
  for (int b = 0; b < kSdW; b++) {
    if (tkm::get_bits(v, b, 1) != tkm::get_bits(c.job.data(), b, 1)) {
      error(tag + ": descriptor differs at bit " + std::to_string(b));
      break;
    }
  }
  const int outcome = static_cast<int>(tkm::get_bits(v, kVerOutcome, 3));
  const int cause = static_cast<int>(tkm::get_bits(v, kVerCause, 4));
  const int t = static_cast<int>(tkm::get_bits(v, kVerT, kLenW));
  const int corrected = static_cast<int>(tkm::get_bits(v, kVerCorrected, 9));
  const int count = static_cast<int>(tkm::get_bits(v, kVerCount, kLenW));
  auto field = [&](const char* name, int seen, int want) {
    if (seen != want) {
      error(tag + ": " + name + " " + std::to_string(seen) + " want " + std::to_string(want));
    }
  };
  field("outcome", outcome, c.outcome);
  field("cause", cause, c.cause);
  field("t", t, c.t);
  field("corrected", corrected, c.corrected);
  field("pass", static_cast<int>(tkm::get_bits(v, kVerPass, 2)), c.pass);
  const bool bypass = c.kind == "fast" || c.kind == "overflow" || c.kind == "short" ||
                      c.kind == "long" || c.kind == "profile";
  if (bypass) field("count", count, 0);
  if (!c.check_fixes) return;

  // Trial columns take no erasure values, so every entry past a row's
  // flags stays 0
  for (int r = 0; r < tkm::kMaxRows; r++) {
    const size_t own = r < static_cast<int>(c.erasure_values.size()) ? c.erasure_values[r].size() : 0;
    for (size_t k = 0; k < tkm::kMaxParity; k++) {
      const int value =
          static_cast<int>(tkm::get_bits(v, kVerErasure + 8 * (tkm::kMaxParity * r + k), 8));
      const int want = k < own ? c.erasure_values[r][k] : 0;
      if (value != want) {
        error(tag + ": erasure value " + std::to_string(k) + " (column " +
              std::to_string(k < own ? c.erasures.cols[r][k] : -1) + ") row " +
              std::to_string(r) + " value " + std::to_string(value) + " want " +
              std::to_string(want));
        return;
      }
    }
  }
  field("count", count, static_cast<int>(c.cols.size()));
  for (int i = 0; i < tkm::kMaxParity; i++) {
    const int base = kVerFixes + kFixW * i;
    const bool used = i < static_cast<int>(c.cols.size());
    const int col = static_cast<int>(tkm::get_bits(v, base, 8));
    if (col != (used ? c.cols[i] : 0)) {
      error(tag + ": fix " + std::to_string(i) + " column " + std::to_string(col) + " want " +
            std::to_string(used ? c.cols[i] : 0));
      return;
    }
    for (int r = 0; r < tkm::kMaxRows; r++) {
      const int value = static_cast<int>(tkm::get_bits(v, base + 8 + 8 * r, 8));
      const int want = used && r < c.prof.rows ? c.values[r][i] : 0;
      if (value != want) {
        error(tag + ": fix " + std::to_string(i) + " (column " + std::to_string(col) + ") row " +
              std::to_string(r) + " value " + std::to_string(value) + " want " +
              std::to_string(want));
        return;
      }
    }
  }
}

void Bench::run(std::deque<Case> cases, bool quiet, bool one_at_a_time) {
  std::map<int, Case> in_flight;
  std::vector<std::array<std::array<Word, tkm::kMaxRows>, kCtxKinds>> store(kSlots);
  std::deque<Response> responses;
  long last_due = -1;
  bool offering = false;
  int stall = 0;
  bool held = false;
  std::vector<uint32_t> held_words;
  long last_progress = cycle_;
  std::deque<int> order;
  const size_t total = cases.size();
  size_t done = 0;
  const int verdict_words = static_cast<int>(sizeof(dut_->verdict_o) / sizeof(uint32_t));

  while (done < total) {
    // Offer the next job once its slot is free
    if (!offering && !cases.empty() && !in_flight.count(cases.front().slot) &&
        (!one_at_a_time || in_flight.empty()) && (quiet || !chance(30))) {
      offering = true;
      const Case& c = cases.front();
      for (int r = 0; r < tkm::kMaxRows; r++) {
        store[c.slot][kCtxSyn][r] = c.store[r];
        store[c.slot][kCtxMod][r] = c.modified[r];
        store[c.slot][kCtxErased][r] = c.erased[r];
        for (auto& v : store[c.slot][kCtxTrial][r]) v = any_symbol();
        if (r < static_cast<int>(c.trial.size())) store[c.slot][kCtxTrial][r] = c.trial[r];
      }
      std::copy(c.job.begin(), c.job.end(), dut_->eval_i.data());
    }
    dut_->eval_valid_i = offering;

    // Context store responses
    dut_->ctx_rsp_valid_i = 0;
    if (!responses.empty() && responses.front().due == cycle_) {
      dut_->ctx_rsp_valid_i = 1;
      for (int i = 0; i < 32; i++) {
        tkm::set_bits(dut_->ctx_rsp_word_i.data(), 8 * i, 8, responses.front().word[i]);
      }
      responses.pop_front();
    } else {
      for (int i = 0; i < 32; i++) tkm::set_bits(dut_->ctx_rsp_word_i.data(), 8 * i, 8, any_symbol());
    }
    dut_->ctx_req_ready_i = quiet || !chance(25);

    if (quiet) {
      dut_->verdict_ready_i = 1;
    } else if (stall > 0) {
      stall--;
      dut_->verdict_ready_i = 0;
    } else if (chance(1)) {
      stall = uniform(20, 150);
      dut_->verdict_ready_i = 0;
    } else {
      dut_->verdict_ready_i = chance(70);
    }
    dut_->eval();

    // Sample before the edge
    const bool job_fire = dut_->eval_valid_i && dut_->eval_ready_o;
    const bool req_fire = dut_->ctx_req_valid_o && dut_->ctx_req_ready_i;
    const bool verdict_valid = dut_->verdict_valid_o;
    const bool verdict_fire = verdict_valid && dut_->verdict_ready_i;
    const uint32_t* v = dut_->verdict_o.data();

    if (held) {
      if (!verdict_valid) {
        error("verdict_valid dropped before the transfer");
      } else if (!std::equal(held_words.begin(), held_words.end(), v)) {
        error("verdict payload changed before the transfer");
      }
    }
    held = false;
    if (verdict_valid) {
      const int slot = static_cast<int>(tkm::get_bits(v, kDescSlot, kSlotW));
      auto it = in_flight.find(slot);
      if (it == in_flight.end()) {
        error("verdict for slot " + std::to_string(slot) + " without a job");
        break;
      }
      if (it->second.first_valid_cycle < 0) it->second.first_valid_cycle = cycle_;
      held = !verdict_fire;
      held_words.assign(v, v + verdict_words);
      if (verdict_fire) {
        if (order.front() != slot) error("verdict out of job order");
        order.erase(std::find(order.begin(), order.end(), slot));
        check_verdict(it->second, v);
        checked[it->second.kind + " outcome " + std::to_string(it->second.outcome) + " cause " +
                std::to_string(it->second.cause)]++;
        const long latency = it->second.first_valid_cycle - it->second.accept_cycle;
        long& worst = worst_latency[it->second.kind + (quiet ? " quiet" : "")];
        worst = std::max(worst, latency);
        if (quiet) verdict_cycles[it->second.kind].push_back(cycle_);
        in_flight.erase(it);
        done++;
        last_progress = cycle_;
      }
    }
    if (req_fire) {
      const int slot = dut_->ctx_req_slot_o;
      const int row = dut_->ctx_req_row_o;
      const int region = dut_->ctx_req_kind_o;
      const Case* owner = nullptr;
      if (in_flight.count(slot)) {
        owner = &in_flight[slot];
      } else if (job_fire && cases.front().slot == slot) {
        owner = &cases.front();
      } else {
        error("context request for slot " + std::to_string(slot) + " without a job");
      }
      // A trial sets the modified flag of every row, so the CTX_ERASED word
      // of a row without flags may be stale and must not be read
      if (owner && region == kCtxErased &&
          (row >= static_cast<int>(owner->flag_counts.size()) || owner->flag_counts[row] == 0)) {
        error("case " + std::to_string(owner->id) + ": CTX_ERASED read of row " +
              std::to_string(row) + " without flags");
      }
      if (owner && region == kCtxTrial && (owner->pass == 0 || row > 1)) {
        error("case " + std::to_string(owner->id) + ": CTX_TRIAL read of word " +
              std::to_string(row) + " in pass " + std::to_string(owner->pass));
      }
      const long due = std::max(cycle_ + (quiet ? 1 : uniform(1, 3)), last_due + 1);
      last_due = due;
      if (region >= kCtxKinds) {
        error("context request for region " + std::to_string(region));
      } else {
        responses.push_back({due, store[slot][region][row]});
        region_reads[region]++;
      }
    }
    if (job_fire) {
      Case c = cases.front();
      cases.pop_front();
      c.accept_cycle = cycle_;
      order.push_back(c.slot);
      in_flight[c.slot] = c;
      offering = false;
      last_progress = cycle_;
    }

    tick();
    if (cycle_ - last_progress > opt_.watchdog) {
      error("watchdog: no progress for " + std::to_string(opt_.watchdog) + " clocks with " +
            std::to_string(in_flight.size()) + " jobs in flight");
      break;
    }
    if (errors_ >= 10) break;
  }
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
    if (arg == "+noerasure") opt.erasures = false;
  }
  rng.seed(opt.seed);
  g_erasure_kinds = opt.erasures;
  if (!opt.erasures) std::printf("erasure jobs left out (+noerasure)\n");
  std::printf("seed %u\n", opt.seed);

  Bench bench(ctx.get(), opt);
  bench.reset();
  const auto start = std::chrono::steady_clock::now();

  // Random traffic with stalls
  std::deque<Case> cases;
  for (int i = 0; i < opt.jobs; i++) cases.push_back(make_case(i, i % kSlots));
  bench.run(cases, false, false);

  // Budgets, one job at a time without stalls
  cases.clear();
  for (int i = 0; i < 8; i++) {
    cases.push_back(make_case(opt.jobs + i, i, i % 2 ? "budget1" : "budget8"));
  }
  if (opt.erasures) {
    for (int i = 0; i < 4; i++) cases.push_back(make_case(opt.jobs + 8 + i, i, "budget8e"));
    for (int i = 0; i < 4; i++) cases.push_back(make_case(opt.jobs + 12 + i, i, "budget8t"));
  }
  if (bench.errors() == 0) bench.run(cases, true, true);
  const long l8t = bench.worst_latency["budget8t quiet"];

  // Trial frames back to back for the frame period of the value unit
  long period8t = 0;
  if (opt.erasures && bench.errors() == 0) {
    cases.clear();
    bench.verdict_cycles.clear();
    for (int i = 0; i < 8; i++) cases.push_back(make_case(opt.jobs + 16 + i, i, "budget8t"));
    bench.run(cases, true, false);
    const std::vector<long>& at = bench.verdict_cycles["budget8t"];
    if (at.size() == cases.size()) period8t = (at.back() - at.front()) / (static_cast<long>(at.size()) - 1);
    std::printf("trial budget, l = 8, e_3 = 24, L = 7: job to verdict %ld clocks, frame period %ld clocks\n",
                l8t, period8t);
  }

  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("cycles %ld, %.0f simulated cycles/s\n", bench.cycles(),
              seconds > 0 ? bench.cycles() / seconds : 0.0);
  for (const auto& entry : bench.worst_latency) {
    std::printf("worst latency %-16s %ld clocks\n", entry.first.c_str(), entry.second);
  }

  std::printf("context reads: CTX_SYN %ld, CTX_MOD %ld, CTX_ERASED %ld, CTX_TRIAL %ld\n",
              bench.region_reads[kCtxSyn], bench.region_reads[kCtxMod],
              bench.region_reads[kCtxErased], bench.region_reads[kCtxTrial]);
  for (const auto& entry : bench.checked) {
    std::printf("checked %-28s %d\n", entry.first.c_str(), entry.second);
  }

  std::string budget_fail;
  const long l8 = bench.worst_latency["budget8 quiet"];
  const long l1 = bench.worst_latency["budget1 quiet"];
  if (bench.errors() == 0 && (l8 <= 0 || l1 <= 0)) budget_fail = "budget cases did not run";
  if (l8 > 100) budget_fail = "256 values took " + std::to_string(l8) + " clocks, budget 100";
  if (l1 > 16 && budget_fail.empty()) {
    budget_fail = "l = 1 with 16 values took " + std::to_string(l1) + " clocks, budget 16";
  }
  const long l8e = bench.worst_latency["budget8e quiet"];
  if (opt.erasures && bench.errors() == 0 && l8e <= 0 && budget_fail.empty()) {
    budget_fail = "erasure budget cases did not run";
  }
  if (l8e > 100 && budget_fail.empty()) {
    budget_fail = "l = 8 with 8 errors and 16 erasures per row took " + std::to_string(l8e) +
                  " clocks, budget 100";
  }
  if (opt.erasures && bench.errors() == 0 && (l8t <= 0 || period8t <= 0) && budget_fail.empty()) {
    budget_fail = "trial budget cases did not run";
  }
  if (l8t > 100 && budget_fail.empty()) {
    budget_fail = "l = 8 in trial 3 with e_3 = 24 and L = 7 took " + std::to_string(l8t) +
                  " clocks, budget 100";
  }
  if (period8t > 100 && budget_fail.empty()) {
    budget_fail = "l = 8 in trial 3 with e_3 = 24 and L = 7 takes a frame every " +
                  std::to_string(period8t) + " clocks, budget 100";
  }
  if (bench.errors()) {
    std::printf("TEST eval: FAIL %d errors, first: %s\n", bench.errors(),
                bench.first_error().c_str());
    return 1;
  }
  if (!budget_fail.empty()) {
    std::printf("TEST eval: FAIL %s\n", budget_fail.c_str());
    return 1;
  }
  std::printf("TEST eval: PASS\n");
  return 0;
}
