// =============================================================================
// tb_tests.cpp : top-level tests and measurements
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <cmath>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_frames.h"
#include "tb_tests_enc.h"
#include "tb_tests_hdr.h"
#include "tb_tests_hdr2.h"
#include "tb_tests_trial.h"
#include "tb_tests_trial2.h"
#include "tb_regs.h"

namespace tb {
namespace {

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct Options {
  std::string test;
  std::string name;
  uint64_t    seed = 1;
  int         t = -1;
  int         count = 0;
  int         rows = 8;
  int         length = 255;
  int         t_min = -1;
  bool        formula = false;
  bool        fixed_code = false;
  bool        mixed = false;
  int         erasures = 0;
  int         latency_max = 0;
  std::string depths;
  std::vector<std::string> gen_files;

  // Flow control defaults, tests may set their own
  GapShape   in_gaps;
  ReadyShape out_ready;
  ReadyShape sts_ready;
};

using TestFn = std::function<void(Env&, const Options&)>;

// Failure causes of the uniqueness and consistency checks
constexpr int kCauseAmbiguous  = tkm::kCauseAmbiguous;
constexpr int kCauseConsistent = tkm::kCauseConsistent;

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
  if (reason != 0) env.fail("commit of profile " + std::to_string(id) + " refused, reason " +
                            std::to_string(reason));
}

std::vector<int> all_rows(int rows) {
  std::vector<int> list(rows);
  for (int r = 0; r < rows; ++r) list[r] = r;
  return list;
}

// Random profile, parity 2 to 32 per row, optionally one K for every row
tkm::Profile random_profile(Rng& rng, int rows, int length, bool same_dim, int policy) {
  std::vector<int> dims(rows);
  const int top = std::min(32, length - 1);
  const int parity = uniform(rng, 2, top);
  for (int r = 0; r < rows; ++r) dims[r] = length - (same_dim ? parity : uniform(rng, 2, top));
  return make_profile(rows, length, dims, -1, policy);
}

Frame error_frame(Rng& rng, int profile, const tkm::Profile& prof, int t) {
  Frame frame = clean_frame(rng, profile, prof);
  if (t > 0) add_column_errors(rng, frame, t, all_rows(prof.rows), false);
  build_beats(rng, frame);
  return frame;
}

void print_tally(const Env& env, const std::string& name) {
  const Tally& tally = env.tally;
  std::printf("%s: frames %llu clean %llu corrected %llu failed %llu short %llu long %llu "
              "profile %llu header %llu\n",
              name.c_str(), (unsigned long long)tally.frames, (unsigned long long)tally.outcome[0],
              (unsigned long long)tally.outcome[1], (unsigned long long)tally.outcome[2],
              (unsigned long long)tally.outcome[3], (unsigned long long)tally.outcome[4],
              (unsigned long long)tally.outcome[5], (unsigned long long)tally.outcome[6]);
}

// Frames from the generator, committed as profile 1 with cap t_max
void send_generated(Env& env, const std::vector<std::string>& files, int policy, bool must_fail,
                    int want_cause, int* sent) {
  if (files.empty()) env.fail("no generator files given");
  for (const auto& path : files) {
    std::string error;
    std::vector<Frame> frames = read_generator_file(path, &error);
    if (frames.empty()) env.fail("generator input: " + error);
    tkm::Profile prof = frames.front().prof;
    prof.policy = policy;
    env.drain();
    commit_ok(env, 1, prof);
    for (auto& frame : frames) {
      frame.profile = 1;
      frame.prof = prof;
      frame.must_fail = must_fail;
      build_beats(env.rng, frame);
      env.send(frame);
      ++*sent;
    }
    if (want_cause >= 0) {
      env.on_frame_done = [&env, want_cause](const Pending& pending) {
        const tkm::Status st = tkm::unpack_status(pending.status);
        if (st.cause != want_cause) {
          env.fail("cause " + std::to_string(st.cause) + ", expected " + std::to_string(want_cause) +
                   " on " + pending.frame.name);
        }
      };
    }
    env.drain();
    env.on_frame_done = nullptr;
  }
}

// -----------------------------------------------------------------------------
// Register tests
// -----------------------------------------------------------------------------
void test_regs_reset(Env& env, const Options&) {
  expect_read(env, TK_IRS_ID, TK_IRS_ID_VALUE, "ID");
  const uint32_t build = env.read(TK_IRS_BUILD);
  require(env, (build >> TK_IRS_BUILD_VERSION_SHIFT) == TB_VERSION_VALUE, "BUILD.VERSION");
  require(env, env.engines >= 1, "BUILD.ENGINES is 0");
  require(env, (build & 0x0000000Cu) == 0, "BUILD reserved bits set");
  std::printf("regs_reset: BUILD %s, engines %d, encoder %d, erasures %d, field 0x%03x\n",
              hex32(build).c_str(), env.engines, env.encoder_built, env.erasure_built,
              env.field_poly);

  const uint32_t zero_regs[] = {TK_IRS_CTRL,       TK_IRS_STATUS,     TK_IRS_IRQ_STATUS,
                                TK_IRS_IRQ_ENABLE, TK_IRS_STAGE_CFG,  TK_IRS_STAGE_DIM0,
                                TK_IRS_STAGE_DIM1, TK_IRS_COMMIT,     TK_IRS_HDR_CFG};
  for (uint32_t addr : zero_regs) expect_read(env, addr, 0, "register " + hex32(addr));
  for (int p = 0; p < 16; ++p) {
    expect_read(env, TK_IRS_PROF_CFG(p), 0, "PROF_CFG");
    expect_read(env, TK_IRS_PROF_DIM0(p), 0, "PROF_DIM0");
    expect_read(env, TK_IRS_PROF_DIM1(p), 0, "PROF_DIM1");
    expect_read(env, TK_IRS_PROF_CFG(p) + 0xC, 0, "unmapped profile word");
  }
  for (uint32_t addr = TK_IRS_STATS_BASE; addr <= TK_IRS_STATS_END; addr += 4) {
    expect_read(env, addr, 0, "statistics " + hex32(addr));
  }
  const uint32_t unmapped[] = {0x018, 0x01C, 0x034, 0x0FC, 0x400, 0x800, 0xFFC};
  for (uint32_t addr : unmapped) expect_read(env, addr, 0, "unmapped " + hex32(addr));
  require(env, !env.pins_out().irq, "irq_o high after reset");

  // Writes to read-only and unmapped words
  env.write(TK_IRS_ID, 0);
  env.write(TK_IRS_BUILD, 0);
  env.write(TK_IRS_STATUS, 0xFFFFFFFFu);
  env.write(TK_IRS_PROF_CFG(2), 0x80001F01u);
  env.write(TK_IRS_FRAMES_CLEAN, 5);
  env.write(0x034, 0xFFFFFFFFu);
  expect_read(env, TK_IRS_ID, TK_IRS_ID_VALUE, "ID after write");
  expect_read(env, TK_IRS_BUILD, build, "BUILD after write");
  expect_read(env, TK_IRS_STATUS, 0, "STATUS after write");
  expect_read(env, TK_IRS_PROF_CFG(2), 0, "PROF_CFG after write");
  expect_read(env, TK_IRS_FRAMES_CLEAN, 0, "FRAMES_CLEAN after write");
  expect_read(env, 0x034, 0, "unmapped after write");
}

void test_regs_rw(Env& env, const Options&) {
  for (int round = 0; round < 20; ++round) {
    tkm::Profile prof = random_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255),
                                       false, uniform(env.rng, 0, 3));
    prof.cap = uniform(env.rng, 0, 63);
    prof.erasure_en = uniform(env.rng, 0, 1);
    for (int r = 0; r < 8; ++r) prof.dim[r] = uniform(env.rng, 0, 255);
    env.write(TK_IRS_STAGE_CFG, cfg_word(prof));
    env.write(TK_IRS_STAGE_DIM0, dim_word(prof, 0));
    env.write(TK_IRS_STAGE_DIM1, dim_word(prof, 1));
    tkm::Profile shown = prof;
    if (!env.erasure_built) shown.erasure_en = 0;
    expect_read(env, TK_IRS_STAGE_CFG, cfg_word(shown), "STAGE_CFG");
    expect_read(env, TK_IRS_STAGE_DIM0, dim_word(prof, 0), "STAGE_DIM0");
    expect_read(env, TK_IRS_STAGE_DIM1, dim_word(prof, 1), "STAGE_DIM1");

    const uint32_t enable = uint32_t(uniform(env.rng, 0, 63));
    env.write(TK_IRS_IRQ_ENABLE, enable);
    expect_read(env, TK_IRS_IRQ_ENABLE, enable, "IRQ_ENABLE");
  }
  env.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
  expect_read(env, TK_IRS_CTRL, 0, "CTRL after STATS_CLEAR");
  env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);
  expect_read(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS");
}

void test_regs_commit(Env& env, const Options&) {
  const tkm::Profile base = make_profile(8, 255, {223}, 28, 0);
  commit_ok(env, 5, base);
  expect_read(env, TK_IRS_STATUS, 0, "STATUS after a good commit");

  // A COMMIT write with no commit running takes no wait state, and the staged
  // values commit exactly once more, into the new entry
  env.write(TK_IRS_COMMIT, 6);
  require(env, env.last_waits() == 0,
          "COMMIT with no commit running waited " + std::to_string(env.last_waits()) + " clocks");
  uint32_t state = TK_IRS_STATUS_COMMIT_BUSY_MASK;
  for (int poll = 0; poll < 100 && (state & TK_IRS_STATUS_COMMIT_BUSY_MASK); ++poll) {
    state = env.read(TK_IRS_STATUS);
  }
  require(env, (state & TK_IRS_STATUS_COMMIT_BUSY_MASK) == 0, "commit of profile 6 never ended");
  require(env, env.read(TK_IRS_PROF_CFG(6)) == env.read(TK_IRS_PROF_CFG(5)),
          "profile 6 differs from the staged profile 5");

  struct Case {
    std::string  name;
    tkm::Profile prof;
    int          reason;
  };
  std::vector<Case> cases;
  auto add = [&](const std::string& name, tkm::Profile prof, int reason) {
    cases.push_back({name, prof, reason});
  };
  tkm::Profile p = make_profile(2, 100, {80}, 5, 0);
  p.rows = 0;
  add("ROWS 0", p, TK_IRS_REASON_ROWS);
  for (int rows : {9, 15}) {
    p = make_profile(8, 100, {80}, 5, 0);
    p.rows = rows;
    add("ROWS " + std::to_string(rows), p, TK_IRS_REASON_ROWS);
  }
  for (int length : {0, 31}) {
    p = make_profile(1, 40, {30}, 0, 0);
    p.length = length;
    for (int r = 0; r < 8; ++r) p.dim[r] = 0;
    p.dim[0] = length > 1 ? length - 2 : 0;
    add("LENGTH " + std::to_string(length), p, TK_IRS_REASON_LENGTH);
  }
  for (int row = 0; row < 8; ++row) {
    p = make_profile(8, 255, {223}, 10, 0);
    p.dim[row] = 0;
    add("K 0 in row " + std::to_string(row), p, TK_IRS_REASON_DIM);
  }
  p = make_profile(3, 60, {50}, 2, 0);
  p.dim[1] = 60;
  add("K equal to N", p, TK_IRS_REASON_DIM);
  p = make_profile(3, 60, {50}, 2, 0);
  p.dim[2] = 200;
  add("K above N", p, TK_IRS_REASON_DIM);
  p = make_profile(4, 255, {223}, 10, 0);
  p.dim[3] = 222;
  add("N - K of 33", p, TK_IRS_REASON_PARITY);
  p = make_profile(1, 255, {223}, 17, 0);
  add("CAP times l + 1 above parity sum", p, TK_IRS_REASON_CAP_SUM);
  p = make_profile(8, 255, {223}, 6, 0);
  p.dim[6] = 250;
  add("CAP above N - max K", p, TK_IRS_REASON_CAP_MAX);
  p = make_profile(2, 255, {223}, 10, 3);
  add("POLICY 3", p, TK_IRS_REASON_POLICY);

  for (const auto& item : cases) {
    const int reason = env.commit(5, item.prof);
    if (reason != item.reason) {
      env.fail(item.name + ": reason " + std::to_string(reason) + ", expected " +
               std::to_string(item.reason));
    }
    const uint32_t status = env.read(TK_IRS_STATUS);
    require(env, (status & TK_IRS_STATUS_REFUSED_MASK) != 0, item.name + ": REFUSED clear");
    const uint32_t irq = env.read(TK_IRS_IRQ_STATUS);
    require(env, (irq & TK_IRS_IRQ_REFUSED_MASK) != 0, item.name + ": IRQ_STATUS.REFUSED clear");
    expect_read(env, TK_IRS_PROF_CFG(5), cfg_word(base) | TK_IRS_CFG_VALID_MASK,
                item.name + ": PROF_CFG(5) changed by a refused commit");
    expect_read(env, TK_IRS_PROF_DIM1(5), dim_word(base, 1), item.name + ": PROF_DIM1(5)");
    env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
    expect_read(env, TK_IRS_IRQ_STATUS, 0, item.name + ": IRQ_STATUS after W1C");
  }

  // Rows at and above l are stored as written
  p = make_profile(2, 64, {48, 40}, 5, 1);
  p.dim[2] = 0;
  p.dim[5] = 255;
  p.dim[7] = 17;
  commit_ok(env, 5, p);
  require(env, (env.read(TK_IRS_STATUS) & TK_IRS_STATUS_REFUSED_MASK) == 0,
          "REFUSED still set after a good commit");

  // Commits written while one runs are refused, and staging writes after a
  // COMMIT never reach the profile it commits
  const tkm::Profile first = make_profile(3, 90, {70, 72, 74}, 10, 0);
  const tkm::Profile second = make_profile(6, 200, {180}, 17, 2);
  env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
  env.apb_queue(true, TK_IRS_STAGE_CFG, cfg_word(first));
  env.apb_queue(true, TK_IRS_STAGE_DIM0, dim_word(first, 0));
  env.apb_queue(true, TK_IRS_STAGE_DIM1, dim_word(first, 1));
  env.apb_queue(true, TK_IRS_COMMIT, 9);
  env.apb_queue(true, TK_IRS_STAGE_CFG, cfg_word(second));
  env.apb_queue(true, TK_IRS_STAGE_DIM0, dim_word(second, 0));
  env.apb_queue(true, TK_IRS_STAGE_DIM1, dim_word(second, 1));
  env.apb_queue(true, TK_IRS_COMMIT, 9);
  env.apb_queue(true, TK_IRS_COMMIT, 10);
  env.wait_for([&env] { return env.apb_idle(); }, 10000, "queued commits");
  env.wait_for([&env] { return !(env.read(TK_IRS_STATUS) & TK_IRS_STATUS_COMMIT_BUSY_MASK); },
               10000, "COMMIT_BUSY to clear");
  const uint32_t busy_status = env.read(TK_IRS_STATUS);
  require(env, (busy_status & TK_IRS_STATUS_REFUSED_MASK) != 0, "COMMIT while busy not refused");
  require(env, ((busy_status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT) ==
                   TK_IRS_REASON_BUSY,
          "COMMIT while busy: reason " + hex32(busy_status));
  require(env, (env.read(TK_IRS_IRQ_STATUS) & TK_IRS_IRQ_REFUSED_MASK) != 0,
          "COMMIT while busy: IRQ_STATUS.REFUSED clear");
  expect_read(env, TK_IRS_PROF_CFG(9), cfg_word(first) | TK_IRS_CFG_VALID_MASK, "PROF_CFG(9)");
  expect_read(env, TK_IRS_PROF_DIM0(9), dim_word(first, 0), "PROF_DIM0(9)");
  expect_read(env, TK_IRS_PROF_CFG(10), 0, "PROF_CFG(10) after a refused commit");

  // The same commits one after the other, polling COMMIT_BUSY between them
  commit_ok(env, 9, second);
  commit_ok(env, 10, second);
  expect_read(env, TK_IRS_PROF_CFG(9), cfg_word(second) | TK_IRS_CFG_VALID_MASK, "PROF_CFG(9)");
  expect_read(env, TK_IRS_PROF_DIM1(9), dim_word(second, 1), "PROF_DIM1(9)");
  expect_read(env, TK_IRS_PROF_CFG(10), cfg_word(second) | TK_IRS_CFG_VALID_MASK, "PROF_CFG(10)");
  expect_read(env, TK_IRS_PROF_DIM0(10), dim_word(second, 0), "PROF_DIM0(10)");
  expect_read(env, TK_IRS_PROF_CFG(11), 0, "PROF_CFG(11)");
}

void test_irq(Env& env, const Options&) {
  const tkm::Profile prof = make_profile(2, 64, {48}, 10, 0);
  commit_ok(env, 3, prof);
  auto irq_pin = [&env] {
    env.run(2);
    return env.pins_out().irq;
  };

  // Profile error, short frame, failed frame
  env.send(noise_frame(env.rng, 7, 3));
  env.drain();
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_PROF_ERR_MASK, "IRQ_STATUS after a profile error");
  require(env, !irq_pin(), "irq_o high with nothing enabled");
  env.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_LEN_ERR_MASK);
  require(env, !irq_pin(), "irq_o high for a disabled bit");
  env.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_PROF_ERR_MASK);
  require(env, irq_pin(), "irq_o low for an enabled bit");
  env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_LEN_ERR_MASK | TK_IRS_IRQ_DEC_FAIL_MASK);
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_PROF_ERR_MASK, "IRQ_STATUS after W1C of others");
  env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_PROF_ERR_MASK);
  expect_read(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  require(env, !irq_pin(), "irq_o high after W1C");

  Frame frame = clean_frame(env.rng, 3, prof);
  build_beats(env.rng, frame);
  make_short(env.rng, frame);
  env.send(frame);
  frame = clean_frame(env.rng, 3, prof);
  build_beats(env.rng, frame);
  make_long(env.rng, frame);
  env.send(frame);
  env.drain();
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_LEN_ERR_MASK, "IRQ_STATUS after length errors");
  env.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_ALL_MASK);
  require(env, irq_pin(), "irq_o low for LEN_ERR");
  env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);

  for (int i = 0; i < 4; ++i) {
    frame = error_frame(env.rng, 3, prof, 14);
    env.send(frame);
  }
  env.drain();
  require(env, env.tally.outcome[tkm::kOutFailed] > 0, "no frame failed");
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_DEC_FAIL_MASK, "IRQ_STATUS after failures");
  require(env, irq_pin(), "irq_o low for DEC_FAIL");
  env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_DEC_FAIL_MASK);

  tkm::Profile bad = prof;
  bad.policy = 3;
  require(env, env.commit(4, bad) == TK_IRS_REASON_POLICY, "bad policy accepted");
  expect_read(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK, "IRQ_STATUS after a refusal");
  require(env, irq_pin(), "irq_o low for REFUSED");
  env.write(TK_IRS_IRQ_ENABLE, 0);
  require(env, !irq_pin(), "irq_o high after disable");
  env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
  expect_read(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS at the end");
}

