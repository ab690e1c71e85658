// =============================================================================
// tb_tests_hdr.cpp : header frame tests
// =============================================================================
#include "tb_tests_hdr.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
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
struct HdrOptions {
  std::string test;
  std::string name;
  uint64_t    seed = 1;
  int         count = 0;
  int         tail = 0;
  std::vector<std::string> gen_files;
};

using HdrTestFn = std::function<void(Env&, const HdrOptions&)>;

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

tkm::HdrCfg hdr_cfg(int cap, int erasure_en = 0, int policy = 0, int enable = 1) {
  tkm::HdrCfg cfg;
  cfg.enable = enable;
  cfg.cap = cap;
  cfg.erasure_en = erasure_en;
  cfg.policy = policy;
  return cfg;
}

// Writes HDR_CFG and reads it back
void set_hdr_cfg(Env& env, const tkm::HdrCfg& cfg) {
  env.write_hdr_cfg(cfg);
  tkm::HdrCfg shown = cfg;
  if (!env.erasure_built) shown.erasure_en = 0;
  expect_read(env, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(shown), "HDR_CFG");
}

// l from 1 to 8, N from 32 to 255 and N - K_r from 1 to 32 in every row
tkm::Profile random_code(Rng& rng, int rows = 0, int length = 0) {
  if (rows <= 0) rows = uniform(rng, 1, 8);
  if (length <= 0) length = uniform(rng, 32, 255);
  std::vector<int> dims(static_cast<size_t>(rows));
  const int top = std::min(32, length - 1);
  for (int& dim : dims) dim = length - uniform(rng, 1, top);
  return make_profile(rows, length, dims, -1, 0);
}

std::string code_text(const tkm::Profile& prof) {
  std::string text = "l " + std::to_string(prof.rows) + " N " + std::to_string(prof.length) + " K";
  for (int r = 0; r < prof.rows; ++r) text += " " + std::to_string(prof.dim[r]);
  return text;
}

// Header frame of a code with t error columns in every row
Frame header_frame(Rng& rng, int tag, const tkm::Profile& prof, int t, int hdr_errors) {
  Frame frame = clean_frame(rng, tag, prof);
  if (t > 0) add_column_errors(rng, frame, std::min(t, prof.length), all_rows(prof.rows), false);
  set_header(rng, frame, hdr_errors);
  build_beats(rng, frame);
  frame.name = "header " + code_text(prof) + " t " + std::to_string(t) + " header errors " +
               std::to_string(hdr_errors);
  return frame;
}

// Header frame whose header carries other information symbols than its data
Frame header_frame_info(Rng& rng, int tag, const tkm::Profile& prof,
                        const tkm::HeaderInfo& info, int hdr_errors, const std::string& what) {
  Frame frame = clean_frame(rng, tag, prof);
  frame.header = true;
  frame.hdr_errors = hdr_errors;
  frame.hdr_rx = header_word(rng, info, hdr_errors);
  build_beats(rng, frame);
  frame.name = what + ", " + std::to_string(hdr_errors) + " header errors";
  return frame;
}

// HEADER is sampled on the first beat only, so later beats carry it at random
Frame committed_frame(Rng& rng, int id, const tkm::Profile& prof, int t) {
  Frame frame = clean_frame(rng, id, prof);
  if (t > 0) add_column_errors(rng, frame, t, all_rows(prof.rows), false);
  build_beats(rng, frame);
  for (size_t b = 1; b < frame.beats.size(); ++b) frame.beats[b].header = chance(rng, 0.5);
  frame.name = "profile " + std::to_string(id) + " t " + std::to_string(t);
  return frame;
}

// Cuts a built frame after keep beats, or adds extra beats when keep is
// negative
void cut_frame(Rng& rng, Frame& frame, int keep) {
  if (keep > 0) {
    frame.beats.resize(size_t(keep));
    for (auto& beat : frame.beats) beat.last = false;
    frame.beats.back().last = true;
    frame.kind = Kind::kShort;
    frame.name += " cut to " + std::to_string(keep) + " beats";
    return;
  }
  frame.beats.back().last = false;
  for (int extra = -keep; extra > 0; --extra) {
    tkm::InBeat beat;
    for (auto& lane : beat.data) lane = uint8_t(uniform(rng, 0, 255));
    beat.profile = uint8_t(uniform(rng, 0, 15));
    beat.header = chance(rng, 0.5);
    frame.beats.push_back(beat);
  }
  frame.beats.back().last = true;
  frame.kind = Kind::kLong;
  frame.name += " with " + std::to_string(-keep) + " extra beats";
}

int status_count(const Env& env, int outcome) { return int(env.tally.outcome[outcome]); }

void print_tally(const Env& env, const std::string& name) {
  const Tally& tally = env.tally;
  std::printf("%s: frames %llu clean %llu corrected %llu failed %llu short %llu long %llu "
              "profile %llu header %llu\n",
              name.c_str(), (unsigned long long)tally.frames, (unsigned long long)tally.outcome[0],
              (unsigned long long)tally.outcome[1], (unsigned long long)tally.outcome[2],
              (unsigned long long)tally.outcome[3], (unsigned long long)tally.outcome[4],
              (unsigned long long)tally.outcome[5], (unsigned long long)tally.outcome[6]);
}

// Fields of an egress header beat, in the register layouts of PROF_CFG,
// PROF_DIM0 and PROF_DIM1
struct BeatProfile {
  int rows = 0, length = 0, cap = 0, erasure_en = 0, policy = 0, valid = 0;
  int dim[8] = {};
  bool top_zero = true;
};

BeatProfile beat_profile(const tkm::OutBeat& beat) {
  uint32_t cfg = 0;
  for (int k = 0; k < 4; ++k) cfg |= uint32_t(beat.data[size_t(k)]) << (8 * k);
  BeatProfile prof;
  prof.rows = int(cfg & 0xf);
  prof.length = int((cfg >> 8) & 0xff);
  prof.cap = int((cfg >> 16) & 0x3f);
  prof.erasure_en = int((cfg >> 24) & 1);
  prof.policy = int((cfg >> 25) & 3);
  prof.valid = int(cfg >> 31);
  for (int r = 0; r < 8; ++r) prof.dim[r] = beat.data[size_t(4 + r)];
  for (int k = 12; k < 16; ++k) prof.top_zero = prof.top_zero && beat.data[size_t(k)] == 0;
  return prof;
}

// l, N and K_r of the rows below l as sent, and 0 in the rows past l
bool beat_matches(const BeatProfile& seen, const tkm::Profile& sent) {
  bool same = seen.valid == 1 && seen.top_zero && seen.rows == sent.rows &&
              seen.length == sent.length;
  for (int r = 0; r < 8; ++r) same = same && seen.dim[r] == (r < sent.rows ? sent.dim[r] : 0);
  return same;
}

