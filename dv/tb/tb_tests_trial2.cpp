// =============================================================================
// tb_tests_trial2.cpp : trial erasure corner cases
// =============================================================================
#include "tb_tests_trial2.h"

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <iterator>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"
#include "tb_frames.h"
#include "tb_regs.h"

namespace tb {
namespace {

// -----------------------------------------------------------------------------
// Options and helpers
// -----------------------------------------------------------------------------
struct TrialOptions {
  std::string test;
  std::string name;
  uint64_t    seed = 1;
  int         count = 0;
};

using TrialTestFn = std::function<void(Env&, const TrialOptions&)>;
using Trials = std::vector<std::pair<int, int>>;

void require(Env& env, bool condition, const std::string& what) {
  if (!condition) env.fail(what);
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void expect_read(Env& env, uint32_t addr, uint32_t want, const std::string& name) {
  const uint32_t seen = env.read(addr);
  if (seen != want) env.fail(name + " reads " + hex32(seen) + ", expected " + hex32(want));
}

void commit_ok(Env& env, int id, const tkm::Profile& prof) {
  const int reason = env.commit(id, prof);
  if (reason != 0) {
    env.fail("commit of profile " + std::to_string(id) + " refused, reason " +
             std::to_string(reason));
  }
}

std::vector<int> all_rows(int rows) {
  std::vector<int> list(static_cast<size_t>(rows));
  for (int r = 0; r < rows; ++r) list[size_t(r)] = r;
  return list;
}

bool has(const std::vector<int>& list, int value) {
  return std::find(list.begin(), list.end(), value) != list.end();
}

tkm::Profile trial_profile(int rows, int length, const std::vector<int>& dims, int cap,
                           const Trials& trials, int erasure_en = 1, int policy = 0) {
  tkm::Profile prof = make_profile(rows, length, dims, cap, policy);
  prof.erasure_en = erasure_en;
  prof.trial = make_trials(trials);
  return prof;
}

std::string code_text(const tkm::Profile& prof) {
  std::string text = "l " + std::to_string(prof.rows) + " N " + std::to_string(prof.length) + " K";
  for (int r = 0; r < prof.rows; ++r) text += " " + std::to_string(prof.dim[r]);
  text += " cap " + std::to_string(prof.cap) + " trials";
  for (int k = 0; k < prof.trial.count; ++k) {
    text += " (" + std::to_string(prof.trial.erase[k]) + "," + std::to_string(prof.trial.cap[k]) + ")";
  }
  return text;
}

// -----------------------------------------------------------------------------
// Frame construction
// -----------------------------------------------------------------------------
// count distinct random columns below length, none of avoid
std::vector<int> pick_columns(Rng& rng, int length, int count, const std::vector<int>& avoid = {}) {
  std::vector<int> pool;
  for (int c = 0; c < length; ++c) {
    if (!has(avoid, c)) pool.push_back(c);
  }
  std::shuffle(pool.begin(), pool.end(), rng);
  pool.resize(size_t(std::min<int>(count, int(pool.size()))));
  return pool;
}

void add_errors(Rng& rng, Frame& frame, const std::vector<int>& columns,
                const std::vector<int>& rows) {
  for (int c : columns) {
    for (int r : rows) corrupt_symbol(rng, frame, r, c);
  }
  frame.errors += int(columns.size());
}

void add_errors(Rng& rng, Frame& frame, const std::vector<int>& columns) {
  add_errors(rng, frame, columns, all_rows(frame.prof.rows));
}

// REL from low to high on every symbol
void rel_fill(Rng& rng, Frame& frame, int low, int high) {
  frame.rel.assign(size_t(frame.prof.rows), Row(size_t(frame.prof.length), 0));
  for (auto& row : frame.rel) {
    for (auto& value : row) value = uint8_t(uniform(rng, low, high));
  }
}

void rel_columns(Rng& rng, Frame& frame, const std::vector<int>& columns, int low, int high) {
  for (int c : columns) {
    for (int r = 0; r < frame.prof.rows; ++r) frame.rel[size_t(r)][size_t(c)] = uint8_t(uniform(rng, low, high));
  }
}

// Spreads a column score over the rows at random
void rel_score(Rng& rng, Frame& frame, int column, int score) {
  const int rows = frame.prof.rows;
  int left = score;
  for (int r = 0; r < rows; ++r) {
    const int after = rows - 1 - r;
    const int value = r == rows - 1 ? left
                                    : uniform(rng, std::max(0, left - tkm::kRelMax * after),
                                              std::min(tkm::kRelMax, left));
    frame.rel[size_t(r)][size_t(column)] = uint8_t(value);
    left -= value;
  }
}

// REL 0 or 1 on the error symbols and 2 to 7 elsewhere
void rel_ideal(Rng& rng, Frame& frame) {
  rel_fill(rng, frame, 2, tkm::kRelMax);
  for (int r = 0; r < frame.prof.rows; ++r) {
    for (int c = 0; c < frame.prof.length; ++c) {
      if (frame.rx[size_t(r)][size_t(c)] != frame.cw[size_t(r)][size_t(c)]) {
        frame.rel[size_t(r)][size_t(c)] = uint8_t(uniform(rng, 0, 1));
      }
    }
  }
}

// -----------------------------------------------------------------------------
// The model's decision on a frame
// -----------------------------------------------------------------------------
// A committed profile, or a header frame with the HDR_CFG and HDR_TRIAL it
// captures
struct Setup {
  int           id = 0;
  tkm::Profile  prof;
  bool          header = false;
  tkm::HdrCfg   hdr;
  tkm::TrialCfg hdr_trial;
};

Setup committed(int id, const tkm::Profile& prof) {
  Setup setup;
  setup.id = id;
  setup.prof = prof;
  return setup;
}

struct Verdict {
  tkm::Profile   prof;        // as the frame runs it
  tkm::Erasures  erasures;
  tkm::TrialList list;
  tkm::Decision  pass0;
  tkm::Decision  last;
  tkm::FrameOut  out;
  bool           truth = false;
  std::vector<std::vector<uint8_t>> syn;

  bool fits_rows(int k) const {
    if (k < 1 || k > prof.trial.count) return false;
    for (int r = 0; r < prof.rows; ++r) {
      const int flags = int(erasures.cols[size_t(r)].size());
      if (flags + prof.trial.erase[k - 1] > prof.length - prof.dim[r]) return false;
    }
    return true;
  }
  bool fits(int k) const { return tkm::trial_fits(prof, erasures, list, k); }
  int flags(int r) const { return int(erasures.cols[size_t(r)].size()); }
};

std::string verdict_text(const Verdict& v) {
  char text[300];
  std::snprintf(text, sizeof text,
                "pass 0 outcome %d cause %d L %d, last pass %d outcome %d cause %d L %d, taken %d "
                "%d %d, sent information %s",
                v.pass0.outcome, v.pass0.cause, v.pass0.synth.L, v.last.trial, v.last.outcome,
                v.last.cause, v.last.synth.L, v.list.taken[0], v.list.taken[1], v.list.taken[2],
                v.truth ? "decoded" : "not decoded");
  return text;
}

// Runs the frame through a model of its own and through the decision
// functions, which must agree. The frame's beats must be built.
Verdict judge(Env& env, const Setup& setup, const Frame& frame) {
  Verdict v;
  tkm::Model model(env.field_poly, tkm::Build{env.erasure_built, env.encoder_built});
  if (setup.header) {
    model.set_hdr_cfg(setup.hdr);
    model.set_hdr_trial(setup.hdr_trial);
  } else if (model.commit(setup.id, setup.prof) != 0) {
    env.fail("the test's profile " + code_text(setup.prof) + " is refused by the model");
  }
  v.out = model.frame(frame.beats);
  if (!v.out.has_profile) env.fail("the test's frame " + frame.name + " has no profile");
  v.prof = v.out.prof;
  if (!env.erasure_built) {
    v.prof.erasure_en = 0;
    v.prof.trial = tkm::TrialCfg{};
  }

  const tkm::Profile& prof = v.prof;
  Rows rows;
  Rows flags;
  Rows rel;
  tkm::from_beats(data_beats(frame), prof.rows, prof.length, &rows, &flags, &rel);
  if (!env.erasure_built) {
    for (auto& row : flags) std::fill(row.begin(), row.end(), 0);
  }
  std::vector<std::vector<uint8_t>> syn(size_t(prof.rows));
  for (int r = 0; r < prof.rows; ++r) syn[size_t(r)] = tkm::syndromes(rows[size_t(r)], prof.dim[r]);
  v.erasures = tkm::capture_erasures(prof, flags, env.erasure_built);
  v.erasures.cols.resize(size_t(prof.rows));
  std::vector<bool> candidate(size_t(prof.length), true);
  for (const auto& row : v.erasures.cols) {
    for (int c : row) candidate[size_t(c)] = false;
  }
  v.list = tkm::select_trials(rel, candidate, prof.rows, prof.length, prof.trial);
  v.pass0 = tkm::decide(prof, syn, v.erasures);
  v.last = tkm::decide(prof, syn, v.erasures, v.list);
  v.syn = syn;

  const tkm::Status st = tkm::unpack_status(v.out.status);
  if (st.trial != v.last.trial || st.outcome != v.last.outcome || st.cause != v.last.cause) {
    env.fail("the model's record of " + frame.name + " (TRIAL " + std::to_string(st.trial) +
             " outcome " + std::to_string(st.outcome) + " cause " + std::to_string(st.cause) +
             ") differs from its decision: " + verdict_text(v));
  }
  if ((v.last.outcome == tkm::kOutCorrected || v.last.outcome == tkm::kOutClean) && frame.truth) {
    std::vector<tkm::OutBeat> data = v.out.beats;
    if (setup.header && !data.empty()) data.erase(data.begin());
    v.truth = unpack_info(prof, data) == frame.info;
  }
  return v;
}

// -----------------------------------------------------------------------------
// Expected decision of every frame, in completion order
// -----------------------------------------------------------------------------
struct Want {
  int         trial = -1;
  int         outcome = -1;
  int         cause = -1;
  std::string name;
};

struct Tracker {
  std::deque<Want> wants;
  uint64_t frames = 0;
  uint64_t frames_trial = 0;
  uint64_t trials_run = 0;
  uint64_t by_trial[4] = {};
  uint64_t decided_by_trial[4] = {};

  void attach(Env& env) {
    env.on_frame_done = [this, &env](const Pending& pending) { done(env, pending); };
  }

  void done(Env& env, const Pending& pending) {
    if (wants.empty()) env.fail("frame done with no expectation: " + status_text(pending.status));
    const Want want = wants.front();
    wants.pop_front();
    const tkm::Status st = tkm::unpack_status(pending.status);
    ++frames;
    ++by_trial[st.trial & 3];
    trials_run += uint64_t(st.trial);
    if (st.outcome == tkm::kOutCorrected) {
      ++decided_by_trial[st.trial & 3];
      if (st.trial > 0) ++frames_trial;
    }
    const bool wrong = (want.trial >= 0 && st.trial != want.trial) ||
                       (want.outcome >= 0 && st.outcome != want.outcome) ||
                       (want.cause >= 0 && st.cause != want.cause);
    if (wrong) {
      env.fail(want.name + ": expected TRIAL " + std::to_string(want.trial) + " outcome " +
               std::to_string(want.outcome) + " cause " + std::to_string(want.cause) + ", seen " +
               status_text(pending.status));
    }
  }
};

void send(Env& env, Tracker& tracker, Frame frame, const Verdict* verdict = nullptr) {
  if (frame.beats.empty()) build_beats(env.rng, frame);
  Want want;
  want.name = frame.name;
  if (verdict) {
    want.trial = verdict->last.trial;
    want.outcome = verdict->last.outcome;
    want.cause = verdict->last.cause;
  }
  tracker.wants.push_back(want);
  env.send(std::move(frame));
}

void finish(Env& env, Tracker& tracker, const std::string& name) {
  env.drain();
  require(env, tracker.wants.empty(),
          std::to_string(tracker.wants.size()) + " frames never completed");
  std::printf("%s: %llu frames, TRIAL 0/1/2/3: %llu %llu %llu %llu, corrected by trial 1/2/3: "
              "%llu %llu %llu%s\n",
              name.c_str(), (unsigned long long)tracker.frames,
              (unsigned long long)tracker.by_trial[0], (unsigned long long)tracker.by_trial[1],
              (unsigned long long)tracker.by_trial[2], (unsigned long long)tracker.by_trial[3],
              (unsigned long long)tracker.decided_by_trial[1],
              (unsigned long long)tracker.decided_by_trial[2],
              (unsigned long long)tracker.decided_by_trial[3],
              env.model_only ? " (model only)" : "");
}

// Draws frames until the model's decision is the wanted case. make builds the
// frame with its beats.
Frame search(Env& env, const Setup& setup, const std::string& what, int tries,
             const std::function<Frame(Rng&)>& make,
             const std::function<bool(const Verdict&)>& accept, Verdict* found) {
  for (int i = 0; i < tries; ++i) {
    Frame frame = make(env.rng);
    if (frame.beats.empty()) build_beats(env.rng, frame);
    Verdict v = judge(env, setup, frame);
    if (accept(v)) {
      if (found) *found = v;
      frame.name = what + (frame.name.empty() ? "" : ", " + frame.name);
      return frame;
    }
  }
  env.fail("no frame for " + what + " in " + std::to_string(tries) + " draws on " +
           code_text(setup.prof));
}

// Fails unless the decision is the case the frame stands for
void expect_case(Env& env, const Verdict& v, bool condition, const std::string& what) {
  if (!condition) env.fail("the model's decision is not the case " + what + ": " + verdict_text(v));
}

bool corrected_by(const Verdict& v, int k) {
  return v.last.outcome == tkm::kOutCorrected && v.last.trial == k && v.truth;
}

bool pass0_failed(const Verdict& v) { return v.pass0.outcome == tkm::kOutFailed; }

// Errors at the given columns, REL ideal on them, the frame beats built
Frame weak_error_frame(Rng& rng, int id, const tkm::Profile& prof, int weak, int strong) {
  Frame frame = clean_frame(rng, id, prof);
  const std::vector<int> columns = pick_columns(rng, prof.length, weak + strong);
  add_errors(rng, frame, columns);
  rel_fill(rng, frame, 2, tkm::kRelMax);
  rel_columns(rng, frame, std::vector<int>(columns.begin(), columns.begin() + weak), 0, 1);
  frame.name = std::to_string(weak) + " weak and " + std::to_string(strong) + " other error columns";
  return frame;
}

// -----------------------------------------------------------------------------
// Profiles
// -----------------------------------------------------------------------------
// l = 1, N = 64, K = 48: trials 1 to 3 decode up to 6, 4 and 2 columns
// beyond their erasures
tkm::Profile profile_l1(int cap = -1) {
  return trial_profile(1, 64, {48}, cap, {{4, 6}, {8, 4}, {12, 2}});
}

// l = 2, N = 64, K = 48: trial radii 8, 5 and 2
tkm::Profile profile_l2() {
  return trial_profile(2, 64, {48}, -1, {{4, 8}, {8, 5}, {12, 2}});
}

// l = 8, N = 255, K = 223 with the trials of the rate target
tkm::Profile profile_l8() {
  return trial_profile(8, 255, {223}, 28, {{8, 21}, {16, 14}, {24, 7}});
}

// l = 4, N = 255, K = 223, cap 25 with the trials of DR-27
tkm::Profile profile_dr27() {
  return trial_profile(4, 255, {223}, 25, {{8, 19}, {16, 12}, {24, 6}});
}

// =============================================================================
// Ranking
// =============================================================================
// Low scores on a ladder of columns, errors at the columns that trial k takes
// by stream order and at extra other columns. Every other column scores at
// least 2l, above the ladder.
struct Ladder {
  std::string                     name;
  std::vector<std::pair<int, int>> steps;  // (columns, score)
  int                             trial = 1;
  int                             extra = 0;
  int                             tie_trial = 1;  // T of this trial ties the next rank
  bool                            equal_bounds = false;
};

void test_trial_ties(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = profile_l2();
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);

  const std::vector<Ladder> ladders = {
      {"T1 = T2 = T3 at score 1, decided by trial 1", {{2, 0}, {12, 1}}, 1, 7, 1, true},
      {"tie across the bound of trial 2", {{4, 0}, {8, 2}}, 2, 5, 2, false},
      {"T2 = T3 at score 1, decided by trial 3", {{6, 0}, {10, 1}}, 3, 2, 2, true},
      {"T1 = T2 at score 3, decided by trial 2", {{1, 0}, {9, 3}}, 2, 5, 1, true},
  };
  const int per_case = options.count > 0 ? options.count : 4;
  for (const Ladder& ladder : ladders) {
    for (int i = 0; i < per_case; ++i) {
      std::vector<int> ranked;
      auto make = [&](Rng& rng) {
        Frame frame = clean_frame(rng, 1, prof);
        rel_fill(rng, frame, 2, tkm::kRelMax);
        int total = 0;
        for (const auto& step : ladder.steps) total += step.first;
        const std::vector<int> low = pick_columns(rng, prof.length, total);
        std::vector<std::pair<int, int>> scored;  // (score, column)
        size_t at = 0;
        for (const auto& step : ladder.steps) {
          for (int j = 0; j < step.first; ++j, ++at) {
            rel_score(rng, frame, low[at], step.second);
            scored.push_back({step.second, low[at]});
          }
        }
        std::sort(scored.begin(), scored.end(), [](const auto& a, const auto& b) {
          return a.first != b.first ? a.first < b.first : a.second > b.second;
        });
        ranked.clear();
        for (const auto& item : scored) ranked.push_back(item.second);
        const int erase = prof.trial.erase[ladder.trial - 1];
        const std::vector<int> taken(ranked.begin(), ranked.begin() + erase);
        add_errors(rng, frame, taken);
        add_errors(rng, frame, pick_columns(rng, prof.length, ladder.extra, low));
        frame.name = ladder.name;
        return frame;
      };
      Verdict v;
      Frame frame = search(env, setup, ladder.name, 200, make,
                           [&](const Verdict& d) {
                             return pass0_failed(d) && corrected_by(d, ladder.trial);
                           },
                           &v);

      // The bound of the tie trial falls inside a run of equal scores
      const int k = ladder.tie_trial;
      const int e = prof.trial.erase[k - 1];
      std::vector<int> score(size_t(prof.length), 0);
      for (int c = 0; c < prof.length; ++c) {
        for (int r = 0; r < prof.rows; ++r) score[size_t(c)] += frame.rel[size_t(r)][size_t(c)];
      }
      expect_case(env, v, score[size_t(ranked[size_t(e - 1)])] == score[size_t(ranked[size_t(e)])],
                  ladder.name + " (tie at the bound of trial " + std::to_string(k) + ")");
      if (ladder.equal_bounds) {
        const int next = prof.trial.erase[k];
        expect_case(env, v, score[size_t(ranked[size_t(e - 1)])] == score[size_t(ranked[size_t(next - 1)])],
                    ladder.name + " (T" + std::to_string(k) + " = T" + std::to_string(k + 1) + ")");
      }
      std::vector<int> want(ranked.begin(), ranked.begin() + prof.trial.erase[ladder.trial - 1]);
      std::sort(want.rbegin(), want.rend());
      expect_case(env, v, tkm::trial_columns(v.list, ladder.trial) == want,
                  ladder.name + " (columns by stream order)");
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// Every REL equal, so trial k takes the e_k highest columns
void test_trial_equal_rel(Env& env, const TrialOptions& options) {
  const tkm::Profile profs[2] = {profile_l1(), profile_l2()};
  const int extra[2][3] = {{5, 4, 2}, {7, 5, 2}};
  commit_ok(env, 1, profs[0]);
  commit_ok(env, 2, profs[1]);
  Tracker tracker;
  tracker.attach(env);
  const int per_case = options.count > 0 ? options.count : 3;
  int level = 0;
  for (int p = 0; p < 2; ++p) {
    const tkm::Profile& prof = profs[p];
    const Setup setup = committed(1 + p, prof);
    for (int k = 1; k <= 3; ++k) {
      for (int i = 0; i < per_case; ++i) {
        const int rel = (level++ % 3 == 0) ? tkm::kRelMax : uniform(env.rng, 0, tkm::kRelMax);
        const int erase = prof.trial.erase[k - 1];
        std::vector<int> top;
        for (int c = prof.length - 1; c >= prof.length - erase; --c) top.push_back(c);
        auto make = [&](Rng& rng) {
          Frame frame = clean_frame(rng, 1 + p, prof);
          rel_fill(rng, frame, rel, rel);
          add_errors(rng, frame, top);
          std::vector<int> avoid;
          for (int c = prof.length - 1; c >= prof.length - prof.trial.erase[2]; --c) avoid.push_back(c);
          add_errors(rng, frame, pick_columns(rng, prof.length, extra[p][k - 1], avoid));
          frame.name = "every REL " + std::to_string(rel) + ", trial " + std::to_string(k);
          return frame;
        };
        Verdict v;
        Frame frame = search(env, setup, "equal REL", 200, make,
                             [&](const Verdict& d) { return pass0_failed(d) && corrected_by(d, k); },
                             &v);
        expect_case(env, v, tkm::trial_columns(v.list, k) == top, "top columns by stream order");
        send(env, tracker, frame, &v);
      }
    }
  }
  finish(env, tracker, options.name);
}

// =============================================================================
// Fit of a trial
// =============================================================================
// l = 8, N = 40: flags in most columns leave fewer candidates than e_k while
// every row still has room for the trial
void test_trial_candidates(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = trial_profile(8, 40, {24}, -1, {{4, 10}, {8, 7}, {12, 3}});
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);

  struct Case {
    int flagged;   // columns with a flag
    int per_row;   // most flags in one row
    int last;      // last trial run
  };
  const Case cases[] = {{30, 4, 2}, {34, 5, 1}, {38, 5, 0}};
  const int per_case = options.count > 0 ? options.count : 3;
  for (const Case& item : cases) {
    for (int i = 0; i < per_case; ++i) {
      auto make = [&](Rng& rng) {
        Frame frame = clean_frame(rng, 1, prof);
        rel_fill(rng, frame, 0, tkm::kRelMax);
        const std::vector<int> flagged = pick_columns(rng, prof.length, item.flagged);
        std::vector<int> count(8, 0);
        for (size_t j = 0; j < flagged.size(); ++j) {
          int row = int(j % 8);
          while (count[size_t(row)] >= item.per_row) row = (row + 1) % 8;
          ++count[size_t(row)];
          flag_columns(rng, frame, row, {flagged[j]}, chance(rng, 0.5));

          // Errors in other rows of flagged columns, which no trial erases
          if (j < 14) {
            const int other = (row + 1 + uniform(rng, 0, 6)) % 8;
            corrupt_symbol(rng, frame, other, flagged[j]);
          }
        }
        add_errors(rng, frame, pick_columns(rng, prof.length, 2, flagged));
        frame.name = std::to_string(item.flagged) + " flagged columns";
        return frame;
      };
      const std::string what = "fewer candidates than e_" + std::to_string(item.last + 1);
      Verdict v;
      Frame frame = search(env, setup, what, 2000, make,
                           [&](const Verdict& d) {
                             return pass0_failed(d) && d.last.trial == item.last &&
                                    d.last.outcome == tkm::kOutFailed &&
                                    tkm::starts_trial(d.last.cause);
                           },
                           &v);
      const int next = item.last + 1;
      expect_case(env, v, v.fits_rows(next) && !v.fits(next) &&
                              v.list.taken[next - 1] < prof.trial.erase[next - 1],
                  what + " with room in every row");
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// l = 2 with redundancy 16 and 10: flags in row 1 leave no room for the next
// trial, and no later trial runs
void test_trial_no_fit(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = trial_profile(2, 64, {48, 54}, -1, {{2, 7}, {4, 6}, {8, 2}});
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);

  const std::pair<int, int> cases[] = {{4, 2}, {7, 1}, {9, 0}};  // (row 1 flags, last trial)
  const int per_case = options.count > 0 ? options.count : 3;
  for (const auto& item : cases) {
    for (int i = 0; i < per_case; ++i) {
      auto make = [&](Rng& rng) {
        Frame frame = clean_frame(rng, 1, prof);
        const std::vector<int> flagged = pick_columns(rng, prof.length, item.first);
        flag_columns(rng, frame, 1, flagged, true);
        add_errors(rng, frame, pick_columns(rng, prof.length, uniform(rng, 9, 14), flagged));
        rel_ideal(rng, frame);
        frame.name = std::to_string(item.first) + " flags in row 1";
        return frame;
      };
      const int next = item.second + 1;
      const std::string what = "trial " + std::to_string(next) + " past row 1's redundancy";
      Verdict v;
      Frame frame = search(env, setup, what, 2000, make,
                           [&](const Verdict& d) {
                             return pass0_failed(d) && d.last.trial == item.second &&
                                    d.last.outcome == tkm::kOutFailed &&
                                    tkm::starts_trial(d.last.cause);
                           },
                           &v);
      expect_case(env, v, !v.fits_rows(next) && v.list.taken[next - 1] == prof.trial.erase[next - 1],
                  what);
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// =============================================================================
// Heterogeneous rows
// =============================================================================
// l = 5, redundancy 32, 30, 28, 32 and 26. Row 4 sets c_2 and c_3 at their
// limit of rule e, and each refused word breaks a rule in that row alone.
void test_trial_hetero(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = trial_profile(5, 100, {68, 70, 72, 68, 74}, -1,
                                          {{4, 21}, {12, 14}, {24, 2}});
  require(env, prof.cap == 24, "hetero profile cap " + std::to_string(prof.cap));
  Tracker tracker;
  tracker.attach(env);

  // Commit rules, row 4 alone out of bounds
  struct Refusal {
    Trials      trials;
    std::string what;
  };
  const Refusal refusals[] = {
      {{{4, 21}, {12, 14}, {27, 2}}, "rule c, e_3 27 against row 4's 26"},
      {{{4, 21}, {12, 14}, {24, 3}}, "rule e, c_3 3 against 26 - 24 in row 4"},
      {{{4, 22}, {12, 14}, {24, 2}}, "rule d, c_1 22 against 128 / 6"},
      {{{4, 21}, {12, 15}, {24, 2}}, "rules d and e, c_2 15"},
  };
  commit_ok(env, 1, prof);

  // A model-only run has no block to refuse a commit
  for (const Refusal& refusal : env.model_only ? std::vector<Refusal>{} : std::vector<Refusal>(
                                                     std::begin(refusals), std::end(refusals))) {
    tkm::Profile bad = prof;
    bad.trial = make_trials(refusal.trials);
    require(env, tkm::check_trials(bad) == tkm::kReasonTrial, "model accepts " + refusal.what);
    const int reason = env.commit(1, bad);
    require(env, reason == int(TK_IRS_REASON_TRIAL) || !env.erasure_built,
            refusal.what + ": commit gave reason " + std::to_string(reason));
    if (env.erasure_built) {
      expect_read(env, TK_IRS_PROF_TRIAL0(1), trial_word(prof.trial, 0), "PROF_TRIAL0 after refusal");
      expect_read(env, TK_IRS_PROF_TRIAL1(1), trial_word(prof.trial, 1), "PROF_TRIAL1 after refusal");
    }
  }

  // Fields past TRIALS are not checked
  tkm::Profile two = prof;
  two.trial.count = 2;
  two.trial.erase[2] = 63;
  two.trial.cap[2] = 63;
  commit_ok(env, 2, two);
  commit_ok(env, 1, prof);
  if (!env.erasure_built) {
    finish(env, tracker, options.name);
    return;
  }

  // Frames decided by each trial, and frames that reach trial 3
  const Setup setup = committed(1, prof);
  const Setup setup_two = committed(2, two);
  const int per_case = options.count > 0 ? options.count : 3;
  struct Case {
    int         weak, strong, trial;
    bool        corrected;
    const Setup* setup;
  };
  const Case cases[] = {{4, 21, 1, true, &setup},  {12, 14, 2, true, &setup},
                        {24, 4, 3, false, &setup}, {12, 14, 2, true, &setup_two},
                        {24, 4, 2, false, &setup_two}};
  for (const Case& item : cases) {
    for (int i = 0; i < per_case; ++i) {
      const int id = item.setup->id;
      const tkm::Profile& code = item.setup->prof;
      const std::string what = "hetero rows, trial " + std::to_string(item.trial) +
                               (item.corrected ? " decides" : " runs last") + " (TRIALS " +
                               std::to_string(code.trial.count) + ")";
      Verdict v;
      Frame frame = search(env, *item.setup, what, 500,
                           [&](Rng& rng) { return weak_error_frame(rng, id, code, item.weak, item.strong); },
                           [&](const Verdict& d) {
                             return pass0_failed(d) && d.last.trial == item.trial &&
                                    (item.corrected ? corrected_by(d, item.trial)
                                                    : d.last.outcome == tkm::kOutFailed);
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// f_r + e_k equal to a row's redundancy: the row's sequence has length 0 and
// the trial's radius is 0
void test_trial_full_row(Env& env, const TrialOptions& options) {
  const tkm::Profile flagged = trial_profile(2, 64, {48}, -1, {{4, 8}, {8, 3}, {12, 2}});
  const tkm::Profile hetero = trial_profile(2, 64, {52, 48}, -1, {{4, 6}, {8, 3}, {12, 0}});
  commit_ok(env, 1, flagged);
  commit_ok(env, 2, hetero);
  Tracker tracker;
  tracker.attach(env);
  const int per_case = options.count > 0 ? options.count : 3;

  for (int extra = 0; extra <= 1; ++extra) {
    // Row 0 with four flags and trial 3's twelve columns
    for (int i = 0; i < per_case; ++i) {
      auto make = [&](Rng& rng) {
        Frame frame = clean_frame(rng, 1, flagged);
        const std::vector<int> flags = pick_columns(rng, 64, 4);
        flag_columns(rng, frame, 0, flags, true);
        const std::vector<int> weak = pick_columns(rng, 64, 12, flags);
        add_errors(rng, frame, weak);
        std::vector<int> avoid = flags;
        avoid.insert(avoid.end(), weak.begin(), weak.end());
        add_errors(rng, frame, pick_columns(rng, 64, extra, avoid));
        rel_fill(rng, frame, 2, tkm::kRelMax);
        rel_columns(rng, frame, weak, 0, 1);
        frame.name = "row 0 flags 4, 12 weak errors, " + std::to_string(extra) + " other";
        return frame;
      };
      const std::string what = extra ? "row of length 0, one error left, trial 3 fails"
                                     : "row of length 0, trial 3 decodes";
      Verdict v;
      Frame frame = search(env, committed(1, flagged), what, 500, make,
                           [&](const Verdict& d) {
                             return pass0_failed(d) && d.last.trial == 3 &&
                                    (extra ? d.last.outcome == tkm::kOutFailed : corrected_by(d, 3));
                           },
                           &v);
      expect_case(env, v, v.flags(0) + flagged.trial.erase[2] == 16 &&
                              tkm::trial_frame_radius(v.prof, 3, v.erasures) == 0,
                  what);
      send(env, tracker, frame, &v);
    }

    // Row 0's redundancy 12 equal to e_3, no flags
    for (int i = 0; i < per_case; ++i) {
      const std::string what = extra ? "redundancy equal to e_3, trial 3 fails"
                                     : "redundancy equal to e_3, trial 3 decodes";
      Verdict v;
      Frame frame = search(env, committed(2, hetero), what, 500,
                           [&](Rng& rng) { return weak_error_frame(rng, 2, hetero, 12, extra); },
                           [&](const Verdict& d) {
                             return pass0_failed(d) && d.last.trial == 3 &&
                                    (extra ? d.last.outcome == tkm::kOutFailed : corrected_by(d, 3));
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// =============================================================================
// Causes
// =============================================================================
// DR-27: four flagged error columns and 23 unflagged ones of REL 0 or 1 fail
// pass 0 on the equation count, and trial 1 decodes
void test_trial_dr27(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = profile_dr27();
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  const int frames = options.count > 0 ? options.count : 4;
  for (int i = 0; i < frames; ++i) {
    auto make = [&](Rng& rng) {
      Frame frame = clean_frame(rng, 1, prof);
      const std::vector<int> columns = pick_columns(rng, prof.length, 27);
      const std::vector<int> flagged(columns.begin(), columns.begin() + 4);
      const std::vector<int> weak(columns.begin() + 4, columns.end());
      for (int r = 0; r < prof.rows; ++r) flag_columns(rng, frame, r, flagged, true);
      add_errors(rng, frame, weak);
      rel_fill(rng, frame, 2, tkm::kRelMax);
      rel_columns(rng, frame, weak, 0, 1);
      return frame;
    };
    Verdict v;
    Frame frame = search(env, setup, "DR-27", 50, make,
                         [](const Verdict& d) {
                           return d.pass0.cause == tkm::kCauseEquation && d.pass0.synth.L == 23 &&
                                  corrected_by(d, 1);
                         },
                         &v);
    send(env, tracker, frame, &v);
  }
  finish(env, tracker, options.name);
}

// One frame per cause of pass 0: the seven of the engine and the root search
// start a trial where the cause can be reached at the ports, the three of the
// evaluator never do
void test_trial_causes(Env& env, const TrialOptions& options) {
  const tkm::Profile radius = profile_l1(5);
  const tkm::Profile wide = profile_l1();
  const tkm::Profile proportional = trial_profile(2, 64, {61}, 2, {{1, 1}});
  const tkm::Profile errata = trial_profile(3, 40, {32, 33, 31}, -1, {{2, 3}, {4, 2}, {6, 1}});
  const tkm::Profile consistent = trial_profile(2, 64, {60}, 2, {{1, 1}});
  commit_ok(env, 1, radius);
  commit_ok(env, 2, wide);
  commit_ok(env, 3, proportional);
  commit_ok(env, 4, errata);
  commit_ok(env, 5, consistent);
  Tracker tracker;
  tracker.attach(env);
  const int per_case = options.count > 0 ? options.count : 3;

  // Capacity cannot be reached at the ports: no sequence is longer than 32,
  // so no shift register passes 32 (Verification 8.4)
  std::printf("%s: capacity (1) and zero (8) have no frame, see the test's notes\n",
              options.name.c_str());

  auto random_frame = [](int id, const tkm::Profile& prof, int low, int high, int flags_max) {
    return [=](Rng& rng) {
      Frame frame = clean_frame(rng, id, prof);
      add_errors(rng, frame, pick_columns(rng, prof.length, uniform(rng, low, high)));
      for (int r = 0; r < prof.rows; ++r) {
        add_row_erasures(rng, frame, r, uniform(rng, 0, flags_max), 0.7);
      }
      rel_ideal(rng, frame);
      return frame;
    };
  };
  struct Started {
    int         cause;
    const char* name;
    Setup       setup;
    std::function<Frame(Rng&)> make;
  };
  const std::vector<Started> started = {
      {tkm::kCauseRadius, "radius", committed(1, radius), random_frame(1, radius, 6, 9, 0)},
      {tkm::kCauseEquation, "equations", committed(2, wide), random_frame(2, wide, 6, 14, 4)},
      {tkm::kCauseAmbiguous, "ambiguous", committed(3, proportional),
       [&](Rng& rng) {
         Frame frame = clean_frame(rng, 3, proportional);
         add_column_errors(rng, frame, 2, {0, 1}, true);
         rel_ideal(rng, frame);
         return frame;
       }},
      {tkm::kCauseDegree, "degree", committed(2, wide), random_frame(2, wide, 6, 14, 4)},
      {tkm::kCauseBeyond, "beyond", committed(2, wide), random_frame(2, wide, 6, 14, 4)},
      {tkm::kCauseRoots, "roots", committed(2, wide), random_frame(2, wide, 6, 14, 4)},
  };
  for (const Started& item : started) {
    for (int i = 0; i < per_case; ++i) {
      const std::string what = std::string("pass 0 ") + item.name + ", a trial decodes";
      Verdict v;
      Frame frame = search(env, item.setup, what, 200000, item.make,
                           [&](const Verdict& d) {
                             return d.pass0.outcome == tkm::kOutFailed && d.pass0.cause == item.cause &&
                                    d.last.trial >= 1 && corrected_by(d, d.last.trial);
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
  }

  // The same causes on trial 1 start trial 2. Equations cannot fail a trial,
  // whose radius leaves enough equations, and ambiguous was not found on one.
  const std::pair<int, const char*> trial_causes[] = {{tkm::kCauseRadius, "radius"},
                                                      {tkm::kCauseDegree, "degree"},
                                                      {tkm::kCauseBeyond, "beyond"},
                                                      {tkm::kCauseRoots, "roots"}};
  for (const auto& item : trial_causes) {
    for (int i = 0; i < per_case; ++i) {
      const std::string what = std::string("trial 1 ") + item.second + ", a later trial decodes";
      tkm::Decision first;
      Verdict v;
      Frame frame = search(env, committed(2, wide), what, 200000, random_frame(2, wide, 9, 14, 3),
                           [&](const Verdict& d) {
                             if (d.last.trial < 2 || !corrected_by(d, d.last.trial)) return false;
                             first = tkm::decide_trial(d.prof, d.syn, d.erasures, d.list, 1);
                             return first.cause == item.first;
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
  }

  // Evaluator causes on pass 0 are final although trial 1 fits
  for (int i = 0; i < per_case; ++i) {
    Verdict v;
    Frame frame = search(env, committed(4, errata), "pass 0 errata, no trial", 200000,
                         random_frame(4, errata, 3, 8, 3),
                         [](const Verdict& d) {
                           return d.pass0.cause == tkm::kCauseErrata && d.fits(1) &&
                                  d.last.trial == 0 && d.last.cause == tkm::kCauseErrata;
                         },
                         &v);
    send(env, tracker, frame, &v);
  }
  for (int i = 0; i < per_case; ++i) {
    // Row 0 erases c, e and f with an error at d, row 1 has an error at c (DR-10)
    auto make = [&](Rng& rng) {
      Frame frame = clean_frame(rng, 5, consistent);
      const std::vector<int> columns = pick_columns(rng, 64, 4);
      flag_columns(rng, frame, 0, {columns[0], columns[2], columns[3]}, chance(rng, 0.5));
      corrupt_symbol(rng, frame, 0, columns[1]);
      corrupt_symbol(rng, frame, 1, columns[0]);
      rel_fill(rng, frame, 0, tkm::kRelMax);
      return frame;
    };
    Verdict v;
    Frame frame = search(env, committed(5, consistent), "pass 0 consistent, no trial", 200, make,
                         [](const Verdict& d) {
                           return d.pass0.cause == tkm::kCauseConsistent && d.fits(1) &&
                                  d.last.trial == 0;
                         },
                         &v);
    send(env, tracker, frame, &v);
  }
  finish(env, tracker, options.name);
}

// Two error columns, row 1 a multiple of row 0, against three syndromes per
// row: pass 0 is ambiguous and trial 1 erases the weaker error column
void test_trial_ambiguous(Env& env, const TrialOptions& options) {
  const int lengths[] = {64, 255};
  Tracker tracker;
  tracker.attach(env);
  const int per_case = options.count > 0 ? options.count : 10;
  for (int n = 0; n < 2; ++n) {
    const tkm::Profile prof = trial_profile(2, lengths[n], {lengths[n] - 3}, 2, {{1, 1}});
    commit_ok(env, 1 + n, prof);
    for (int i = 0; i < per_case; ++i) {
      auto make = [&](Rng& rng) {
        Frame frame = clean_frame(rng, 1 + n, prof);
        add_column_errors(rng, frame, 2, {0, 1}, true);
        rel_ideal(rng, frame);
        return frame;
      };
      Verdict v;
      Frame frame = search(env, committed(1 + n, prof), "pass 0 ambiguous", 50, make,
                           [](const Verdict& d) {
                             return d.pass0.cause == tkm::kCauseAmbiguous && corrected_by(d, 1);
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// A trial whose locator passes the root search and also locates one of the
// trial's own columns. The column is erased in every row, and the model fails
// the trial in the evaluator with cause consistent, ahead of the zero check
// that the specification names. The failure is final with TRIAL k although the
// next trial fits.
void test_trial_located(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = trial_profile(1, 40, {32}, 4, {{2, 3}, {4, 2}, {6, 1}});
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  const int per_case = options.count > 0 ? options.count : 2;
  for (int k = 1; k <= 3; ++k) {
    for (int i = 0; i < per_case; ++i) {
      auto make = [&](Rng& rng) {
        Frame frame = clean_frame(rng, 1, prof);
        add_errors(rng, frame, pick_columns(rng, 40, uniform(rng, 5, 10)));
        add_row_erasures(rng, frame, 0, uniform(rng, 0, 2), 0.7);
        rel_fill(rng, frame, 0, tkm::kRelMax);
        return frame;
      };
      const std::string what = "trial " + std::to_string(k) + " locates a trial column";
      Verdict v;
      Frame frame = search(env, setup, what, 400000, make,
                           [&](const Verdict& d) {
                             if (d.last.trial != k || d.last.outcome != tkm::kOutFailed) return false;
                             if (d.last.cause != tkm::kCauseConsistent && d.last.cause != tkm::kCauseZero) {
                               return false;
                             }
                             bool hit = false;
                             for (int c : d.last.located) hit = hit || has(d.last.trial_cols, c);
                             return hit && (k == 3 || d.fits(k + 1));
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// Flags bring the radius t_f of trial 1 to 4, below c_1 = 6
void test_trial_flag_radius(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = profile_l1();
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  const int per_case = options.count > 0 ? options.count : 3;
  for (int others = 4; others <= 5; ++others) {
    for (int i = 0; i < per_case; ++i) {
      auto make = [&](Rng& rng) {
        Frame frame = clean_frame(rng, 1, prof);
        const std::vector<int> columns = pick_columns(rng, 64, 8 + others);
        const std::vector<int> flags(columns.begin(), columns.begin() + 4);
        const std::vector<int> weak(columns.begin() + 4, columns.begin() + 8);
        const std::vector<int> mid(columns.begin() + 8, columns.end());
        flag_columns(rng, frame, 0, flags, true);
        add_errors(rng, frame, weak);
        add_errors(rng, frame, mid);
        rel_fill(rng, frame, 4, tkm::kRelMax);
        rel_columns(rng, frame, weak, 0, 1);
        rel_columns(rng, frame, mid, 2, 3);
        frame.name = "4 flags, 4 weak and " + std::to_string(others) + " other error columns";
        return frame;
      };
      const bool cut = others == 5;
      const std::string what = cut ? "trial 1 past t_f = 4 but within c_1, trial 2 decodes"
                                   : "trial 1 at t_f = 4 decodes";
      tkm::Decision first;
      Verdict v;
      Frame frame = search(env, setup, what, 2000, make,
                           [&](const Verdict& d) {
                             if (!pass0_failed(d) || !corrected_by(d, cut ? 2 : 1)) return false;
                             first = tkm::decide_trial(d.prof, {d.syn[0]}, d.erasures, d.list, 1);
                             return !cut || (first.cause == tkm::kCauseRadius && first.synth.L > 4);
                           },
                           &v);
      expect_case(env, v, tkm::trial_frame_radius(v.prof, 1, v.erasures) == 4, what + " (t_f 4)");
      if (cut) {
        expect_case(env, v, first.cause == tkm::kCauseRadius && first.synth.L > 4 &&
                                first.synth.L <= prof.trial.cap[0],
                    what + " (trial 1 fails on radius with L " + std::to_string(first.synth.L) + ")");
      } else {
        expect_case(env, v, v.last.synth.L == 4, what + " (L 4)");
      }
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// Fast-path, overflow and pass-0 frames of a profile with trials run none
void test_trial_never(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = profile_l2();
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  const int per_case = options.count > 0 ? options.count : 4;
  for (int i = 0; i < per_case; ++i) {
    for (int kind = 0; kind < 4; ++kind) {
      Frame frame = clean_frame(env.rng, 1, prof);
      rel_fill(env.rng, frame, 2, tkm::kRelMax);
      std::string what;
      if (kind == 0) {
        rel_fill(env.rng, frame, 0, 1);
        what = "fast path";
      } else if (kind == 1) {
        const std::vector<int> flags = pick_columns(env.rng, 64, 6);
        flag_columns(env.rng, frame, 1, flags, false);
        rel_columns(env.rng, frame, pick_columns(env.rng, 64, 8, flags), 0, 0);
        what = "fast path with flags";
      } else if (kind == 2) {
        // Decodable by trial 1 but for the overflow in row 0
        const std::vector<int> weak = pick_columns(env.rng, 64, 4);
        add_errors(env.rng, frame, weak);
        add_errors(env.rng, frame, pick_columns(env.rng, 64, 8, weak));
        rel_columns(env.rng, frame, weak, 0, 0);
        flag_columns(env.rng, frame, 0, pick_columns(env.rng, 64, 17, weak), false);
        what = "overflow";
      } else {
        const std::vector<int> weak = pick_columns(env.rng, 64, uniform(env.rng, 1, 6));
        add_errors(env.rng, frame, weak);
        rel_columns(env.rng, frame, weak, 0, 0);
        what = "decoded by pass 0";
      }
      frame.name = what;
      build_beats(env.rng, frame);
      const Verdict v = judge(env, setup, frame);
      const int want_outcome = kind == 0 || kind == 1 ? tkm::kOutClean
                               : kind == 2             ? tkm::kOutFailed
                                                       : tkm::kOutCorrected;
      expect_case(env, v, v.last.trial == 0 && v.last.outcome == want_outcome &&
                              (kind != 2 || v.last.cause == tkm::kCauseOverflow),
                  what);
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
}

// =============================================================================
// Traffic around a frame in its trials
// =============================================================================
// First beats taken and refused at the ingress, and the clock of the first
// status record
struct StartWatch {
  int      starts = 0;
  bool     in_frame = false;
  uint64_t refused_run = 0;
  uint64_t longest_refused = 0;
  bool     status_seen = false;
  int      starts_at_status = 0;
  uint64_t longest_at_status = 0;

  void sample(const Env& env, const PinsOut& out) {
    if (!env.active()) return;
    const PinsIn& in = env.pins_in();
    if (out.sts_tvalid && in.sts_tready && !status_seen) {
      status_seen = true;
      starts_at_status = starts;
      longest_at_status = longest_refused;
    }
    if (!in.dec_in_tvalid) return;
    if (!out.dec_in_tready) {
      if (!in_frame) longest_refused = std::max(longest_refused, ++refused_run);
      return;
    }
    if (!in_frame) {
      ++starts;
      refused_run = 0;
    }
    in_frame = !in.dec_in_tlast;
  }
};

// An l = 8 frame running all three trials, 15 frames of 52 beats behind it,
// which fill the decode slots and the frame store, and one more that must
// wait. Everything leaves in order.
void test_trial_queue(Env& env, const TrialOptions& options) {
  const tkm::Profile head = profile_l8();
  const tkm::Profile behind = trial_profile(4, 208, {176}, 25, {{8, 19}, {16, 12}, {24, 6}});
  require(env, tkm::frame_beats(4, 208) == 52, "frames behind must take 52 beats");
  commit_ok(env, 1, head);
  commit_ok(env, 2, behind);
  Tracker tracker;
  tracker.attach(env);
  env.watchdog_limit = 50000;

  const int rounds = options.count > 0 ? options.count : 2;
  for (int round = 0; round < rounds; ++round) {
    Verdict v;
    Frame first = search(env, committed(1, head), "all three trials", 50,
                         [&](Rng& rng) { return weak_error_frame(rng, 1, head, 31, 0); },
                         [](const Verdict& d) { return corrected_by(d, 3); }, &v);
    StartWatch watch;
    env.sample_hook = [&](const PinsOut& out) { watch.sample(env, out); };
    send(env, tracker, first, &v);
    for (int i = 0; i < 16; ++i) {
      Frame frame = clean_frame(env.rng, 2, behind);
      const int t = uniform(env.rng, 0, 3) == 0 ? 0 : uniform(env.rng, 10, 34);
      add_errors(env.rng, frame, pick_columns(env.rng, behind.length, t));
      rel_ideal(env.rng, frame);
      frame.name = "behind the trials, " + std::to_string(t) + " error columns";
      build_beats(env.rng, frame);
      const Verdict w = judge(env, committed(2, behind), frame);
      send(env, tracker, frame, &w);
    }
    env.drain();
    env.sample_hook = nullptr;
    std::printf("%s: round %d, %d frames in ahead of the first record, ingress refused for up to "
                "%llu clocks before it\n",
                options.name.c_str(), round, watch.starts_at_status,
                (unsigned long long)watch.longest_at_status);
    if (!env.model_only) {
      require(env, watch.starts_at_status == 16,
              std::to_string(watch.starts_at_status) + " frames in when the head's record left, 16 expected");
      require(env, watch.longest_at_status >= 100,
              "the ingress stalled only " + std::to_string(watch.longest_at_status) +
                  " clocks while the head ran its trials");
    }
  }
  finish(env, tracker, options.name);
}

// Trial frames of l = 2, each followed by frames that keep a unit busy while
// its trial job runs (DR-28): l = 8 frames with flags in every row for the
// erasure unit, or l = 1, N = 32 frames with trials in use, whose syndrome,
// CTX_TRIAL, engine load and evaluator accesses come every few clocks, for the
// context store
void run_busy(Env& env, const TrialOptions& options, bool erasure_load) {
  const tkm::Profile trial = profile_l2();
  tkm::Profile flagged = make_profile(8, 48, {32}, -1, 0);
  flagged.erasure_en = 1;
  const tkm::Profile small = trial_profile(1, 32, {24}, -1, {{2, 3}, {4, 2}});
  commit_ok(env, 1, trial);
  commit_ok(env, 2, flagged);
  commit_ok(env, 3, small);
  Tracker tracker;
  tracker.attach(env);
  env.watchdog_limit = 50000;

  const int rounds = options.count > 0 ? options.count : 12;
  const int extra[3] = {7, 5, 2};
  for (int round = 0; round < rounds; ++round) {
    const int k = 1 + round % 3;
    Verdict v;
    Frame frame = search(env, committed(1, trial), "trial " + std::to_string(k) + " under load", 200,
                         [&](Rng& rng) {
                           return weak_error_frame(rng, 1, trial, trial.trial.erase[k - 1], extra[k - 1]);
                         },
                         [&](const Verdict& d) { return pass0_failed(d) && corrected_by(d, k); }, &v);
    send(env, tracker, frame, &v);

    // Erasure jobs of every row
    for (int i = 0; erasure_load && i < 4; ++i) {
      Frame busy = clean_frame(env.rng, 2, flagged);
      for (int r = 0; r < 8; ++r) add_row_erasures(env.rng, busy, r, uniform(env.rng, 8, 16), 0.5);
      add_errors(env.rng, busy, pick_columns(env.rng, 48, uniform(env.rng, 0, 3)));
      busy.name = "flags in every row";
      build_beats(env.rng, busy);
      const Verdict w = judge(env, committed(2, flagged), busy);
      send(env, tracker, busy, &w);
    }

    // Context store accesses of short frames, some with trials of their own
    for (int i = 0; !erasure_load && i < 24; ++i) {
      Frame quick = clean_frame(env.rng, 3, small);
      add_errors(env.rng, quick, pick_columns(env.rng, 32, uniform(env.rng, 0, 7)));
      rel_ideal(env.rng, quick);
      quick.name = "l = 1, N = 32 frame";
      build_beats(env.rng, quick);
      const Verdict w = judge(env, committed(3, small), quick);
      send(env, tracker, quick, &w);
    }
  }
  finish(env, tracker, options.name);
  for (int k = 1; k <= 3; ++k) {
    require(env, tracker.decided_by_trial[k] >= uint64_t(rounds / 3),
            "too few frames corrected by trial " + std::to_string(k));
  }
}

void test_trial_erasure_busy(Env& env, const TrialOptions& options) { run_busy(env, options, true); }

void test_trial_store_busy(Env& env, const TrialOptions& options) { run_busy(env, options, false); }

// Frames of three profiles decided by every pass or failing after the last
// trial, with input gaps and both output streams stalling at random
void test_trial_backpressure(Env& env, const TrialOptions& options) {
  const tkm::Profile profs[3] = {profile_l1(), profile_l2(), profile_dr27()};
  const int other[3][4] = {{5, 5, 4, 2}, {8, 7, 5, 2}, {20, 19, 12, 6}};
  for (int p = 0; p < 3; ++p) commit_ok(env, 1 + p, profs[p]);
  Tracker tracker;
  tracker.attach(env);
  env.watchdog_limit = 50000;
  env.dec_in_gaps = GapShape{0.05, 8};
  env.dec_out_ready.shape = ReadyShape{0.3, 0.01, 300};
  env.sts_ready.shape = ReadyShape{0.3, 0.01, 300};

  const int frames = options.count > 0 ? options.count : 150;
  for (int i = 0; i < frames; ++i) {
    const int p = uniform(env.rng, 0, 9) < 2 ? 2 : uniform(env.rng, 0, 1);
    const tkm::Profile& prof = profs[p];
    const bool fail = chance(env.rng, 0.2);
    const int k = fail ? 3 : uniform(env.rng, 0, 3);
    const int weak = k == 0 ? 0 : prof.trial.erase[k - 1];
    const int strong = other[p][k] + (fail ? uniform(env.rng, 1, 3) : 0);
    Verdict v;
    Frame frame = search(env, committed(1 + p, prof), "backpressure, pass " + std::to_string(k), 500,
                         [&](Rng& rng) {
                           Frame f = weak_error_frame(rng, 1 + p, prof, weak, strong);
                           if (chance(rng, 0.3)) add_row_erasures(rng, f, 0, 2, 1.0);
                           return f;
                         },
                         [&](const Verdict& d) {
                           return fail ? d.last.outcome == tkm::kOutFailed && d.last.trial == 3
                                       : corrected_by(d, d.last.trial);
                         },
                         &v);
    send(env, tracker, frame, &v);
    if (env.queued() > 20) env.wait_for([&env] { return env.queued() < 10; }, 500000, "ingress");
  }
  finish(env, tracker, options.name);
  env.dec_in_gaps = GapShape{};
  env.dec_out_ready.shape = ReadyShape{};
  env.sts_ready.shape = ReadyShape{};
  for (int k = 0; k <= 3; ++k) {
    require(env, tracker.by_trial[k] >= uint64_t(frames / 10),
            "only " + std::to_string(tracker.by_trial[k]) + " frames with TRIAL " + std::to_string(k));
  }
}

// Frames with flags in both rows fill all 16 slots with the data egress held,
// then trial frames without flags in row 0 take the same slots, whose CTX_ERASED
// words of row 0 still hold the earlier frames' flags
void test_trial_stale_erased(Env& env, const TrialOptions& options) {
  const tkm::Profile prof = profile_l2();
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  const int rounds = options.count > 0 ? options.count : 2;
  const int extra[2][3] = {{7, 5, 2}, {7, 4, 2}};

  // A model-only run ends frames at their last beat, so the block needs time
  // to give back its slots
  auto settle = [&env] {
    env.run(200);
    env.dec_out_ready.release();
    env.drain();
    if (env.model_only) env.run(3000);
  };
  for (int round = 0; round < rounds; ++round) {
    env.dec_out_ready.hold(false);
    for (int i = 0; i < 16; ++i) {
      Frame frame = clean_frame(env.rng, 1, prof);
      for (int r = 0; r < 2; ++r) add_row_erasures(env.rng, frame, r, uniform(env.rng, 4, 8), 0.7);
      add_errors(env.rng, frame, pick_columns(env.rng, 64, uniform(env.rng, 0, 2)));
      rel_fill(env.rng, frame, 0, tkm::kRelMax);
      frame.name = "flags in both rows";
      build_beats(env.rng, frame);
      const Verdict v = judge(env, setup, frame);
      send(env, tracker, frame, &v);
    }
    env.wait_for([&env] { return env.queued() == 0; }, 20000, "16 frames with flags to go in");
    settle();
    env.dec_out_ready.hold(false);
    for (int i = 0; i < 16; ++i) {
      const int k = 1 + i % 3;
      const bool row1 = i % 2 == 1;
      Verdict v;
      Frame frame = search(env, setup, std::string("trial ") + std::to_string(k) +
                                           (row1 ? ", flags in row 1 alone" : ", no flags"),
                           500,
                           [&](Rng& rng) {
                             Frame f = weak_error_frame(rng, 1, prof, prof.trial.erase[k - 1],
                                                        extra[row1 ? 1 : 0][k - 1]);
                             if (row1) {
                               const std::vector<int> flags = pick_columns(rng, 64, 2);
                               flag_columns(rng, f, 1, flags, true);
                               rel_columns(rng, f, flags, 2, tkm::kRelMax);
                             }
                             return f;
                           },
                           [&](const Verdict& d) {
                             return pass0_failed(d) && corrected_by(d, k) && d.flags(0) == 0;
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
    env.wait_for([&env] { return env.queued() == 0; }, 20000, "16 trial frames to go in");
    settle();
  }
  finish(env, tracker, options.name);
}

// Closes without beats, closes that are not ok and frames with TRIALS = 0
// among frames with trials, each list paired with its own frame
void test_trial_empty_lists(Env& env, const TrialOptions& options) {
  const tkm::Profile with = profile_l1();
  tkm::Profile without = with;
  without.trial = tkm::TrialCfg{};
  commit_ok(env, 1, with);
  commit_ok(env, 2, without);
  Tracker tracker;
  tracker.attach(env);
  tkm::HdrCfg disabled;
  env.write_hdr_cfg(disabled);

  const int frames = options.count > 0 ? options.count : 80;
  const int extra[3] = {5, 4, 2};
  for (int i = 0; i < frames; ++i) {
    const int kind = uniform(env.rng, 0, 6);
    if (kind <= 2) {
      const int k = 1 + kind;
      Verdict v;
      Frame frame = search(env, committed(1, with), "trial " + std::to_string(k), 200,
                           [&](Rng& rng) {
                             return weak_error_frame(rng, 1, with, with.trial.erase[k - 1], extra[k - 1]);
                           },
                           [&](const Verdict& d) { return pass0_failed(d) && corrected_by(d, k); }, &v);
      send(env, tracker, frame, &v);
      continue;
    }
    Frame frame;
    if (kind == 3) {
      frame = noise_frame(env.rng, uniform(env.rng, 3, 15), uniform(env.rng, 1, 5));
      frame.name = "uncommitted profile, close without beats";
      if (chance(env.rng, 0.3)) {
        frame.beats.front().header = true;
        frame.header = true;
        frame.name = "header frame with headers disabled, close without beats";
      }
    } else if (kind == 4) {
      frame = weak_error_frame(env.rng, 1, with, 4, 5);
      build_beats(env.rng, frame);
      if (chance(env.rng, 0.5)) {
        make_short(env.rng, frame);
        frame.name = "short frame";
      } else {
        make_long(env.rng, frame);
        frame.name = "long frame";
      }
    } else {
      // TRIALS = 0, decoded by pass 0 or failed
      frame = weak_error_frame(env.rng, 2, without, 4, uniform(env.rng, 0, 8));
      frame.name = "TRIALS 0, " + frame.name;
      build_beats(env.rng, frame);
      const Verdict v = judge(env, committed(2, without), frame);
      expect_case(env, v, v.last.trial == 0, "TRIALS 0");
      send(env, tracker, frame, &v);
      continue;
    }
    send(env, tracker, frame);
  }
  finish(env, tracker, options.name);
}

// Bypass frames, whose descriptors do not wait for their empty lists, mixed
// behind N = 255 frames with trials in use, with flags in every row and trial
// jobs on the context store. Each bypass frame's slot comes back soon after
// its close, and the selection unit's assertions fire if a slot is taken
// again before its list has been taken.
enum class Bypass { kProfileError, kHeaderOff, kShort, kLong, kNoTrials, kSmall, kCount };

const char* bypass_name(Bypass kind) {
  switch (kind) {
    case Bypass::kProfileError: return "profile error";
    case Bypass::kHeaderOff:    return "header with headers off";
    case Bypass::kShort:        return "short frame";
    case Bypass::kLong:         return "long frame";
    case Bypass::kNoTrials:     return "TRIALS 0";
    case Bypass::kSmall:        return "l = 1, N = 32 with trials";
    default:                    return "";
  }
}

// Every frame in arrival order. A list is taken no earlier than the
// selection unit's pipeline allows with the output ready (architecture
// section 10.2): the pass starts 4 clocks after the close once the frames
// ahead have issued their groups, the list leaves 3 clocks after the last
// group and a list with trials in use takes one more clock for its second
// write.
struct FrameTiming {
  int      kind = -1;
  bool     listed = false;
  int      groups = 1;
  uint64_t close = 0;
  uint64_t status = 0;
  int64_t  taken = 0;
};

void test_trial_slot_reuse(Env& env, const TrialOptions& options) {
  const tkm::Profile deep = trial_profile(1, 255, {223}, 16, {{8, 8}, {16, 4}, {24, 0}});
  const tkm::Profile flagged = trial_profile(8, 255, {223}, 28, {{8, 21}, {16, 14}, {24, 7}});
  tkm::Profile dense = make_profile(8, 48, {32}, -1, 0);
  dense.erasure_en = 1;
  tkm::Profile plain = make_profile(1, 32, {24}, -1, 0);
  plain.erasure_en = 1;
  const tkm::Profile small = trial_profile(1, 32, {24}, -1, {{2, 3}, {4, 2}});
  const tkm::Profile* profs[6] = {nullptr, &deep, &flagged, &dense, &plain, &small};
  for (int id = 1; id <= 5; ++id) commit_ok(env, id, *profs[id]);
  env.write_hdr_cfg(tkm::HdrCfg{});
  Tracker tracker;
  env.watchdog_limit = 50000;

  // Starts seen at the ingress, and the close and status record of every
  // bypass frame
  std::vector<uint64_t> starts;
  bool in_frame = false;
  env.sample_hook = [&](const PinsOut& out) {
    if (!env.active()) return;
    const PinsIn& in = env.pins_in();
    if (!in.dec_in_tvalid || !out.dec_in_tready) return;
    if (!in_frame) starts.push_back(env.cycles);
    in_frame = !in.dec_in_tlast;
  };
  std::vector<FrameTiming> timings;
  std::map<std::string, Bypass> kinds;
  env.on_frame_done = [&](const Pending& pending) {
    tracker.done(env, pending);
    FrameTiming timing;
    const auto found = kinds.find(pending.frame.name);
    if (found != kinds.end()) timing.kind = int(found->second);
    timing.listed = pending.frame.kind == Kind::kGood && pending.committed &&
                    pending.prof.trial.count > 0;
    timing.groups = timing.listed ? (pending.prof.length + 31) / 32 : 1;
    timing.close = pending.last_in_cycle;
    timing.status = pending.status_cycle;
    timings.push_back(timing);
  };

  uint64_t serial = 0;
  auto judged = [&](Frame frame, int id) {
    build_beats(env.rng, frame);
    const Verdict v = judge(env, committed(id, *profs[id]), frame);
    send(env, tracker, frame, &v);
  };
  auto bypass = [&](Bypass kind) {
    Frame frame;
    const int id = chance(env.rng, 0.5) ? 1 : 5;
    switch (kind) {
      case Bypass::kProfileError:
        frame = noise_frame(env.rng, uniform(env.rng, 6, 15), uniform(env.rng, 1, 3));
        break;
      case Bypass::kHeaderOff:
        frame = noise_frame(env.rng, uniform(env.rng, 0, 15), uniform(env.rng, 1, 4));
        frame.beats.front().header = true;
        frame.header = true;
        break;
      case Bypass::kShort:
      case Bypass::kLong:
        frame = clean_frame(env.rng, id, *profs[id]);
        add_errors(env.rng, frame, pick_columns(env.rng, profs[id]->length, uniform(env.rng, 0, 4)));
        rel_ideal(env.rng, frame);
        build_beats(env.rng, frame);
        if (kind == Bypass::kShort) {
          make_short(env.rng, frame);
        } else {
          make_long(env.rng, frame);
        }
        break;
      case Bypass::kNoTrials:
      case Bypass::kSmall: {
        const int use = kind == Bypass::kNoTrials ? 4 : 5;
        frame = clean_frame(env.rng, use, *profs[use]);
        const int t = chance(env.rng, 0.6) ? 0 : uniform(env.rng, 1, 7);
        add_errors(env.rng, frame, pick_columns(env.rng, 32, t));
        rel_ideal(env.rng, frame);
        frame.name = std::string("bypass ") + std::to_string(serial++) + ", " + bypass_name(kind);
        kinds[frame.name] = kind;
        judged(frame, use);
        return;
      }
      default:
        break;
    }
    frame.name = std::string("bypass ") + std::to_string(serial++) + ", " + bypass_name(kind);
    kinds[frame.name] = kind;
    send(env, tracker, frame);
  };

  const int rounds = options.count > 0 ? options.count : 240;
  for (int round = 0; round < rounds; ++round) {
    // N = 255 with trials in use: clean, decoded on pass 0, or running its
    // trials, and at l = 8 with flags in every row
    const int head = uniform(env.rng, 0, 9);
    if (head <= 6) {
      Frame frame = clean_frame(env.rng, 1, deep);
      const int t = head <= 2 ? 0 : head <= 4 ? uniform(env.rng, 1, 16) : uniform(env.rng, 17, 24);
      add_errors(env.rng, frame, pick_columns(env.rng, 255, t));
      rel_ideal(env.rng, frame);
      frame.name = "l = 1, N = 255, " + std::to_string(t) + " error columns";
      judged(frame, 1);
    } else if (head == 7) {
      Frame frame = clean_frame(env.rng, 2, flagged);
      for (int r = 0; r < 8; ++r) add_row_erasures(env.rng, frame, r, uniform(env.rng, 1, 4), 0.5);
      add_errors(env.rng, frame, pick_columns(env.rng, 255, uniform(env.rng, 0, 24)));
      rel_ideal(env.rng, frame);
      frame.name = "l = 8, N = 255, flags in every row";
      judged(frame, 2);
    } else {
      for (int i = uniform(env.rng, 1, 3); i > 0; --i) {
        Frame frame = clean_frame(env.rng, 3, dense);
        for (int r = 0; r < 8; ++r) add_row_erasures(env.rng, frame, r, uniform(env.rng, 4, 16), 0.5);
        frame.name = "l = 8, N = 48, flags in every row";
        judged(frame, 3);
      }
    }

    // A burst of bypass frames, often of one kind
    const int burst = uniform(env.rng, 1, 24);
    const bool single = chance(env.rng, 0.5);
    const Bypass only = Bypass(uniform(env.rng, 0, int(Bypass::kCount) - 1));
    for (int i = 0; i < burst; ++i) {
      bypass(single ? only : Bypass(uniform(env.rng, 0, int(Bypass::kCount) - 1)));
    }
    if (env.queued() > 40) env.wait_for([&env] { return env.queued() < 16; }, 500000, "ingress");
  }
  finish(env, tracker, options.name);
  env.sample_hook = nullptr;
  env.on_frame_done = nullptr;

  // Tightest margins seen at the ports
  const int kinds_count = int(Bypass::kCount);
  int64_t pass = 0;
  int64_t taken = 0;
  for (size_t i = 0; i < timings.size(); ++i) {
    FrameTiming& timing = timings[i];
    const int64_t close = int64_t(timing.close);
    pass = i == 0 ? close + 4 : std::max(close + 4, pass + timings[i - 1].groups);
    taken = std::max(pass + timing.groups + 3 + (timing.listed ? 1 : 0), i == 0 ? 0 : taken + 1);
    timing.taken = taken;
  }
  std::vector<int64_t> to_status(size_t(kinds_count), INT64_MAX);
  std::vector<int64_t> to_start(size_t(kinds_count), INT64_MAX);
  std::vector<int64_t> after_list(size_t(kinds_count), INT64_MAX);
  std::vector<uint64_t> seen(size_t(kinds_count), 0);
  size_t bypassed = 0;
  for (const FrameTiming& timing : timings) {
    if (timing.kind < 0) continue;
    const size_t k = size_t(timing.kind);
    ++seen[k];
    ++bypassed;
    to_status[k] = std::min(to_status[k], int64_t(timing.status) - int64_t(timing.close));
    const auto next = std::upper_bound(starts.begin(), starts.end(), timing.status);
    if (next != starts.end()) {
      to_start[k] = std::min(to_start[k], int64_t(*next) - int64_t(timing.close));
      after_list[k] = std::min(after_list[k], int64_t(*next) - timing.taken);
    }
  }
  int64_t tightest = INT64_MAX;
  for (int k = 0; k < kinds_count; ++k) {
    if (seen[size_t(k)] == 0) continue;
    tightest = std::min(tightest, after_list[size_t(k)]);
    std::printf("%s: %s, %llu frames, at least %lld clocks from the close to the status record, "
                "%lld to the next first beat after it, and that beat at least %lld clocks after "
                "the earliest take of the frame's list\n",
                options.name.c_str(), bypass_name(Bypass(k)), (unsigned long long)seen[size_t(k)],
                (long long)to_status[size_t(k)], (long long)to_start[size_t(k)],
                (long long)after_list[size_t(k)]);
  }
  std::printf("%s: %zu bypass frames, %zu starts, a start at least %lld clocks after the earliest "
              "list take of every bypass frame whose record was out\n",
              options.name.c_str(), bypassed, starts.size(), (long long)tightest);
  for (int k = 0; k < kinds_count; ++k) {
    require(env, seen[size_t(k)] > 0, std::string("no bypass frame of kind ") + bypass_name(Bypass(k)));
  }
  require(env, tracker.by_trial[3] > 0, "no frame ran every trial");
}

// A profile's trial word committed while its frames run their trials. Each
// frame keeps the word of its first beat.
void test_trial_commit_live(Env& env, const TrialOptions& options) {
  const tkm::Profile three = profile_dr27();
  tkm::Profile one = three;
  one.trial = make_trials({{8, 19}});
  Tracker tracker;
  tracker.attach(env);
  env.watchdog_limit = 50000;

  const int rounds = options.count > 0 ? options.count : 2;
  for (int round = 0; round < 2 * rounds; ++round) {
    const tkm::Profile& prof = round % 2 == 0 ? three : one;
    commit_ok(env, 3, prof);
    if (round > 0 && !env.model_only) {
      require(env, env.outstanding() > 0, "every frame had left before the commit ended");
    }
    for (int i = 0; i < 4; ++i) {
      Verdict v;
      const bool three_trials = prof.trial.count == 3;
      Frame frame = search(env, committed(3, prof),
                           three_trials ? "TRIALS 3, decided by trial 3" : "TRIALS 1, fails in trial 1",
                           50, [&](Rng& rng) { return weak_error_frame(rng, 3, prof, 30, 0); },
                           [&](const Verdict& d) {
                             return three_trials ? corrected_by(d, 3)
                                                 : d.last.trial == 1 && d.last.outcome == tkm::kOutFailed;
                           },
                           &v);
      send(env, tracker, frame, &v);
    }
    env.wait_for([&env] { return env.queued() == 0; }, 20000, "the frames to go in");
  }
  finish(env, tracker, options.name);
}

// =============================================================================
// Header frames
// =============================================================================
// HDR_TRIAL valid for the header's code, and breaking each rule, which runs
// no trial and is no header cause (DR-29)
void test_hdr_trial(Env& env, const TrialOptions& options) {
  const tkm::Profile narrow = make_profile(1, 64, {48}, -1, 0);
  const tkm::Profile hetero = make_profile(2, 64, {48, 60}, -1, 0);
  tkm::HdrCfg cfg;
  cfg.enable = 1;
  cfg.cap = 8;
  cfg.erasure_en = 1;
  env.write_hdr_cfg(cfg);
  Tracker tracker;
  tracker.attach(env);

  struct Word {
    Trials      trials;
    int         count;
    bool        narrow_code;
    std::string what;
  };
  const std::vector<Word> words = {
      {{{4, 6}, {8, 4}, {12, 2}}, 3, true, "valid"},
      {{{0, 6}, {8, 4}, {12, 2}}, 3, true, "rule a, e_1 0"},
      {{{4, 6}, {4, 4}, {12, 2}}, 3, true, "rule a, e_2 equal to e_1"},
      {{{4, 6}, {8, 4}, {40, 2}}, 3, true, "rule b, e_3 40"},
      {{{4, 6}, {8, 4}, {17, 0}}, 3, true, "rule c, e_3 17"},
      {{{4, 7}, {8, 4}, {12, 2}}, 3, true, "rule d, c_1 7"},
      {{{4, 6}, {63, 63}, {63, 63}}, 1, true, "TRIALS 1, later fields unchecked"},
      {{{2, 2}}, 1, false, "valid on rows of redundancy 16 and 4"},
      {{{2, 3}}, 1, false, "rule e in row 1 alone, c_1 3"},
      {{{5, 0}}, 1, false, "rule c in row 1 alone, e_1 5"},
  };
  const int per_case = options.count > 0 ? options.count : 3;
  const int extra[3] = {5, 4, 2};
  for (const Word& word : words) {
    tkm::TrialCfg trial = make_trials(word.trials);
    trial.count = word.count;

    // Frames capture HDR_TRIAL at their first beat
    env.wait_for([&env] { return env.queued() == 0; }, 20000, "the header frames to go in");
    env.write_hdr_trial(trial);
    if (env.erasure_built && !env.model_only) {
      expect_read(env, TK_IRS_HDR_TRIAL0, trial_word(trial, 0), "HDR_TRIAL0");
      expect_read(env, TK_IRS_HDR_TRIAL1, trial_word(trial, 1), "HDR_TRIAL1");
    }
    const tkm::Profile& code = word.narrow_code ? narrow : hetero;
    tkm::Profile checked = code;
    checked.trial = trial;
    const bool valid = tkm::check_trials(checked) == 0;
    require(env, valid == (word.what.rfind("rule", 0) != 0), "the model's rules disagree on " + word.what);

    Setup setup;
    setup.header = true;
    setup.hdr = cfg;
    setup.hdr_trial = trial;
    tkm::Profile reference = code;
    reference.trial = word.narrow_code ? make_trials({{4, 6}, {8, 4}, {12, 2}}) : make_trials({{2, 2}});
    Setup valid_setup = setup;
    valid_setup.hdr_trial = reference.trial;
    for (int i = 0; i < per_case; ++i) {
      const int k = word.narrow_code ? 1 + i % (word.count == 1 ? 1 : 3) : 1;
      auto make = [&](Rng& rng) {
        Frame frame = word.narrow_code ? weak_error_frame(rng, 0, code, reference.trial.erase[k - 1], extra[k - 1])
                                       : weak_error_frame(rng, 0, code, 2, uniform(rng, 3, 6));
        set_header(rng, frame, uniform(rng, 0, tkm::kHdrT));
        frame.profile = uniform(rng, 0, 15);
        build_beats(rng, frame);
        return frame;
      };

      // A frame that runs trial k under the valid word of its code
      Verdict with;
      Frame frame = search(env, valid_setup, "header frame, " + word.what, 500, make,
                           [&](const Verdict& d) {
                             return pass0_failed(d) && d.last.trial == k &&
                                    (!word.narrow_code || corrected_by(d, k));
                           },
                           &with);
      const Verdict v = judge(env, setup, frame);
      if (valid) {
        expect_case(env, v, v.last.trial == with.last.trial && v.last.outcome == with.last.outcome,
                    word.what + ", runs its trials");
      } else {
        expect_case(env, v, v.last.trial == 0 && v.last.outcome == tkm::kOutFailed &&
                                v.last.cause != tkm::kCauseHeader,
                    word.what + ", pass 0 alone");
      }
      send(env, tracker, frame, &v);
    }
  }

  // One word, valid for the l = 1 code and breaking rule c in row 1 of the
  // l = 2 code, on both codes in turn
  env.wait_for([&env] { return env.queued() == 0; }, 20000, "the header frames to go in");
  const tkm::TrialCfg shared = make_trials({{4, 6}, {8, 4}, {12, 2}});
  env.write_hdr_trial(shared);
  Setup setup;
  setup.header = true;
  setup.hdr = cfg;
  setup.hdr_trial = shared;
  Setup hetero_valid = setup;
  hetero_valid.hdr_trial = make_trials({{2, 2}});
  for (int i = 0; i < 2 * per_case; ++i) {
    const bool on_narrow = i % 2 == 0;
    auto make = [&](Rng& rng) {
      Frame frame = on_narrow ? weak_error_frame(rng, 0, narrow, 4, 5)
                              : weak_error_frame(rng, 0, hetero, 2, uniform(rng, 3, 6));
      set_header(rng, frame, uniform(rng, 0, tkm::kHdrT));
      frame.profile = uniform(rng, 0, 15);
      build_beats(rng, frame);
      return frame;
    };
    Verdict v;
    Frame frame = search(env, on_narrow ? setup : hetero_valid,
                         on_narrow ? "shared word, l = 1 code" : "shared word, l = 2 code", 500, make,
                         [&](const Verdict& d) {
                           return pass0_failed(d) && d.last.trial == 1 &&
                                  (!on_narrow || corrected_by(d, 1));
                         },
                         &v);
    if (!on_narrow) {
      v = judge(env, setup, frame);
      expect_case(env, v, v.last.trial == 0 && v.last.outcome == tkm::kOutFailed,
                  "shared word breaking rule c on the l = 2 code");
    }
    send(env, tracker, frame, &v);
  }
  finish(env, tracker, options.name);
}

// Header frames and committed-profile frames in random order at full rate,
// then with gaps, every frame decided by a trial. A header frame's beats wait
// in the delay buffer, and the frames behind it take their REL through it.
void test_hdr_trial_mix(Env& env, const TrialOptions& options) {
  const tkm::Profile committed_code = profile_l2();
  const tkm::Profile header_code = make_profile(1, 64, {48}, -1, 0);
  commit_ok(env, 1, committed_code);
  tkm::HdrCfg cfg;
  cfg.enable = 1;
  cfg.cap = 8;
  cfg.erasure_en = 1;
  env.write_hdr_cfg(cfg);
  const tkm::TrialCfg trial = make_trials({{4, 6}, {8, 4}, {12, 2}});
  env.write_hdr_trial(trial);
  Setup header;
  header.header = true;
  header.hdr = cfg;
  header.hdr_trial = trial;
  const Setup committed_setup = committed(1, committed_code);
  Tracker tracker;
  tracker.attach(env);

  const int frames = options.count > 0 ? options.count : 40;
  const int extra[2][3] = {{5, 4, 2}, {7, 5, 2}};
  for (int phase = 0; phase < 3; ++phase) {
    env.dec_in_gaps = phase == 1 ? GapShape{0.3, 6} : GapShape{};

    // Last, HDR_CFG without erasures, so header frames take no flags and
    // their flagged columns stay candidates
    if (phase == 2) {
      cfg.erasure_en = 0;
      env.write_hdr_cfg(cfg);
      header.hdr = cfg;
    }
    for (int i = 0; i < frames; ++i) {
      const bool is_header = chance(env.rng, 0.5);
      const int k = uniform(env.rng, 1, 3);
      const tkm::Profile& code = is_header ? header_code : committed_code;
      const int e = (is_header ? trial : committed_code.trial).erase[k - 1];
      Verdict v;
      Frame frame = search(env, is_header ? header : committed_setup,
                           std::string(is_header ? "header" : "committed") + " frame, trial " +
                               std::to_string(k),
                           500,
                           [&](Rng& rng) {
                             Frame f = weak_error_frame(rng, is_header ? 0 : 1, code, e,
                                                        extra[is_header ? 0 : 1][k - 1]);
                             if (is_header && phase == 2) {
                               for (int c = 0; c < code.length; ++c) {
                                 const bool weak = f.rel[0][size_t(c)] <= 1;
                                 if (chance(rng, weak ? 0.5 : 0.1)) f.flags[0][size_t(c)] = 1;
                               }
                             }
                             if (is_header) {
                               set_header(rng, f, uniform(rng, 0, 4));
                               f.profile = uniform(rng, 0, 15);
                             }
                             build_beats(rng, f);
                             return f;
                           },
                           [&](const Verdict& d) { return pass0_failed(d) && corrected_by(d, k); }, &v);
      send(env, tracker, frame, &v);
    }
    env.drain();
  }
  env.dec_in_gaps = GapShape{};
  finish(env, tracker, options.name);
}

// =============================================================================
// Statistics
// =============================================================================
// ERASURES and the erasure counter count trial columns with the profile's
// erasure enable off, where flags are ignored and flagged columns are
// candidates (DR-31)
void test_trial_erasures_off(Env& env, const TrialOptions& options) {
  tkm::Profile prof = profile_l1();
  prof.erasure_en = 0;
  commit_ok(env, 1, prof);
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  const int frames = options.count > 0 ? options.count : 12;
  const int extra[3] = {5, 4, 2};
  int flagged_trial_columns = 0;
  uint64_t erasures = 0;
  for (int i = 0; i < frames; ++i) {
    const int k = i % 4;
    Verdict v;
    Frame frame = search(env, setup, "erasure enable off, TRIAL " + std::to_string(k), 500,
                         [&](Rng& rng) {
                           Frame f = k == 0 ? weak_error_frame(rng, 1, prof, 2, 4)
                                            : weak_error_frame(rng, 1, prof, prof.trial.erase[k - 1],
                                                               extra[k - 1]);
                           // Flags on weak error symbols and elsewhere, all ignored
                           for (int c = 0; c < 64; ++c) {
                             const bool weak = f.rel[0][size_t(c)] <= 1;
                             if (chance(rng, weak ? 0.5 : 0.1)) f.flags[0][size_t(c)] = 1;
                           }
                           return f;
                         },
                         [&](const Verdict& d) {
                           return k == 0 ? d.last.trial == 0 && d.last.outcome == tkm::kOutCorrected
                                         : pass0_failed(d) && corrected_by(d, k);
                         },
                         &v);
    const int want = k == 0 ? 0 : prof.rows * prof.trial.erase[k - 1];
    expect_case(env, v, v.last.erasures == want, "ERASURES " + std::to_string(want));
    for (int c : v.last.trial_cols) flagged_trial_columns += frame.flags[0][size_t(c)] ? 1 : 0;
    erasures += uint64_t(v.last.erasures);
    send(env, tracker, frame, &v);
  }
  require(env, flagged_trial_columns > 0, "no flagged column was taken by a trial");
  finish(env, tracker, options.name);
  if (env.model_only) return;
  env.check_stats();
  expect_read(env, TK_IRS_ERASURES, uint32_t(erasures), "ERASURES counter");
  expect_read(env, TK_IRS_FRAMES_TRIAL, uint32_t(tracker.frames_trial), "FRAMES_TRIAL");
  expect_read(env, TK_IRS_TRIALS_RUN, uint32_t(tracker.trials_run), "TRIALS_RUN");
}

// =============================================================================
// Reset
// =============================================================================
// Resets swept over the life of a frame that runs all three trials, each
// followed by a register write and a frame in the first clock after it, then
// decodes that need every trial
// other[k] error columns beside the e_k weak ones make a frame decided by pass k
void run_reset(Env& env, const TrialOptions& options, const tkm::Profile& prof,
               const std::array<int, 4>& other, int per_trial) {
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  auto probe = [&](int k) {
    Verdict v;
    Frame frame = search(env, setup, "pass " + std::to_string(k) + " around resets", 200,
                         [&](Rng& rng) {
                           return weak_error_frame(rng, 1, prof, k == 0 ? 0 : prof.trial.erase[k - 1],
                                                   other[size_t(k)]);
                         },
                         [&](const Verdict& d) {
                           return (k == 0) != pass0_failed(d) && corrected_by(d, k);
                         },
                         &v);
    send(env, tracker, frame, &v);
  };

  // Clocks from the last beat to the last egress beat of frames decided by
  // each pass. Trial k runs between spans k - 1 and k, shifted by the
  // evaluator and the egress, which every pass shares.
  commit_ok(env, 1, prof);
  int spans[4] = {};
  for (int k = 0; k <= 3; ++k) {
    probe(k);
    env.wait_for([&env] { return env.queued() == 0; }, 2000, "the probe frame to go in");
    const uint64_t last_beat = env.cycles;
    env.drain();
    spans[k] = int(env.cycles - last_beat);
  }
  std::printf("%s: decoded %d, %d, %d and %d clocks after the last beat by passes 0 to 3\n",
              options.name.c_str(), spans[0], spans[1], spans[2], spans[3]);
  if (!env.model_only) {
    require(env, spans[0] < spans[1] && spans[1] < spans[2] && spans[2] < spans[3],
            "each trial must add to the decode time");
  }
  const int span = std::max(60, spans[3]);
  const int step = options.count > 0 ? options.count : std::max(1, span / per_trial);
  int in_trial[4] = {};

  int resets = 0;
  for (int delay = 0; delay <= span + 8; delay += step) {
    probe(3);
    env.wait_for([&env] { return env.queued() == 0; }, 2000, "the probe frame to go in");
    env.run(uint64_t(delay));
    for (int k = 1; k <= 3; ++k) in_trial[k] += delay >= spans[k - 1] && delay < spans[k];

    env.assert_reset();
    tracker.wants.clear();
    env.run(3);
    const uint32_t staged = 0x00030201u | (uint32_t(delay & 0x1f) << 24);
    env.sts_ready.hold(true);
    env.dec_out_ready.hold(true);
    Frame noise = noise_frame(env.rng, 1, 3);
    noise.name = "first clock after reset";
    send(env, tracker, noise);
    env.apb_queue(true, TK_IRS_STAGE_TRIAL0, staged);
    env.release_reset();
    bool setup_seen = false;
    env.sample_hook = [&](const PinsOut&) {
      setup_seen = setup_seen || (env.pins_in().apb_psel && !env.pins_in().apb_penable);
    };
    env.cycle();
    env.sample_hook = nullptr;
    require(env, setup_seen, "no APB setup phase in the first clock after the reset at " +
                                 std::to_string(delay));
    env.wait_for([&env] { return env.apb_idle(); }, 100, "the first access");
    if (!env.model_only) {
      expect_read(env, TK_IRS_STAGE_TRIAL0, env.erasure_built ? staged : 0u, "STAGE_TRIAL0 after reset");
    }
    env.sts_ready.release();
    env.dec_out_ready.release();
    ++resets;

    commit_ok(env, 1, prof);
    probe(3);
    probe(1);
    env.drain();
  }
  std::printf("%s: %d resets, every %d clocks, %d, %d and %d between the spans of trials 1 to 3\n",
              options.name.c_str(), resets, step, in_trial[1], in_trial[2], in_trial[3]);
  if (!env.model_only) {
    for (int k = 1; k <= 3; ++k) {
      require(env, in_trial[k] >= 5, "only " + std::to_string(in_trial[k]) +
                                         " resets fell in the time of trial " + std::to_string(k));
    }
  }
  finish(env, tracker, options.name);
}

void test_trial_reset(Env& env, const TrialOptions& options) {
  run_reset(env, options, profile_l1(), {5, 5, 4, 2}, 120);
}

// l = 4, N = 64 with trial radii 9, 6 and 3, where each trial job has four rows
void test_trial_reset_l4(Env& env, const TrialOptions& options) {
  run_reset(env, options, trial_profile(4, 64, {48}, -1, {{4, 9}, {8, 6}, {12, 3}}), {8, 9, 6, 3}, 100);
}

// =============================================================================
// Build options
// =============================================================================
// Trial registers, commit rules and frames in every build. Without erasures
// the registers read 0, no commit is refused for its trial word, and frames
// run pass 0 alone with ERASURES 0.
void test_trial_options(Env& env, const TrialOptions& options) {
  const bool built = env.erasure_built;
  const uint32_t all = 0xffffffffu;
  const uint32_t mask0 = TK_IRS_TRIAL0_TRIALS_MASK | TK_IRS_TRIAL0_E_MASK(1) | TK_IRS_TRIAL0_E_MASK(2) |
                         TK_IRS_TRIAL0_E_MASK(3);
  const uint32_t mask1 = TK_IRS_TRIAL1_C_MASK(1) | TK_IRS_TRIAL1_C_MASK(2) | TK_IRS_TRIAL1_C_MASK(3);
  const struct {
    uint32_t    addr;
    uint32_t    mask;
    const char* name;
  } registers[] = {{TK_IRS_STAGE_TRIAL0, mask0, "STAGE_TRIAL0"},
                   {TK_IRS_STAGE_TRIAL1, mask1, "STAGE_TRIAL1"},
                   {TK_IRS_HDR_TRIAL0, mask0, "HDR_TRIAL0"},
                   {TK_IRS_HDR_TRIAL1, mask1, "HDR_TRIAL1"}};
  const tkm::Profile prof = profile_l1();
  if (!env.model_only) {
    for (const auto& reg : registers) {
      env.write(reg.addr, all);
      expect_read(env, reg.addr, built ? reg.mask : 0u, reg.name);
      env.write(reg.addr, 0);
    }
    env.write_hdr_trial(tkm::TrialCfg{});

    // A word that breaks rule a is refused only with erasures
    tkm::Profile broken = prof;
    broken.trial = make_trials({{0, 6}});
    const int reason = env.commit(1, broken);
    require(env, reason == (built ? int(TK_IRS_REASON_TRIAL) : 0),
            "commit of a word breaking rule a gave reason " + std::to_string(reason));
    if (!built) {
      expect_read(env, TK_IRS_PROF_TRIAL0(1), 0, "PROF_TRIAL0 without erasures");
      expect_read(env, TK_IRS_PROF_TRIAL1(1), 0, "PROF_TRIAL1 without erasures");
    }
  }
  commit_ok(env, 1, prof);
  if (!env.model_only) {
    expect_read(env, TK_IRS_PROF_TRIAL0(1), built ? trial_word(prof.trial, 0) : 0u, "PROF_TRIAL0");
    expect_read(env, TK_IRS_PROF_TRIAL1(1), built ? trial_word(prof.trial, 1) : 0u, "PROF_TRIAL1");
  }

  // Frames that need each trial
  const Setup setup = committed(1, prof);
  Tracker tracker;
  tracker.attach(env);
  const int extra[3] = {5, 3, 1};
  const int per_case = options.count > 0 ? options.count : 2;
  for (int k = 1; k <= 3; ++k) {
    for (int i = 0; i < per_case; ++i) {
      Verdict v;
      Frame frame = search(env, setup, "frame for trial " + std::to_string(k), 200,
                           [&](Rng& rng) {
                             Frame f = weak_error_frame(rng, 1, prof, prof.trial.erase[k - 1], extra[k - 1]);
                             add_row_erasures(rng, f, 0, 2, 1.0);
                             return f;
                           },
                           [&](const Verdict& d) {
                             return pass0_failed(d) && (built ? corrected_by(d, k) : d.last.trial == 0);
                           },
                           &v);
      if (!built) expect_case(env, v, v.last.erasures == 0, "ERASURES 0 without erasures");
      send(env, tracker, frame, &v);
    }
  }
  finish(env, tracker, options.name);
  if (!env.model_only) {
    expect_read(env, TK_IRS_FRAMES_TRIAL, uint32_t(tracker.frames_trial), "FRAMES_TRIAL");
    expect_read(env, TK_IRS_TRIALS_RUN, uint32_t(tracker.trials_run), "TRIALS_RUN");
  }
}

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
const std::map<std::string, TrialTestFn>& trial_registry() {
  static const std::map<std::string, TrialTestFn> tests = {
      {"trial_ties", test_trial_ties},
      {"trial_equal_rel", test_trial_equal_rel},
      {"trial_candidates", test_trial_candidates},
      {"trial_no_fit", test_trial_no_fit},
      {"trial_hetero", test_trial_hetero},
      {"trial_full_row", test_trial_full_row},
      {"trial_dr27", test_trial_dr27},
      {"trial_causes", test_trial_causes},
      {"trial_ambiguous", test_trial_ambiguous},
      {"trial_located", test_trial_located},
      {"trial_flag_radius", test_trial_flag_radius},
      {"trial_never", test_trial_never},
      {"trial_queue", test_trial_queue},
      {"trial_erasure_busy", test_trial_erasure_busy},
      {"trial_store_busy", test_trial_store_busy},
      {"trial_backpressure", test_trial_backpressure},
      {"trial_stale_erased", test_trial_stale_erased},
      {"trial_empty_lists", test_trial_empty_lists},
      {"trial_commit_live", test_trial_commit_live},
      {"trial_slot_reuse", test_trial_slot_reuse},
      {"hdr_trial", test_hdr_trial},
      {"hdr_trial_mix", test_hdr_trial_mix},
      {"trial_erasures_off", test_trial_erasures_off},
      {"trial_reset", test_trial_reset},
      {"trial_reset_l4", test_trial_reset_l4},
      {"trial_options", test_trial_options},
  };
  return tests;
}

}  // namespace

bool trial_corner_test_known(const std::string& test) {
  return trial_registry().count(test) != 0;
}

int run_trial_corner_test(int argc, char** argv) {
  TrialOptions options;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (arg == "--test") {
      options.test = value();
    } else if (arg == "--name") {
      options.name = value();
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--count") {
      options.count = std::atoi(value().c_str());
    }
  }
  if (options.name.empty()) options.name = options.test;
  const std::string name = options.name;
  const auto found = trial_registry().find(options.test);
  if (found == trial_registry().end()) {
    std::printf("TEST %s: FAIL unknown test\n", name.c_str());
    return 1;
  }

  std::string failure;
  try {
    Env env(argc, argv, options.seed);
    try {
      found->second(env, options);
      env.drive_hook = nullptr;
      env.sample_hook = nullptr;
      env.on_frame_done = nullptr;
      env.drain();
      env.expect_silence(200);
      env.check_lambda_coverage();
    } catch (const TestFailure& error) {
      failure = error.what();
    }
    env.on_frame_done = nullptr;
    env.report_rate(name);
    std::printf("%s: lambda checks: %llu\n", name.c_str(), (unsigned long long)env.lambda_checks);
  } catch (const std::exception& error) {
    if (failure.empty()) failure = error.what();
  }

  if (!failure.empty()) {
    std::printf("%s\n", failure.c_str());
    std::printf("TEST %s: FAIL %s\n", name.c_str(), failure.substr(0, failure.find('\n')).c_str());
    return 1;
  }
  std::printf("TEST %s: PASS\n", name.c_str());
  return 0;
}

}  // namespace tb