// -----------------------------------------------------------------------------
// Decoding tests
// -----------------------------------------------------------------------------
// Profiles of every l and a spread of N, several frames each
void sweep(Env& env, int frames_per_profile, const std::function<int(const tkm::Profile&)>& errors) {
  const int lengths[] = {32, 33, 47, 64, 100, 129, 160, 200, 254, 255};
  int id = 0;
  for (int rows = 1; rows <= 8; ++rows) {
    for (int length : lengths) {
      const bool same = uniform(env.rng, 0, 1) != 0;
      const tkm::Profile prof = random_profile(env.rng, rows, length, same, 0);
      id = (id + 1) % 16;
      env.drain();
      commit_ok(env, id, prof);
      for (int i = 0; i < frames_per_profile; ++i) env.send(error_frame(env.rng, id, prof, errors(prof)));
    }
  }
  env.drain();
}

void test_clean(Env& env, const Options&) {
  sweep(env, 3, [](const tkm::Profile&) { return 0; });
  require(env, env.tally.outcome[0] == env.tally.frames, "not every clean frame was clean");
  print_tally(env, "clean");
}

void test_below_tg(Env& env, const Options&) {
  sweep(env, 4, [&env](const tkm::Profile& prof) { return uniform(env.rng, 1, t_guaranteed(prof)); });
  print_tally(env, "below_tg");
}

void test_galois(Env& env, const Options& options) {
  int sent = 0;
  send_generated(env, options.gen_files, 0, false, -1, &sent);
  require(env, env.tally.frames == uint64_t(sent), "frame count");
  print_tally(env, "galois");
}

// Generator frames with erased symbols, rows checked against reedsolo decodes
void test_galois_erasures(Env& env, const Options& options) {
  require(env, env.erasure_built, "BUILD.ERASURE_EN is 0, the test needs erasure decoding");
  test_galois(env, options);
}

void test_beyond_root(Env& env, const Options& options) {
  int sent = 0;
  send_generated(env, options.gen_files, 0, true, tkm::kCauseBeyond, &sent);
  require(env, env.tally.outcome[2] == uint64_t(sent), "not every frame failed");
  print_tally(env, "beyond_root");
}

void test_beyond_tg(Env& env, const Options&) {
  const tkm::Profile l8 = make_profile(8, 255, {223}, 28, 0);
  const tkm::Profile l4 = make_profile(4, 255, {223}, 25, 0);
  commit_ok(env, 8, l8);
  commit_ok(env, 4, l4);
  for (int t = 17; t <= 28; ++t) {
    for (int i = 0; i < 3; ++i) env.send(error_frame(env.rng, 8, l8, t));
  }
  for (int t = 17; t <= 25; ++t) {
    for (int i = 0; i < 3; ++i) env.send(error_frame(env.rng, 4, l4, t));
  }
  const tkm::Profile mixed = make_profile(5, 180, {150, 152, 148, 160, 156}, -1, 0);
  commit_ok(env, 6, mixed);
  for (int t = t_guaranteed(mixed) + 1; t <= mixed.cap; ++t) env.send(error_frame(env.rng, 6, mixed, t));
  env.drain();
  require(env, env.tally.miscorrected == 0, "miscorrection inside the cap");
  print_tally(env, "beyond_tg");
  std::printf("beyond_tg: decoded %llu of %llu\n", (unsigned long long)env.tally.decoded,
              (unsigned long long)env.tally.with_truth);
}

// Counts frames between their last ingress beat and their status record
struct FlightCounter {
  uint64_t in_flight = 0;
  uint64_t peak = 0;
  void sample(Env& env, const PinsOut& out) {
    const PinsIn& in = env.pins_in();
    if (in.dec_in_tvalid && in.dec_in_tlast && out.dec_in_tready) ++in_flight;
    if (out.sts_tvalid && in.sts_tready && in_flight > 0) --in_flight;
    peak = std::max(peak, in_flight);
  }
};

// l = 8 frames take about 520 engine clocks and l = 1 frames about 72, so the
// l = 1 frames behind an l = 8 frame finish their synthesis first. The
// scoreboard checks that every frame still leaves in arrival order.
void test_reorder(Env& env, const Options&) {
  const tkm::Profile l8 = make_profile(8, 255, {223}, 28, 0);
  const tkm::Profile l1 = make_profile(1, 255, {223}, 16, 0);
  commit_ok(env, 8, l8);
  commit_ok(env, 1, l1);
  for (int round = 0; round < 12; ++round) {
    env.send(error_frame(env.rng, 8, l8, uniform(env.rng, 17, 28)));
    for (int i = 0; i < 4; ++i) env.send(error_frame(env.rng, 1, l1, uniform(env.rng, 1, 16)));
  }
  env.drain();
  require(env, env.tally.miscorrected == 0, "miscorrection inside the cap");
  print_tally(env, "reorder");
}

// More decode frames in flight than the six engine contexts
void test_contention(Env& env, const Options&) {
  const tkm::Profile l4 = make_profile(4, 128, {96}, 25, 0);
  commit_ok(env, 4, l4);
  FlightCounter counter;
  env.sample_hook = [&](const PinsOut& out) { counter.sample(env, out); };
  for (int i = 0; i < 60; ++i) env.send(error_frame(env.rng, 4, l4, uniform(env.rng, 1, 25)));
  env.drain();
  env.sample_hook = nullptr;
  std::printf("contention: at most %llu frames in flight\n", (unsigned long long)counter.peak);
  require(env, counter.peak > 6, "never more frames in flight than engine contexts");
  require(env, env.tally.miscorrected == 0, "miscorrection inside the cap");
  print_tally(env, "contention");
}

void test_above_cap(Env& env, const Options&) {
  const tkm::Profile l8 = make_profile(8, 255, {223}, 28, 1);
  const tkm::Profile l4 = make_profile(4, 255, {223}, 25, 0);
  const tkm::Profile l3 = make_profile(3, 120, {100}, 15, 2);
  commit_ok(env, 1, l8);
  commit_ok(env, 2, l4);
  commit_ok(env, 3, l3);
  for (int t = 29; t <= 40; ++t) env.send(error_frame(env.rng, 1, l8, t));
  for (int t = 26; t <= 40; ++t) env.send(error_frame(env.rng, 2, l4, t));
  for (int t = 16; t <= 30; ++t) env.send(error_frame(env.rng, 3, l3, t));
  env.drain();
  print_tally(env, "above_cap");
}

void test_proportional(Env& env, const Options&) {
  const tkm::Profile l2 = make_profile(2, 255, {223}, -1, 0);
  const tkm::Profile l4 = make_profile(4, 200, {170}, -1, 1);
  commit_ok(env, 2, l2);
  commit_ok(env, 4, l4);
  for (const auto& entry : {std::make_pair(2, l2), std::make_pair(4, l4)}) {
    const tkm::Profile& prof = entry.second;
    for (int t = t_guaranteed(prof) + 1; t <= prof.cap; ++t) {
      for (int i = 0; i < 2; ++i) {
        Frame frame = clean_frame(env.rng, entry.first, prof);
        add_column_errors(env.rng, frame, t, {0, 1}, true);
        frame.must_fail = true;
        build_beats(env.rng, frame);
        env.send(frame);
      }
    }
  }
  env.drain();
  print_tally(env, "proportional");
}

void test_bad_frames(Env& env, const Options&) {
  const tkm::Profile a = make_profile(8, 255, {223}, -1, 0);
  const tkm::Profile b = make_profile(3, 77, {60, 55, 65}, -1, 1);
  const tkm::Profile c = make_profile(1, 32, {30}, -1, 0);
  commit_ok(env, 0, a);
  commit_ok(env, 1, b);
  commit_ok(env, 15, c);
  env.dec_in_gaps = GapShape{0.05, 4};
  const int ids[] = {0, 1, 15};
  const tkm::Profile profs[] = {a, b, c};
  for (int i = 0; i < 90; ++i) {
    const int pick = uniform(env.rng, 0, 2);
    const int kind = uniform(env.rng, 0, 4);
    Frame frame = error_frame(env.rng, ids[pick], profs[pick],
                              uniform(env.rng, 0, t_guaranteed(profs[pick])));
    if (kind == 1) make_short(env.rng, frame);
    if (kind == 2) make_long(env.rng, frame);
    if (kind == 3) frame = noise_frame(env.rng, uniform(env.rng, 2, 14), uniform(env.rng, 1, 130));
    env.send(frame);
  }
  // One-beat frames of every kind
  env.send(noise_frame(env.rng, 9, 1));
  Frame one = error_frame(env.rng, 15, c, 0);
  make_long(env.rng, one);
  env.send(one);
  one = error_frame(env.rng, 0, a, 0);
  one.beats.resize(1);
  one.beats.back().last = true;
  one.kind = Kind::kShort;
  env.send(one);
  env.drain();
  print_tally(env, "bad_frames");
  env.check_stats();
}

void test_bad_back_to_back(Env& env, const Options&) {
  // One-beat short and long frames right before and after good ones, no gaps
  const tkm::Profile a = make_profile(8, 255, {223}, -1, 0);
  const tkm::Profile c = make_profile(1, 32, {30}, -1, 0);
  commit_ok(env, 0, a);
  commit_ok(env, 15, c);
  for (int round = 0; round < 4; ++round) {
    Frame frame = error_frame(env.rng, 0, a, 5);
    if (round & 1) make_long(env.rng, frame);
    env.send(frame);
    Frame tiny = error_frame(env.rng, 15, c, 0);
    tiny.beats.resize(1);
    tiny.beats.back().last = true;
    tiny.kind = Kind::kShort;
    env.send(tiny);
    env.send(error_frame(env.rng, 0, a, 10));
    env.send(noise_frame(env.rng, 9, 1));
    env.send(error_frame(env.rng, 15, c, 1));
  }
  env.drain();
  print_tally(env, "bad_back_to_back");
}

void test_policy(Env& env, const Options&) {
  const int policies[] = {TK_IRS_POLICY_RAW, TK_IRS_POLICY_MARKED, TK_IRS_POLICY_DROP};
  tkm::Profile profs[3];
  for (int i = 0; i < 3; ++i) {
    profs[i] = make_profile(4, 150, {130, 128, 126, 132}, 10, policies[i]);
    commit_ok(env, 12 + i, profs[i]);
  }
  uint64_t failed[3] = {};
  env.on_frame_done = [&](const Pending& pending) {
    if (tkm::unpack_status(pending.status).outcome == tkm::kOutFailed) ++failed[pending.frame.profile - 12];
  };
  for (int i = 0; i < 60; ++i) {
    const int pick = i % 3;
    Frame frame = clean_frame(env.rng, 12 + pick, profs[pick]);
    const int t = uniform(env.rng, 0, 3) == 0 ? uniform(env.rng, 0, 8) : uniform(env.rng, 11, 30);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(4), false);
    add_erasures(env.rng, frame, uniform(env.rng, 0, 12), false);
    build_beats(env.rng, frame);
    env.send(frame);
  }
  env.drain();
  env.on_frame_done = nullptr;
  for (int i = 0; i < 3; ++i) {
    require(env, failed[i] > 0, "no failed frame under policy " + std::to_string(policies[i]));
  }
  print_tally(env, "policy");
}