std::string beat_profile_text(const BeatProfile& prof) {
  std::string text = "l " + std::to_string(prof.rows) + " N " + std::to_string(prof.length) +
                     " cap " + std::to_string(prof.cap) + " erasure_en " +
                     std::to_string(prof.erasure_en) + " policy " + std::to_string(prof.policy) +
                     " valid " + std::to_string(prof.valid) + " K";
  for (int r = 0; r < 8; ++r) text += " " + std::to_string(prof.dim[r]);
  return text + (prof.top_zero ? "" : ", bits 127:96 not 0");
}

// Ingress beats taken, first beats among them, and the clocks an offered
// beat has waited
struct Intake {
  uint64_t frames = 0;
  uint64_t waiting = 0;
  uint64_t last_first = 0;
  bool     in_frame = false;
  bool     first_now = false;
  void sample(const Env& env, const PinsOut& out) {
    const PinsIn& in = env.pins_in();
    first_now = false;
    if (!env.active() || !in.dec_in_tvalid) {
      waiting = 0;
      return;
    }
    if (!out.dec_in_tready) {
      ++waiting;
      return;
    }
    waiting = 0;
    if (!in_frame) {
      ++frames;
      first_now = true;
      last_first = env.cycles;
    }
    in_frame = !in.dec_in_tlast;
  }
};

// -----------------------------------------------------------------------------
// Decode
// -----------------------------------------------------------------------------
// Random codes on header frames mixed with committed-profile frames
void test_hdr_random(Env& env, const HdrOptions& options) {
  env.dec_in_gaps = GapShape{0.05, 4};
  env.dec_out_ready.shape = ReadyShape{0.1, 0.002, 100};
  env.sts_ready.shape = ReadyShape{0.1, 0.002, 100};
  env.watchdog_limit = 40000;
  std::vector<tkm::Profile> profs;
  for (int id = 0; id < 4; ++id) {
    tkm::Profile prof = random_code(env.rng);
    prof.policy = uniform(env.rng, 0, 2);
    prof.erasure_en = env.erasure_built ? uniform(env.rng, 0, 1) : 0;
    commit_ok(env, id, prof);
    profs.push_back(prof);
  }
  const int frames = options.count > 0 ? options.count : 600;
  tkm::HdrCfg cfg = hdr_cfg(63);
  for (int i = 0; i < frames; ++i) {
    if (i % 50 == 0) {
      cfg = hdr_cfg(uniform(env.rng, 0, 40), env.erasure_built ? uniform(env.rng, 0, 1) : 0,
                    uniform(env.rng, 0, 2));
      env.drain();
      set_hdr_cfg(env, cfg);
    }
    if (chance(env.rng, 0.5)) {
      const int id = uniform(env.rng, 0, 3);
      Frame frame = clean_frame(env.rng, id, profs[size_t(id)]);
      const int t = uniform(env.rng, 0, profs[size_t(id)].cap + 2);
      if (t > 0) add_column_errors(env.rng, frame, t, all_rows(frame.prof.rows), false);
      if (profs[size_t(id)].erasure_en && chance(env.rng, 0.3)) {
        add_row_erasures(env.rng, frame, uniform(env.rng, 0, frame.prof.rows - 1),
                         uniform(env.rng, 1, 4), 0.5);
      }
      build_beats(env.rng, frame);
      frame.name = "profile " + std::to_string(id);
      env.send(frame);
      continue;
    }
    const tkm::Profile code = random_code(env.rng);
    const int cap = tkm::applied_cap(cfg.cap, code);
    Frame frame = clean_frame(env.rng, uniform(env.rng, 0, 15), code);
    const int t = uniform(env.rng, 0, cap + 2);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(code.rows), false);
    if (cfg.erasure_en && chance(env.rng, 0.3)) {
      add_row_erasures(env.rng, frame, uniform(env.rng, 0, code.rows - 1), uniform(env.rng, 1, 4),
                       0.5);
    }
    set_header(env.rng, frame, uniform(env.rng, 0, tkm::kHdrT));
    build_beats(env.rng, frame);
    frame.name = "header " + code_text(code) + " t " + std::to_string(t);
    env.send(frame);
  }
  env.drain();
  env.check_stats();
  print_tally(env, "hdr_random");
}

// Every header error count: corrected up to 12, detected from 13 on
void test_hdr_correct(Env& env, const HdrOptions& options) {
  set_hdr_cfg(env, hdr_cfg(63));
  const int per_count = options.count > 0 ? options.count : 10;
  int detected = 0;
  int miscorrected = 0;
  int decoded = 0;
  int past = 0;
  env.on_frame_done = [&](const Pending& pending) {
    const tkm::Status st = tkm::unpack_status(pending.status);
    const Frame& frame = pending.frame;
    if (frame.hdr_errors <= tkm::kHdrT) {
      require(env, st.outcome <= tkm::kOutFailed && st.hdr_fixed == frame.hdr_errors,
              frame.name + " not corrected: " + status_text(pending.status));
      ++decoded;
      return;
    }
    ++past;
    if (st.outcome == tkm::kOutHeader && st.cause == tkm::kCauseHeader) {
      ++detected;
    } else {
      ++miscorrected;
    }
  };
  for (int errors = 0; errors <= tkm::kHdrLength; ++errors) {
    for (int i = 0; i < per_count; ++i) {
      const tkm::Profile code = random_code(env.rng);
      const int t = uniform(env.rng, 0, tkm::applied_cap(63, code));
      env.send(header_frame(env.rng, i & 15, code, t, errors));
    }
  }
  env.drain();
  env.on_frame_done = nullptr;
  std::printf("hdr_correct: %d headers with up to 12 errors corrected, %d with 13 or more: %d "
              "detected, %d decoded to another header (as the model predicts)\n",
              decoded, past, detected, miscorrected);
  require(env, detected > 0, "no header detected past the radius");
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_HDR_ERR_MASK |
                  (env.tally.outcome[tkm::kOutFailed] ? TK_IRS_IRQ_DEC_FAIL_MASK : 0u) |
                  (env.tally.outcome[tkm::kOutShort] + env.tally.outcome[tkm::kOutLong]
                       ? TK_IRS_IRQ_LEN_ERR_MASK
                       : 0u),
              "IRQ_STATUS after header errors");
  env.check_stats();
}

