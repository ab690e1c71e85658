// =============================================================================
// tb_tests_trial.cpp : trial erasure tests and measurements
// =============================================================================
#include "tb_tests_trial.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <sstream>
#include <string>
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
  int         rows = 8;
  int         t = -1;
  int         t_min = -1;
  int         every = 0;
  int         t_deep = -1;
  int         latency_max = 0;
  int         deep_latency_max = 0;
  double      rate_min = 0.0;
  bool        formula = false;
  bool        model_fast = false;
  bool        header = false;
  Reliability reliability = Reliability::kIdeal;
  std::vector<std::string> gen_files;
};

using TrialTestFn = std::function<void(Env&, const TrialOptions&)>;

void require(Env& env, bool condition, const std::string& what) {
  if (!condition) env.fail(what);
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

const char* reliability_name(Reliability kind) {
  return kind == Reliability::kIdeal ? "ideal" : "uninformative";
}

// RS(255,223) at depth l with the trial words of the targets
tkm::Profile target_profile(int rows) {
  if (rows == 1) {
    tkm::Profile prof = make_profile(1, 255, {223}, 16, 0);
    prof.trial = make_trials({{8, 8}, {16, 4}, {24, 0}});
    return prof;
  }
  if (rows == 4) {
    tkm::Profile prof = make_profile(4, 255, {223}, 25, 0);
    prof.trial = make_trials({{8, 19}, {16, 12}, {24, 6}});
    return prof;
  }
  tkm::Profile prof = make_profile(rows, 255, {223}, -1, 0);
  if (rows == 8) prof.trial = make_trials({{8, 21}, {16, 14}, {24, 7}});
  return prof;
}

// A header frame when header_errors is 0 or more, with that many header
// symbols in error
Frame trial_frame(Rng& rng, int profile, const tkm::Profile& prof, int t, Reliability kind,
                  int header_errors = -1) {
  Frame frame = clean_frame(rng, profile, prof);
  if (t > 0) add_column_errors(rng, frame, t, all_rows(prof.rows), false);
  set_reliability(rng, frame, kind);
  if (header_errors >= 0) set_header(rng, frame, header_errors);
  build_beats(rng, frame);
  return frame;
}

// A trial word that keeps the commit rules of the profile, or TRIALS 0 when
// a row has no room for one erased column
tkm::TrialCfg random_trials(Rng& rng, const tkm::Profile& prof) {
  int room = 32;
  for (int r = 0; r < prof.rows; ++r) room = std::min(room, prof.length - prof.dim[r]);
  tkm::TrialCfg cfg;
  cfg.count = std::min(uniform(rng, 1, 3), room);
  int erase = 0;
  for (int k = 1; k <= cfg.count; ++k) {
    erase = uniform(rng, erase + 1, room - (cfg.count - k));
    cfg.erase[k - 1] = erase;
    int sum = 0;
    int smallest = 64;
    for (int r = 0; r < prof.rows; ++r) {
      const int left = prof.length - prof.dim[r] - erase;
      sum += left;
      smallest = std::min(smallest, left);
    }
    cfg.cap[k - 1] = uniform(rng, 0, std::min(sum / (prof.rows + 1), smallest));
  }
  return cfg;
}

void print_trials(const Env& env, const std::string& name) {
  const Tally& tally = env.tally;
  std::printf("%s: frames %llu, by TRIAL %llu %llu %llu %llu, decoded to the sent information "
              "by TRIAL %llu %llu %llu %llu, %llu corrected by a trial, %llu trials run, %llu "
              "successes checked against their trial columns\n",
              name.c_str(), (unsigned long long)tally.frames, (unsigned long long)tally.by_trial[0],
              (unsigned long long)tally.by_trial[1], (unsigned long long)tally.by_trial[2],
              (unsigned long long)tally.by_trial[3], (unsigned long long)tally.decoded_by_trial[0],
              (unsigned long long)tally.decoded_by_trial[1],
              (unsigned long long)tally.decoded_by_trial[2],
              (unsigned long long)tally.decoded_by_trial[3], (unsigned long long)tally.frames_trial,
              (unsigned long long)tally.trials_run, (unsigned long long)tally.trial_checks);
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// Generator frames with REL, committed as profile 1 with the block's trial
// word and first-pass cap
void test_trial_galois(Env& env, const TrialOptions& options) {
  require(env, env.erasure_built, "trial tests need a build with erasures");
  require(env, !options.gen_files.empty(), "no generator files given");
  for (const auto& path : options.gen_files) {
    std::string error;
    std::vector<Frame> frames = read_generator_file(path, &error);
    require(env, !frames.empty(), "generator input: " + error);
    const tkm::Profile prof = frames.front().prof;
    require(env, prof.trial.count > 0, path + " has no trials line");
    env.drain();
    commit_ok(env, 1, prof);
    for (auto& frame : frames) {
      require(env, !frame.rel.empty(), frame.name + " has no rel lines");
      frame.profile = 1;
      frame.prof = prof;
      build_beats(env.rng, frame);
      env.send(frame);
    }
    env.drain();
  }
  print_trials(env, "trial_galois");
  require(env, env.tally.frames_trial > 0, "no frame was corrected by a trial");
  env.check_stats();
}

// Random profiles with random trial words, errors from none to well past the
// cap, REL ideal or uninformative, flags on the profiles with erasures, and
// header frames with a valid HDR_TRIAL or one that breaks rule d, written
// while frames flow. In a build without erasures every trial word must be
// ignored.
void test_trial_random(Env& env, const TrialOptions& options) {
  const int frames = options.count > 0 ? options.count : 300;
  std::vector<tkm::Profile> profs;
  for (int id = 0; id < 8; ++id) {
    const int rows = id == 0 ? 1 : id == 1 ? 8 : uniform(env.rng, 1, 8);
    const int length = id < 2 ? 255 : uniform(env.rng, 64, 255);
    std::vector<int> dims(static_cast<size_t>(rows));
    for (int& dim : dims) dim = length - uniform(env.rng, 8, 32);
    tkm::Profile prof = make_profile(rows, length, dims, -1, uniform(env.rng, 0, 2));
    prof.erasure_en = id >= 4 ? 1 : 0;
    if (id != 7) prof.trial = random_trials(env.rng, prof);
    commit_ok(env, id, prof);
    profs.push_back(prof);
  }

  const tkm::Profile header_code = target_profile(4);
  env.write_hdr_cfg(tkm::HdrCfg{1, 25, 0, 0});
  tkm::TrialCfg broken = header_code.trial;
  broken.cap[0] = 20;

  for (int i = 0; i < frames; ++i) {
    const bool header = i % 10 == 9;
    // HDR_TRIAL changes while earlier frames are still going in
    if (header && i % 20 == 19) env.write_hdr_trial(i % 40 == 39 ? broken : header_code.trial);
    const int id = header ? 0 : uniform(env.rng, 0, int(profs.size()) - 1);
    const tkm::Profile& prof = header ? header_code : profs[size_t(id)];
    const int t = uniform(env.rng, 0, std::min(prof.length / 2, t_max(prof) + 10));
    Frame frame = clean_frame(env.rng, id, prof);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(prof.rows), false);
    if (prof.erasure_en && chance(env.rng, 0.5)) {
      for (int r = 0; r < prof.rows; ++r) {
        add_row_erasures(env.rng, frame, r, uniform(env.rng, 0, 4), 0.5);
      }
    }
    set_reliability(env.rng, frame,
                    chance(env.rng, 0.7) ? Reliability::kIdeal : Reliability::kUninformative);
    if (header) set_header(env.rng, frame, uniform(env.rng, 0, 6));
    build_beats(env.rng, frame);
    env.send(frame);
    if (env.queued() > 24) env.wait_for([&env] { return env.queued() < 8; }, 500000, "ingress");
  }
  env.drain();
  print_trials(env, "trial_random");
  if (env.erasure_built) {
    require(env, env.tally.frames_trial > 0, "no frame was corrected by a trial");
  } else {
    require(env, env.tally.trials_run == 0, "a trial ran in a build without erasures");
  }
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Frame period with trials
// -----------------------------------------------------------------------------
// The terms of architecture section 10.7, each summed over the sequence
// of frames. The slot and store terms follow their recurrences, with the
// decode time of a frame raised by Y and by X, the sum of D_k over its
// trials.
struct TrialCost {
  int    beats = 0;
  int    in_beats = 0;
  int    delay = 0;
  int    steps = 0;
  int    rows = 0;
  int    info_beats = 0;
  int    groups = 0;
  int    hold = 0;
  int    trial_time = 0;
  double contexts = 0.0;
  double era = 0.0;
  double ctx = 0.0;
  int    passes = 1;
};

// Fixed part of D_k: packing 6, erasure pipeline 6, engine 8, dispatch and
// root search 8 and 16 at l = 8, 4 and 12 at l = 1, in between by l
int trial_overhead(int rows) {
  if (rows <= 1) return 36;
  if (rows >= 8) return 44;
  return 36 + (8 * (rows - 1) + 6) / 7;
}

// Header decoder figures of tk_pkg
constexpr int kHdrLatency = 19;
constexpr int kHdrGap     = 4;

// Frames without flags, which every trial measurement sends. A header frame
// takes two more ingress beats, and its data reaches the syndrome unit
// HDR_LATENCY + 2 clocks later counted from its first beat, which holds its
// slot and its store beats that much longer (architecture section 9.3).
TrialCost trial_cost(const tkm::Profile& prof, int trials_run, bool header = false) {
  TrialCost cost;
  const int rows = prof.rows;
  int info = 0;
  for (int r = 0; r < rows; ++r) {
    cost.steps += prof.length - prof.dim[r];
    info += prof.dim[r];
  }
  cost.rows = rows;
  cost.beats = (rows * prof.length + 15) / 16;
  cost.in_beats = cost.beats + (header ? tkm::kHdrBeats : 0);
  cost.delay = header ? kHdrLatency + tkm::kHdrBeats : 0;
  cost.info_beats = (info + 15) / 16;
  cost.groups = (prof.length + 31) / 32;
  const bool in_use = prof.trial.count > 0;
  cost.hold = in_use ? std::max(0, cost.groups + 6 - rows) : 0;
  cost.contexts = 2.0 * cost.steps + rows + 9;
  cost.ctx = 3.0 * rows + (in_use ? 2.0 : 0.0);
  for (int k = 1; k <= trials_run; ++k) {
    const int erase = prof.trial.erase[k - 1];
    const int left = cost.steps - rows * erase;
    const int multiply = rows * ((erase + 3) / 4);
    cost.trial_time += 2 * left + multiply + trial_overhead(rows);
    cost.contexts += 2.0 * left + rows + 9;
    cost.era += multiply;
    cost.ctx += 2.0 + 3.0 * rows;
  }
  if (trials_run > 0) cost.ctx += 2.0;
  cost.passes = 1 + trials_run;
  return cost;
}

struct TrialPeriod {
  double beats = 0.0;
  double engine = 0.0;
  double slot = 0.0;
  double root = 0.0;
  double store = 0.0;
  double era = 0.0;
  double ctx = 0.0;
  double header = 0.0;
  int    frames = 0;

  void compute(const std::vector<TrialCost>& costs, int engines) {
    const size_t n = costs.size();
    frames = int(n);
    if (n == 0) return;
    for (const TrialCost& cost : costs) {
      beats += cost.in_beats;
      header += cost.delay > 0 ? kHdrGap : 0.0;
      engine += cost.contexts / (2.0 * engines);
      root += cost.passes * std::max(double(cost.groups), (cost.groups + 4) / 2.0);
      era += cost.era;
      ctx += cost.ctx;
    }

    // Slots, 16 of them, a slot free two clocks after its verdict
    std::vector<double> start(n), verdict(n), egress(n);
    for (size_t i = 0; i < n; ++i) {
      const TrialCost& cost = costs[i];
      start[i] = i == 0 ? 0.0 : start[i - 1] + costs[i - 1].in_beats;
      if (i >= 16) start[i] = std::max(start[i], verdict[i - 16] + 2.0);
      verdict[i] = start[i] + cost.in_beats + cost.delay + 2.0 * cost.steps + 8.0 * cost.rows +
                   40.0 + cost.hold + cost.trial_time;
      if (i >= 1) verdict[i] = std::max(verdict[i], verdict[i - 1] + 1.0);
      if (i >= 2) verdict[i] = std::max(verdict[i], egress[i - 2]);
      egress[i] = (i >= 1 ? std::max(verdict[i], egress[i - 1]) : verdict[i]) + cost.info_beats;
    }
    slot = start[n - 1] + costs[n - 1].in_beats - start[0];

    // Ring of 896 beats, released in arrival order. Header beats take no
    // place in the ring.
    std::vector<double> first(n), release(n);
    for (size_t i = 0; i < n; ++i) {
      const TrialCost& cost = costs[i];
      const size_t fit = size_t(896 / cost.beats + 1);
      first[i] = i == 0 ? 0.0 : first[i - 1] + costs[i - 1].in_beats;
      if (i >= fit) first[i] = std::max(first[i], release[i - fit] + 3.0);
      release[i] = first[i] + 2.0 * cost.beats + 2.0 * cost.steps + 60.0 + cost.delay +
                   cost.hold + cost.trial_time;
      if (i >= 1) release[i] = std::max(release[i], release[i - 1] + cost.info_beats);
    }
    store = first[n - 1] + costs[n - 1].in_beats - first[0];
  }
  double total() const { return std::max({beats, engine, slot, root, store, era, ctx, header}); }
  double period() const { return frames ? total() / frames : 0.0; }
  void print(const std::string& label) const {
    std::printf("PERIOD %s formula: %.1f cycles per frame (beats %.0f, engines %.0f, slots %.0f, "
                "root search %.0f, store %.0f, erasure unit %.0f, context store %.0f, header "
                "decoder %.0f over %d frames)\n",
                label.c_str(), period(), beats, engine, slot, root, store, era, ctx, header, frames);
  }
};

// -----------------------------------------------------------------------------
// Measurements
// -----------------------------------------------------------------------------
// Ingress of RS(255,223) frames at l with the target trial words, egress
// always ready. --t-min and --t draw the errors of every frame. With
// --every n one frame in n has --t-deep errors instead, sent in the middle of
// each group, and the run must keep --rate-min of one beat per clock, its
// period within 10 % of the formula, and those frames within
// --deep-latency-max. Without it no stall is allowed. --header sends header
// frames of the same code with the trial word in HDR_TRIAL, and header
// symbols in error at the rate 28/255.
void measure_trial_rate(Env& env, const TrialOptions& options) {
  require(env, env.erasure_built, "trial measurements need a build with erasures");
  const int rows = options.rows;
  const bool header = options.header;
  const tkm::Profile prof = target_profile(rows);
  require(env, prof.trial.count == 3, "no target trial word for l = " + std::to_string(rows));
  if (header) {
    env.write_hdr_cfg(tkm::HdrCfg{1, 63, 0, 0});
    env.write_hdr_trial(prof.trial);
  } else {
    commit_ok(env, 1, prof);
  }
  const int frames = options.count > 0 ? options.count : 2000;
  const int t = options.t >= 0 ? options.t : prof.cap;
  const int t_min = options.t_min >= 0 ? options.t_min : t;
  const int every = options.every;
  int header_errors = 0;
  int worst_header = 0;
  for (int i = 0; i < frames; ++i) {
    const bool deep = every > 0 && i % every == every / 2;
    const int errors = deep ? options.t_deep : uniform(env.rng, t_min, t);
    // Header errors past the header code's radius would lose the frame, so
    // the draw is limited to it
    int symbols = -1;
    if (header) {
      symbols = 0;
      for (int s = 0; s < tkm::kHdrLength; ++s) symbols += chance(env.rng, 28.0 / 255.0) ? 1 : 0;
      symbols = std::min(symbols, tkm::kHdrT);
      header_errors += symbols;
      worst_header = std::max(worst_header, symbols);
    }
    Frame frame = trial_frame(env.rng, 1, prof, errors, options.reliability, symbols);
    if (deep) frame.must_decode = true;
    env.send(frame);
  }

  uint64_t beats = 0;
  uint64_t stalls = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  env.sample_hook = [&](const PinsOut& out) {
    if (!env.pins_in().dec_in_tvalid) return;
    if (out.dec_in_tready) {
      if (beats == 0) first = env.cycles;
      last = env.cycles;
      ++beats;
    } else if (beats > 0) {
      ++stalls;
    }
  };
  std::vector<TrialCost> costs;
  uint64_t worst = 0;
  uint64_t worst_deep = 0;
  double sum = 0.0;
  int deep_count = 0;
  env.on_frame_done = [&](const Pending& pending) {
    const tkm::Status st = tkm::unpack_status(pending.status);
    costs.push_back(trial_cost(prof, st.trial, header));
    const uint64_t latency = pending.last_out_cycle - pending.last_in_cycle;
    sum += double(latency);
    if (every > 0 && pending.frame.errors == options.t_deep) {
      worst_deep = std::max(worst_deep, latency);
      ++deep_count;
    } else {
      worst = std::max(worst, latency);
    }
  };
  env.drain(50000000);
  env.sample_hook = nullptr;
  env.on_frame_done = nullptr;

  const uint64_t span = beats ? last - first + 1 : 0;
  const double rate = span ? double(beats) / double(span) : 0.0;
  const std::string label = std::string(header ? "header " : "") + "l " + std::to_string(rows) +
                            " N 255 K 223";
  std::printf("RATE %s trials (%d, %d), (%d, %d), (%d, %d), t %d to %d", label.c_str(),
              prof.trial.erase[0], prof.trial.cap[0], prof.trial.erase[1], prof.trial.cap[1],
              prof.trial.erase[2], prof.trial.cap[2], t_min, t);
  if (every > 0) std::printf(", one frame in %d with %d", every, options.t_deep);
  std::printf(": %d frames, %llu beats in %llu cycles, %.3f beats per cycle, %llu stall cycles\n",
              frames, (unsigned long long)beats, (unsigned long long)span, rate,
              (unsigned long long)stalls);
  const uint64_t header_beats = header ? uint64_t(frames) * tkm::kHdrBeats : 0;
  if (header) {
    std::printf("RATE %s: %llu header beats, %.3f data beats per cycle, %d header symbol errors, "
                "at most %d in one header\n",
                label.c_str(), (unsigned long long)header_beats,
                span ? double(beats - header_beats) / double(span) : 0.0, header_errors,
                worst_header);
  }
  print_trials(env, "RATE");
  std::printf("LATENCY %s: worst %llu cycles, mean %.1f cycles", label.c_str(),
              (unsigned long long)worst, costs.empty() ? 0.0 : sum / double(costs.size()));
  if (options.latency_max > 0) std::printf(", target %d", options.latency_max);
  std::printf("\n");
  if (every > 0) {
    std::printf("LATENCY %s, %d frames of %d errors: worst %llu cycles", label.c_str(), deep_count,
                options.t_deep, (unsigned long long)worst_deep);
    if (options.deep_latency_max > 0) std::printf(", target %d", options.deep_latency_max);
    std::printf("\n");
  }

  TrialPeriod period;
  period.compute(costs, env.engines);
  period.print(label);
  const double measured = double(span) / frames;
  std::printf("PERIOD %s: %.1f cycles per frame measured\n", label.c_str(), measured);

  require(env, env.tally.miscorrected == 0, "a frame was miscorrected");
  if (header) {
    require(env, env.tally.outcome[tkm::kOutFailed] == 0, "a header frame failed");
  }
  if (options.latency_max > 0) {
    require(env, worst <= uint64_t(options.latency_max),
            "latency " + std::to_string(worst) + " above " + std::to_string(options.latency_max));
  }
  if (every == 0) {
    require(env, stalls == 0, "ingress stalled " + std::to_string(stalls) + " cycles");
    return;
  }
  require(env, deep_count > 0, "no frame with " + std::to_string(options.t_deep) + " errors");
  require(env, env.tally.by_trial[3] >= uint64_t(deep_count),
          "fewer frames ran every trial than were sent with " + std::to_string(options.t_deep) +
              " errors");
  if (options.deep_latency_max > 0) {
    require(env, worst_deep <= uint64_t(options.deep_latency_max),
            "latency " + std::to_string(worst_deep) + " of a frame in its trials above " +
                std::to_string(options.deep_latency_max));
  }
  if (options.rate_min > 0.0) {
    require(env, rate >= options.rate_min,
            "ingress rate " + std::to_string(rate) + " below " + std::to_string(options.rate_min));
  }
  if (options.formula) {
    const double expected = period.period();
    require(env, measured <= 1.1 * expected && measured >= 0.9 * expected,
            "frame period " + std::to_string(measured) + " outside 10 % of " +
                std::to_string(expected));
  }
}

void print_decode(const TrialOptions& options, const Tally& tally) {
  std::printf("TRIAL_DECODE l %d t %d rel %s seed %llu frames %llu decoded %llu failed %llu "
              "miscorrected %llu trial0 %llu trial1 %llu trial2 %llu trial3 %llu\n",
              options.rows, options.t, reliability_name(options.reliability),
              (unsigned long long)options.seed, (unsigned long long)tally.with_truth,
              (unsigned long long)tally.decoded, (unsigned long long)tally.declared_failed,
              (unsigned long long)tally.miscorrected, (unsigned long long)tally.decoded_by_trial[0],
              (unsigned long long)tally.decoded_by_trial[1],
              (unsigned long long)tally.decoded_by_trial[2],
              (unsigned long long)tally.decoded_by_trial[3]);
}

// The same frames decoded by the model alone, without a clock of the block,
// for a quick figure of the model at the full counts
void model_decode(Env& env, const TrialOptions& options, const tkm::Profile& prof, int frames) {
  std::printf("model-only run: frames decoded by the model alone, the block is not used\n");
  tkm::Model model(env.field_poly, tkm::Build{true, env.encoder_built});
  require(env, model.commit(1, prof) == 0, "the model refuses the profile");
  Tally tally;
  for (int i = 0; i < frames; ++i) {
    const Frame frame = trial_frame(env.rng, 1, prof, options.t, options.reliability);
    const tkm::FrameOut out = model.frame(frame.beats);
    const tkm::Status st = tkm::unpack_status(out.status);
    ++tally.with_truth;
    if (st.outcome == tkm::kOutClean || st.outcome == tkm::kOutCorrected) {
      if (unpack_info(prof, out.beats) == frame.info) {
        ++tally.decoded;
        ++tally.decoded_by_trial[st.trial & 3];
      } else {
        ++tally.miscorrected;
      }
    } else {
      ++tally.declared_failed;
    }
  }
  print_decode(options, tally);
}

// RS(255,223) frames at l with the target trial word and t column errors.
// The TRIAL_DECODE line is summed by trial_summary.sh. --model-fast gives the
// model's figure instead.
void measure_trial_decode(Env& env, const TrialOptions& options) {
  require(env, env.erasure_built, "trial measurements need a build with erasures");
  require(env, options.t >= 0, "--t missing");
  const tkm::Profile prof = target_profile(options.rows);
  require(env, prof.trial.count == 3, "no target trial word for l = " + std::to_string(options.rows));
  const int frames = options.count > 0 ? options.count : 200;
  if (options.model_fast) {
    model_decode(env, options, prof, frames);
    return;
  }
  commit_ok(env, 1, prof);
  for (int i = 0; i < frames; ++i) {
    env.send(trial_frame(env.rng, 1, prof, options.t, options.reliability));
    if (env.queued() > 24) env.wait_for([&env] { return env.queued() < 8; }, 500000, "ingress");
  }
  env.drain(20000000);
  print_decode(options, env.tally);
}

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
const std::map<std::string, TrialTestFn>& trial_registry() {
  static const std::map<std::string, TrialTestFn> tests = {
      {"trial_galois", test_trial_galois},
      {"trial_random", test_trial_random},
      {"measure_trial_rate", measure_trial_rate},
      {"measure_trial_decode", measure_trial_decode},
  };
  return tests;
}

}  // namespace

bool trial_test_known(const std::string& test) {
  return trial_registry().count(test) != 0;
}

int run_trial_test(int argc, char** argv) {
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
    } else if (arg == "--rows") {
      options.rows = std::atoi(value().c_str());
    } else if (arg == "--t") {
      options.t = std::atoi(value().c_str());
    } else if (arg == "--t-min") {
      options.t_min = std::atoi(value().c_str());
    } else if (arg == "--every") {
      options.every = std::atoi(value().c_str());
    } else if (arg == "--t-deep") {
      options.t_deep = std::atoi(value().c_str());
    } else if (arg == "--latency-max") {
      options.latency_max = std::atoi(value().c_str());
    } else if (arg == "--deep-latency-max") {
      options.deep_latency_max = std::atoi(value().c_str());
    } else if (arg == "--rate-min") {
      options.rate_min = std::atof(value().c_str());
    } else if (arg == "--formula") {
      options.formula = true;
    } else if (arg == "--model-fast") {
      options.model_fast = true;
    } else if (arg == "--header") {
      options.header = true;
    } else if (arg == "--reliability") {
      options.reliability =
          value() == "uninformative" ? Reliability::kUninformative : Reliability::kIdeal;
    } else if (arg == "--gen") {
      std::stringstream list(value());
      std::string path;
      while (std::getline(list, path, ',')) {
        if (!path.empty()) options.gen_files.push_back(path);
      }
    }
  }
  std::string name = options.name.empty() ? options.test : options.name;
  if (options.name.empty() && options.t >= 0) name += "_t" + std::to_string(options.t);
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
      env.drain();
      env.expect_silence(200);
      env.check_lambda_coverage();
    } catch (const TestFailure& error) {
      failure = error.what();
    }
    env.report_rate(name);
    std::printf("%s: lambda checks: %llu", name.c_str(), (unsigned long long)env.lambda_checks);
    if (env.lambda_skipped > 0) {
      std::printf(", %llu with erasures not checked", (unsigned long long)env.lambda_skipped);
    }
    std::printf("\n");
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