void test_backpressure(Env& env, const Options&) {
  const tkm::Profile a = make_profile(8, 255, {223}, 28, 1);
  const tkm::Profile b = make_profile(2, 64, {40, 48}, -1, 0);
  commit_ok(env, 1, a);
  commit_ok(env, 2, b);
  env.watchdog_limit = 50000;

  // Random stalls on both outputs, gaps on the input
  env.dec_in_gaps = GapShape{0.02, 20};
  env.dec_out_ready.shape = ReadyShape{0.3, 0.002, 3000};
  env.sts_ready.shape = ReadyShape{0.3, 0.004, 3000};
  for (int i = 0; i < 60; ++i) {
    const bool big = uniform(env.rng, 0, 1) != 0;
    const tkm::Profile& prof = big ? a : b;
    env.send(error_frame(env.rng, big ? 1 : 2, prof, uniform(env.rng, 0, prof.cap + 2)));
  }
  env.drain(5000000);

  // Status held off: data of fewer frames than the status FIFO must still flow
  env.dec_in_gaps = GapShape{};
  env.dec_out_ready.shape = ReadyShape{};
  env.sts_ready.shape = ReadyShape{};
  env.sts_ready.hold(false);
  for (int i = 0; i < 12; ++i) env.send(error_frame(env.rng, 2, b, uniform(env.rng, 0, 3)));
  const uint64_t done = env.tally.frames;
  env.wait_for([&env] { return env.queued() == 0; }, 100000, "ingress with status held");
  env.run(20000);
  require(env, env.tally.frames == done, "frames completed without status");
  env.sts_ready.release();
  env.drain();

  // Data held off for a long time
  env.dec_out_ready.hold(false);
  for (int i = 0; i < 20; ++i) env.send(error_frame(env.rng, 1, a, uniform(env.rng, 0, 20)));
  env.run(40000);
  env.dec_out_ready.release();
  env.drain();
  print_tally(env, "backpressure");
}

void test_data_before_fifo_full(Env& env, const Options&) {
  // With status held, every data beat of 12 frames must leave the block
  const tkm::Profile b = make_profile(2, 64, {40, 48}, -1, 0);
  commit_ok(env, 2, b);
  env.sts_ready.hold(false);
  uint64_t beats_wanted = 0;
  for (int i = 0; i < 12; ++i) {
    env.send(error_frame(env.rng, 2, b, uniform(env.rng, 0, 3)));
    beats_wanted += uint64_t((info_symbols(b) + 15) / 16);
  }
  uint64_t beats_seen = 0;
  env.sample_hook = [&](const PinsOut& out) {
    if (out.dec_out_tvalid && env.pins_in().dec_out_tready) ++beats_seen;
  };
  env.wait_for([&] { return beats_seen == beats_wanted; }, 100000,
               "data with the status stream held (" + std::to_string(beats_wanted) + " beats)");
  env.sample_hook = nullptr;
  env.sts_ready.release();
  env.drain();
}

void test_switch(Env& env, const Options&) {
  const tkm::Profile old1 = make_profile(8, 255, {223}, 28, 0);
  const tkm::Profile p2 = make_profile(3, 100, {80}, -1, 0);
  const tkm::Profile new1 = make_profile(5, 150, {130, 120, 140, 125, 135}, -1, 1);
  const tkm::Profile p3 = make_profile(7, 37, {30, 31, 29, 33, 28, 30, 34}, -1, 0);
  commit_ok(env, 1, old1);
  commit_ok(env, 2, p2);

  for (int i = 0; i < 6; ++i) {
    env.send(error_frame(env.rng, 1, old1, uniform(env.rng, 0, 24)));
    env.send(error_frame(env.rng, 2, p2, uniform(env.rng, 0, 10)));
  }
  // Rewrite profile 1 while its last frame streams in, profile 2 keeps flowing
  env.send(error_frame(env.rng, 1, old1, 20));
  for (int i = 0; i < 6; ++i) env.send(error_frame(env.rng, 2, p2, uniform(env.rng, 0, 10)));
  env.wait_for([&env] { return env.queued() == 6; }, 200000, "the last old profile 1 frame");
  commit_ok(env, 1, new1);
  commit_ok(env, 3, p3);
  for (int i = 0; i < 8; ++i) {
    env.send(error_frame(env.rng, 1, new1, uniform(env.rng, 0, new1.cap)));
    env.send(error_frame(env.rng, 3, p3, uniform(env.rng, 0, p3.cap)));
    env.send(error_frame(env.rng, 2, p2, uniform(env.rng, 0, 10)));
  }
  env.drain();
  print_tally(env, "switch");
}

void test_switch_inflight(Env& env, const Options&) {
  // A commit to the profile of a frame already started leaves that frame alone
  const tkm::Profile old1 = make_profile(8, 255, {223}, 28, 0);
  const tkm::Profile new1 = make_profile(2, 100, {80}, -1, 0);
  commit_ok(env, 1, old1);
  env.dec_in_gaps = GapShape{0.5, 3};
  env.send(error_frame(env.rng, 1, old1, 10));
  env.wait_for([&env] { return env.outstanding() == 1; }, 10000, "the first beat");
  commit_ok(env, 1, new1);
  require(env, env.queued() == 1, "frame ended before the commit, test is not exercising it");
  env.drain();
  env.send(error_frame(env.rng, 1, new1, 5));
  env.drain();
}

void test_stats(Env& env, const Options&) {
  const tkm::Profile a = make_profile(4, 255, {223}, 25, 0);
  const tkm::Profile b = make_profile(2, 60, {40}, -1, 2);
  commit_ok(env, 0, a);
  commit_ok(env, 1, b);
  for (int i = 0; i < 40; ++i) {
    const int kind = uniform(env.rng, 0, 9);
    Frame frame = kind < 5 ? error_frame(env.rng, 0, a, uniform(env.rng, 0, 32))
                           : error_frame(env.rng, 1, b, uniform(env.rng, 0, 14));
    if (kind == 8) make_short(env.rng, frame);
    if (kind == 9) frame = noise_frame(env.rng, 5, 4);
    env.send(frame);
  }
  env.drain();
  env.check_stats();
  env.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
  env.tally = Tally{};
  env.check_stats();
  for (int i = 0; i < 10; ++i) env.send(error_frame(env.rng, 0, a, uniform(env.rng, 0, 20)));
  env.drain();
  env.check_stats();
  print_tally(env, "stats");
}

// Errors at t random columns of every row, then up to the given erasures per
// row, each erased symbol corrupted with the given probability
Frame errata_frame(Rng& rng, int profile, const tkm::Profile& prof, int t,
                   const std::vector<int>& erasures, double corrupt) {
  Frame frame = clean_frame(rng, profile, prof);
  if (t > 0) add_column_errors(rng, frame, t, all_rows(prof.rows), false);
  for (int r = 0; r < prof.rows && r < int(erasures.size()); ++r) {
    add_row_erasures(rng, frame, r, erasures[r], corrupt);
  }
  build_beats(rng, frame);
  return frame;
}

// Erasures per row that keep 2t + e_r within N - K_r, or up to N - K_r when
// beyond is set
std::vector<int> random_erasures(Rng& rng, const tkm::Profile& prof, int t, bool beyond) {
  std::vector<int> erasures(prof.rows);
  for (int r = 0; r < prof.rows; ++r) {
    const int parity = prof.length - prof.dim[r];
    const int room = beyond ? parity : std::max(0, parity - 2 * t);
    erasures[r] = uniform(rng, 0, room);
  }
  return erasures;
}

void require_erasures_built(Env& env) {
  require(env, env.erasure_built, "BUILD.ERASURE_EN is 0, the test needs erasure decoding");
}

// Random mixes of errors and erasures at every l, inside and beyond the radius
void erasure_mix(Env& env, int id, const tkm::Profile& prof, int frames) {
  for (int i = 0; i < frames; ++i) {
    const int t = uniform(env.rng, 0, prof.cap);
    const bool beyond = uniform(env.rng, 0, 3) == 0;
    Frame frame = clean_frame(env.rng, id, prof);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(prof.rows), false);
    const std::vector<int> erasures = random_erasures(env.rng, prof, t, beyond);
    for (int r = 0; r < prof.rows; ++r) {
      // Some flags land on error columns, which turns those errors into erasures
      if (uniform(env.rng, 0, 2) == 0) {
        std::vector<int> hit;
        for (int c = 0; c < prof.length && int(hit.size()) < erasures[r]; ++c) {
          if (frame.rx[r][c] != frame.cw[r][c]) hit.push_back(c);
        }
        flag_columns(env.rng, frame, r, hit, false);
        add_row_erasures(env.rng, frame, r, erasures[r] - int(hit.size()), 0.5);
      } else {
        add_row_erasures(env.rng, frame, r, erasures[r], 0.5);
      }
    }
    build_beats(env.rng, frame);
    env.send(frame);
  }
}

void test_erasures(Env& env, const Options&) {
  if (!env.erasure_built) {
    // Flags must not change decoding when the build has no erasure support
    tkm::Profile prof = make_profile(3, 128, {112}, -1, 0);
    prof.erasure_en = 1;
    commit_ok(env, 2, prof);
    expect_read(env, TK_IRS_PROF_CFG(2), cfg_word(make_profile(3, 128, {112}, -1, 0)) |
                TK_IRS_CFG_VALID_MASK, "PROF_CFG ERASURE_EN in a build without erasures");
    for (int i = 0; i < 30; ++i) {
      Frame frame = clean_frame(env.rng, 2, prof);
      const int t = uniform(env.rng, 0, 8);
      if (t) add_column_errors(env.rng, frame, t, all_rows(3), false);
      add_erasures(env.rng, frame, uniform(env.rng, 0, 60), uniform(env.rng, 0, 1) != 0);
      build_beats(env.rng, frame);
      env.send(frame);
    }
    env.drain();
    print_tally(env, "erasures");
    return;
  }

  // Random mixes at every l, one K for all rows and one K per row
  int id = 0;
  for (int rows = 1; rows <= 8; ++rows) {
    for (int same = 0; same < 2; ++same) {
      tkm::Profile prof = random_profile(env.rng, rows, uniform(env.rng, 32, 255), same != 0,
                                         uniform(env.rng, 0, 2));
      prof.erasure_en = 1;
      id = (id + 1) % 16;
      env.drain();
      commit_ok(env, id, prof);
      erasure_mix(env, id, prof, 8);
    }
  }
  env.drain();

  // Every row at its erasure limit, no errors
  tkm::Profile l4 = make_profile(4, 255, {223, 230, 240, 250}, -1, 0);
  l4.erasure_en = 1;
  commit_ok(env, 1, l4);
  for (int i = 0; i < 6; ++i) {
    Frame frame = errata_frame(env.rng, 1, l4, 0, {32, 25, 15, 5}, 0.7);
    frame.must_decode = true;
    env.send(frame);
  }

  // A fully erased row beside a clean row, and beside a row with one error.
  // An error at a column row 0 has not erased gives row 0 33 errata symbols
  // for 32 syndromes, so that frame must fail the errata check.
  tkm::Profile l2 = make_profile(2, 255, {223}, -1, 0);
  l2.erasure_en = 1;
  commit_ok(env, 2, l2);
  for (int i = 0; i < 12; ++i) {
    Frame frame = clean_frame(env.rng, 2, l2);
    add_row_erasures(env.rng, frame, 0, 32, 0.8);
    std::vector<int> erased;
    std::vector<int> kept;
    for (int c = 0; c < l2.length; ++c) (frame.flags[0][c] ? erased : kept).push_back(c);
    if (i % 3 == 0) {
      frame.must_decode = true;
    } else if (i % 3 == 1) {
      corrupt_symbol(env.rng, frame, 1, erased[size_t(uniform(env.rng, 0, 31))]);
      frame.must_decode = true;
    } else {
      corrupt_symbol(env.rng, frame, 1, kept[size_t(uniform(env.rng, 0, int(kept.size()) - 1))]);
      frame.want_cause = tkm::kCauseErrata;
    }
    frame.name = "row 0 fully erased";
    build_beats(env.rng, frame);
    env.send(frame);
  }

  // A column erased in one row and in error in another: row 0 flags and
  // corrupts columns 0 to 19, row 1 has unflagged errors at columns 0 to 13
  for (int i = 0; i < 4; ++i) {
    Frame frame = clean_frame(env.rng, 2, l2);
    std::vector<int> erased;
    for (int c = 0; c < 20; ++c) erased.push_back(c);
    flag_columns(env.rng, frame, 0, erased, true);
    for (int c = 0; c < 14; ++c) corrupt_symbol(env.rng, frame, 1, c);
    frame.must_decode = true;
    frame.name = "row 0 erased at 0 to 19, row 1 errors at 0 to 13";
    build_beats(env.rng, frame);
    env.send(frame);
  }
  env.drain();

  // Flags under a profile with erasures off are ignored
  tkm::Profile off = make_profile(3, 77, {60, 50, 70}, -1, 1);
  commit_ok(env, 3, off);
  for (int i = 0; i < 10; ++i) {
    Frame frame = clean_frame(env.rng, 3, off);
    const int t = uniform(env.rng, 0, t_guaranteed(off));
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(3), false);
    add_erasures(env.rng, frame, uniform(env.rng, 1, 40), uniform(env.rng, 0, 1) != 0);
    build_beats(env.rng, frame);
    env.send(frame);
  }

  // Padding lanes carry random flags in every frame; 3 x 77 leaves 7 of them
  tkm::Profile padded = off;
  padded.erasure_en = 1;
  commit_ok(env, 4, padded);
  for (int i = 0; i < 10; ++i) {
    Frame frame = errata_frame(env.rng, 4, padded, uniform(env.rng, 0, 2), {3, 4, 2}, 0.5);
    for (int lane = 9; lane < 16; ++lane) frame.beats.back().flags |= uint16_t(1u << lane);
    env.send(frame);
  }
  env.drain();
  print_tally(env, "erasures");
}

// Random profiles, most with erasures on, random errata and flow control
void test_random_erasures(Env& env, const Options& options) {
  require_erasures_built(env);
  env.dec_in_gaps = GapShape{0.02, 8};
  env.dec_out_ready.shape = ReadyShape{0.1, 0.001, 500};
  env.sts_ready.shape = ReadyShape{0.1, 0.001, 500};
  env.watchdog_limit = 30000;
  tkm::Profile profs[16];
  for (int id = 0; id < 16; ++id) {
    profs[id] = random_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255),
                               uniform(env.rng, 0, 1) != 0, uniform(env.rng, 0, 2));
    profs[id].erasure_en = id < 12 ? 1 : 0;
    commit_ok(env, id, profs[id]);
  }
  const int frames = options.count > 0 ? options.count : 300;
  for (int i = 0; i < frames; ++i) {
    const int id = uniform(env.rng, 0, 15);
    erasure_mix(env, id, profs[id], 1);
    if (env.queued() > 20) env.wait_for([&env] { return env.queued() < 10; }, 500000, "ingress");
  }
  env.drain(10000000);
  env.check_stats();
  print_tally(env, "random_erasures");
}

// A row with more erasures than its redundancy, under every policy
void test_erasure_overflow(Env& env, const Options&) {
  require_erasures_built(env);
  const int policies[] = {TK_IRS_POLICY_RAW, TK_IRS_POLICY_MARKED, TK_IRS_POLICY_DROP};
  for (int p = 0; p < 3; ++p) {
    tkm::Profile prof = make_profile(3, 100, {80, 90, 70}, -1, policies[p]);
    prof.erasure_en = 1;
    commit_ok(env, 5 + p, prof);
    for (int i = 0; i < 8; ++i) {
      const int row = uniform(env.rng, 0, 2);
      std::vector<int> erasures = {uniform(env.rng, 0, 20), uniform(env.rng, 0, 10),
                                   uniform(env.rng, 0, 30)};
      const int parity = prof.length - prof.dim[row];
      erasures[row] = parity + uniform(env.rng, 1, i < 4 ? 3 : prof.length - parity);
      Frame frame = errata_frame(env.rng, 5 + p, prof, uniform(env.rng, 0, 3), erasures, 0.5);
      frame.want_cause = tkm::kCauseOverflow;
      env.send(frame);
    }
  }
  env.drain();
  require(env, env.tally.cause[tkm::kCauseOverflow] == 24, "not every overflow frame failed");
  env.check_stats();
  print_tally(env, "erasure_overflow");
}