// A correctable header that fails each check, in the order of the checks
void test_hdr_rules(Env& env, const HdrOptions&) {
  struct Rule {
    std::string name;
    int rows, length;
    std::array<int, 8> fields;
    int spare_low, spare_top, policy, cause;
  };
  const std::vector<Rule> rules = {
      {"spare bit 3 of u_0", 2, 100, {3, 4}, 0x01, 0, 0, tkm::kCauseSpare},
      {"spare bit 7 of u_0", 8, 255, {31, 31, 31, 31, 31, 31, 31, 31}, 0x10, 0, 0, tkm::kCauseSpare},
      {"spare bit 0 of u_7", 1, 64, {15}, 0, 0x01, 0, tkm::kCauseSpare},
      {"spare u_7 over length", 1, 20, {3}, 0, 0x80, 0, tkm::kCauseSpare},
      {"spare over policy", 3, 90, {9, 9, 9}, 0x08, 0, 3, tkm::kCauseSpare},
      {"length 31", 1, 31, {3}, 0, 0, 0, tkm::kCauseHdrLength},
      {"length 0", 4, 0, {1, 1, 1, 1}, 0, 0, 0, tkm::kCauseHdrLength},
      {"length over dim and policy", 2, 16, {31, 31}, 0, 0, 3, tkm::kCauseHdrLength},
      {"dim of row 0", 1, 32, {31}, 0, 0, 0, tkm::kCauseHdrDim},
      {"dim of row 7", 8, 32, {1, 2, 3, 4, 5, 6, 7, 31}, 0, 0, 0, tkm::kCauseHdrDim},
      {"dim over policy", 3, 32, {0, 31, 0}, 0, 0, 3, tkm::kCauseHdrDim},
      {"policy 3", 4, 200, {31, 31, 31, 31}, 0, 0, 3, tkm::kCauseHdrPolicy},
      {"rows past l unchecked", 2, 32, {1, 0, 31, 31, 31, 31, 31, 31}, 0, 0, 0, tkm::kCauseNone},
  };
  env.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_HDR_ERR_MASK);
  const tkm::Profile good = make_profile(2, 64, {48, 40}, -1, 0);
  for (const Rule& rule : rules) {
    set_hdr_cfg(env, hdr_cfg(63, 0, rule.policy));
    const tkm::HeaderInfo info =
        tkm::header_info(rule.rows, rule.length, rule.fields, rule.spare_low, rule.spare_top);

    // The data beats follow a real profile where the header has one
    tkm::Profile data = good;
    if (rule.cause == tkm::kCauseNone) {
      data = make_profile(rule.rows, rule.length, {}, -1, 0);
      for (int r = 0; r < rule.rows; ++r) data.dim[r] = rule.length - rule.fields[size_t(r)] - 1;
      data.cap = t_max(data);
    }
    for (int errors : {0, 1, 6, 12}) {
      env.send(header_frame_info(env.rng, 5, data, info, errors, "rule " + rule.name));
    }
    int seen = 0;
    env.on_frame_done = [&](const Pending& pending) {
      const tkm::Status st = tkm::unpack_status(pending.status);
      const int want_outcome = rule.cause == tkm::kCauseNone ? tkm::kOutClean : tkm::kOutHeader;
      require(env, st.outcome == want_outcome && st.cause == rule.cause &&
                       st.hdr_fixed == pending.frame.hdr_errors && st.t == 0 &&
                       st.erasures == 0 && st.corrected == 0,
              pending.frame.name + ": " + status_text(pending.status));
      ++seen;
    };
    env.drain();
    env.on_frame_done = nullptr;
    require(env, seen == 4, "rule " + rule.name + ": " + std::to_string(seen) + " of 4 records");

    // HDR_ERR and the pin, then W1C
    const uint32_t want_irq = rule.cause == tkm::kCauseNone ? 0u : TK_IRS_IRQ_HDR_ERR_MASK;
    expect_read(env, TK_IRS_IRQ_STATUS, want_irq, "IRQ_STATUS after rule " + rule.name);
    env.run(2);
    require(env, env.pins_out().irq == (want_irq != 0), "irq_o after rule " + rule.name);
    env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);
    env.run(2);
    require(env, !env.pins_out().irq, "irq_o after W1C of HDR_ERR");

    // A good header right behind a bad one
    set_hdr_cfg(env, hdr_cfg(63));
    env.send(header_frame(env.rng, 6, good, 3, 2));
    env.drain();
  }
  env.check_stats();
  require(env, status_count(env, tkm::kOutHeader) == 48, "FRAMES_HEADER tally");
}

// Fields of the rows at and past l hold any value, and the frame decodes with
// the rows below l. The egress header beat carries K = 0 for those rows.
void test_hdr_rows_past(Env& env, const HdrOptions& options) {
  set_hdr_cfg(env, hdr_cfg(63));
  const int frames = options.count > 0 ? options.count : 120;
  int checked = 0;
  env.on_frame_done = [&](const Pending& pending) {
    const tkm::Status st = tkm::unpack_status(pending.status);
    require(env, st.outcome == tkm::kOutClean || st.outcome == tkm::kOutCorrected,
            pending.frame.name + " not decoded: " + status_text(pending.status));
    require(env, !pending.beats.empty() && pending.beats.front().header,
            pending.frame.name + ": no egress header beat");
    const BeatProfile seen = beat_profile(pending.beats.front());
    require(env, beat_matches(seen, pending.frame.prof),
            pending.frame.name + ": header beat " + beat_profile_text(seen));
    ++checked;
  };
  for (int i = 0; i < frames; ++i) {
    const int rows = uniform(env.rng, 1, 7);
    const int length = i % 4 == 0 ? 32 : uniform(env.rng, 32, 255);
    const tkm::Profile code = random_code(env.rng, rows, length);
    std::array<int, 8> fields{};
    for (int r = 0; r < 8; ++r) {
      if (r < rows) {
        fields[size_t(r)] = code.length - code.dim[r] - 1;
      } else {
        fields[size_t(r)] = i % 3 == 0 ? 31 : uniform(env.rng, 0, 31);
      }
    }
    Frame frame = clean_frame(env.rng, i & 15, code);
    const int t = uniform(env.rng, 0, tkm::applied_cap(63, code));
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(rows), false);
    frame.header = true;
    frame.hdr_errors = uniform(env.rng, 0, tkm::kHdrT);
    frame.hdr_rx = header_word(env.rng, tkm::header_info(rows, length, fields), frame.hdr_errors);
    build_beats(env.rng, frame);
    std::string past;
    for (int r = rows; r < 8; ++r) past += " " + std::to_string(fields[size_t(r)]);
    frame.name = "header " + code_text(code) + " t " + std::to_string(t) + ", fields past l" +
                 past + ", " + std::to_string(frame.hdr_errors) + " header errors";
    env.send(frame);
  }
  env.drain();
  env.on_frame_done = nullptr;
  std::printf("hdr_rows_past: %d header frames with any field past l decoded\n", checked);
  require(env, checked == frames, std::to_string(checked) + " of " + std::to_string(frames) +
                                      " frames checked");
  env.check_stats();
}