// Rows of very different redundancy, 1 and 32 in one frame from l = 2 on
void hetero(Env& env, bool erasures_on) {
  if (erasures_on) require_erasures_built(env);
  int id = 0;
  for (int rows = 1; rows <= 8; ++rows) {
    for (int round = 0; round < 3; ++round) {
      int length = uniform(env.rng, 40, 255);
      while ((rows * length) % 16 == 0) length = uniform(env.rng, 40, 255);
      std::vector<int> dims(rows);
      for (int r = 0; r < rows; ++r) dims[r] = length - uniform(env.rng, 1, 32);
      if (rows >= 2) {
        const int low = uniform(env.rng, 0, rows - 1);
        int high = uniform(env.rng, 0, rows - 2);
        if (high >= low) ++high;
        dims[low] = length - 1;
        dims[high] = length - 32;
      }
      tkm::Profile prof = make_profile(rows, length, dims, -1, uniform(env.rng, 0, 2));
      prof.erasure_en = erasures_on ? 1 : 0;
      id = (id + 1) % 16;
      env.drain();
      commit_ok(env, id, prof);
      for (int i = 0; i < 8; ++i) {
        const int t = uniform(env.rng, 0, prof.cap);
        std::vector<int> erasures(rows, 0);
        if (prof.erasure_en) erasures = random_erasures(env.rng, prof, t, i == 7);
        env.send(errata_frame(env.rng, id, prof, t, erasures, 0.5));
      }
    }
  }
  env.drain();
  print_tally(env, erasures_on ? "hetero_erasures" : "hetero");
}

void test_hetero(Env& env, const Options&) {
  hetero(env, false);
}

void test_hetero_erasures(Env& env, const Options&) {
  hetero(env, true);
}

// Row 0 erases c, e and f and has an unflagged error at d, row 1 has one
// error at c. Lambda from row 1 alone locates c, and row 0 fails the
// consistency check because its error at d is outside its errata locator.
void test_consistent(Env& env, const Options&) {
  require_erasures_built(env);
  const int lengths[] = {64, 255};
  for (int n = 0; n < 2; ++n) {
    const int length = lengths[n];
    tkm::Profile prof = make_profile(2, length, {length - 4}, 2, n);
    prof.erasure_en = 1;
    commit_ok(env, 2 + n, prof);
    for (int i = 0; i < 30; ++i) {
      std::vector<int> columns(length);
      for (int c = 0; c < length; ++c) columns[c] = c;
      std::shuffle(columns.begin(), columns.end(), env.rng);
      const int c = columns[0], d = columns[1], e = columns[2], f = columns[3];
      Frame frame = clean_frame(env.rng, 2 + n, prof);
      flag_columns(env.rng, frame, 0, {c, e, f}, uniform(env.rng, 0, 1) != 0);
      corrupt_symbol(env.rng, frame, 0, d);
      corrupt_symbol(env.rng, frame, 1, c);
      frame.want_cause = kCauseConsistent;
      frame.name = "erased " + std::to_string(c) + " " + std::to_string(e) + " " +
                   std::to_string(f) + ", error " + std::to_string(d) + " in row 0";
      build_beats(env.rng, frame);
      env.send(frame);
    }
  }
  env.drain();
  print_tally(env, "consistent");
}

// Two error columns shared by both rows, row 1 a multiple of row 0, against
// three syndromes per row: a second locator of length 2 always exists
void test_ambiguous(Env& env, const Options& options) {
  const tkm::Profile prof = make_profile(2, 255, {252}, 2, 0);
  commit_ok(env, 2, prof);
  const int frames = options.count > 0 ? options.count : 300;
  for (int i = 0; i < frames; ++i) {
    Frame frame = clean_frame(env.rng, 2, prof);
    add_column_errors(env.rng, frame, 2, {0, 1}, true);
    frame.want_cause = kCauseAmbiguous;
    build_beats(env.rng, frame);
    env.send(frame);
    if (env.queued() > 20) env.wait_for([&env] { return env.queued() < 10; }, 500000, "ingress");
  }
  env.drain();
  require(env, env.tally.cause[kCauseAmbiguous] == uint64_t(frames),
          "not every proportional frame failed as ambiguous");
  print_tally(env, "ambiguous");
}

// Decodable l = 1 frames under heavy egress backpressure. A slot released
// before its decode ends would give a frame another frame's corrections.
void test_backpressure_l1(Env& env, const Options& options) {
  const tkm::Profile prof = make_profile(1, 255, {223}, 16, 0);
  commit_ok(env, 1, prof);
  env.watchdog_limit = 50000;
  env.dec_out_ready.shape = ReadyShape{0.6, 0.005, 400};
  env.sts_ready.shape = ReadyShape{0.3, 0.002, 200};
  const int frames = options.count > 0 ? options.count : 400;
  for (int i = 0; i < frames; ++i) {
    env.send(error_frame(env.rng, 1, prof, uniform(env.rng, 1, 16)));
    if (env.queued() > 20) env.wait_for([&env] { return env.queued() < 10; }, 500000, "ingress");
  }
  env.drain(10000000);
  require(env, env.tally.decoded == uint64_t(frames),
          "decoded " + std::to_string(env.tally.decoded) + " of " + std::to_string(frames));
  print_tally(env, "backpressure_l1");
}

// A sink that takes the data of a frame only after its status record, with
// runs of more than 16 frames that have no data
void test_status_first(Env& env, const Options&) {
  const tkm::Profile drop = make_profile(2, 64, {48}, -1, TK_IRS_POLICY_DROP);
  const tkm::Profile keep = make_profile(4, 200, {170}, -1, TK_IRS_POLICY_RAW);
  commit_ok(env, 1, drop);
  commit_ok(env, 2, keep);
  env.data_after_status = true;
  env.watchdog_limit = 50000;
  env.sts_ready.shape = ReadyShape{0.3, 0.01, 300};
  env.dec_out_ready.shape = ReadyShape{0.2, 0.0, 0};
  uint64_t dropped = 0;
  uint64_t run_without_data = 0;
  uint64_t longest_run = 0;
  env.on_frame_done = [&](const Pending& pending) {
    run_without_data = pending.beats.empty() ? run_without_data + 1 : 0;
    longest_run = std::max(longest_run, run_without_data);
  };
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 3; ++i) env.send(error_frame(env.rng, 2, keep, uniform(env.rng, 0, keep.cap)));
    const int run = 20 + 4 * round;
    for (int i = 0; i < run; ++i) {
      if (i % 5 == 4) {
        env.send(noise_frame(env.rng, 9, uniform(env.rng, 1, 3)));
      } else {
        Frame frame = error_frame(env.rng, 1, drop, uniform(env.rng, drop.cap + 1, drop.cap + 6));
        frame.must_fail = true;
        env.send(frame);
        ++dropped;
      }
    }
    for (int i = 0; i < 3; ++i) env.send(error_frame(env.rng, 2, keep, uniform(env.rng, 0, keep.cap)));
  }
  env.drain(5000000);
  env.on_frame_done = nullptr;
  require(env, env.tally.outcome[tkm::kOutFailed] >= dropped, "fewer failed frames than sent");
  std::printf("status_first: at most %llu frames in a row without data\n",
              (unsigned long long)longest_run);
  require(env, longest_run > 16, "no run of more than 16 frames without data");
  print_tally(env, "status_first");
}

void test_random(Env& env, const Options& options) {
  env.dec_in_gaps = GapShape{0.02, 8};
  env.dec_out_ready.shape = ReadyShape{0.1, 0.001, 500};
  env.sts_ready.shape = ReadyShape{0.1, 0.001, 500};
  env.watchdog_limit = 30000;
  tkm::Profile profs[16];
  for (int id = 0; id < 16; ++id) {
    const int rows = uniform(env.rng, 1, 8);
    profs[id] = random_profile(env.rng, rows, uniform(env.rng, 32, 255), uniform(env.rng, 0, 1) != 0,
                               uniform(env.rng, 0, 2));
    commit_ok(env, id, profs[id]);
  }
  const int frames = options.count > 0 ? options.count : 300;
  for (int i = 0; i < frames; ++i) {
    const int id = uniform(env.rng, 0, 15);
    const tkm::Profile& prof = profs[id];
    int t = uniform(env.rng, 0, prof.cap + 3);
    if (uniform(env.rng, 0, 3) == 0) t = 0;
    Frame frame = error_frame(env.rng, id, prof, t);
    const int kind = uniform(env.rng, 0, 40);
    if (kind == 0) make_short(env.rng, frame);
    if (kind == 1) make_long(env.rng, frame);
    env.send(frame);
    if (env.queued() > 20) env.wait_for([&env] { return env.queued() < 10; }, 500000, "ingress");
  }
  env.drain(10000000);
  env.check_stats();
  print_tally(env, "random");
}

// Every outcome in a few short frames under backpressure: clean, corrected,
// failed beyond the cap under each policy, short, long and profile-error
// frames. Short enough for slow simulators.
void test_outcomes(Env& env, const Options& options) {
  const tkm::Profile raw = make_profile(4, 64, {48}, -1, TK_IRS_POLICY_RAW);
  const tkm::Profile marked = make_profile(1, 32, {24}, -1, TK_IRS_POLICY_MARKED);
  const tkm::Profile drop = make_profile(2, 40, {28, 32}, -1, TK_IRS_POLICY_DROP);
  const int ids[] = {1, 2, 3};
  const tkm::Profile profs[] = {raw, marked, drop};
  for (int i = 0; i < 3; ++i) commit_ok(env, ids[i], profs[i]);
  constexpr int kUncommitted = 9;

  env.dec_in_gaps = GapShape{0.1, 4};
  env.dec_out_ready.shape = ReadyShape{0.3, 0.02, 40};
  env.sts_ready.shape = ReadyShape{0.3, 0.02, 40};
  env.watchdog_limit = 30000;
  const int frames = options.count > 0 ? options.count : 36;
  for (int i = 0; i < frames; ++i) {
    const int pick = i % 3;
    const tkm::Profile& prof = profs[pick];
    const int parity = prof.length - prof.dim[0];
    Frame frame;
    switch ((i / 3) % 6) {
      case 0:
        frame = error_frame(env.rng, ids[pick], prof, 0);
        break;
      case 1:
        frame = error_frame(env.rng, ids[pick], prof, uniform(env.rng, 1, prof.cap));
        break;
      case 2:
        frame = error_frame(env.rng, ids[pick], prof, parity);
        break;
      case 3:
        frame = error_frame(env.rng, ids[pick], prof, uniform(env.rng, 0, 2));
        make_short(env.rng, frame);
        break;
      case 4:
        frame = error_frame(env.rng, ids[pick], prof, uniform(env.rng, 0, 2));
        make_long(env.rng, frame);
        break;
      default:
        frame = noise_frame(env.rng, kUncommitted, uniform(env.rng, 1, 6));
        break;
    }
    env.send(frame);
  }
  env.drain(2000000);
  for (int outcome = tkm::kOutClean; outcome <= tkm::kOutProfile; ++outcome) {
    require(env, env.tally.outcome[outcome] > 0,
            "no frame with outcome " + std::to_string(outcome));
  }
  env.check_stats();
  print_tally(env, "outcomes");
}

// -----------------------------------------------------------------------------
// Frame store and decode slots
// -----------------------------------------------------------------------------
constexpr int kSlots         = 16;
constexpr int kStoreBeats    = 1024;
constexpr int kStoreKept     = 128;
constexpr int kStoreInFlight = 2;
// Clocks from a verdict take to the slot's next allocation
constexpr double kSlotReuse  = 2.0;

int frame_beats(const tkm::Profile& prof) { return (prof.rows * prof.length + 15) / 16; }

// Beats a frame writes to the ring: discarded beats of a long frame and every
// beat of a profile-error frame stay out of it
int stored_beats(const Frame& frame) {
  if (frame.kind == Kind::kNoise) return 0;
  if (frame.kind == Kind::kLong) return frame_beats(frame.prof);
  return int(frame.beats.size());
}

// Frames and beats taken at the ingress, and the clocks the offered beat has
// waited so far
struct IngressWatch {
  uint64_t frames = 0;
  uint64_t beats = 0;
  uint64_t waiting = 0;
  uint64_t last_take = 0;
  bool     in_frame = false;
  void sample(const Env& env, const PinsOut& out) {
    const PinsIn& in = env.pins_in();
    if (!in.dec_in_tvalid) {
      waiting = 0;
      return;
    }
    if (!out.dec_in_tready) {
      ++waiting;
      return;
    }
    waiting = 0;
    last_take = env.cycles;
    ++beats;
    if (!in_frame) ++frames;
    in_frame = !in.dec_in_tlast;
  }
};

// Runs until the ingress has kept a beat waiting for the given clocks, and
// fails when every frame went in instead
void wait_ingress_stopped(Env& env, const IngressWatch& watch, uint64_t clocks,
                          const std::string& what) {
  env.wait_for([&] { return env.queued() == 0 || watch.waiting >= clocks; }, 1000000, what);
  require(env, env.queued() > 0,
          "every frame went in with " + what + ", so the return of dec_in_tready_o is not "
          "checked");
}

// Releases the data egress and returns the clocks until the next beat goes in
uint64_t release_and_time(Env& env, const IngressWatch& watch, uint64_t limit,
                          const std::string& what) {
  const uint64_t released = env.cycles;
  env.dec_out_ready.release();
  env.wait_for([&] { return watch.last_take >= released; }, 100000,
               "dec_in_tready_o after " + what);
  const uint64_t clocks = watch.last_take - released;
  require(env, clocks <= limit,
          "dec_in_tready_o back " + std::to_string(clocks) + " clocks after " + what + ", limit " +
              std::to_string(limit));
  return clocks;
}

// Frames of every depth and of lengths with odd and even beat counts, with
// erasure flags and with short, long and profile-error frames among them,
// under random backpressure on both output streams. The ring turns many
// times.
void test_store_wrap(Env& env, const Options& options) {
  const std::pair<int, int> shapes[] = {{1, 32},  {1, 33},  {2, 47},  {3, 100}, {4, 129},
                                        {5, 160}, {6, 200}, {7, 254}, {8, 255}, {8, 37},
                                        {2, 255}, {3, 61},  {5, 77},  {7, 33},  {4, 64}};
  constexpr int kUncommitted = 15;
  std::vector<tkm::Profile> profs;
  int odd = 0;
  for (const auto& shape : shapes) {
    tkm::Profile prof = random_profile(env.rng, shape.first, shape.second,
                                       uniform(env.rng, 0, 1) != 0, uniform(env.rng, 0, 2));
    prof.erasure_en = env.erasure_built && profs.size() % 2 == 1 ? 1 : 0;
    commit_ok(env, int(profs.size()), prof);
    odd += frame_beats(prof) % 2;
    profs.push_back(prof);
  }
  require(env, odd > 0 && odd < int(profs.size()), "profiles without odd and even beat counts");

  env.dec_in_gaps = GapShape{0.02, 8};
  env.dec_out_ready.shape = ReadyShape{0.2, 0.003, 600};
  env.sts_ready.shape = ReadyShape{0.2, 0.003, 600};
  env.watchdog_limit = 30000;
  const int frames = options.count > 0 ? options.count : 640;
  uint64_t stored = 0;
  uint64_t kinds[4] = {};
  for (int i = 0; i < frames; ++i) {
    const int id = uniform(env.rng, 0, int(profs.size()) - 1);
    const tkm::Profile& prof = profs[size_t(id)];
    const int t = uniform(env.rng, 0, 3) == 0 ? 0 : uniform(env.rng, 0, prof.cap + 3);
    const bool beyond = uniform(env.rng, 0, 3) == 0;
    const std::vector<int> erasures = random_erasures(env.rng, prof, t, beyond);
    Frame frame = errata_frame(env.rng, id, prof, t, erasures, 0.5);
    const int kind = uniform(env.rng, 0, 9);
    if (kind == 1) make_short(env.rng, frame);
    if (kind == 2) make_long(env.rng, frame);
    if (kind == 3) frame = noise_frame(env.rng, kUncommitted, uniform(env.rng, 1, 130));
    ++kinds[kind <= 3 ? kind : 0];
    stored += uint64_t(stored_beats(frame));
    env.send(frame);
    if (env.queued() > 20) env.wait_for([&env] { return env.queued() < 10; }, 500000, "ingress");
  }
  env.drain(10000000);
  std::printf("store_wrap: %llu good, %llu short, %llu long and %llu profile-error frames, %llu "
              "beats written, %.1f turns of the ring\n",
              (unsigned long long)kinds[0], (unsigned long long)kinds[1],
              (unsigned long long)kinds[2], (unsigned long long)kinds[3],
              (unsigned long long)stored, double(stored) / kStoreBeats);
  require(env, env.tally.frames == uint64_t(frames),
          std::to_string(env.tally.frames) + " frames out of " + std::to_string(frames));
  require(env, kinds[1] > 0 && kinds[2] > 0 && kinds[3] > 0, "a kind of bad frame was never sent");
  require(env, stored >= 10 * uint64_t(kStoreBeats), "the ring turned fewer than 10 times");
  env.check_stats();
  print_tally(env, "store_wrap");
}

// Two-beat frames with the data egress held until the ingress stops: every
// decode slot fills, and the ingress must take the next frame within a few
// clocks of the release. Then long random stalls of the data egress.
void test_slot_pressure(Env& env, const Options& options) {
  const tkm::Profile prof = make_profile(1, 32, {24}, -1, 0);
  commit_ok(env, 1, prof);
  IngressWatch watch;
  env.sample_hook = [&](const PinsOut& out) { watch.sample(env, out); };

  // The head frame's two beats leave first, the next verdict is taken with
  // the last of them and its slot comes back one clock later.
  constexpr uint64_t kReturnLimit = 16;
  constexpr int kHeld = 48;
  uint64_t fewest = ~0ull;
  uint64_t most = 0;
  uint64_t slowest = 0;
  int sent = 0;
  const int rounds = 6;
  for (int round = 0; round < rounds; ++round) {
    env.drain();
    env.dec_out_ready.hold(false);
    const uint64_t before = watch.frames;
    for (int i = 0; i < kHeld; ++i, ++sent) {
      env.send(error_frame(env.rng, 1, prof, uniform(env.rng, 0, prof.cap)));
    }
    wait_ingress_stopped(env, watch, 2000, "the data egress held");
    const uint64_t taken = watch.frames - before;
    fewest = std::min(fewest, taken);
    most = std::max(most, taken);
    require(env, taken >= uint64_t(kSlots),
            "only " + std::to_string(taken) + " frames went in with the data egress held, fewer "
            "than the " + std::to_string(kSlots) + " decode slots");
    slowest = std::max(slowest,
                       release_and_time(env, watch, kReturnLimit, "the data egress release"));
  }
  std::printf("slot_pressure: %llu to %llu frames in with the data egress held, dec_in_tready_o "
              "back at most %llu clocks after the release\n",
              (unsigned long long)fewest, (unsigned long long)most, (unsigned long long)slowest);
  env.drain();

  env.dec_out_ready.shape = ReadyShape{0.0, 0.005, 1000};
  env.watchdog_limit = 30000;
  const int frames = options.count > 0 ? options.count : 400;
  for (int i = 0; i < frames; ++i, ++sent) {
    env.send(error_frame(env.rng, 1, prof, uniform(env.rng, 0, prof.cap)));
  }
  env.drain(10000000);
  env.sample_hook = nullptr;
  require(env, env.tally.frames == uint64_t(sent),
          std::to_string(env.tally.frames) + " frames out of " + std::to_string(sent));
  require(env, env.tally.decoded == env.tally.with_truth,
          "decoded " + std::to_string(env.tally.decoded) + " of " +
              std::to_string(env.tally.with_truth) + " frames inside the radius");
  print_tally(env, "slot_pressure");
}

// Deep frames with many errors, then a train of l = 1 frames, with the data
// egress held: the ring fills before the decode slots do. The ingress must
// take the frames that the allocation rule admits, and the next one once the
// head frame's beats are released.
void test_deep_then_shallow(Env& env, const Options&) {
  const tkm::Profile deep = make_profile(8, 255, {223}, 28, 0);
  const tkm::Profile shallow = make_profile(1, 240, {208}, 16, 0);
  commit_ok(env, 8, deep);
  commit_ok(env, 1, shallow);
  IngressWatch watch;
  env.sample_hook = [&](const PinsOut& out) { watch.sample(env, out); };

  // The head frame's beats are released once the egress has read them, which
  // is when all but the read-ahead buffer of its data has left.
  const uint64_t return_limit = uint64_t((info_symbols(deep) + 15) / 16) + 16;
  constexpr int kDeep = 6;
  constexpr int kShallow = 24;
  uint64_t slowest = 0;
  int sent = 0;
  for (int round = 0; round < 3; ++round) {
    env.drain();
    env.dec_out_ready.hold(false);
    std::vector<Frame> train;
    for (int i = 0; i < kDeep; ++i) {
      train.push_back(error_frame(env.rng, 8, deep, uniform(env.rng, 20, 28)));
    }
    for (int i = 0; i < kShallow; ++i) {
      train.push_back(error_frame(env.rng, 1, shallow, uniform(env.rng, 0, 16)));
    }

    // Frames the ring admits with nothing released: room for 128 beats
    // beyond those written and up to two in flight. The store may count the
    // last beats of the frame before as written or as in flight, so the
    // count lies between the two readings. A shallow frame of 15 beats keeps
    // the ring's fill off the boundary, which makes them equal.
    int fewest = 0;
    int most = 0;
    int used = 0;
    for (const Frame& frame : train) {
      if (fewest < kSlots && used + kStoreInFlight + kStoreKept <= kStoreBeats) ++fewest;
      if (most < kSlots && used + kStoreKept <= kStoreBeats) ++most;
      used += stored_beats(frame);
    }
    require(env, most < kSlots, "the train does not fill the ring before the decode slots");

    const uint64_t before = watch.frames;
    for (Frame& frame : train) {
      env.send(frame);
      ++sent;
    }
    wait_ingress_stopped(env, watch, 3000, "the data egress held behind deep frames");
    const uint64_t taken = watch.frames - before;
    std::printf("deep_then_shallow: %llu frames in with the data egress held, the ring admits %d "
                "to %d\n",
                (unsigned long long)taken, fewest, most);
    require(env, taken >= uint64_t(fewest) && taken <= uint64_t(most),
            std::to_string(taken) + " frames went in with the data egress held, the ring admits " +
                std::to_string(fewest) + " to " + std::to_string(most));
    slowest = std::max(slowest,
                       release_and_time(env, watch, return_limit, "the data egress release"));
  }
  env.drain(10000000);
  env.sample_hook = nullptr;
  std::printf("deep_then_shallow: dec_in_tready_o back at most %llu clocks after the release, "
              "limit %llu\n",
              (unsigned long long)slowest, (unsigned long long)return_limit);
  require(env, env.tally.frames == uint64_t(sent),
          std::to_string(env.tally.frames) + " frames out of " + std::to_string(sent));
  require(env, env.tally.miscorrected == 0, "miscorrection inside the cap");
  print_tally(env, "deep_then_shallow");
}

// l = 8, N = 255 frames of 128 beats with the data egress held and a gap of
// a few clocks before every frame, so each frame is written in full before
// the next one is admitted. The ring must take eight of them, all that fit,
// and the next one once the head frame is released.
void test_ring_full(Env& env, const Options&) {
  const tkm::Profile prof = make_profile(8, 255, {223}, 28, 0);
  commit_ok(env, 8, prof);
  IngressWatch watch;
  env.sample_hook = [&](const PinsOut& out) { watch.sample(env, out); };

  const uint64_t fit = uint64_t((kStoreBeats - kStoreKept) / frame_beats(prof) + 1);
  const uint64_t return_limit = uint64_t((info_symbols(prof) + 15) / 16) + 16;
  constexpr int kRounds = 2;
  constexpr int kFrames = 10;
  constexpr uint64_t kGap = 4;
  int sent = 0;
  uint64_t slowest = 0;
  for (int round = 0; round < kRounds; ++round) {
    env.drain();
    env.dec_out_ready.hold(false);
    const uint64_t before = watch.frames;
    for (int i = 0; i < kFrames; ++i) {
      env.send(error_frame(env.rng, 8, prof, uniform(env.rng, 0, prof.cap)));
      ++sent;
      env.wait_for([&] { return env.queued() == 0 || watch.waiting >= 2000; }, 100000,
                   "frame " + std::to_string(i) + " in");
      if (env.queued() > 0) break;
      env.run(kGap);
    }
    wait_ingress_stopped(env, watch, 2000, "the data egress held with the ring full");
    const uint64_t taken = watch.frames - before;
    std::printf("ring_full: %llu frames of %d beats in with the data egress held, %llu fit\n",
                (unsigned long long)taken, frame_beats(prof), (unsigned long long)fit);
    require(env, taken == fit,
            std::to_string(taken) + " frames of " + std::to_string(frame_beats(prof)) +
                " beats went in with the data egress held, " + std::to_string(fit) + " fit");
    slowest = std::max(slowest,
                       release_and_time(env, watch, return_limit, "the data egress release"));
    while (sent < (round + 1) * kFrames) {
      env.send(error_frame(env.rng, 8, prof, uniform(env.rng, 0, prof.cap)));
      ++sent;
    }
  }
  env.drain(10000000);
  env.sample_hook = nullptr;
  std::printf("ring_full: dec_in_tready_o back at most %llu clocks after the release, limit %llu\n",
              (unsigned long long)slowest, (unsigned long long)return_limit);
  require(env, env.tally.frames == uint64_t(sent),
          std::to_string(env.tally.frames) + " frames out of " + std::to_string(sent));
  print_tally(env, "ring_full");
}

// l = 4, N = 192 frames with the data egress held from the first data beat
// until at least 18 frames have gone in. Slots come back with the verdicts
// while the egress still holds the frames' beats, so more frames are live
// than the egress queue has entries, and the order port must hold the
// tracker back. Every frame is checked against the model after the release.
void test_egress_held(Env& env, const Options& options) {
  const tkm::Profile prof = make_profile(4, 192, {160}, -1, 0);
  commit_ok(env, 4, prof);
  IngressWatch watch;
  bool offered_held = false;
  env.sample_hook = [&](const PinsOut& out) {
    watch.sample(env, out);
    if (out.dec_out_tvalid && !env.pins_in().dec_out_tready) offered_held = true;
  };

  constexpr uint64_t kLive = 18;
  const int frames = options.count > 0 ? options.count : 40;
  env.dec_out_ready.hold(false);
  for (int i = 0; i < frames; ++i) {
    env.send(error_frame(env.rng, 4, prof, uniform(env.rng, 0, prof.cap)));
  }
  env.wait_for([&] { return watch.frames >= kLive; }, 200000,
               std::to_string(kLive) + " frames in with the data egress held");
  wait_ingress_stopped(env, watch, 2000, "the data egress held");
  require(env, offered_held, "no data beat was offered while the data egress was held");
  require(env, env.tally.frames == 0, "a frame left while the data egress was held");
  const uint64_t taken = watch.frames;
  const uint64_t beats = watch.beats;
  env.dec_out_ready.release();
  env.drain(10000000);
  env.sample_hook = nullptr;
  std::printf("egress_held: %llu frames and %llu beats in with the data egress held\n",
              (unsigned long long)taken, (unsigned long long)beats);
  require(env, env.tally.frames == uint64_t(frames),
          std::to_string(env.tally.frames) + " frames out of " + std::to_string(frames));
  require(env, env.tally.decoded == env.tally.with_truth,
          "decoded " + std::to_string(env.tally.decoded) + " of " +
              std::to_string(env.tally.with_truth) + " frames inside the radius");
  print_tally(env, "egress_held");
}