// tlast on each header beat, short and long data
void test_hdr_short(Env& env, const HdrOptions& options) {
  env.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_ALL_MASK);
  set_hdr_cfg(env, hdr_cfg(63));
  const tkm::Profile codes[] = {make_profile(1, 32, {16}, -1, 0), make_profile(8, 255, {223}, -1, 0),
                                make_profile(3, 45, {30, 25, 40}, -1, 1)};
  const tkm::HeaderInfo spare = tkm::header_info(2, 64, {15, 15}, 0, 1);
  const int rounds = options.count > 0 ? options.count : 4;
  for (int round = 0; round < rounds; ++round) {
    for (const tkm::Profile& code : codes) {
      const int beats = tkm::frame_beats(code.rows, code.length);
      Frame frame = header_frame(env.rng, 1, code, 2, 3);
      cut_frame(env.rng, frame, 1);
      env.send(frame);
      frame = header_frame(env.rng, 2, code, 2, 13);
      cut_frame(env.rng, frame, 2);
      env.send(frame);
      frame = header_frame(env.rng, 2, code, 2, 5);
      cut_frame(env.rng, frame, 2);
      env.send(frame);
      frame = header_frame_info(env.rng, 3, code, spare, 0, "spare header");
      cut_frame(env.rng, frame, 2);
      env.send(frame);
      frame = header_frame_info(env.rng, 3, code, spare, 5, "spare header");
      cut_frame(env.rng, frame, 3);
      env.send(frame);
      frame = header_frame(env.rng, 4, code, 1, 12);
      cut_frame(env.rng, frame, uniform(env.rng, 3, 1 + beats));
      env.send(frame);
      frame = header_frame(env.rng, 5, code, 1, 7);
      cut_frame(env.rng, frame, -uniform(env.rng, 1, 4));
      env.send(frame);
      env.send(header_frame(env.rng, 6, code, 1, 4));
    }
  }
  env.drain();
  print_tally(env, "hdr_short");
  const int codes_per_round = 3;
  require(env, status_count(env, tkm::kOutShort) == 5 * codes_per_round * rounds &&
                   status_count(env, tkm::kOutLong) == codes_per_round * rounds &&
                   status_count(env, tkm::kOutHeader) == codes_per_round * rounds,
          "outcome counts of the cut frames");
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_LEN_ERR_MASK | TK_IRS_IRQ_HDR_ERR_MASK,
              "IRQ_STATUS after cut header frames");
  env.check_stats();
}

// Bad frames followed at once by good header frames, and the reverse
void test_hdr_bad_then_good(Env& env, const HdrOptions& options) {
  set_hdr_cfg(env, hdr_cfg(63, 0, 1));
  const tkm::Profile committed = make_profile(2, 100, {84, 80}, -1, 0);
  commit_ok(env, 9, committed);
  const tkm::HeaderInfo spare = tkm::header_info(1, 32, {7}, 0x1f, 0);
  const int rounds = options.count > 0 ? options.count : 60;
  for (int i = 0; i < rounds; ++i) {
    const tkm::Profile code =
        chance(env.rng, 0.3) ? make_profile(1, 32, {uniform(env.rng, 1, 31)}, -1, 0)
                             : random_code(env.rng);
    const int t = uniform(env.rng, 0, tkm::applied_cap(63, code));
    Frame bad;
    switch (uniform(env.rng, 0, 6)) {
      case 0:
        bad = header_frame(env.rng, 1, code, t, uniform(env.rng, 13, 32));
        break;
      case 1:
        bad = header_frame_info(env.rng, 2, code, spare, uniform(env.rng, 0, 12), "spare header");
        break;
      case 2:
        bad = header_frame(env.rng, 3, code, t, 0);
        cut_frame(env.rng, bad, uniform(env.rng, 1, 2));
        break;
      case 3:
        bad = header_frame(env.rng, 4, code, t, 2);
        cut_frame(env.rng, bad, -1);
        break;
      case 4:
        bad = committed_frame(env.rng, 11, committed, 2);
        break;
      case 5:
        bad = header_frame(env.rng, 5, code, t, 1);
        if (bad.beats.size() > 3) cut_frame(env.rng, bad, int(bad.beats.size()) - 1);
        break;
      default:
        bad = committed_frame(env.rng, 9, committed, 20);
        break;
    }
    env.send(bad);
    const tkm::Profile next = random_code(env.rng);
    env.send(header_frame(env.rng, 7, next, uniform(env.rng, 0, tkm::applied_cap(63, next)),
                          uniform(env.rng, 0, 12)));
    env.send(committed_frame(env.rng, 9, committed, uniform(env.rng, 0, committed.cap)));
  }
  env.drain();
  print_tally(env, "hdr_bad_then_good");
  env.check_stats();
}

// Header frames under long stalls on both output streams, the second half
// with a sink that takes no data of a frame before its record
void test_hdr_backpressure(Env& env, const HdrOptions& options) {
  env.dec_in_gaps = GapShape{0.1, 6};
  env.dec_out_ready.shape = ReadyShape{0.3, 0.01, 300};
  env.sts_ready.shape = ReadyShape{0.3, 0.01, 300};
  env.watchdog_limit = 50000;
  const int erasures = env.erasure_built ? 1 : 0;
  const int frames = options.count > 0 ? options.count : 300;
  for (int half = 0; half < 2; ++half) {
    set_hdr_cfg(env, hdr_cfg(uniform(env.rng, 8, 63), erasures, half ? 1 : 0));
    env.data_after_status = half == 1;
    const tkm::HdrCfg cfg = env.hdr_cfg();
    for (int i = 0; i < frames / 2; ++i) {
      const tkm::Profile code = random_code(env.rng);
      Frame frame = clean_frame(env.rng, i & 15, code);
      const int t = uniform(env.rng, 0, tkm::applied_cap(cfg.cap, code) + 2);
      if (t > 0) add_column_errors(env.rng, frame, t, all_rows(code.rows), false);
      if (erasures) {
        const int row = uniform(env.rng, 0, code.rows - 1);
        add_row_erasures(env.rng, frame, row, uniform(env.rng, 0, code.length - code.dim[row] + 1),
                         0.5);
      }
      set_header(env.rng, frame, uniform(env.rng, 0, tkm::kHdrT));
      build_beats(env.rng, frame);
      frame.name = "header " + code_text(code) + " t " + std::to_string(t);
      if (i % 10 == 9) cut_frame(env.rng, frame, uniform(env.rng, 1, int(frame.beats.size()) - 1));
      env.send(frame);
    }
    env.drain();
  }
  env.data_after_status = false;
  print_tally(env, "hdr_backpressure");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------
// HDR_CFG written while header frames flow, each frame keeping what it took
// with its first beat
void test_hdr_cfg_live(Env& env, const HdrOptions& options) {
  env.dec_out_ready.shape = ReadyShape{0.05, 0.0, 0};
  set_hdr_cfg(env, hdr_cfg(63));
  const int frames = options.count > 0 ? options.count : 400;
  for (int i = 0; i < frames; ++i) {
    const tkm::Profile code = chance(env.rng, 0.5) ? random_code(env.rng, 1, uniform(env.rng, 32, 64))
                                                   : random_code(env.rng);
    const int t = uniform(env.rng, 0, tkm::applied_cap(63, code) + 1);
    Frame frame = clean_frame(env.rng, i & 15, code);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(code.rows), false);
    add_row_erasures(env.rng, frame, 0, uniform(env.rng, 0, 3), 0.5);
    set_header(env.rng, frame, uniform(env.rng, 0, 12));
    build_beats(env.rng, frame);
    frame.name = "header " + code_text(code) + " t " + std::to_string(t);
    env.send(frame);
  }

  // A write in the clock of a first beat, and in the clocks around it
  Intake intake;
  int at_first = 0;
  int near_first = 0;
  int writes = 0;
  env.sample_hook = [&](const PinsOut& out) {
    intake.sample(env, out);
    const PinsIn& in = env.pins_in();
    const bool access = in.apb_psel && in.apb_penable && out.apb_pready && in.apb_pwrite &&
                        in.apb_paddr == TK_IRS_HDR_CFG;
    if (!access) return;
    ++writes;
    if (intake.first_now) ++at_first;
    if (env.cycles - intake.last_first <= 1) ++near_first;
  };
  while (env.queued() > 0) {
    tkm::HdrCfg cfg = hdr_cfg(uniform(env.rng, 0, 63), uniform(env.rng, 0, 1),
                              uniform(env.rng, 0, 3), chance(env.rng, 0.9) ? 1 : 0);
    env.apb_queue(true, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(cfg));
    env.wait_for([&env] { return env.apb_idle(); }, 1000, "HDR_CFG write");
    env.run(uint64_t(uniform(env.rng, 0, 12)));
  }
  env.drain();
  env.sample_hook = nullptr;
  std::printf("hdr_cfg_live: %d HDR_CFG writes, %d in the clock of a first beat, %d within one "
              "clock after one\n",
              writes, at_first, near_first);
  print_tally(env, "hdr_cfg_live");
  require(env, at_first > 0, "no HDR_CFG write landed in the clock of a first beat");
  env.check_stats();
}