// -----------------------------------------------------------------------------
// Reset tests
// -----------------------------------------------------------------------------
void test_reset_mid(Env& env, const Options&) {
  env.watchdog_limit = 50000;
  for (int round = 0; round < 4; ++round) {
    const tkm::Profile a = make_profile(8, 255, {223}, 28, 0);
    const tkm::Profile b = make_profile(3, 90, {70}, -1, 1);
    commit_ok(env, 1, a);
    commit_ok(env, 2, b);
    env.dec_out_ready.shape = ReadyShape{0.2, 0.01, 200};
    env.sts_ready.shape = ReadyShape{0.2, 0.01, 200};
    env.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_ALL_MASK);
    for (int i = 0; i < 12; ++i) {
      env.send(error_frame(env.rng, 1 + (i & 1), (i & 1) ? b : a, uniform(env.rng, 0, 30)));
    }
    env.send(noise_frame(env.rng, 7, 5));
    env.run(uint64_t(uniform(env.rng, 50, 3000)));

    env.assert_reset();
    env.run(uint64_t(uniform(env.rng, 1, 5)));
    env.release_reset();
    env.dec_out_ready.shape = ReadyShape{};
    env.sts_ready.shape = ReadyShape{};

    // Profiles, counters and sequence numbers start again
    for (int p = 0; p < 16; ++p) expect_read(env, TK_IRS_PROF_CFG(p), 0, "PROF_CFG after reset");
    expect_read(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    expect_read(env, TK_IRS_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
    env.check_stats();
    env.send(error_frame(env.rng, 1, a, 3));
    env.drain();
    require(env, env.tally.outcome[tkm::kOutProfile] == 1, "old profile survived reset");
    commit_ok(env, 1, a);
    for (int i = 0; i < 4; ++i) env.send(error_frame(env.rng, 1, a, uniform(env.rng, 0, 28)));
    env.drain();
  }
}

void test_reset_first_cycle(Env& env, const Options&) {
  for (int round = 0; round < 2; ++round) {
    if (round == 1) {
      const tkm::Profile a = make_profile(8, 255, {223}, 28, 0);
      commit_ok(env, 1, a);
      env.send(error_frame(env.rng, 1, a, 10));
      env.run(40);
    }
    env.assert_reset();
    env.run(3);

    // Queued in reset, so every driver acts in the first cycle out of it
    env.dec_out_ready.hold(true);
    env.sts_ready.hold(true);
    env.enc_out_ready.hold(true);
    env.send(noise_frame(env.rng, 4, 3));
    env.apb_queue(false, TK_IRS_ID, 0);
    env.apb_queue(true, TK_IRS_STAGE_CFG, 0x00051001u);
    env.enc_in.push_back(EncBeat{Lanes{}, 4u & TK_IRS_ENC_IN_PROFILE_MASK, true});
    env.release_reset();

    bool dec_in_taken = false;
    bool setup_seen = false;
    env.sample_hook = [&](const PinsOut& out) {
      dec_in_taken = dec_in_taken || (env.pins_in().dec_in_tvalid && out.dec_in_tready);
      setup_seen = setup_seen || (env.pins_in().apb_psel && !env.pins_in().apb_penable);
    };
    env.cycle();
    require(env, setup_seen, "no APB setup phase in the first cycle");
    env.cycle();
    require(env, env.pins_out().apb_pready, "apb_pready_o low in the first access phase");

    // Every slot is free, so the first beat may wait at most for a registered ready
    int late = 0;
    while (!dec_in_taken && late < 2) {
      env.cycle();
      ++late;
    }
    env.sample_hook = nullptr;
    require(env, dec_in_taken, "first beat not taken within 3 cycles of leaving reset");
    if (late > 0) std::printf("reset_first_cycle: first beat taken %d cycles late\n", late);
    require(env, env.last_read() == TK_IRS_ID_VALUE, "ID read in the first cycles is wrong");
    env.wait_for([&env] { return env.apb_idle(); }, 100, "first APB accesses");
    expect_read(env, TK_IRS_STAGE_CFG, 0x00051001u, "STAGE_CFG written in the first cycles");

    env.run(50);
    if (!env.encoder_built) {
      require(env, !env.enc_in.empty(), "encoder ingress took a beat in a build without it");
    }
    env.enc_in.clear();
    env.drain();
    require(env, env.tally.outcome[tkm::kOutProfile] == 1, "first frame not a profile error");
    env.dec_out_ready.release();
    env.sts_ready.release();
    env.enc_out_ready.release();
    if (!env.encoder_built) require(env, env.enc_out.empty(), "encoder egress active");
  }
}

void test_encoder(Env& env, const Options&) {
  if (!env.encoder_built) {
    env.enc_in.push_back(EncBeat{Lanes{}, 1, true});
    env.enc_out_ready.hold(true);
    env.run(200);
    require(env, env.enc_in.size() == 1, "enc_in_tready_o high without the encoder");
    require(env, env.enc_out.empty(), "enc_out_tvalid_o high without the encoder");
    env.enc_in.clear();
    return;
  }
  const tkm::Profile prof = make_profile(3, 100, {80, 84, 76}, -1, 0);
  commit_ok(env, 6, prof);
  for (int i = 0; i < 6; ++i) {
    Frame frame = clean_frame(env.rng, 6, prof);
    build_beats(env.rng, frame);
    tkm::FrameOut clean;
    std::vector<uint8_t> info;
    for (int c = prof.length - 1; c >= 0; --c) {
      for (int r = 0; r < prof.rows; ++r) {
        if (c >= prof.length - prof.dim[r]) info.push_back(frame.cw[r][c]);
      }
    }
    const size_t beats = (info.size() + 15) / 16;
    for (size_t b = 0; b < beats; ++b) {
      EncBeat beat;
      for (int k = 0; k < 16; ++k) beat.data[k] = b * 16 + k < info.size() ? info[b * 16 + k] : 0;
      beat.user = b == 0 ? 6u : 0u;
      beat.last = b + 1 == beats;
      env.enc_in.push_back(beat);
    }
    env.enc_out.clear();
    env.wait_for([&] { return !env.enc_out.empty() && env.enc_out.back().last; }, 5000,
                 "an encoder frame, BUILD.ENCODER_EN is 1 (" + std::to_string(env.enc_in.size()) +
                     " ingress beats left)");
    require(env, env.enc_out.size() == frame.beats.size(), "encoder frame length");
    const int symbols = prof.rows * prof.length;
    for (int s = 0; s < symbols; ++s) {
      if (env.enc_out[s / 16].data[s % 16] != frame.beats[s / 16].data[s % 16]) {
        env.fail("encoder symbol " + std::to_string(s) + " wrong");
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Measurements
// -----------------------------------------------------------------------------
// Worst and mean of the last ingress beat to last egress beat latency
void report_latency(Env& env, const std::string& label, int limit) {
  const std::vector<uint64_t>& latency = env.tally.latency;
  require(env, !latency.empty(), "no frame left the egress, no latency measured");
  uint64_t worst = 0;
  uint64_t sum = 0;
  for (uint64_t value : latency) {
    worst = std::max(worst, value);
    sum += value;
  }
  const double mean = double(sum) / double(latency.size());
  std::printf("LATENCY %s: %zu frames, worst %llu cycles, mean %.1f cycles", label.c_str(),
              latency.size(), (unsigned long long)worst, mean);
  if (limit > 0) std::printf(", target %d", limit);
  std::printf("\n");
  if (limit > 0) {
    require(env, worst <= uint64_t(limit),
            "latency " + std::to_string(worst) + " above " + std::to_string(limit) + " cycles");
  }
}

void measure_latency(Env& env, const Options& options) {
  const int erasures = std::max(0, options.erasures);
  tkm::Profile prof = make_profile(8, 255, {223}, 28, 0);
  prof.erasure_en = erasures > 0 ? 1 : 0;
  if (erasures > 0) require_erasures_built(env);
  commit_ok(env, 1, prof);
  std::vector<int> errors = {0, 1, 8, 16, 20, 24, 28, 29, 33};
  if (erasures > 0) {
    errors.clear();
    for (int t = 0; 2 * t + erasures <= 32; t += std::max(1, (32 - erasures) / 8)) errors.push_back(t);
  }
  uint64_t worst = 0;
  for (int t : errors) {
    env.tally.latency.clear();
    env.send(errata_frame(env.rng, 1, prof, t, std::vector<int>(8, erasures), 0.5));
    env.drain();
    const uint64_t latency = env.tally.latency.empty() ? 0 : env.tally.latency.back();
    std::printf("LATENCY l 8 N 255 K 223 t %2d erasures per row %2d: %llu cycles\n", t, erasures,
                (unsigned long long)latency);
    if (t > 0 || erasures > 0) worst = std::max(worst, latency);
  }
  std::printf("LATENCY worst %llu cycles, target 1000\n", (unsigned long long)worst);
  require(env, worst <= 1000, "latency " + std::to_string(worst) + " above 1000 cycles");
}

// Counts ingress stalls: clocks in which a beat is offered after the first
// transfer and not taken
struct StallCounter {
  uint64_t beats = 0;
  uint64_t stalls = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  void sample(const Env& env, const PinsOut& out) {
    if (!env.pins_in().dec_in_tvalid) return;
    if (out.dec_in_tready) {
      if (beats == 0) first = env.cycles;
      last = env.cycles;
      ++beats;
    } else if (beats > 0) {
      ++stalls;
    }
  }
  uint64_t span() const { return beats == 0 ? 0 : last - first + 1; }
};

// Frames taken and not yet out, and their beats. Every frame of a depth run
// produces data, so its last data beat ends it.
struct StallLoad {
  std::deque<uint64_t> open;
  uint64_t beats = 0;
  uint64_t fewest_frames = ~0ull;
  uint64_t most_frames = 0;
  uint64_t fewest_beats = ~0ull;
  uint64_t most_beats = 0;
  bool     in_frame = false;
  void sample(const Env& env, const PinsOut& out, bool stalled) {
    const PinsIn& in = env.pins_in();
    if (stalled) {
      fewest_frames = std::min<uint64_t>(fewest_frames, open.size());
      most_frames = std::max<uint64_t>(most_frames, open.size());
      fewest_beats = std::min(fewest_beats, beats);
      most_beats = std::max(most_beats, beats);
    }
    if (in.dec_in_tvalid && out.dec_in_tready) {
      if (!in_frame) open.push_back(0);
      ++open.back();
      ++beats;
      in_frame = !in.dec_in_tlast;
    }
    if (out.dec_out_tvalid && in.dec_out_tready && out.dec_out_tlast && !open.empty()) {
      beats -= open.front();
      open.pop_front();
    }
  }
};

// Terms of the sustained frame period of the architecture specification,
// section 6, summed over frames. The slot term follows the frames through the
// slot rule: a frame starts once the slot of the frame SLOTS places ahead is
// free, and its verdict is taken in order, behind the egress of the frame two
// places ahead.
// A header frame (architecture specification, section 9.3) adds its two
// header beats to the ingress, the header decoder's term of 4 clocks, and
// the delay of HDR_LATENCY + 2 clocks to its decode and to its store time.
constexpr double kHdrLatency = 19.0;
constexpr double kHdrGap     = 4.0;

struct PeriodTerms {
  double beats = 0.0;
  double engine = 0.0;
  double slot = 0.0;
  double store = 0.0;
  double header = 0.0;

  // Slot rule state, in clocks from the first beat of the sequence
  std::deque<double> takes;
  double start = 0.0;
  double last_beats = 0.0;
  double egress_end[2] = {0.0, 0.0};
  int frames = 0;

  void add(const tkm::Profile& prof, int engines, bool with_header = false) {
    const double frame_beats = std::ceil(prof.rows * prof.length / 16.0);
    const double in_beats = frame_beats + (with_header ? 2.0 : 0.0);
    const double delay = with_header ? kHdrLatency + 2.0 : 0.0;
    double steps = 0.0;
    double info = 0.0;
    for (int r = 0; r < prof.rows; ++r) {
      steps += prof.length - prof.dim[r];
      info += prof.dim[r];
    }
    beats += in_beats;
    engine += (2.0 * steps + prof.rows + 9.0) / (2.0 * engines);
    store += frame_beats * (2.0 * frame_beats + 2.0 * steps + 60.0 + delay) /
             (kStoreBeats - kStoreKept + frame_beats);
    header += with_header ? kHdrGap : 0.0;

    // Slot rule
    if (frames > 0) start += last_beats;
    if (takes.size() == size_t(kSlots)) {
      start = std::max(start, takes.front() + kSlotReuse);
      takes.pop_front();
    }
    double take = start + in_beats + delay + 2.0 * steps + 8.0 * prof.rows + 40.0;
    if (frames > 0) take = std::max(take, takes.back() + 1.0);
    if (frames > 1) take = std::max(take, egress_end[1]);
    const double egress_start = frames > 0 ? std::max(take, egress_end[0]) : take;
    egress_end[1] = egress_end[0];
    egress_end[0] = egress_start + std::ceil(info / 16.0);
    takes.push_back(take);
    last_beats = in_beats;
    slot = start + in_beats;
    ++frames;
  }
  double bound() const { return std::max({engine, slot, store, header}); }
  double period(int count) const { return std::max(beats, bound()) / count; }
};

// Store admission slack. The ring admits a frame while the beats claimed by
// earlier frames leave room for 128, so frame i must release its beats before
// frame i + W starts, with W - 1 the frames of B beats within 896. A release
// reaches dec_in_tready_o 3 clocks after the egress decides it. The frame's
// last egress beat stands for its release, which comes earlier, so the
// printed slack is a lower bound.
constexpr int kReleaseToStart = 3;

void report_store_slack(const std::vector<uint64_t>& first_in,
                        const std::vector<uint64_t>& last_out, int beats) {
  const size_t window = size_t((kStoreBeats - kStoreKept) / beats + 1);
  int64_t fewest = INT64_MAX;
  size_t  where = 0;
  for (size_t i = 0; i + window < first_in.size() && i < last_out.size(); ++i) {
    const int64_t slack = int64_t(first_in[i + window]) - kReleaseToStart - int64_t(last_out[i]);
    if (slack < fewest) {
      fewest = slack;
      where = i;
    }
  }
  if (fewest == INT64_MAX) {
    std::printf("STORE slack: fewer than %zu frames, not measured\n", window + 1);
    return;
  }
  std::printf("STORE slack: %lld cycles at least between a frame's release and the start of "
              "the frame %zu later (frame %zu, %d beats a frame)\n",
              (long long)fewest, window, where, beats);
}

// Ingress stall with the egress always ready. A stall is a clock in which a
// beat is offered inside the run and not taken.
void measure_rate(Env& env, const Options& options) {
  const int rows = options.rows;
  const int length = options.length;
  const int t = options.t >= 0 ? options.t : 28;
  const int t_min = options.t_min >= 0 ? options.t_min : t;
  const int erasures = std::max(0, options.erasures);
  const int dim = length - 32;
  const int cap = std::min(32, (32 * rows) / (rows + 1));
  tkm::Profile prof = make_profile(rows, length, {dim}, cap, 0);
  prof.erasure_en = erasures > 0 ? 1 : 0;
  if (erasures > 0) require_erasures_built(env);
  commit_ok(env, 1, prof);
  const int frames = options.count > 0 ? options.count : 40;
  for (int i = 0; i < frames; ++i) {
    env.send(errata_frame(env.rng, 1, prof, uniform(env.rng, t_min, t),
                          std::vector<int>(rows, erasures), 0.5));
  }
  StallCounter counter;
  std::vector<uint64_t> first_in;
  std::vector<uint64_t> last_out;
  env.sample_hook = [&](const PinsOut& out) { counter.sample(env, out); };
  env.on_frame_done = [&](const Pending& pending) {
    first_in.push_back(pending.first_in_cycle);
    last_out.push_back(pending.last_out_cycle);
  };
  env.drain(50000000);
  env.sample_hook = nullptr;
  env.on_frame_done = nullptr;
  const uint64_t span = counter.span();
  const double rate = span ? double(counter.beats) / double(span) : 0.0;
  std::printf("RATE l %d N %d K %d t %d to %d erasures per row %d: %d frames, %llu beats in %llu "
              "cycles, %.3f beats per cycle, %llu stall cycles, %d engines\n",
              rows, length, dim, t_min, t, erasures, frames, (unsigned long long)counter.beats,
              (unsigned long long)span, rate, (unsigned long long)counter.stalls, env.engines);
  report_latency(env, "l " + std::to_string(rows) + " N " + std::to_string(length),
                 options.latency_max);
  report_store_slack(first_in, last_out, frame_beats(prof));
  if (!options.formula) {
    require(env, counter.stalls == 0,
            "ingress stalled " + std::to_string(counter.stalls) + " cycles");
    return;
  }

  PeriodTerms terms;
  for (int i = 0; i < frames; ++i) terms.add(prof, env.engines);
  const double expected = terms.period(frames);
  const double period = double(span) / frames;
  std::printf("PERIOD l %d N %d K %d: %.1f cycles per frame, formula %.1f\n", rows, length, dim,
              period, expected);
  require(env, period <= 1.1 * expected && period >= 0.9 * expected,
          "frame period " + std::to_string(period) + " outside 10 % of " +
          std::to_string(expected));
}

// N = 255 and K = 223 with l changing from frame to frame, errors within the
// cap, egress always ready. --depths takes a list of l repeated in turn, or
// "random" for l drawn from 1 to 8 for every frame. With --formula the stall
// cycles and the frame period must be within 10% of the formula.
void measure_depths(Env& env, const Options& options) {
  tkm::Profile profs[9];
  for (int rows = 1; rows <= 8; ++rows) {
    profs[rows] = make_profile(rows, 255, {223}, -1, 0);
    commit_ok(env, rows, profs[rows]);
  }
  std::vector<int> cycle;
  const bool random = options.depths.empty() || options.depths == "random";
  if (!random) {
    std::stringstream list(options.depths);
    std::string item;
    while (std::getline(list, item, ',')) cycle.push_back(std::atoi(item.c_str()));
    for (int rows : cycle) require(env, rows >= 1 && rows <= 8, "bad --depths " + options.depths);
  }
  const int frames = options.count > 0 ? options.count : 1000;
  PeriodTerms terms;
  std::vector<int> depth;
  for (int i = 0; i < frames; ++i) {
    const int rows = random ? uniform(env.rng, 1, 8) : cycle[size_t(i) % cycle.size()];
    depth.push_back(rows);
    terms.add(profs[rows], env.engines);
    env.send(error_frame(env.rng, rows, profs[rows], uniform(env.rng, 0, profs[rows].cap)));
  }
  // Stalls are charged to the frame whose first beat waits, so each one
  // belongs to the change of l in front of that frame
  StallCounter counter;
  std::vector<uint64_t> waited(size_t(frames) + 1, 0);
  size_t started = 0;

  // Upper bounds seen from the ports at each stall: frames whose last data
  // beat has not left hold at most that many slots, and their beats at most
  // that much of the ring
  StallLoad load;
  double to_status[9] = {};
  double to_end[9] = {};
  uint64_t done[9] = {};
  uint64_t status_low[9];
  uint64_t status_high[9] = {};
  std::fill(std::begin(status_low), std::end(status_low), ~0ull);
  env.on_frame_done = [&](const Pending& pending) {
    const int rows = pending.prof.rows;
    if (!pending.committed || rows < 1 || rows > 8 || pending.beats.empty()) return;
    const uint64_t wait = pending.status_cycle - pending.last_in_cycle;
    status_low[rows] = std::min(status_low[rows], wait);
    status_high[rows] = std::max(status_high[rows], wait);
    to_status[rows] += double(wait);
    to_end[rows] += double(pending.last_out_cycle - pending.last_in_cycle);
    ++done[rows];
  };
  env.sample_hook = [&](const PinsOut& out) {
    const uint64_t before = counter.stalls;
    counter.sample(env, out);
    load.sample(env, out, counter.stalls != before);
    if (counter.stalls != before) ++waited[std::min(started, size_t(frames))];
    if (env.pins_in().dec_in_tvalid && out.dec_in_tready && env.pins_in().dec_in_tlast) ++started;
  };
  env.drain(50000000);
  env.sample_hook = nullptr;
  env.on_frame_done = nullptr;
  for (int rows = 1; rows <= 8; ++rows) {
    if (done[rows] == 0) continue;
    std::printf("DEPTHS l %d: %llu frames, %llu to %llu clocks from the last beat in to the "
                "status record (mean %.1f), mean %.1f to the last beat out\n",
                rows, (unsigned long long)done[rows], (unsigned long long)status_low[rows],
                (unsigned long long)status_high[rows], to_status[rows] / done[rows],
                to_end[rows] / done[rows]);
  }
  if (counter.stalls > 0) {
    std::printf("DEPTHS at stalls: at most %llu to %llu frames open, at most %llu to %llu beats "
                "held\n",
                (unsigned long long)load.fewest_frames, (unsigned long long)load.most_frames,
                (unsigned long long)load.fewest_beats, (unsigned long long)load.most_beats);
  }

  uint64_t changes[9][9] = {};
  uint64_t cycles[9][9] = {};
  for (int i = 1; i < frames; ++i) {
    ++changes[depth[size_t(i - 1)]][depth[size_t(i)]];
    cycles[depth[size_t(i - 1)]][depth[size_t(i)]] += waited[size_t(i)];
  }
  for (int from = 1; from <= 8; ++from) {
    for (int to = 1; to <= 8; ++to) {
      if (cycles[from][to] == 0) continue;
      std::printf("DEPTHS stall l %d to l %d: %llu cycles over %llu changes, %.1f per change\n",
                  from, to, (unsigned long long)cycles[from][to],
                  (unsigned long long)changes[from][to],
                  double(cycles[from][to]) / double(changes[from][to]));
    }
  }

  const double period = double(counter.span()) / frames;
  const bool within = terms.beats >= terms.bound();
  const double expected_stalls = std::max(terms.beats, terms.bound()) - terms.beats;
  std::printf("DEPTHS %s: %d frames, %llu beats in %llu cycles, %llu stall cycles, %.1f cycles per "
              "frame, formula %.1f and %.0f stall cycles (beats %.0f, engines %.0f, slots %.0f, "
              "store %.0f)\n",
              random ? "random" : options.depths.c_str(), frames,
              (unsigned long long)counter.beats, (unsigned long long)counter.span(),
              (unsigned long long)counter.stalls, period, terms.period(frames), expected_stalls,
              terms.beats, terms.engine, terms.slot, terms.store);
  report_latency(env, "depths " + (random ? std::string("random") : options.depths),
                 options.latency_max);
  require(env, env.tally.miscorrected == 0, "miscorrection inside the cap");
  if (options.formula) {
    const double expected = terms.period(frames);
    require(env, period <= 1.1 * expected && period >= 0.9 * expected,
            "frame period " + std::to_string(period) + " outside 10 % of " +
                std::to_string(expected));
    require(env, double(counter.stalls) <= 1.1 * expected_stalls &&
                     double(counter.stalls) >= 0.9 * expected_stalls,
            "stall of " + std::to_string(counter.stalls) + " cycles outside 10 % of " +
                std::to_string(expected_stalls));
  }
  if (within) {
    require(env, counter.stalls == 0,
            "ingress stalled " + std::to_string(counter.stalls) +
                " cycles on a sequence within the engine, slot and store rate");
  } else {
    std::printf("DEPTHS: sequence bound by the engines, slots or store, stalls not required to be "
                "0\n");
  }
}

// -----------------------------------------------------------------------------
// Header frame measurements
// -----------------------------------------------------------------------------
// Header frames at N = 255 and K = 223 with t column errors and every header
// symbol in error at the rate t / 255, egress always ready
void measure_hdr_rate(Env& env, const Options& options) {
  const int rows = options.rows;
  const int length = options.length;
  const int t = options.t >= 0 ? options.t : 28;
  const int dim = length - 32;
  const tkm::Profile code = make_profile(rows, length, {dim}, -1, 0);
  env.write_hdr_cfg(tkm::HdrCfg{1, 63, 0, 0});
  const int frames = options.count > 0 ? options.count : 40;
  const double rate = double(t) / 255.0;
  int header_errors = 0;
  int worst_header = 0;
  for (int i = 0; i < frames; ++i) {
    int errors = 0;
    for (int s = 0; s < tkm::kHdrLength; ++s) errors += chance(env.rng, rate) ? 1 : 0;
    header_errors += errors;
    worst_header = std::max(worst_header, errors);
    Frame frame = clean_frame(env.rng, i & 15, code);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(rows), false);
    set_header(env.rng, frame, errors);
    build_beats(env.rng, frame);
    env.send(frame);
  }
  StallCounter counter;
  std::vector<uint64_t> first_in;
  std::vector<uint64_t> last_out;
  env.sample_hook = [&](const PinsOut& out) { counter.sample(env, out); };
  env.on_frame_done = [&](const Pending& pending) {
    first_in.push_back(pending.first_in_cycle);
    last_out.push_back(pending.last_out_cycle);
  };
  env.drain(50000000);
  env.sample_hook = nullptr;
  env.on_frame_done = nullptr;
  const uint64_t span = counter.span();
  std::printf("HDR_RATE l %d N %d K %d t %d: %d header frames, header symbol error rate %d/255 "
              "(%d errors, at most %d in one header), %llu beats in %llu cycles, %.3f beats per "
              "cycle, %llu stall cycles, %d engines\n",
              rows, length, dim, t, frames, t, header_errors, worst_header,
              (unsigned long long)counter.beats, (unsigned long long)span,
              span ? double(counter.beats) / double(span) : 0.0,
              (unsigned long long)counter.stalls, env.engines);
  print_tally(env, "HDR_RATE");
  report_latency(env, "header l " + std::to_string(rows) + " N " + std::to_string(length),
                 options.latency_max);
  report_store_slack(first_in, last_out, frame_beats(code));
  require(env, counter.stalls == 0, "ingress stalled " + std::to_string(counter.stalls) + " cycles");
}

// Header frames of a random code each, errors up to the applied cap, against
// the frame period of the architecture specification, section 9.3. With
// --fixed-code, --rows and --length give l and N, and K stays random. With
// --mixed, half the frames at random take one of four committed profiles of
// random codes instead.
void measure_hdr_period(Env& env, const Options& options) {
  env.write_hdr_cfg(tkm::HdrCfg{1, 63, 0, 0});
  const int frames = options.count > 0 ? options.count : 400;
  const bool fixed = options.fixed_code;
  std::vector<tkm::Profile> entries;
  for (int id = 0; options.mixed && id < 4; ++id) {
    const int rows = uniform(env.rng, 1, 8);
    const int length = uniform(env.rng, 32, 255);
    std::vector<int> dims(static_cast<size_t>(rows));
    for (int& d : dims) d = length - uniform(env.rng, 1, std::min(32, length - 1));
    entries.push_back(make_profile(rows, length, dims, -1, 0));
    commit_ok(env, id, entries.back());
  }
  PeriodTerms terms;
  int committed = 0;
  for (int i = 0; i < frames; ++i) {
    if (options.mixed && chance(env.rng, 0.5)) {
      const int id = uniform(env.rng, 0, 3);
      const tkm::Profile& entry = entries[size_t(id)];
      terms.add(entry, env.engines);
      env.send(error_frame(env.rng, id, entry, uniform(env.rng, 0, entry.cap)));
      ++committed;
      continue;
    }
    const int rows = fixed ? options.rows : uniform(env.rng, 1, 8);
    const int length = fixed ? options.length : uniform(env.rng, 32, 255);
    std::vector<int> dims(static_cast<size_t>(rows));
    for (int& d : dims) d = length - uniform(env.rng, 1, std::min(32, length - 1));
    const tkm::Profile code = make_profile(rows, length, dims, -1, 0);
    const int cap = tkm::applied_cap(63, code);
    Frame frame = clean_frame(env.rng, i & 15, code);
    const int t = uniform(env.rng, 0, cap);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(rows), false);
    set_header(env.rng, frame, uniform(env.rng, 0, tkm::kHdrT));
    build_beats(env.rng, frame);
    terms.add(code, env.engines, true);
    env.send(frame);
  }
  StallCounter counter;
  env.sample_hook = [&](const PinsOut& out) { counter.sample(env, out); };
  env.drain(50000000);
  env.sample_hook = nullptr;
  const double period = double(counter.span()) / frames;
  const double expected = terms.period(frames);
  std::printf("HDR_PERIOD %s: %d frames, %d of them committed, %llu beats in %llu cycles, %llu "
              "stall cycles, %.2f cycles per frame, formula %.2f (beats %.0f, engines %.0f, slots "
              "%.0f, store %.0f, header decoder %.0f)\n",
              fixed ? ("l " + std::to_string(options.rows) + " N " + std::to_string(options.length) +
                       " random K").c_str()
                    : "random codes",
              frames, committed, (unsigned long long)counter.beats, (unsigned long long)counter.span(),
              (unsigned long long)counter.stalls, period, expected, terms.beats, terms.engine,
              terms.slot, terms.store, terms.header);
  print_tally(env, "HDR_PERIOD");
  report_latency(env, fixed ? "header l " + std::to_string(options.rows) + " N " +
                                  std::to_string(options.length)
                            : std::string("header random codes"),
                 0);
  require(env, env.tally.outcome[tkm::kOutFailed] == 0, "a frame within the cap failed");
  require(env, period <= 1.1 * expected && period >= 0.9 * expected,
          "frame period " + std::to_string(period) + " outside 10 % of " +
              std::to_string(expected));
}

void measure_decode(Env& env, const Options& options) {
  if (options.t < 0) env.fail("--t missing");
  const tkm::Profile prof = make_profile(4, 255, {223}, 25, 0);
  commit_ok(env, 1, prof);
  const int frames = options.count > 0 ? options.count : 200;
  for (int i = 0; i < frames; ++i) {
    env.send(error_frame(env.rng, 1, prof, options.t));
    if (env.queued() > 16) env.wait_for([&env] { return env.queued() < 8; }, 500000, "ingress");
  }
  env.drain(10000000);
  const Tally& tally = env.tally;
  std::printf("DECODE t %d seed %llu frames %llu decoded %llu failed %llu miscorrected %llu\n",
              options.t, (unsigned long long)options.seed, (unsigned long long)tally.with_truth,
              (unsigned long long)tally.decoded, (unsigned long long)tally.declared_failed,
              (unsigned long long)tally.miscorrected);
}

// -----------------------------------------------------------------------------
// Commit boundary and single-parity rows
// -----------------------------------------------------------------------------
// A second COMMIT swept across the clock at which the first one ends. Each
// write must either be refused with reason 8, leaving its entry alone, or be
// taken as a commit of its own. The first commit always switches its entry.
void test_commit_at_end(Env& env, const Options&) {
  const tkm::Profile first = make_profile(2, 64, {56, 60}, -1, 0);
  const tkm::Profile other = make_profile(1, 48, {40}, -1, 1);
  const uint32_t first_cfg = cfg_word(first) | TK_IRS_CFG_VALID_MASK;
  const uint32_t other_cfg = cfg_word(other) | TK_IRS_CFG_VALID_MASK;
  int refused = 0;
  int taken = 0;

  for (int delay = 0; delay <= 60; ++delay) {
    commit_ok(env, 2, other);
    commit_ok(env, 3, other);
    env.write(TK_IRS_IRQ_STATUS, 0xffffffffu);
    env.write(TK_IRS_STAGE_CFG, cfg_word(first));
    env.write(TK_IRS_STAGE_DIM0, dim_word(first, 0));
    env.write(TK_IRS_STAGE_DIM1, dim_word(first, 1));

    env.write(TK_IRS_COMMIT, 2);
    env.run(uint64_t(delay));
    env.write(TK_IRS_COMMIT, 3);
    env.wait_for([&env] { return !(env.read(TK_IRS_STATUS) & TK_IRS_STATUS_COMMIT_BUSY_MASK); },
                 10000, "COMMIT_BUSY to clear");

    const uint32_t status = env.read(TK_IRS_STATUS);
    const uint32_t irq = env.read(TK_IRS_IRQ_STATUS);
    const bool collided = (status & TK_IRS_STATUS_REFUSED_MASK) != 0;
    const std::string at = " with the second COMMIT " + std::to_string(delay) + " clocks later";
    if (collided) {
      ++refused;
      require(env, ((status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT) ==
                       TK_IRS_REASON_BUSY,
              "STATUS " + hex32(status) + at);
      require(env, (irq & TK_IRS_IRQ_REFUSED_MASK) != 0, "IRQ_STATUS.REFUSED clear" + at);
      require(env, env.read(TK_IRS_PROF_CFG(3)) == other_cfg, "refused COMMIT changed PROF(3)" + at);
    } else {
      ++taken;
      require(env, (irq & TK_IRS_IRQ_REFUSED_MASK) == 0, "IRQ_STATUS.REFUSED set" + at);
      require(env, env.read(TK_IRS_PROF_CFG(3)) == first_cfg, "PROF(3) not committed" + at);
    }
    require(env, env.read(TK_IRS_PROF_CFG(2)) == first_cfg, "PROF(2) not committed" + at);
  }

  require(env, refused > 0 && taken > 0,
          "sweep did not straddle the end of the commit: " + std::to_string(refused) +
              " refused, " + std::to_string(taken) + " taken");
  std::printf("commit_at_end: %d refused, %d taken\n", refused, taken);
}

// A COMMIT swept across the first beat of a frame on the same profile. The
// clock of the switch is found first: PROF_CFG and STATUS.COMMIT_BUSY are
// taken in the setup phase of their read, so the last read set up with the
// old entry and busy set names it, and both must agree. A frame whose first beat is accepted at that clock
// or before takes the old entry, a frame starting later the new one. The two
// entries share l and N, so every frame has the same length, and a codeword
// of the old entry is not clean under the new one.
void test_commit_at_start(Env& env, const Options&) {
  constexpr int kId = 4;
  constexpr int kSpan = 8;
  constexpr int kRounds = 3;
  constexpr int kOffsets = 2 * kSpan + 1;
  const tkm::Profile old_prof = make_profile(2, 64, {56, 60}, -1, 0);
  const tkm::Profile new_prof = make_profile(2, 64, {40, 44}, -1, 0);
  const uint32_t old_cfg = cfg_word(old_prof) | TK_IRS_CFG_VALID_MASK;
  const uint32_t new_cfg = cfg_word(new_prof) | TK_IRS_CFG_VALID_MASK;
  env.dec_in_gaps = GapShape{};
  env.dec_out_ready.shape = ReadyShape{};
  env.sts_ready.shape = ReadyShape{};

  auto stage_new = [&] {
    env.write(TK_IRS_STAGE_CFG, cfg_word(new_prof));
    env.write(TK_IRS_STAGE_DIM0, dim_word(new_prof, 0));
    env.write(TK_IRS_STAGE_DIM1, dim_word(new_prof, 1));
  };

  // Switch clock: reads set up k clocks after the COMMIT setup
  int prof_new = -1;
  int busy_new = -1;
  for (int k = 2; k <= 1000 && (prof_new < 0 || busy_new < 0); ++k) {
    for (int which = 0; which < 2; ++which) {
      commit_ok(env, kId, old_prof);
      stage_new();
      env.apb_queue(true, TK_IRS_COMMIT, kId);
      env.run(uint64_t(k));
      if (!env.apb_idle()) {
        env.wait_for([&env] { return env.apb_idle(); }, 10000, "the COMMIT write");
      } else if (which == 0) {
        const uint32_t cfg = env.read(TK_IRS_PROF_CFG(kId));
        require(env, cfg == old_cfg || cfg == new_cfg, "PROF_CFG reads " + hex32(cfg));
        if (cfg == new_cfg && prof_new < 0) prof_new = k;
        if (cfg == old_cfg && prof_new >= 0) env.fail("PROF_CFG old again after the switch");
      } else {
        const bool busy = env.read(TK_IRS_STATUS) & TK_IRS_STATUS_COMMIT_BUSY_MASK;
        if (!busy && busy_new < 0) busy_new = k;
        if (busy && busy_new >= 0) env.fail("COMMIT_BUSY set again after the switch");
      }
      env.wait_for([&env] { return !(env.read(TK_IRS_STATUS) & TK_IRS_STATUS_COMMIT_BUSY_MASK); },
                   10000, "COMMIT_BUSY to clear");
    }
  }
  require(env, prof_new > 2, "switch not seen after the COMMIT write, first new read at " +
                                 std::to_string(prof_new));
  require(env, busy_new == prof_new,
          "COMMIT_BUSY clears " + std::to_string(busy_new) + " clocks after the COMMIT setup, "
          "PROF_CFG switches after " + std::to_string(prof_new));
  const uint64_t lag = uint64_t(prof_new - 1);

  // Sweep: one COMMIT and one frame per offset of the first beat
  int old_at[kOffsets] = {};
  int new_at[kOffsets] = {};
  auto print_table = [&] {
    for (int i = 0; i < kOffsets; ++i) {
      std::printf("commit_at_start: offset %+3d: old %d new %d\n", i - kSpan, old_at[i], new_at[i]);
    }
  };
  int frames = 0;
  int disagree = 0;
  std::string first_disagree;
  for (int round = 0; round < kRounds; ++round) {
    for (int d = -kSpan; d <= kSpan; ++d) {
      commit_ok(env, kId, old_prof);
      env.drain();
      stage_new();
      const uint64_t commit_at = env.cycles + kSpan + 2;
      const uint64_t switch_at = commit_at + lag;
      const uint64_t send_at = uint64_t(int64_t(switch_at) + d);

      // A codeword of the old entry, decoded against its data only there
      Frame frame = clean_frame(env.rng, kId, old_prof);
      frame.truth = send_at <= switch_at;
      build_beats(env.rng, frame);
      uint64_t first_at = 0;
      env.drive_hook = [&](PinsIn&) {
        if (env.cycles == switch_at + 1) env.model_commit(kId, new_prof);
      };
      env.sample_hook = [&](const PinsOut&) {
        if (env.accepted_first_beat()) first_at = env.cycles;
      };
      while (env.cycles <= switch_at + kSpan + 1) {
        if (env.cycles == commit_at) env.apb_queue(true, TK_IRS_COMMIT, kId);
        if (env.cycles == send_at) env.send(frame);
        env.cycle();
      }
      env.drive_hook = nullptr;
      env.sample_hook = nullptr;

      const std::string at = " at offset " + std::to_string(d);
      require(env, first_at == send_at, "first beat accepted " +
                                            std::to_string(int64_t(first_at - switch_at)) +
                                            " clocks from the switch" + at);
      const uint32_t status = env.read(TK_IRS_STATUS);
      require(env, !(status & (TK_IRS_STATUS_COMMIT_BUSY_MASK | TK_IRS_STATUS_REFUSED_MASK)),
              "STATUS " + hex32(status) + " after the COMMIT" + at);
      expect_read(env, TK_IRS_PROF_CFG(kId), new_cfg, "PROF_CFG" + at);

      // Old entry: the codeword is clean. The model has the entry the
      // specification gives, so the scoreboard fails on a disagreement.
      const bool spec_old = first_at <= switch_at;
      const int slot = d + kSpan;
      env.on_frame_done = [&](const Pending& pending) {
        const bool took_old = tkm::unpack_status(pending.status).outcome == 0;
        require(env, took_old == spec_old, std::string("frame took the ") +
                                               (took_old ? "old" : "new") + " entry" + at);
        ++(took_old ? old_at : new_at)[slot];
      };
      // A disagreement is kept, and a reset clears the scoreboard for the
      // next offset
      try {
        env.drain();
      } catch (const TestFailure& failure) {
        // Entry taken, from the status record the scoreboard refused
        const PinsOut& out = env.pins_out();
        std::string seen_as;
        if (out.sts_tvalid) {
          const tkm::Status st = tkm::unpack_status(out.sts_tdata);
          const bool took_old = st.outcome == 0;
          ++(took_old ? old_at : new_at)[slot];
          // The record against the model given the other entry
          tkm::Model other(env.field_poly, tkm::Build{env.erasure_built, env.encoder_built});
          tkm::Profile other_prof = spec_old ? new_prof : old_prof;
          if (!env.erasure_built) other_prof.erasure_en = 0;
          other.commit(kId, other_prof);
          tkm::Status want = tkm::unpack_status(other.frame(frame.beats).status);
          want.seq = st.seq;
          seen_as = std::string(", record ") +
                    (tkm::pack_status(want) == out.sts_tdata ? "matches" : "differs from") +
                    " the model with the " + (spec_old ? "new" : "old") + " entry";
        }
        ++disagree;
        std::printf("commit_at_start: frame at offset %+d disagrees, expected the %s entry%s: %s\n",
                    d, spec_old ? "old" : "new", seen_as.c_str(), failure.what());
        if (first_disagree.empty()) {
          first_disagree = std::string("offset ") + std::to_string(d) + ", expected the " +
                           (spec_old ? "old" : "new") + " entry: " + failure.what();
        }
        env.on_frame_done = nullptr;
        env.reset();
      }
      env.on_frame_done = nullptr;
      ++frames;
    }
  }

  print_table();
  int olds = 0;
  int news = 0;
  for (int i = 0; i < kOffsets; ++i) {
    olds += old_at[i];
    news += new_at[i];
  }
  std::printf("commit_at_start: switch %llu clocks after the COMMIT setup, %d frames, old %d, "
              "new %d\n", (unsigned long long)lag, frames, olds, news);
  require(env, disagree == 0,
          std::to_string(disagree) + " frames disagree with their entry, first at " +
              first_disagree);
}

// Every row with N - K = 1, so cap 0: clean frames, one error, and with
// erasures on one flag per row (the row's limit) or two (overflow)
void test_parity_one(Env& env, const Options&) {
  struct Shape {
    int rows;
    int length;
  };
  const Shape shapes[] = {{1, 32}, {3, 100}, {5, 77}, {8, 255}};
  int id = 1;
  for (const Shape& shape : shapes) {
    tkm::Profile plain = make_profile(shape.rows, shape.length, {shape.length - 1}, 0, 0);
    tkm::Profile erased = make_profile(shape.rows, shape.length, {shape.length - 1}, 0, 1);
    erased.erasure_en = env.erasure_built ? 1 : 0;
    commit_ok(env, id, plain);
    commit_ok(env, id + 1, erased);
    for (int i = 0; i < 6; ++i) {
      env.send(error_frame(env.rng, id, plain, i % 2));
      for (int flags = 0; flags <= 2; ++flags) {
        Frame frame = clean_frame(env.rng, id + 1, erased);
        if (i % 3 == 1) add_column_errors(env.rng, frame, 1, all_rows(erased.rows), false);
        for (int r = 0; r < erased.rows; ++r) add_row_erasures(env.rng, frame, r, flags, 0.5);
        build_beats(env.rng, frame);
        env.send(frame);
      }
    }
    id += 2;
  }
  env.drain();
  print_tally(env, "parity_one");
}

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
const std::map<std::string, TestFn>& registry() {
  static const std::map<std::string, TestFn> tests = {
      {"regs_reset", test_regs_reset},
      {"regs_rw", test_regs_rw},
      {"regs_commit", test_regs_commit},
      {"irq", test_irq},
      {"clean", test_clean},
      {"below_tg", test_below_tg},
      {"galois", test_galois},
      {"galois_hetero", test_galois},
      {"galois_erasures", test_galois_erasures},
      {"beyond_root", test_beyond_root},
      {"beyond_tg", test_beyond_tg},
      {"reorder", test_reorder},
      {"contention", test_contention},
      {"above_cap", test_above_cap},
      {"proportional", test_proportional},
      {"bad_frames", test_bad_frames},
      {"bad_back_to_back", test_bad_back_to_back},
      {"policy", test_policy},
      {"backpressure", test_backpressure},
      {"status_held", test_data_before_fifo_full},
      {"switch", test_switch},
      {"switch_inflight", test_switch_inflight},
      {"stats", test_stats},
      {"erasures", test_erasures},
      {"erasure_overflow", test_erasure_overflow},
      {"random_erasures", test_random_erasures},
      {"hetero", test_hetero},
      {"hetero_erasures", test_hetero_erasures},
      {"consistent", test_consistent},
      {"ambiguous", test_ambiguous},
      {"backpressure_l1", test_backpressure_l1},
      {"status_first", test_status_first},
      {"random", test_random},
      {"outcomes", test_outcomes},
      {"store_wrap", test_store_wrap},
      {"slot_pressure", test_slot_pressure},
      {"deep_then_shallow", test_deep_then_shallow},
      {"ring_full", test_ring_full},
      {"egress_held", test_egress_held},
      {"reset_mid", test_reset_mid},
      {"reset_first_cycle", test_reset_first_cycle},
      {"encoder", test_encoder},
      {"commit_at_end", test_commit_at_end},
      {"commit_at_start", test_commit_at_start},
      {"parity_one", test_parity_one},
      {"measure_latency", measure_latency},
      {"measure_rate", measure_rate},
      {"measure_depths", measure_depths},
      {"measure_decode", measure_decode},
      {"measure_hdr_rate", measure_hdr_rate},
      {"measure_hdr_period", measure_hdr_period},
  };
  return tests;
}

}  // namespace
}  // namespace tb

int main(int argc, char** argv) {
  tb::Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (arg == "--test") {
      options.test = value();
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--t") {
      options.t = std::atoi(value().c_str());
    } else if (arg == "--count") {
      options.count = std::atoi(value().c_str());
    } else if (arg == "--rows") {
      options.rows = std::atoi(value().c_str());
    } else if (arg == "--length") {
      options.length = std::atoi(value().c_str());
    } else if (arg == "--formula") {
      options.formula = true;
    } else if (arg == "--fixed-code") {
      options.fixed_code = true;
    } else if (arg == "--mixed") {
      options.mixed = true;
    } else if (arg == "--erasures") {
      options.erasures = std::atoi(value().c_str());
    } else if (arg == "--latency-max") {
      options.latency_max = std::atoi(value().c_str());
    } else if (arg == "--depths") {
      options.depths = value();
    } else if (arg == "--t-min") {
      options.t_min = std::atoi(value().c_str());
    } else if (arg == "--in-gap") {
      options.in_gaps.gap = std::atof(value().c_str());
      options.in_gaps.gap_max = 8;
    } else if (arg == "--out-low") {
      options.out_ready.low = std::atof(value().c_str());
    } else if (arg == "--out-stall") {
      options.out_ready.stall = std::atof(value().c_str());
      options.out_ready.stall_max = 2000;
    } else if (arg == "--sts-low") {
      options.sts_ready.low = std::atof(value().c_str());
    } else if (arg == "--sts-stall") {
      options.sts_ready.stall = std::atof(value().c_str());
      options.sts_ready.stall_max = 2000;
    } else if (arg == "--name") {
      options.name = value();
    } else if (arg == "--gen") {
      std::stringstream list(value());
      std::string path;
      while (std::getline(list, path, ',')) {
        if (!path.empty()) options.gen_files.push_back(path);
      }
    }
  }
  std::string name = options.test.empty() ? "unnamed" : options.test;
  if (options.t >= 0) name += "_t" + std::to_string(options.t);
  if (!options.name.empty()) name = options.name;

  if (tb::encoder_test_known(options.test)) return tb::run_encoder_test(argc, argv);
  if (tb::header_test_known(options.test)) return tb::run_header_test(argc, argv);
  if (tb::header_corner_test_known(options.test)) return tb::run_header_corner_test(argc, argv);
  if (tb::trial_test_known(options.test)) return tb::run_trial_test(argc, argv);
  if (tb::trial_corner_test_known(options.test)) return tb::run_trial_corner_test(argc, argv);
  const auto& tests = tb::registry();
  const auto found = tests.find(options.test);
  if (found == tests.end()) {
    std::printf("TEST %s: FAIL unknown test\n", name.c_str());
    return 1;
  }

  std::string failure;
  try {
    tb::Env env(argc, argv, options.seed);
    env.dec_in_gaps = options.in_gaps;
    env.dec_out_ready.shape = options.out_ready;
    env.sts_ready.shape = options.sts_ready;
    if (options.out_ready.stall > 0.0 || options.sts_ready.stall > 0.0) env.watchdog_limit = 50000;
    try {
      found->second(env, options);
      env.drain();
      env.expect_silence(200);
      env.check_lambda_coverage();
    } catch (const tb::TestFailure& error) {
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
    const std::string first_line = failure.substr(0, failure.find('\n'));
    std::printf("TEST %s: FAIL %s\n", name.c_str(), first_line.c_str());
    return 1;
  }
  std::printf("TEST %s: PASS\n", name.c_str());
  return 0;
}