// ERASURE_EN and POLICY of HDR_CFG on two frames of l = 2, N = 64, K = 48
// (t_max 10): 12 corrupted and flagged symbols in row 0, decoded only with
// erasures, and 14 error columns, which fail on the radius
void test_hdr_cfg_fields(Env& env, const HdrOptions& options) {
  const tkm::Profile code = make_profile(2, 64, {48, 48}, -1, 0);
  const int info_beats = (info_symbols(code) + 15) / 16;
  const int rounds = options.count > 0 ? options.count : 2;
  int checked = 0;
  for (int round = 0; round < rounds; ++round) {
    for (int erasure_en = 0; erasure_en <= 1; ++erasure_en) {
      for (int policy = 0; policy <= 2; ++policy) {
        set_hdr_cfg(env, hdr_cfg(63, erasure_en, policy));
        const bool erasures_on = erasure_en == 1 && env.erasure_built;
        std::deque<bool> flagged;
        env.on_frame_done = [&](const Pending& pending) {
          const tkm::Status st = tkm::unpack_status(pending.status);
          const bool erased = flagged.front();
          flagged.pop_front();
          const std::string where = pending.frame.name + ", ERASURE_EN " +
                                    std::to_string(erasure_en) + " POLICY " +
                                    std::to_string(policy) + ": ";
          const bool decode = erased && erasures_on;
          require(env, decode ? st.outcome == tkm::kOutCorrected && st.erasures == 12
                              : st.outcome == tkm::kOutFailed && st.erasures == 0,
                  where + status_text(pending.status));
          const bool data = decode || policy != tkm::kPolicyDrop;
          require(env, pending.beats.size() == (data ? size_t(1 + info_beats) : 0),
                  where + std::to_string(pending.beats.size()) + " egress beats");
          if (!data) {
            ++checked;
            return;
          }
          const BeatProfile seen = beat_profile(pending.beats.front());
          require(env, seen.erasure_en == (erasures_on ? 1 : 0) && seen.policy == policy &&
                           seen.cap == 10 && beat_matches(seen, code),
                  where + "header beat " + beat_profile_text(seen));
          const bool mark = !decode && policy == tkm::kPolicyMarked;
          for (const tkm::OutBeat& beat : pending.beats) {
            require(env, beat.mark == mark, where + "MARK " + std::to_string(beat.mark));
          }
          ++checked;
        };
        for (int i = 0; i < 2; ++i) {
          Frame frame = clean_frame(env.rng, 3, code);
          add_row_erasures(env.rng, frame, 0, 12, 1.0);
          set_header(env.rng, frame, uniform(env.rng, 0, tkm::kHdrT));
          build_beats(env.rng, frame);
          frame.name = "12 erasures in row 0";
          flagged.push_back(true);
          env.send(frame);
          env.send(header_frame(env.rng, 4, code, 14, uniform(env.rng, 0, tkm::kHdrT)));
          flagged.push_back(false);
        }
        env.drain();
        env.on_frame_done = nullptr;
      }
    }
  }
  std::printf("hdr_cfg_fields: %d frames checked against ERASURE_EN and POLICY of HDR_CFG "
              "(erasures %s)\n",
              checked, env.erasure_built ? "built" : "not built");
  require(env, checked == rounds * 24, std::to_string(checked) + " frames checked");
  env.check_stats();
}

// ENABLE 0: every header frame is a profile error with CAUSE 0
void test_hdr_disabled(Env& env, const HdrOptions&) {
  const tkm::Profile code = make_profile(3, 120, {100, 96, 110}, -1, 0);
  commit_ok(env, 2, code);
  expect_read(env, TK_IRS_HDR_CFG, 0, "HDR_CFG after reset");
  for (int i = 0; i < 4; ++i) env.send(header_frame(env.rng, 2, code, 2, i * 4));
  Frame cut = header_frame(env.rng, 3, code, 0, 0);
  cut_frame(env.rng, cut, 1);
  env.send(cut);
  env.send(committed_frame(env.rng, 2, code, 3));
  env.drain();

  // Every field but ENABLE set
  set_hdr_cfg(env, hdr_cfg(20, 1, 1, 0));
  for (int i = 0; i < 4; ++i) env.send(header_frame(env.rng, 2, code, 2, 3));
  env.send(header_frame_info(env.rng, 4, code, tkm::header_info(1, 31, {1}, 0, 0), 0, "length 31"));
  env.drain();
  require(env, status_count(env, tkm::kOutProfile) == 10 && status_count(env, tkm::kOutHeader) == 0,
          "header frames with ENABLE 0 are not all profile errors");
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_PROF_ERR_MASK, "IRQ_STATUS with ENABLE 0");
  env.check_stats();

  set_hdr_cfg(env, hdr_cfg(20, 1, 1, 1));
  for (int i = 0; i < 4; ++i) env.send(header_frame(env.rng, 2, code, 2, 3));
  env.drain();
  require(env, status_count(env, tkm::kOutCorrected) == 5, "header frames not taken after ENABLE");
  env.check_stats();
}

// HDR_CFG.CAP below, at and above t_max of the header's code. The cap of the
// egress header beat and the verdicts follow min(CAP, t_max), found here
// without the model.
void test_hdr_cap(Env& env, const HdrOptions&) {
  struct Case {
    tkm::Profile code;
    int          cap;
  };
  const tkm::Profile l4 = make_profile(4, 255, {223}, -1, 0);
  const tkm::Profile l1 = make_profile(1, 255, {223}, -1, 0);
  const tkm::Profile mixed = make_profile(2, 100, {99, 68}, -1, 0);
  const tkm::Profile l8 = make_profile(8, 64, {40, 50, 60, 62, 33, 45, 48, 56}, -1, 0);
  const std::vector<Case> cases = {
      {l4, 0},    {l4, 20},   {l4, 24},   {l4, 25},    {l4, 26}, {l4, 63},
      {l1, 10},   {l1, 15},   {l1, 16},   {l1, 17},    {l1, 40},
      {mixed, 0}, {mixed, 1}, {mixed, 2}, {mixed, 63},
      {l8, 1},    {l8, 2},    {l8, 3},    {l8, 63},
  };
  for (const Case& item : cases) {
    set_hdr_cfg(env, hdr_cfg(item.cap, 0, 1));
    const int top = t_max(item.code);
    const int applied = std::min(item.cap, top);
    int decoded = 0;
    int radius = 0;
    int must_decode = 0;
    int must_fail = 0;
    std::deque<int> sent_t;
    env.on_frame_done = [&](const Pending& pending) {
      const tkm::Status st = tkm::unpack_status(pending.status);
      const int t = sent_t.front();
      sent_t.pop_front();
      const std::string where = pending.frame.name + " CAP " + std::to_string(item.cap) + ": ";
      require(env, !pending.beats.empty() && pending.beats.front().header,
              where + "no egress header beat under the marked policy");
      const BeatProfile seen = beat_profile(pending.beats.front());
      require(env, seen.cap == applied && beat_matches(seen, item.code),
              where + "header beat " + beat_profile_text(seen) + ", expected cap " +
                  std::to_string(applied));
      if (st.outcome == tkm::kOutCorrected) ++decoded;
      if (st.outcome == tkm::kOutFailed && st.cause == tkm::kCauseRadius) ++radius;
      if (t <= applied) {
        require(env, st.outcome == tkm::kOutCorrected && st.t == t,
                where + "not corrected within the cap: " + status_text(pending.status));
      } else if (t <= top) {
        require(env, st.outcome == tkm::kOutFailed && st.cause == tkm::kCauseRadius,
                where + "not failed on the radius: " + status_text(pending.status));
      }
    };
    for (int t = std::max(1, applied - 1); t <= std::min(top + 1, applied + 2); ++t) {
      for (int i = 0; i < 2; ++i) {
        Frame frame = header_frame(env.rng, 1, item.code, t, uniform(env.rng, 0, 4));
        sent_t.push_back(t);
        must_decode += t <= applied ? 1 : 0;
        must_fail += t > applied && t <= top ? 1 : 0;
        env.send(frame);
      }
    }
    env.drain();
    env.on_frame_done = nullptr;
    std::printf("hdr_cap: %s CAP %d, t_max %d, applied %d: %d corrected (%d required), %d failed "
                "on the radius (%d required)\n",
                code_text(item.code).c_str(), item.cap, top, applied, decoded, must_decode, radius,
                must_fail);
  }
  env.check_stats();
}

// Header and committed frames alternating while commits switch the entry the
// committed frames use. In even rounds the COMMIT write lands while the last
// committed frame for the old entry is inside the ingress, and in odd rounds
// while a header frame behind it is. The first committed frame for the new
// entry waits at its first beat until the commit has ended, because the model
// takes the new entry only then.
void test_hdr_switch(Env& env, const HdrOptions& options) {
  set_hdr_cfg(env, hdr_cfg(63, 0, 0));
  std::vector<tkm::Profile> entries = {make_profile(8, 255, {223}, 28, 0),
                                       make_profile(2, 100, {80, 90}, -1, 1),
                                       make_profile(5, 150, {130, 120, 140, 125, 135}, -1, 2),
                                       make_profile(1, 40, {20}, -1, 0)};
  const int rounds = options.count > 0 ? options.count : 6;
  commit_ok(env, 1, entries[0]);

  // Ingress gates
  bool committing = false;
  bool straddle = false;
  bool stretch = false;
  bool in_frame = false;
  bool frame_committed = false;
  bool waiting = false;
  int committed_sent = 0;
  int committed_started = 0;
  int target = 0;
  int headers_after_target = 0;
  int inside_committed = 0;
  int inside_header = 0;
  uint64_t gated = 0;
  uint64_t headers_during_commit = 0;
  env.drive_hook = [&](PinsIn& in) {
    if (!in.dec_in_tvalid || waiting) return;
    const bool first = !in_frame;
    const bool committed = first ? (in.dec_in_tuser & TK_IRS_DEC_IN_HEADER_MASK) == 0
                                 : frame_committed;
    if (committed && ((first && committing) || (!first && stretch))) {
      in.dec_in_tvalid = false;
      in.dec_in_tlast = false;
      ++gated;
    }
  };
  env.sample_hook = [&](const PinsOut& out) {
    const PinsIn& in = env.pins_in();
    if (!env.active()) return;
    waiting = in.dec_in_tvalid && !out.dec_in_tready;
    if (in.dec_in_tvalid && out.dec_in_tready) {
      if (!in_frame) {
        frame_committed = (in.dec_in_tuser & TK_IRS_DEC_IN_HEADER_MASK) == 0;
        if (frame_committed && ++committed_started == target && straddle) stretch = true;
        if (!frame_committed && committed_started >= target) ++headers_after_target;
        if (!frame_committed && committing) ++headers_during_commit;
      }
      in_frame = !in.dec_in_tlast;
    }
    const bool commit_write = in.apb_psel && in.apb_penable && out.apb_pready && in.apb_pwrite &&
                              in.apb_paddr == TK_IRS_COMMIT;
    if (commit_write && in_frame) ++(frame_committed ? inside_committed : inside_header);
    if (commit_write) stretch = false;
  };

  auto header_of = [&](const tkm::Profile& code) {
    return header_frame(env.rng, 1, code, uniform(env.rng, 0, tkm::applied_cap(63, code)),
                        uniform(env.rng, 0, 12));
  };
  auto pairs = [&](const tkm::Profile& entry) {
    for (int i = 0; i < 6; ++i) {
      env.send(header_of(chance(env.rng, 0.5) ? entry : random_code(env.rng)));
      env.send(committed_frame(env.rng, 1, entry, uniform(env.rng, 0, entry.cap)));
      ++committed_sent;
    }
  };
  pairs(entries[0]);
  for (int round = 0; round < rounds; ++round) {
    const tkm::Profile& next = entries[size_t(round + 1) % entries.size()];
    straddle = round % 2 == 0;
    target = committed_sent;
    headers_after_target = 0;
    for (int i = 0; i < 4; ++i) {
      env.send(header_of(random_code(env.rng, 0, uniform(env.rng, 128, 255))));
    }
    pairs(next);
    env.wait_for(
        [&] {
          return committed_started >= target && (straddle || headers_after_target > 0) && !waiting;
        },
        400000, "the frame to take the COMMIT write");
    committing = true;
    commit_ok(env, 1, next);
    committing = false;
  }
  env.drain();
  env.drive_hook = nullptr;
  env.sample_hook = nullptr;
  std::printf("hdr_switch: %d commits, COMMIT written inside %d committed and %d header frames, "
              "%llu header frames started during a commit, %llu clocks of held beats\n",
              rounds, inside_committed, inside_header, (unsigned long long)headers_during_commit,
              (unsigned long long)gated);
  print_tally(env, "hdr_switch");
  require(env, inside_committed == (rounds + 1) / 2 && inside_header == rounds / 2,
          "a COMMIT write missed the frame it was meant for");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Slots and reset
// -----------------------------------------------------------------------------
// Shortest header frames back to back, l = 1 and N = 32 in four beats, with
// the data egress held until every decode slot is taken
void test_hdr_slots(Env& env, const HdrOptions& options) {
  set_hdr_cfg(env, hdr_cfg(63));
  Intake intake;
  env.sample_hook = [&](const PinsOut& out) { intake.sample(env, out); };
  const int rounds = options.count > 0 ? options.count : 4;
  for (int round = 0; round < rounds; ++round) {
    env.dec_out_ready.hold(false);
    const uint64_t before = intake.frames;
    for (int i = 0; i < 30; ++i) {
      const tkm::Profile code = make_profile(1, 32, {uniform(env.rng, 1, 31)}, -1, 0);
      env.send(header_frame(env.rng, i & 15, code, uniform(env.rng, 0, code.cap),
                            uniform(env.rng, 0, 12)));
    }
    env.wait_for([&] { return env.queued() == 0 || intake.waiting >= 200; }, 100000,
                 "the ingress to stop");
    const uint64_t taken = intake.frames - before;
    std::printf("hdr_slots: round %d, %llu frames in with the data egress held\n", round,
                (unsigned long long)taken);
    require(env, env.queued() > 0, "every frame went in with the data egress held");
    require(env, taken >= 16, "only " + std::to_string(taken) + " frames in, 16 slots");
    env.dec_out_ready.release();
    env.drain();
  }

  env.sample_hook = nullptr;
  env.check_stats();
}

// Reset inside each header beat and between the header and the first data
// beat, with a register access and a header frame in the first clock after it.
// The access is the HDR_CFG write, or in the second half a read of HDR_CFG
// ahead of it.
void test_hdr_reset(Env& env, const HdrOptions&) {
  enum Point { kAfterBeat0, kBetweenBeats, kAfterBeat1, kInGap, kAfterData, kPoints };
  const char* names[] = {"after header beat 0", "between the header beats",
                         "after header beat 1", "between the header and the data",
                         "after the data beats"};
  const tkm::Profile code = make_profile(4, 200, {180, 170, 190, 168}, -1, 0);
  for (int round = 0; round < 2 * kPoints; ++round) {
    const Point point = Point(round % kPoints);
    const bool read_first = round >= kPoints;
    set_hdr_cfg(env, hdr_cfg(63));
    commit_ok(env, 4, code);
    env.send(header_frame(env.rng, 4, code, 5, 3));
    env.drain();

    // The frame to interrupt, with a gap after header beat 0 or beat 1
    const int gap_after = point == kBetweenBeats ? 1 : 2;
    int accepted = 0;
    int hold = 0;
    env.drive_hook = [&](PinsIn& in) {
      if (hold > 0 && in.dec_in_tvalid) {
        --hold;
        in.dec_in_tvalid = false;
        in.dec_in_tlast = false;
      }
    };
    env.sample_hook = [&](const PinsOut& out) {
      const PinsIn& in = env.pins_in();
      if (in.dec_in_tvalid && out.dec_in_tready) {
        ++accepted;
        if (accepted == gap_after) hold = 30;
      }
    };
    env.send(header_frame(env.rng, 4, code, 8, 6));
    const int beats = 2 + tkm::frame_beats(code.rows, code.length);
    env.wait_for(
        [&] {
          switch (point) {
            case kAfterBeat0: return accepted >= 1;
            case kBetweenBeats: return accepted >= 1 && hold < 25;
            case kAfterBeat1: return accepted >= 2;
            case kInGap: return accepted >= 2 && hold < 15;
            default: return accepted >= beats;
          }
        },
        10000, names[point]);
    if (point == kAfterData) env.run(uint64_t(uniform(env.rng, 0, 20)));
    env.drive_hook = nullptr;
    env.sample_hook = nullptr;
    env.assert_reset();
    env.run(uint64_t(uniform(env.rng, 1, 4)));

    // Queued in reset: the accesses and a header frame
    if (read_first) env.apb_queue(false, TK_IRS_HDR_CFG, 0);
    env.apb_queue(true, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(hdr_cfg(40)));
    env.send(header_frame(env.rng, 5, code, 2, 2));
    env.release_reset();
    env.cycle();
    const PinsIn& first = env.pins_in();
    require(env, first.apb_psel && !first.apb_penable && first.apb_pwrite == !read_first &&
                     first.apb_paddr == TK_IRS_HDR_CFG,
            "no HDR_CFG setup phase in the first cycle after reset");
    require(env, first.dec_in_tvalid, "no header beat offered in the first cycle");
    env.wait_for([&env] { return env.apb_idle(); }, 100, "the first access after reset");
    if (read_first) {
      require(env, env.last_read() == 0,
              "HDR_CFG reads " + hex32(env.last_read()) + " in the first access after reset");
    }
    env.drain();
    require(env, status_count(env, tkm::kOutProfile) + status_count(env, tkm::kOutCorrected) == 1,
            "first header frame after reset " + std::string(names[point]));
    std::printf("hdr_reset: reset %s, %s first, first frame after it %s\n", names[point],
                read_first ? "HDR_CFG read" : "HDR_CFG write",
                status_count(env, tkm::kOutProfile) ? "a profile error (HDR_CFG not yet written)"
                                                    : "decoded");
    expect_read(env, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(hdr_cfg(40)), "HDR_CFG after the first write");
    for (int p = 0; p < 16; ++p) expect_read(env, TK_IRS_PROF_CFG(p), 0, "PROF_CFG after reset");
    for (int i = 0; i < 3; ++i) env.send(header_frame(env.rng, 6, code, uniform(env.rng, 0, 12), i));
    env.send(committed_frame(env.rng, 4, code, 1));
    env.drain();
    env.check_stats();
  }
}

// Generator frames with their header, rows against the galois decodes
void test_hdr_galois(Env& env, const HdrOptions& options) {
  require(env, !options.gen_files.empty(), "no generator files given");
  set_hdr_cfg(env, hdr_cfg(63));
  int sent = 0;
  for (const auto& path : options.gen_files) {
    std::string error;
    std::vector<Frame> frames = read_generator_file(path, &error);
    require(env, !frames.empty(), "generator input: " + error);
    for (Frame& frame : frames) {
      require(env, frame.header, path + " has frames without a header");
      frame.profile = sent & 15;
      build_beats(env.rng, frame);
      env.send(frame);
      ++sent;
    }
  }
  env.drain();
  print_tally(env, "hdr_galois");
  require(env, env.tally.outcome[tkm::kOutClean] + env.tally.outcome[tkm::kOutCorrected] ==
                   uint64_t(sent),
          "generator header frames not all decoded");
}

// -----------------------------------------------------------------------------
// Header loss
// -----------------------------------------------------------------------------
// Interface 9.2 states the loss at a symbol error rate of 32/255
constexpr double kLossRate   = 32.0 / 255.0;
constexpr double kStatedLoss = 6.4e-5;

double binomial(int n, int k, double p) {
  if (k < 0 || k > n) return 0.0;
  return std::exp(std::lgamma(n + 1.0) - std::lgamma(k + 1.0) - std::lgamma(n - k + 1.0) +
                  k * std::log(p) + (n - k) * std::log1p(-p));
}

double binomial_tail(int n, int from, double p) {
  double sum = 0.0;
  for (int k = std::max(0, from); k <= n; ++k) sum += binomial(n, k, p);
  return sum;
}

// Header frames with every header symbol in error at 32/255. A header is lost
// when more than 12 of its 32 symbols are in error, so the loss is the tail of
// Binomial(32, 32/255) above 12. With --tail k the error count is drawn from
// the same law given at least k errors, and the estimate is scaled by the
// probability of that condition. Each header must be lost exactly when it has
// more than 12 errors, and the count of lost headers must lie within the
// central 99.9% of its binomial law.
void test_hdr_loss(Env& env, const HdrOptions& options) {
  set_hdr_cfg(env, hdr_cfg(63));
  const int frames = options.count > 0 ? options.count : 2000;
  const int from = std::max(0, options.tail);
  const double loss = binomial_tail(tkm::kHdrLength, tkm::kHdrT + 1, kLossRate);
  const double condition = binomial_tail(tkm::kHdrLength, from, kLossRate);
  const double share = loss / condition;
  std::printf("hdr_loss: a header of 32 symbols at a symbol error rate of 32/255 has more than "
              "12 errors with probability %.3e, one in %.0f (Interface 9.2 states %.1e)\n",
              loss, 1.0 / loss, kStatedLoss);
  require(env, std::fabs(loss - kStatedLoss) < 0.05e-5, "binomial tail differs from Interface 9.2");

  // Error counts by inverse transform of the law given at least from errors
  std::vector<double> cumulative;
  double sum = 0.0;
  for (int k = 0; k <= tkm::kHdrLength; ++k) {
    sum += k >= from ? binomial(tkm::kHdrLength, k, kLossRate) / condition : 0.0;
    cumulative.push_back(sum);
  }
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  int beyond = 0;
  int lost = 0;
  int wrong = 0;
  std::string first_wrong;
  env.on_frame_done = [&](const Pending& pending) {
    const Frame& frame = pending.frame;
    bool recovered = !pending.beats.empty() && pending.beats.front().header &&
                     beat_matches(beat_profile(pending.beats.front()), frame.prof);
    lost += recovered ? 0 : 1;
    if (recovered == (frame.hdr_errors > tkm::kHdrT)) {
      if (wrong++ == 0) first_wrong = frame.name + ": " + status_text(pending.status);
    }
  };
  for (int i = 0; i < frames; ++i) {
    if (env.queued() >= 256) {
      env.wait_for([&env] { return env.queued() < 128; }, 100000, "the ingress queue");
    }
    const double draw = unit(env.rng);
    int errors = 0;
    while (errors < tkm::kHdrLength && cumulative[size_t(errors)] < draw) ++errors;
    beyond += errors > tkm::kHdrT ? 1 : 0;
    const tkm::Profile code = make_profile(1, 32, {uniform(env.rng, 16, 31)}, -1, 0);
    Frame frame = header_frame(env.rng, i & 15, code, uniform(env.rng, 0, code.cap), errors);
    env.send(frame);
  }
  env.drain(uint64_t(frames) * 200);
  env.on_frame_done = nullptr;

  // Central 99.9% of Binomial(frames, share)
  double below = 0.0;
  for (int k = 0; k <= lost; ++k) below += binomial(frames, k, share);
  const double above = 1.0 - below + binomial(frames, lost, share);
  const double estimate = condition * double(lost) / double(frames);
  std::printf("HDR_LOSS %d headers%s: %d with more than 12 errors, %d lost, %.1f expected; "
              "loss %.2e against %.2e from the code (P(X <= %d) %.4f, P(X >= %d) %.4f)\n",
              frames,
              from > 0 ? (", error count drawn given at least " + std::to_string(from)).c_str()
                       : "",
              beyond, lost, share * frames, estimate, loss, lost, below, lost, above);
  require(env, wrong == 0, std::to_string(wrong) + " headers lost or kept against the radius of "
                               "12, first " + first_wrong);
  require(env, below > 0.0005 && above > 0.0005,
          "lost header count " + std::to_string(lost) + " outside the central 99.9% of the law");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
const std::map<std::string, HdrTestFn>& hdr_registry() {
  static const std::map<std::string, HdrTestFn> tests = {
      {"hdr_random", test_hdr_random},
      {"hdr_correct", test_hdr_correct},
      {"hdr_rules", test_hdr_rules},
      {"hdr_short", test_hdr_short},
      {"hdr_bad_then_good", test_hdr_bad_then_good},
      {"hdr_cfg_live", test_hdr_cfg_live},
      {"hdr_disabled", test_hdr_disabled},
      {"hdr_cap", test_hdr_cap},
      {"hdr_switch", test_hdr_switch},
      {"hdr_slots", test_hdr_slots},
      {"hdr_reset", test_hdr_reset},
      {"hdr_galois", test_hdr_galois},
      {"hdr_backpressure", test_hdr_backpressure},
      {"hdr_rows_past", test_hdr_rows_past},
      {"hdr_cfg_fields", test_hdr_cfg_fields},
      {"hdr_loss", test_hdr_loss},
  };
  return tests;
}

}  // namespace

bool header_test_known(const std::string& test) {
  return hdr_registry().count(test) != 0;
}

int run_header_test(int argc, char** argv) {
  HdrOptions options;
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
    } else if (arg == "--tail") {
      options.tail = std::atoi(value().c_str());
    } else if (arg == "--gen") {
      std::stringstream list(value());
      std::string path;
      while (std::getline(list, path, ',')) {
        if (!path.empty()) options.gen_files.push_back(path);
      }
    }
  }
  const std::string name = options.name.empty() ? options.test : options.name;
  const auto found = hdr_registry().find(options.test);
  if (found == hdr_registry().end()) {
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
