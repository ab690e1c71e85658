// =============================================================================
// tb_tests_hdr2.cpp : header frame corner cases
// =============================================================================
#include "tb_tests_hdr2.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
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
struct CornerOptions {
  std::string test;
  std::string name;
  uint64_t    seed = 1;
  int         count = 0;
};

using CornerTestFn = std::function<void(Env&, const CornerOptions&)>;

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

std::string cfg_text(const tkm::HdrCfg& cfg) {
  return "ENABLE " + std::to_string(cfg.enable) + " CAP " + std::to_string(cfg.cap) +
         " ERASURE_EN " + std::to_string(cfg.erasure_en) + " POLICY " + std::to_string(cfg.policy);
}

// Writes HDR_CFG and reads it back
void set_hdr_cfg(Env& env, const tkm::HdrCfg& cfg) {
  env.write_hdr_cfg(cfg);
  tkm::HdrCfg shown = cfg;
  if (!env.erasure_built) shown.erasure_en = 0;
  expect_read(env, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(shown), "HDR_CFG");
}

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

Frame header_frame(Rng& rng, int tag, const tkm::Profile& prof, int t, int hdr_errors) {
  Frame frame = clean_frame(rng, tag, prof);
  if (t > 0) add_column_errors(rng, frame, std::min(t, prof.length), all_rows(prof.rows), false);
  set_header(rng, frame, hdr_errors);
  build_beats(rng, frame);
  frame.name = "header " + code_text(prof) + " t " + std::to_string(t) + " header errors " +
               std::to_string(hdr_errors);
  return frame;
}

Frame committed_frame(Rng& rng, int id, const tkm::Profile& prof, int t) {
  Frame frame = clean_frame(rng, id, prof);
  if (t > 0) add_column_errors(rng, frame, t, all_rows(prof.rows), false);
  build_beats(rng, frame);
  frame.name = "profile " + std::to_string(id) + " t " + std::to_string(t);
  return frame;
}

// Header of given information with errors at random symbols, the symbols in
// error returned in stream order
tkm::HeaderWord header_with_errors(Rng& rng, const tkm::HeaderInfo& info, int errors,
                                   std::vector<int>* positions) {
  tkm::HeaderWord word = tkm::header_encode(info);
  std::vector<int> order(tkm::kHdrLength);
  for (int s = 0; s < tkm::kHdrLength; ++s) order[size_t(s)] = s;
  std::shuffle(order.begin(), order.end(), rng);
  order.resize(size_t(errors));
  std::sort(order.begin(), order.end());
  for (int s : order) word[size_t(s)] ^= uint8_t(uniform(rng, 1, 255));
  if (positions) *positions = order;
  return word;
}

// Cuts a built frame to keep beats, or adds extra beats when keep is negative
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
    beat.flags = uint16_t(uniform(rng, 0, 0xffff));
    beat.profile = uint8_t(uniform(rng, 0, 15));
    beat.header = chance(rng, 0.5);
    frame.beats.push_back(beat);
  }
  frame.beats.back().last = true;
  frame.kind = Kind::kLong;
  frame.name += " with " + std::to_string(-keep) + " extra beats";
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

// -----------------------------------------------------------------------------
// Port monitors
// -----------------------------------------------------------------------------
// Ingress beats taken, with the clocks each first beat was offered and
// refused, and the beat count of the frame ahead of it
struct IngressLog {
  struct Start {
    uint64_t cycle = 0;
    uint64_t refused = 0;
    int      beats_ahead = 0;
    bool     header = false;
    bool     header_ahead = false;
  };
  std::vector<Start> starts;
  std::vector<uint64_t> beat_cycles;
  uint64_t refused_now = 0;
  uint64_t inside_low = 0;
  int      beats = 0;
  int      last_beats = 0;
  bool     last_header = false;
  bool     in_frame = false;

  void sample(const Env& env, const PinsOut& out) {
    if (!env.active()) return;
    const PinsIn& in = env.pins_in();
    if (in_frame && !out.dec_in_tready) ++inside_low;
    if (!in.dec_in_tvalid) return;
    if (!out.dec_in_tready) {
      if (!in_frame) ++refused_now;
      return;
    }
    beat_cycles.push_back(env.cycles);
    if (!in_frame) {
      Start start;
      start.cycle = env.cycles;
      start.refused = refused_now;
      start.beats_ahead = last_beats;
      start.header = (in.dec_in_tuser & TK_IRS_DEC_IN_HEADER_MASK) != 0;
      start.header_ahead = last_header;
      starts.push_back(start);
      refused_now = 0;
      beats = 0;
      last_header = start.header;
    }
    ++beats;
    in_frame = !in.dec_in_tlast;
    if (!in_frame) last_beats = beats;
  }
};

// Egress: every header beat taken must be followed in the next clock by a
// data beat of its frame, offered whatever the sink does
struct EgressLog {
  uint64_t header_beats = 0;
  uint64_t followed = 0;
  uint64_t late = 0;
  uint64_t first_late = 0;
  bool     expect_data = false;
  std::vector<uint64_t> beat_cycles;
  std::vector<bool>     beat_last;

  void sample(const Env& env, const PinsOut& out) {
    if (!env.active()) {
      expect_data = false;
      return;
    }
    const PinsIn& in = env.pins_in();
    const bool header = (out.dec_out_tuser & TK_IRS_DEC_OUT_HEADER_MASK) != 0;
    if (expect_data) {
      if (out.dec_out_tvalid && !header) {
        ++followed;
      } else {
        if (late++ == 0) first_late = env.cycles;
      }
      expect_data = false;
    }
    if (out.dec_out_tvalid && in.dec_out_tready) {
      beat_cycles.push_back(env.cycles);
      beat_last.push_back(out.dec_out_tlast);
      if (header) {
        ++header_beats;
        expect_data = true;
      }
    }
  }

  void check(Env& env, const std::string& where) const {
    require(env, late == 0,
            where + ": " + std::to_string(late) + " of " + std::to_string(header_beats) +
                " egress header beats not followed at once by a data beat, first at cycle " +
                std::to_string(first_late));
  }
};

// -----------------------------------------------------------------------------
// HDR_CFG written inside a header frame
// -----------------------------------------------------------------------------
// One header frame at a time, with a gap of three clocks after each header
// beat, and one HDR_CFG write swept from four clocks ahead of the first beat
// to past its last beat. The frame must decode with the value it captured
// at its first beat: the new value when the write's access phase comes
// before the clock of the first beat, the old one from that clock on. Each
// case changes one field so the two values give different outcomes.
struct CfgCase {
  std::string  name;
  tkm::HdrCfg  before;
  tkm::HdrCfg  after;
  bool         erased;
};

// Outcome and data of the test frames under a captured HDR_CFG. The frame is
// l = 1, N = 64, K = 48 (t_max 8) with three error columns, or with twelve
// flagged and corrupted symbols.
struct Verdict {
  int  outcome = 0;
  int  cause = 0;
  bool data = false;
};

Verdict cfg_verdict(const tkm::HdrCfg& cfg, bool erased, bool erasure_built) {
  Verdict verdict;
  if (!cfg.enable) {
    verdict.outcome = tkm::kOutProfile;
    return verdict;
  }
  if (cfg.policy == 3) {
    verdict.outcome = tkm::kOutHeader;
    verdict.cause = tkm::kCauseHdrPolicy;
    return verdict;
  }
  const int cap = std::min(cfg.cap, 8);
  const bool decodes = erased ? (cfg.erasure_en && erasure_built) : 3 <= cap;
  verdict.outcome = decodes ? tkm::kOutCorrected : tkm::kOutFailed;
  if (!decodes && !erased) verdict.cause = tkm::kCauseRadius;
  if (!decodes && erased) verdict.cause = -1;
  verdict.data = decodes || cfg.policy != tkm::kPolicyDrop;
  return verdict;
}

void test_hdr_cfg_mid(Env& env, const CornerOptions&) {
  env.dec_out_ready.shape = ReadyShape{0.0, 0.0, 0};
  const tkm::Profile code = make_profile(1, 64, {48}, -1, 0);
  std::vector<CfgCase> cases = {
      {"ENABLE 1 to 0", hdr_cfg(63), hdr_cfg(63, 0, 0, 0), false},
      {"ENABLE 0 to 1", hdr_cfg(63, 0, 0, 0), hdr_cfg(63), false},
      {"CAP 63 to 2", hdr_cfg(63), hdr_cfg(2), false},
      {"POLICY raw to drop", hdr_cfg(2, 0, 0), hdr_cfg(2, 0, 2), false},
      {"POLICY marked to 3", hdr_cfg(63, 0, 1), hdr_cfg(63, 0, 3), false},
  };
  if (env.erasure_built) {
    cases.push_back({"ERASURE_EN 1 to 0", hdr_cfg(63, 1, 0), hdr_cfg(63, 0, 0), true});
    cases.push_back({"ERASURE_EN 0 to 1", hdr_cfg(63, 0, 2), hdr_cfg(63, 1, 2), true});
  }

  // Positions of the write against the frame's beats
  const char* names[] = {"ahead of the clock before beat 0", "the clock before beat 0",
                         "the clock of header beat 0", "between the header beats",
                         "the clock of header beat 1", "between the header and the data",
                         "the clock of the first data beat", "inside the data",
                         "the clock of the last beat", "after the frame"};
  constexpr int kPlaces = 10;
  constexpr int kGap = 3;
  const int data_beats = tkm::frame_beats(code.rows, code.length);
  int checked = 0;
  for (const CfgCase& item : cases) {
    std::array<int, kPlaces> seen{};
    for (int offset = -5; offset <= 2 * kGap + data_beats + 4; ++offset) {
      set_hdr_cfg(env, item.before);
      env.drain();

      // Gaps after header beats 0 and 1
      int accepted = 0;
      int hold = 0;
      uint64_t beat_cycle[3] = {0, 0, 0};
      uint64_t last_cycle = 0;
      uint64_t write_cycle = 0;
      env.drive_hook = [&](PinsIn& in) {
        if (hold > 0 && in.dec_in_tvalid) {
          --hold;
          in.dec_in_tvalid = false;
          in.dec_in_tlast = false;
        }
      };
      env.sample_hook = [&](const PinsOut& out) {
        const PinsIn& in = env.pins_in();
        if (in.apb_psel && in.apb_penable && out.apb_pready && in.apb_pwrite &&
            in.apb_paddr == TK_IRS_HDR_CFG) {
          write_cycle = env.cycles;
        }
        if (in.dec_in_tvalid && out.dec_in_tready) {
          if (accepted < 3) beat_cycle[accepted] = env.cycles;
          ++accepted;
          if (accepted <= 2) hold = kGap;
          if (in.dec_in_tlast) last_cycle = env.cycles;
        }
      };

      Frame frame = clean_frame(env.rng, 7, code);
      if (item.erased) {
        add_row_erasures(env.rng, frame, 0, 12, 1.0);
      } else {
        add_column_errors(env.rng, frame, 3, {0}, false);
      }
      set_header(env.rng, frame, uniform(env.rng, 0, tkm::kHdrT));
      build_beats(env.rng, frame);
      frame.name = std::string(item.erased ? "12 erasures" : "3 error columns") + ", HDR_CFG " +
                   item.name + ", write offset " + std::to_string(offset);

      // Frame offered at clock 6 of the loop, write access at 6 + offset
      const int send_at = 6;
      const int queue_at = send_at + offset - 1;
      for (int clock = 0; clock <= std::max(send_at, queue_at); ++clock) {
        if (clock == queue_at) env.apb_queue(true, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(item.after));
        if (clock == send_at) env.send(frame);
        env.cycle();
      }
      int records = 0;
      env.on_frame_done = [&](const Pending& pending) {
        const tkm::Status st = tkm::unpack_status(pending.status);
        const bool takes_new = write_cycle != 0 && write_cycle < beat_cycle[0];
        const Verdict verdict =
            cfg_verdict(takes_new ? item.after : item.before, item.erased, env.erasure_built);
        const bool outcome_ok = st.outcome == verdict.outcome &&
                                (verdict.cause < 0 || st.cause == verdict.cause);
        require(env, outcome_ok && pending.beats.empty() == !verdict.data,
                pending.frame.name + ": " + status_text(pending.status) + ", " +
                    std::to_string(pending.beats.size()) + " egress beats, expected outcome " +
                    std::to_string(verdict.outcome) + (verdict.data ? " with data" : " without data"));
        ++records;
        ++checked;
      };
      env.drain();
      env.on_frame_done = nullptr;
      env.drive_hook = nullptr;
      env.sample_hook = nullptr;
      require(env, records == 1 && write_cycle != 0 && accepted == 2 + data_beats,
              frame.name + ": " + std::to_string(records) + " records, " +
                  std::to_string(accepted) + " beats in");

      int place = 0;
      if (write_cycle + 1 < beat_cycle[0]) {
        place = 0;
      } else if (write_cycle + 1 == beat_cycle[0]) {
        place = 1;
      } else if (write_cycle == beat_cycle[0]) {
        place = 2;
      } else if (write_cycle < beat_cycle[1]) {
        place = 3;
      } else if (write_cycle == beat_cycle[1]) {
        place = 4;
      } else if (write_cycle < beat_cycle[2]) {
        place = 5;
      } else if (write_cycle == beat_cycle[2]) {
        place = 6;
      } else if (write_cycle < last_cycle) {
        place = 7;
      } else if (write_cycle == last_cycle) {
        place = 8;
      } else {
        place = 9;
      }
      ++seen[size_t(place)];
    }
    std::string missed;
    for (int p = 0; p < kPlaces; ++p) {
      if (seen[size_t(p)] == 0) missed += std::string(missed.empty() ? "" : ", ") + names[p];
    }
    std::printf("hdr_cfg_mid: %s, writes at every place of the frame%s\n", item.name.c_str(),
                missed.empty() ? "" : (", missed: " + missed).c_str());
    require(env, missed.empty(), item.name + ": no write landed in " + missed);
  }
  std::printf("hdr_cfg_mid: %d frames against the HDR_CFG of their first beat (erasures %s)\n",
              checked, env.erasure_built ? "built" : "not built");
  print_tally(env, "hdr_cfg_mid");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Order of the outcomes
// -----------------------------------------------------------------------------
// Frames that meet two or more rows of the outcome table of Interface 9.4 at
// once, each with the outcome of the first row it meets, no data, and a good
// header frame and a committed frame right behind it. Some are long by far
// more beats than a frame can hold in the store.
void test_hdr_priority(Env& env, const CornerOptions&) {
  const tkm::Profile small = make_profile(1, 32, {16}, -1, 0);
  const tkm::Profile mid = make_profile(3, 100, {80, 84, 76}, -1, 0);
  const tkm::Profile deep = make_profile(8, 255, {223}, -1, 0);
  const tkm::Profile committed = make_profile(2, 120, {100, 96}, -1, 1);
  commit_ok(env, 9, committed);
  const tkm::HeaderInfo spare = tkm::header_info(2, 64, {15, 15}, 0x08, 0);
  const tkm::HeaderInfo length31 = tkm::header_info(1, 31, {3});
  const tkm::HeaderInfo zero_dim = tkm::header_info(1, 32, {31});

  struct Item {
    std::string  what;
    tkm::HdrCfg  cfg;
    Frame        frame;
    int          outcome;
    int          cause;
  };
  auto with_info = [&](const tkm::Profile& data, const tkm::HeaderInfo& info, int errors,
                       const std::string& what) {
    Frame frame = clean_frame(env.rng, 3, data);
    frame.header = true;
    frame.hdr_errors = errors;
    frame.hdr_rx = header_with_errors(env.rng, info, errors, nullptr);
    build_beats(env.rng, frame);
    frame.name = what;
    return frame;
  };
  auto cut = [&](Frame frame, int keep) {
    cut_frame(env.rng, frame, keep);
    return frame;
  };
  const tkm::HdrCfg on = hdr_cfg(63);
  const tkm::HdrCfg off = hdr_cfg(63, 0, 0, 0);
  const tkm::HdrCfg bad_policy = hdr_cfg(63, 0, 3);
  const int deep_beats = 2 + tkm::frame_beats(deep.rows, deep.length);
  std::vector<Item> items;
  auto add = [&](const std::string& what, const tkm::HdrCfg& cfg, Frame frame, int outcome,
                 int cause) {
    frame.name = what + " (" + frame.name + ")";
    items.push_back(Item{what, cfg, frame, outcome, cause});
  };

  // ENABLE 0 comes first
  add("ENABLE 0, uncorrectable header", off, header_frame(env.rng, 1, mid, 2, 20),
      tkm::kOutProfile, 0);
  add("ENABLE 0, spare bit", off, with_info(small, spare, 3, "spare"), tkm::kOutProfile, 0);
  add("ENABLE 0, tlast on beat 1", off, cut(header_frame(env.rng, 1, mid, 0, 0), 2),
      tkm::kOutProfile, 0);
  add("ENABLE 0, short data", off, cut(header_frame(env.rng, 1, mid, 0, 0), 5),
      tkm::kOutProfile, 0);
  add("ENABLE 0, long by 300 beats", off, cut(header_frame(env.rng, 1, deep, 0, 0), -300),
      tkm::kOutProfile, 0);
  add("ENABLE 0, POLICY 3", hdr_cfg(63, 0, 3, 0), header_frame(env.rng, 1, mid, 0, 0),
      tkm::kOutProfile, 0);

  // Then tlast on a header beat
  add("tlast on beat 0, uncorrectable header", on, cut(header_frame(env.rng, 2, mid, 0, 25), 1),
      tkm::kOutShort, 0);
  add("tlast on beat 1, uncorrectable header", on, cut(header_frame(env.rng, 2, mid, 0, 20), 2),
      tkm::kOutShort, 0);
  add("tlast on beat 1, length 31", on, cut(with_info(small, length31, 0, "length 31"), 2),
      tkm::kOutShort, 0);
  add("tlast on beat 1, POLICY 3", bad_policy, cut(header_frame(env.rng, 2, small, 0, 5), 2),
      tkm::kOutShort, 0);

  // Then the header checks, ahead of the data length
  add("uncorrectable header, short data", on, cut(header_frame(env.rng, 3, mid, 0, 18), 4),
      tkm::kOutHeader, tkm::kCauseHeader);
  add("uncorrectable header, long by 3 beats", on, cut(header_frame(env.rng, 3, mid, 0, 16), -3),
      tkm::kOutHeader, tkm::kCauseHeader);
  add("uncorrectable header, long by 300 beats", on,
      cut(header_frame(env.rng, 3, deep, 0, 22), -300), tkm::kOutHeader, tkm::kCauseHeader);
  add("spare bit, long by 200 beats", on, cut(with_info(deep, spare, 12, "spare"), -200),
      tkm::kOutHeader, tkm::kCauseSpare);
  add("length 31, long by 40 beats", on, cut(with_info(small, length31, 4, "length 31"), -40),
      tkm::kOutHeader, tkm::kCauseHdrLength);
  add("K of 0, short data", on, cut(with_info(small, zero_dim, 7, "K 0"), 3), tkm::kOutHeader,
      tkm::kCauseHdrDim);
  add("POLICY 3, long by 130 beats", bad_policy, cut(header_frame(env.rng, 3, mid, 1, 9), -130),
      tkm::kOutHeader, tkm::kCauseHdrPolicy);
  add("POLICY 3, short data", bad_policy, cut(header_frame(env.rng, 3, deep, 1, 12), 60),
      tkm::kOutHeader, tkm::kCauseHdrPolicy);

  // Then the data length
  add("good header, one data beat short", on,
      cut(header_frame(env.rng, 4, deep, 2, 12), deep_beats - 1), tkm::kOutShort, 0);
  add("good header, long by 1 beat", on, cut(header_frame(env.rng, 4, deep, 2, 11), -1),
      tkm::kOutLong, 0);
  add("good header, long by 300 beats", on, cut(header_frame(env.rng, 4, deep, 2, 10), -300),
      tkm::kOutLong, 0);
  add("good header, long by 300 beats at N 32", on,
      cut(header_frame(env.rng, 4, small, 2, 12), -300), tkm::kOutLong, 0);

  env.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_ALL_MASK);
  int checked = 0;
  for (const Item& item : items) {
    set_hdr_cfg(env, item.cfg);
    env.on_frame_done = [&](const Pending& pending) {
      if (pending.frame.name != item.frame.name) return;
      const tkm::Status st = tkm::unpack_status(pending.status);
      require(env, st.outcome == item.outcome && st.cause == item.cause && pending.beats.empty() &&
                       st.header == 1 && st.t == 0 && st.erasures == 0 && st.corrected == 0,
              item.what + ": " + status_text(pending.status) + ", " +
                  std::to_string(pending.beats.size()) + " egress beats, expected outcome " +
                  std::to_string(item.outcome) + " cause " + std::to_string(item.cause) +
                  " without data");
      ++checked;
    };
    env.send(item.frame);

    // Good frames right behind, under a configuration that takes them
    if (!item.cfg.enable || item.cfg.policy == 3) {
      env.wait_for([&] { return env.queued() == 0; }, 100000, "the frame in");
      env.drain();
      set_hdr_cfg(env, on);
    }
    const tkm::Profile next = random_code(env.rng);
    env.send(header_frame(env.rng, 5, next, uniform(env.rng, 0, tkm::applied_cap(63, next)),
                          uniform(env.rng, 0, 12)));
    env.send(committed_frame(env.rng, 9, committed, uniform(env.rng, 0, committed.cap)));
    env.drain();
    env.on_frame_done = nullptr;

    const uint32_t want = item.outcome == tkm::kOutProfile ? TK_IRS_IRQ_PROF_ERR_MASK
                          : item.outcome == tkm::kOutHeader ? TK_IRS_IRQ_HDR_ERR_MASK
                                                            : TK_IRS_IRQ_LEN_ERR_MASK;
    const uint32_t status = env.read(TK_IRS_IRQ_STATUS);
    require(env, (status & want) != 0 && env.pins_out().irq,
            item.what + ": IRQ_STATUS " + hex32(status) + " or irq_o without the event's bit");
    env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);
  }
  require(env, checked == int(items.size()),
          std::to_string(checked) + " of " + std::to_string(items.size()) + " frames checked");
  std::printf("hdr_priority: %d frames, each with the outcome of the first row it meets\n",
              checked);
  print_tally(env, "hdr_priority");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Flags on the header beats
// -----------------------------------------------------------------------------
// The ERASE flags of the two header beats are ignored, whatever HDR_CFG
// ERASURE_EN says. Headers with 0 to 12 errors are corrected with the flags
// on exactly the symbols in error, on every symbol, on none and on every
// symbol not in error. Headers with 13 to 24 errors, which an errors and
// erasures decoder would correct from flags on exactly those symbols, must
// decode as without flags (the model), never to the sent header with the
// symbols in error counted.
void test_hdr_header_flags(Env& env, const CornerOptions& options) {
  const int per = options.count > 0 ? options.count : 3;
  int corrected = 0;
  int past = 0;
  int detected = 0;
  for (int erasure_en = 0; erasure_en <= 1; ++erasure_en) {
    set_hdr_cfg(env, hdr_cfg(63, erasure_en, 1));
    env.on_frame_done = [&](const Pending& pending) {
      const tkm::Status st = tkm::unpack_status(pending.status);
      const Frame& frame = pending.frame;
      if (frame.hdr_errors <= tkm::kHdrT) {
        require(env, st.outcome <= tkm::kOutFailed && st.hdr_fixed == frame.hdr_errors,
                frame.name + ": " + status_text(pending.status));
        ++corrected;
        return;
      }
      ++past;
      const bool as_erasures = st.outcome <= tkm::kOutFailed && st.hdr_fixed == frame.hdr_errors;
      require(env, !as_erasures && st.hdr_fixed <= tkm::kHdrT,
              frame.name + ": header corrected with its flags as erasures, " +
                  status_text(pending.status));
      if (st.outcome == tkm::kOutHeader && st.cause == tkm::kCauseHeader) ++detected;
    };
    const char* patterns[] = {"flags on the symbols in error", "flags on every symbol",
                              "no flags", "flags on the symbols not in error"};
    for (int errors : {0, 1, 6, 11, 12, 13, 14, 16, 20, 24}) {
      for (int pattern = 0; pattern < 4; ++pattern) {
        if (errors > tkm::kHdrT && pattern != 0) continue;
        for (int i = 0; i < per; ++i) {
          const tkm::Profile code = random_code(env.rng);
          Frame frame = clean_frame(env.rng, i & 15, code);
          const int t = uniform(env.rng, 0, tkm::applied_cap(63, code));
          if (t > 0) add_column_errors(env.rng, frame, t, all_rows(code.rows), false);
          std::vector<int> wrong;
          frame.header = true;
          frame.hdr_errors = errors;
          frame.hdr_rx = header_with_errors(env.rng, tkm::header_info(code), errors, &wrong);
          build_beats(env.rng, frame);
          uint32_t flags = 0;
          if (pattern == 0) {
            for (int s : wrong) flags |= 1u << s;
          } else if (pattern == 1) {
            flags = 0xffffffffu;
          } else if (pattern == 3) {
            flags = 0xffffffffu;
            for (int s : wrong) flags &= ~(1u << s);
          }
          frame.beats[0].flags = uint16_t(flags & 0xffff);
          frame.beats[1].flags = uint16_t(flags >> 16);
          frame.name = "header " + code_text(code) + ", " + std::to_string(errors) +
                       " header errors, " + patterns[pattern] + ", ERASURE_EN " +
                       std::to_string(erasure_en);
          env.send(frame);
        }
      }
    }
    env.drain();
    env.on_frame_done = nullptr;
  }
  std::printf("hdr_header_flags: %d headers with up to 12 errors corrected under every flag "
              "pattern, %d with 13 to 24 flagged errors decoded without the flags (%d detected)\n",
              corrected, past, detected);
  require(env, past > 0 && detected > 0, "no header past the radius detected");
  print_tally(env, "hdr_header_flags");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Egress timing
// -----------------------------------------------------------------------------
// The egress header beat is followed at once by the frame's first data beat,
// checked on every header beat of random header frames under random
// backpressure. Then bursts of frames wait with the data egress held and are
// released to a sink that is always ready. The header beat takes the clock
// the first data beat would otherwise take (Architecture 3.4), so no frame
// whose verdict is taken starts with a gap.
void test_hdr_egress_gapless(Env& env, const CornerOptions& options) {
  EgressLog egress;
  env.sample_hook = [&](const PinsOut& out) { egress.sample(env, out); };
  set_hdr_cfg(env, hdr_cfg(63, env.erasure_built ? 1 : 0, 1));
  const int frames = options.count > 0 ? options.count : 200;
  for (int half = 0; half < 2; ++half) {
    env.dec_out_ready.shape = half ? ReadyShape{0.3, 0.01, 40} : ReadyShape{};
    for (int i = 0; i < frames / 2; ++i) {
      const tkm::Profile code = chance(env.rng, 0.3) ? random_code(env.rng, 1, 32)
                                                     : random_code(env.rng);
      const int t = uniform(env.rng, 0, tkm::applied_cap(63, code) + 2);
      env.send(header_frame(env.rng, i & 15, code, t, uniform(env.rng, 0, 12)));
    }
    env.drain();
  }
  env.dec_out_ready.shape = ReadyShape{};
  egress.check(env, "random header frames");
  std::printf("hdr_egress_gapless: %llu egress header beats, each followed at once by a data "
              "beat\n",
              (unsigned long long)egress.header_beats);
  require(env, egress.header_beats > 0, "no egress header beat");

  // Bursts from a held egress, the same frames once as committed frames and
  // once with a header. The egress takes at most two verdicts ahead of its
  // data, so a gap between short frames can come from the evaluator. A frame
  // whose status record has left, so its verdict was taken, must start on
  // the clock after the last beat ahead of it. Gap lists mark such frames r.
  struct Shape {
    int rows, length, dim;
  };
  const Shape shapes[] = {{1, 32, 16}, {2, 64, 48}, {3, 100, 80}, {1, 255, 223}};
  const int burst = 12;
  std::vector<std::string> gaps;
  int ready_starts = 0;
  for (const Shape& shape : shapes) {
    const tkm::Profile code = make_profile(shape.rows, shape.length, {shape.dim}, -1, 0);
    commit_ok(env, 2, code);
    std::vector<Frame> frames;
    for (int i = 0; i < burst; ++i) {
      Frame frame = clean_frame(env.rng, 2, code);
      const int t = i % 3 == 0 ? 0 : uniform(env.rng, 1, code.cap);
      if (t > 0) add_column_errors(env.rng, frame, t, all_rows(code.rows), false);
      frames.push_back(frame);
    }
    for (int with_header = 0; with_header <= 1; ++with_header) {
      env.drain();
      env.dec_out_ready.hold(false);
      for (int i = 0; i < burst; ++i) {
        Frame frame = frames[size_t(i)];
        if (with_header) set_header(env.rng, frame, i % 13);
        build_beats(env.rng, frame);
        frame.name = code_text(code) + (with_header ? " header frame " : " committed frame ") +
                     std::to_string(i);
        env.send(frame);
      }
      env.wait_for([&] { return env.queued() == 0; }, 100000, "the burst in");
      env.run(1500);
      const size_t first = egress.beat_cycles.size();
      std::vector<uint64_t> record_cycle;
      env.on_frame_done = [&](const Pending& pending) {
        record_cycle.push_back(pending.status_cycle);
      };
      env.dec_out_ready.hold(true);
      env.drain();
      env.dec_out_ready.release();
      env.on_frame_done = nullptr;
      const size_t beats = egress.beat_cycles.size() - first;
      const uint64_t span = egress.beat_cycles.back() - egress.beat_cycles[first] + 1;
      uint64_t between = 0;
      std::string pattern;
      size_t frame = 0;
      for (size_t b = first + 1; b < egress.beat_cycles.size(); ++b) {
        const uint64_t gap = egress.beat_cycles[b] - egress.beat_cycles[b - 1] - 1;
        if (!egress.beat_last[b - 1]) continue;
        ++frame;
        between += gap;
        pattern += " " + std::to_string(gap);

        // The next frame's record left three clocks or more before this last
        // beat, so its verdict was taken and its first beat is due at once.
        // With two clocks committed frames start a clock late too, so the
        // record and the start are not that closely tied.
        const bool ready = frame < record_cycle.size() &&
                           record_cycle[frame] + 3 <= egress.beat_cycles[b - 1];
        if (ready && gap > 0) {
          gaps.push_back(code_text(code) + (with_header ? ", header" : ", committed") +
                         " frame " + std::to_string(frame) + " starts " + std::to_string(gap) +
                         " clocks after the last beat ahead, its record out " +
                         std::to_string(egress.beat_cycles[b - 1] - record_cycle[frame]) +
                         " clocks before that beat");
        }
        if (ready) {
          pattern += "r";
          ++ready_starts;
        }
      }
      std::printf("hdr_egress_gapless: burst of %d %s frames of %s: %zu beats in %llu clocks, %llu "
                  "empty, %llu of them between frames (%s)\n",
                  burst, with_header ? "header" : "committed", code_text(code).c_str(), beats,
                  (unsigned long long)span, (unsigned long long)(span - beats),
                  (unsigned long long)between, pattern.c_str() + (pattern.empty() ? 0 : 1));
    }
  }
  env.sample_hook = nullptr;
  egress.check(env, "bursts");
  require(env, ready_starts > 0, "no frame of a burst had its verdict taken ahead of its start");
  std::printf("hdr_egress_gapless: %d frames of the bursts started with their verdict taken\n",
              ready_starts);
  if (!gaps.empty()) {
    std::string list;
    for (const auto& line : gaps) list += "\n  " + line;
    env.fail(std::to_string(gaps.size()) + " frames start late with their verdict taken, first " +
             gaps.front() + list);
  }
  print_tally(env, "hdr_egress_gapless");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Ingress timing
// -----------------------------------------------------------------------------
// Runs of 12 frames offered back to back with the data egress ready, few
// enough that no decode slot or ring room runs short. A first beat may wait
// one clock behind a header frame of four beats (the shortest) or behind a
// committed frame of two, and must not wait behind a header frame of five
// beats or more (Architecture 9.1 and 3.1). dec_in_tready_o stays high inside
// every frame.
void test_hdr_ingress_b2b(Env& env, const CornerOptions& options) {
  set_hdr_cfg(env, hdr_cfg(63));
  const tkm::Profile two_beats = make_profile(1, 32, {20}, -1, 0);
  commit_ok(env, 4, two_beats);
  IngressLog ingress;
  env.sample_hook = [&](const PinsOut& out) { ingress.sample(env, out); };
  struct Run {
    std::string name;
    std::function<Frame(int)> make;
  };
  auto header_of = [&](int rows, int length) {
    const tkm::Profile code = random_code(env.rng, rows, length);
    return header_frame(env.rng, 1, code, uniform(env.rng, 0, tkm::applied_cap(63, code)),
                        uniform(env.rng, 0, 12));
  };
  const std::vector<Run> runs = {
      {"4-beat header frames", [&](int) { return header_of(1, 32); }},
      {"5-beat header frames", [&](int) { return header_of(1, uniform(env.rng, 33, 48)); }},
      {"8-beat header frames", [&](int) { return header_of(2, 48); }},
      {"18-beat header frames", [&](int) { return header_of(1, 255); }},
      {"4-beat header and 2-beat committed frames in turn",
       [&](int i) {
         return i % 2 ? committed_frame(env.rng, 4, two_beats, uniform(env.rng, 0, 2))
                      : header_of(1, 32);
       }},
      {"header frames of 5 beats or more, random codes",
       [&](int) {
         const int rows = uniform(env.rng, 1, 8);
         return header_of(rows, std::max(uniform(env.rng, 32, 255), (3 * 16 + rows - 1) / rows));
       }},
  };
  const int rounds = options.count > 0 ? options.count : 4;
  std::vector<std::string> wrong;
  for (const Run& run : runs) {
    uint64_t waits = 0;
    uint64_t starts = 0;
    for (int round = 0; round < rounds; ++round) {
      env.drain();
      const size_t first = ingress.starts.size();
      for (int i = 0; i < 12; ++i) env.send(run.make(i));
      env.drain();
      for (size_t s = first + 1; s < ingress.starts.size(); ++s) {
        const IngressLog::Start& start = ingress.starts[s];
        const bool may_wait = (start.header_ahead && start.beats_ahead <= 4) ||
                              (!start.header_ahead && start.beats_ahead <= 2);
        waits += start.refused;
        ++starts;
        if (start.refused > (may_wait ? 1u : 0u)) {
          wrong.push_back(run.name + ": first beat at cycle " + std::to_string(start.cycle) +
                          " refused " + std::to_string(start.refused) + " clocks behind a " +
                          (start.header_ahead ? "header" : "committed") + " frame of " +
                          std::to_string(start.beats_ahead) + " beats");
        }
      }
    }
    std::printf("hdr_ingress_b2b: %s, %llu first beats behind another, %llu clocks refused\n",
                run.name.c_str(), (unsigned long long)starts, (unsigned long long)waits);
  }
  env.sample_hook = nullptr;
  require(env, ingress.inside_low == 0,
          std::to_string(ingress.inside_low) + " clocks of dec_in_tready_o low inside a frame");
  if (!wrong.empty()) {
    std::string list;
    for (size_t i = 0; i < wrong.size() && i < 10; ++i) list += "\n  " + wrong[i];
    env.fail(std::to_string(wrong.size()) + " first beats held up, first " + wrong.front() + list);
  }
  print_tally(env, "hdr_ingress_b2b");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Ring
// -----------------------------------------------------------------------------
// l = 8, N = 255 header frames with the data egress held and a gap before
// every frame: the store admits exactly the eight frames of 128 data beats
// that a ring of 1,024 beats with room for 128 more holds, as for committed
// frames, because the header beats are not stored (Architecture 9.2).
// dec_in_tready_o must come back after the release within the frame's egress
// beats and 16 clocks.
void test_hdr_ring_full(Env& env, const CornerOptions&) {
  set_hdr_cfg(env, hdr_cfg(63));
  const tkm::Profile code = make_profile(8, 255, {223}, -1, 0);
  const int data_beats = tkm::frame_beats(code.rows, code.length);
  const uint64_t fit = uint64_t((1024 - 128) / data_beats + 1);
  const uint64_t limit = uint64_t((info_symbols(code) + 15) / 16 + 1 + 16);
  IngressLog ingress;
  uint64_t waiting = 0;
  env.sample_hook = [&](const PinsOut& out) {
    ingress.sample(env, out);
    const PinsIn& in = env.pins_in();
    waiting = in.dec_in_tvalid && !out.dec_in_tready ? waiting + 1 : 0;
  };
  int sent = 0;
  uint64_t slowest = 0;
  for (int round = 0; round < 2; ++round) {
    env.drain();
    env.dec_out_ready.hold(false);
    const size_t before = ingress.starts.size();
    for (int i = 0; i < 10; ++i) {
      env.send(header_frame(env.rng, i, code, uniform(env.rng, 0, code.cap),
                            uniform(env.rng, 0, 12)));
      ++sent;
      env.wait_for([&] { return env.queued() == 0 || waiting >= 2000; }, 100000,
                   "header frame " + std::to_string(i) + " in");
      if (env.queued() > 0) break;
      env.run(4);
    }
    require(env, env.queued() > 0, "every header frame went in with the data egress held");
    const uint64_t taken = ingress.starts.size() - before;
    std::printf("hdr_ring_full: %llu header frames of %d data beats in with the data egress held, "
                "%llu fit\n",
                (unsigned long long)taken, data_beats, (unsigned long long)fit);
    require(env, taken == fit, std::to_string(taken) + " header frames went in, " +
                                   std::to_string(fit) + " fit");
    const uint64_t released = env.cycles;
    const size_t beats_before = ingress.beat_cycles.size();
    env.dec_out_ready.release();
    env.wait_for([&] { return ingress.beat_cycles.size() > beats_before; }, 100000,
                 "dec_in_tready_o after the release");
    const uint64_t clocks = ingress.beat_cycles[beats_before] - released;
    slowest = std::max(slowest, clocks);
    require(env, clocks <= limit, "dec_in_tready_o back " + std::to_string(clocks) +
                                      " clocks after the release, limit " + std::to_string(limit));
    env.drain(10000000);
  }
  env.sample_hook = nullptr;
  require(env, env.tally.frames == uint64_t(sent),
          std::to_string(env.tally.frames) + " frames out of " + std::to_string(sent));
  std::printf("hdr_ring_full: dec_in_tready_o back at most %llu clocks after the release, limit "
              "%llu\n",
              (unsigned long long)slowest, (unsigned long long)limit);
  print_tally(env, "hdr_ring_full");
  env.check_stats();
}

// -----------------------------------------------------------------------------
// Reset while a header frame waits
// -----------------------------------------------------------------------------
// Reset at each clock from header beat 1 to past the header result, while
// the data beats of an l = 1, N = 255 frame wait in the ingress for it, and
// at the egress with the header beat offered to a held sink or just taken
// ahead of its data. In the first clock after the reset an HDR_CFG read (or
// write) and a header frame are offered. HDR_CFG reads 0, the frame is a
// profile error or, when the write went first, decoded, and traffic then
// runs as before.
void test_hdr_reset_wait(Env& env, const CornerOptions&) {
  const tkm::Profile code = make_profile(1, 255, {223}, -1, 0);
  const tkm::Profile committed = make_profile(2, 64, {48, 40}, -1, 0);
  int resets = 0;
  int profile_first = 0;
  for (int point = 0; point < 28; ++point) {
    set_hdr_cfg(env, hdr_cfg(63));
    commit_ok(env, 4, committed);
    const bool egress_point = point >= 26;
    const bool read_first = point % 2 == 0;

    int accepted = 0;
    uint64_t beat1 = 0;
    bool header_offered = false;
    bool header_taken = false;
    env.sample_hook = [&](const PinsOut& out) {
      const PinsIn& in = env.pins_in();
      if (in.dec_in_tvalid && out.dec_in_tready && ++accepted == 2) beat1 = env.cycles;
      const bool header = out.dec_out_tvalid && (out.dec_out_tuser & TK_IRS_DEC_OUT_HEADER_MASK);
      if (header) header_offered = true;
      if (header && in.dec_out_tready) header_taken = true;
    };
    std::string where;
    if (!egress_point) {
      env.send(header_frame(env.rng, 4, code, 5, uniform(env.rng, 0, 12)));
      env.wait_for([&] { return accepted >= 2 && env.cycles >= beat1 + uint64_t(point); }, 10000,
                   "header beat 1");
      where = std::to_string(point) + " clocks after header beat 1";
    } else if (point == 26) {
      env.dec_out_ready.hold(false);
      env.send(header_frame(env.rng, 4, code, 5, uniform(env.rng, 0, 12)));
      env.wait_for([&] { return header_offered; }, 10000, "the egress header beat");
      env.run(3);
      where = "with the egress header beat offered to a held sink";
    } else {
      env.dec_out_ready.hold(true);
      env.send(header_frame(env.rng, 4, code, 5, uniform(env.rng, 0, 12)));
      env.wait_for([&] { return header_taken; }, 10000, "the egress header beat taken");
      where = "in the clock after the egress header beat was taken";
    }
    env.sample_hook = nullptr;
    env.dec_out_ready.release();
    env.assert_reset();
    env.run(uint64_t(uniform(env.rng, 1, 3)));

    if (read_first) env.apb_queue(false, TK_IRS_HDR_CFG, 0);
    env.apb_queue(true, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(hdr_cfg(30)));
    env.send(header_frame(env.rng, 5, committed, 2, 3));
    env.release_reset();
    env.cycle();
    const PinsIn& first = env.pins_in();
    require(env, first.apb_psel && !first.apb_penable && first.apb_pwrite == !read_first &&
                     first.apb_paddr == TK_IRS_HDR_CFG,
            where + ": no HDR_CFG setup phase in the first clock after reset");
    require(env, first.dec_in_tvalid, where + ": no header beat offered in the first clock");
    env.wait_for([&env] { return env.apb_idle(); }, 100, "the first access after reset");
    if (read_first) {
      require(env, env.last_read() == 0,
              where + ": HDR_CFG reads " + hex32(env.last_read()) + " in the first access");
    }
    env.drain();
    require(env, env.tally.frames == 1, where + ": " + std::to_string(env.tally.frames) +
                                            " records after the reset, expected 1");
    profile_first += env.tally.outcome[tkm::kOutProfile] ? 1 : 0;
    expect_read(env, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(hdr_cfg(30)), "HDR_CFG after reset");
    expect_read(env, TK_IRS_PROF_CFG(4), 0, "PROF_CFG(4) after reset");

    // Traffic as before
    commit_ok(env, 4, committed);
    for (int i = 0; i < 3; ++i) {
      const tkm::Profile next = random_code(env.rng);
      env.send(header_frame(env.rng, 6, next, uniform(env.rng, 0, tkm::applied_cap(30, next)),
                            uniform(env.rng, 0, 12)));
      env.send(committed_frame(env.rng, 4, committed, uniform(env.rng, 0, committed.cap)));
    }
    env.drain();
    env.check_stats();
    ++resets;
  }
  std::printf("hdr_reset_wait: %d resets, the first header frame after %d of them a profile "
              "error, the others decoded\n",
              resets, profile_first);
}

// -----------------------------------------------------------------------------
// Interrupt and counter
// -----------------------------------------------------------------------------
// HDR_ERR under each IRQ_ENABLE pattern, kept by a W1C of the other bits and
// cleared by its own, and FRAMES_HEADER cleared by CTRL.STATS_CLEAR
void test_hdr_irq(Env& env, const CornerOptions&) {
  set_hdr_cfg(env, hdr_cfg(63));
  const tkm::Profile code = make_profile(2, 80, {60, 64}, -1, 0);
  auto raise = [&] {
    Frame length = clean_frame(env.rng, 2, code);
    length.header = true;
    length.hdr_errors = 5;
    length.hdr_rx = header_with_errors(env.rng, tkm::header_info(2, 20, {19, 19}), 5, nullptr);
    build_beats(env.rng, length);
    length.name = "length 20";
    env.send(length);
    Frame spare = clean_frame(env.rng, 3, code);
    spare.header = true;
    spare.hdr_errors = 0;
    spare.hdr_rx = header_with_errors(env.rng, tkm::header_info(1, 64, {20}, 0, 0x40), 0, nullptr);
    build_beats(env.rng, spare);
    spare.name = "spare bit of u_7";
    env.send(spare);
    env.drain();
  };
  const uint32_t mask = TK_IRS_IRQ_HDR_ERR_MASK;
  auto irq_now = [&] {
    env.run(2);
    return env.pins_out().irq;
  };
  for (uint32_t enable : {0u, mask, TK_IRS_IRQ_ALL_MASK & ~mask, TK_IRS_IRQ_ALL_MASK}) {
    env.write(TK_IRS_IRQ_ENABLE, enable);
    raise();
    const uint32_t status = env.read(TK_IRS_IRQ_STATUS);
    require(env, status == mask, "IRQ_STATUS " + hex32(status) + " after header errors");
    require(env, irq_now() == ((enable & mask) != 0),
            "irq_o wrong with IRQ_ENABLE " + hex32(enable));
    env.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK & ~mask);
    expect_read(env, TK_IRS_IRQ_STATUS, mask, "IRQ_STATUS after W1C of the other bits");
    env.write(TK_IRS_IRQ_STATUS, mask);
    expect_read(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after W1C of HDR_ERR");
    require(env, !irq_now(), "irq_o high after W1C of HDR_ERR");
  }
  env.check_stats();
  const uint32_t counted = env.read(TK_IRS_FRAMES_HEADER);
  require(env, counted == 8, "FRAMES_HEADER reads " + std::to_string(counted) + ", expected 8");
  env.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
  env.run(4);
  expect_read(env, TK_IRS_FRAMES_HEADER, 0, "FRAMES_HEADER after STATS_CLEAR");
  env.tally = Tally{};
  raise();
  env.check_stats();
  std::printf("hdr_irq: HDR_ERR under four IRQ_ENABLE patterns, FRAMES_HEADER %u then cleared\n",
              counted);
}

// -----------------------------------------------------------------------------
// Encoder headers
// -----------------------------------------------------------------------------
// Encoder ingress beats of random information, HEADER on the first beat when
// asked and, to be ignored, on later beats at random
std::vector<tkm::InBeat> enc_input(Rng& rng, int id, const tkm::Profile& prof, bool header) {
  const int symbols = info_symbols(prof);
  const int count = (symbols + 15) / 16;
  std::vector<tkm::InBeat> beats(static_cast<size_t>(count));
  for (int b = 0; b < count; ++b) {
    tkm::InBeat& beat = beats[size_t(b)];
    for (int k = 0; k < 16; ++k) {
      beat.data[size_t(k)] = 16 * b + k < symbols ? uint8_t(uniform(rng, 0, 255)) : 0;
    }
    beat.profile = uint8_t(b == 0 ? id : uniform(rng, 0, 15));
    beat.header = b == 0 ? header : chance(rng, 0.5);
    beat.last = b + 1 == count;
  }
  return beats;
}

void enc_push(Env& env, const std::vector<tkm::InBeat>& beats) {
  for (const tkm::InBeat& beat : beats) {
    EncBeat in;
    in.data = beat.data;
    in.user = uint32_t(beat.profile & 0xf) | (beat.header ? TK_IRS_ENC_IN_HEADER_MASK : 0u);
    in.last = beat.last;
    env.enc_in.push_back(in);
  }
}

uint32_t enc_user(const tkm::InBeat& beat) {
  return uint32_t(beat.flags) | (uint32_t(beat.profile) << TK_IRS_ENC_OUT_PROFILE_SHIFT) |
         (beat.header ? TK_IRS_ENC_OUT_HEADER_MASK : 0u);
}

// Output beats against the expected frames, in order
void enc_compare(Env& env, const std::vector<std::vector<tkm::InBeat>>& want,
                 const std::vector<std::string>& names, size_t from) {
  size_t at = from;
  for (size_t f = 0; f < want.size(); ++f) {
    for (size_t b = 0; b < want[f].size(); ++b, ++at) {
      require(env, at < env.enc_out.size(), names[f] + ": output ends before beat " +
                                                std::to_string(b));
      const EncBeat& seen = env.enc_out[at];
      const tkm::InBeat& beat = want[f][b];
      require(env, seen.data == beat.data && seen.user == enc_user(beat) && seen.last == beat.last,
              names[f] + ": output beat " + std::to_string(b) + " differs, tuser " +
                  hex32(seen.user) + " expected " + hex32(enc_user(beat)));
    }
  }
  require(env, at == env.enc_out.size(),
          std::to_string(env.enc_out.size() - at) + " output beats more than expected");
}

// Header beats of the encoder. A stream of short header frames with the
// source and the sink always ready: header beat 0 leaves on the clock after
// the last beat of the frame ahead, beat 1 on the next clock, and after an
// empty encoder the data follows the header at once (Architecture 8.4 and
// 8.5). Long and short frames in turn make a frame wait for a vector buffer
// as well, and there the first data beat must also keep the frame period.
// HEADER on later input beats is ignored, HEADER on an uncommitted profile
// gives no output and counts in ENC_LEN_ERR, and a commit to the profile of
// a header frame in flight leaves its header with the entry the frame
// captured, while the next frame takes the new one.
void test_hdr_enc_corner(Env& env, const CornerOptions& options) {
  require(env, env.encoder_built, "the build has no encoder, so the test cannot run");
  tkm::Model model(env.field_poly, tkm::Build{env.erasure_built, true});
  auto commit_both = [&](int id, const tkm::Profile& prof) {
    commit_ok(env, id, prof);
    tkm::Profile taken = prof;
    if (!env.erasure_built) taken.erasure_en = 0;
    model.commit(id, taken);
  };
  std::vector<uint64_t> out_cycles;
  uint64_t commit_cycle = 0;
  uint64_t last_in_cycle = 0;
  env.sample_hook = [&](const PinsOut& out) {
    if (!env.active()) return;
    const PinsIn& in = env.pins_in();
    if (out.enc_out_tvalid && in.enc_out_tready) out_cycles.push_back(env.cycles);
    if (in.enc_in_tvalid && out.enc_in_tready && in.enc_in_tlast) last_in_cycle = env.cycles;
    if (in.apb_psel && in.apb_penable && out.apb_pready && in.apb_pwrite &&
        in.apb_paddr == TK_IRS_COMMIT) {
      commit_cycle = env.cycles;
    }
  };
  env.enc_out_ready.hold(true);
  auto wait_encoder = [&](size_t beats) {
    env.wait_for([&] { return env.enc_in.empty() && env.enc_out.size() >= beats; }, 200000,
                 "the encoder output");
    env.run(100);
  };

  // Short header frames, a new profile on every frame and one profile alone
  const std::vector<tkm::Profile> shorts = {
      make_profile(1, 32, {16}, -1, 0), make_profile(1, 64, {40}, -1, 0),
      make_profile(2, 32, {20, 24}, -1, 0), make_profile(1, 48, {30}, -1, 0),
      make_profile(3, 40, {30, 28, 33}, -1, 0)};
  for (int p = 0; p < int(shorts.size()); ++p) commit_both(p, shorts[size_t(p)]);

  // Long and short frames in turn, l = 1 and T(1) = 11 clocks. The frame
  // behind the short one waits for the buffer of the long one.
  const int derive_clocks = 11;
  const std::vector<int> mixed_ids = {5, 8, 9};
  const std::vector<tkm::Profile> mixed = {make_profile(1, 255, {223}, -1, 0),
                                           make_profile(1, 32, {20}, -1, 0),
                                           make_profile(1, 64, {50}, -1, 0)};
  for (size_t m = 0; m < mixed.size(); ++m) commit_both(mixed_ids[m], mixed[m]);

  const int rounds = options.count > 0 ? options.count : 2;
  std::vector<std::string> late;
  uint64_t header_frames = 0;
  for (int round = 0; round < 3 * rounds; ++round) {
    const bool one_profile = round % 3 == 1;
    const bool long_short = round % 3 == 2;
    const char* kind = one_profile  ? ", one profile"
                       : long_short ? ", long and short frames in turn"
                                    : ", a new profile on every frame";
    const size_t from = env.enc_out.size();
    const size_t cycles_from = out_cycles.size();
    std::vector<std::vector<tkm::InBeat>> want;
    std::vector<std::string> names;
    for (int i = 0; i < 12; ++i) {
      const int id = one_profile ? 4 : long_short ? mixed_ids[size_t(i % 3)] : i % 5;
      const tkm::Profile& prof = long_short ? mixed[size_t(i % 3)] : shorts[size_t(id)];
      const std::vector<tkm::InBeat> beats = enc_input(env.rng, id, prof, true);
      want.push_back(model.encode_frame(beats).beats);
      names.push_back("header frame " + std::to_string(i) + " of profile " + std::to_string(id) +
                      kind);
      enc_push(env, beats);
    }
    size_t total = 0;
    for (const auto& frame : want) total += frame.size();
    wait_encoder(from + total);
    enc_compare(env, want, names, from);

    // Gaps at the header beats, listed as the clocks ahead of header beat 0
    // and between the header and the data
    size_t at = cycles_from;
    std::string pattern;
    for (size_t f = 0; f < want.size(); ++f, ++header_frames) {
      const uint64_t beat0 = out_cycles[at];
      const uint64_t beat1 = out_cycles[at + 1];
      const uint64_t data0 = out_cycles[at + 2];
      pattern += " " + (f > 0 ? std::to_string(beat0 - out_cycles[at - 1] - 1) : std::string("-")) +
                 "/" + std::to_string(data0 - beat1 - 1);
      if (f > 0 && beat0 != out_cycles[at - 1] + 1) {
        late.push_back(names[f] + ": header beat 0 " + std::to_string(beat0 - out_cycles[at - 1] - 1) +
                       " clocks after the last beat ahead");
      }
      if (beat1 != beat0 + 1) {
        late.push_back(names[f] + ": header beat 1 " + std::to_string(beat1 - beat0 - 1) +
                       " clocks after beat 0");
      }
      if ((f == 0 || one_profile) && data0 != beat1 + 1) {
        late.push_back(names[f] + ": first data beat " + std::to_string(data0 - beat1 - 1) +
                       " clocks after the header" + (f == 0 ? ", after an empty encoder" : ""));
      }

      // Every frame derives, so it starts at most max(B + 2, T) clocks after
      // the frame ahead, whose B data beats and 2 header beats make up its size
      if (long_short && f > 0) {
        const size_t ahead = at - want[f - 1].size();
        const uint64_t period = data0 - out_cycles[ahead + 2];
        const uint64_t formula = std::max<uint64_t>(want[f - 1].size(), uint64_t(derive_clocks));
        if (period > formula) {
          late.push_back(names[f] + ": first data beat " + std::to_string(period) +
                         " clocks after that of the frame ahead, formula " +
                         std::to_string(formula));
        }
      }
      at += want[f].size();
    }
    std::printf("hdr_enc_corner: %s, gaps before header beat 0 and after header beat 1:%s\n",
                one_profile  ? "one profile"
                : long_short ? "long and short frames in turn"
                             : "five profiles in turn",
                pattern.c_str());
  }
  std::printf("hdr_enc_corner: %llu short header frames, header beat timing checked\n",
              (unsigned long long)header_frames);

  // The same rotation with the sink stalling, so that header beats queued
  // ahead of their frame's admission also leave after an empty output clock.
  // Only the content is checked here.
  {
    env.enc_out_ready.shape = ReadyShape{0.35, 0.02, 12};
    env.enc_out_ready.release();
    const size_t from = env.enc_out.size();
    std::vector<std::vector<tkm::InBeat>> want;
    std::vector<std::string> names;
    for (int i = 0; i < 40 * rounds; ++i) {
      const int id = i % 5;
      const std::vector<tkm::InBeat> beats = enc_input(env.rng, id, shorts[size_t(id)], true);
      want.push_back(model.encode_frame(beats).beats);
      names.push_back("stalled sink, header frame " + std::to_string(i) + " of profile " +
                      std::to_string(id));
      enc_push(env, beats);
    }
    size_t total = 0;
    for (const auto& frame : want) total += frame.size();
    wait_encoder(from + total);
    enc_compare(env, want, names, from);
    env.enc_out_ready.hold(true);
    std::printf("hdr_enc_corner: %zu short header frames with the sink stalling, content checked\n",
                want.size());
  }

  // HEADER on later beats only, and HEADER on an uncommitted profile
  uint32_t frames = env.read(TK_IRS_ENC_FRAMES);
  uint32_t wrong = env.read(TK_IRS_ENC_LEN_ERR);
  {
    const size_t from = env.enc_out.size();
    std::vector<std::vector<tkm::InBeat>> want;
    std::vector<std::string> names;
    const tkm::Profile deep = make_profile(4, 200, {180, 170, 190, 168}, -1, 0);
    commit_both(6, deep);
    for (int i = 0; i < 4; ++i) {
      const std::vector<tkm::InBeat> beats = enc_input(env.rng, 6, deep, false);
      want.push_back(model.encode_frame(beats).beats);
      names.push_back("frame with HEADER on later beats only");
      enc_push(env, beats);
      const std::vector<tkm::InBeat> stray = enc_input(env.rng, 13, deep, true);
      const tkm::EncOut none = model.encode_frame(stray);
      require(env, !none.output && none.beats.empty(), "the model outputs an uncommitted frame");
      enc_push(env, stray);
    }
    size_t total = 0;
    for (const auto& frame : want) total += frame.size();
    wait_encoder(from + total);
    enc_compare(env, want, names, from);
    for (const auto& frame : want) {
      for (const auto& beat : frame) require(env, !beat.header, "HEADER expected on a later beat");
    }
    frames += 4;
    wrong += 4;
    expect_read(env, TK_IRS_ENC_FRAMES, frames, "ENC_FRAMES after uncommitted header frames");
    expect_read(env, TK_IRS_ENC_LEN_ERR, wrong, "ENC_LEN_ERR after uncommitted header frames");
  }

  // A commit while a header frame of the same profile is in flight
  int straddled = 0;
  for (int round = 0; round < 4; ++round) {
    const size_t from = env.enc_out.size();
    const tkm::Profile old_entry = random_code(env.rng, uniform(env.rng, 4, 8), uniform(env.rng, 200, 255));
    const tkm::Profile new_entry = random_code(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 64, 255));
    commit_both(7, old_entry);
    std::vector<std::vector<tkm::InBeat>> want;
    std::vector<std::string> names;
    const std::vector<tkm::InBeat> first = enc_input(env.rng, 7, old_entry, true);
    want.push_back(model.encode_frame(first).beats);
    names.push_back("header frame of the old entry, " + code_text(old_entry));
    enc_push(env, first);
    env.wait_for([&] { return env.enc_in.size() < first.size() / 2; }, 10000,
                 "the first half of the frame in");
    require(env, !env.enc_in.empty(), "the frame went in before the commit");
    commit_both(7, new_entry);
    env.wait_for([&] { return env.enc_in.empty(); }, 10000, "the rest of the frame in");
    env.run(1);
    straddled += commit_cycle < last_in_cycle ? 1 : 0;
    const std::vector<tkm::InBeat> second = enc_input(env.rng, 7, new_entry, true);
    want.push_back(model.encode_frame(second).beats);
    names.push_back("header frame of the new entry, " + code_text(new_entry));
    enc_push(env, second);
    size_t total = 0;
    for (const auto& frame : want) total += frame.size();
    wait_encoder(from + total);
    enc_compare(env, want, names, from);

    // Each header names the entry its frame captured
    const tkm::Profile entries[2] = {old_entry, new_entry};
    size_t at = from;
    for (int f = 0; f < 2; ++f) {
      tkm::HeaderWord word{};
      for (int s = 0; s < tkm::kHdrLength; ++s) {
        word[size_t(s)] = env.enc_out[at + size_t(s / 16)].data[size_t(s % 16)];
      }
      const tkm::HeaderResult result = tkm::header_decode(word, hdr_cfg(63), env.erasure_built);
      bool same = result.cause == tkm::kCauseNone && result.fixed == 0 &&
                  result.prof.rows == entries[f].rows && result.prof.length == entries[f].length;
      for (int r = 0; same && r < entries[f].rows; ++r) {
        same = result.prof.dim[r] == entries[f].dim[r];
      }
      require(env, same, names[size_t(f)] + ": its header does not name that entry");
      at += want[size_t(f)].size();
    }
  }
  env.sample_hook = nullptr;
  std::printf("hdr_enc_corner: 4 commits with a header frame of the profile in flight, %d of them "
              "written while its input still arrived\n",
              straddled);
  require(env, straddled == 4, "a COMMIT write came after the input of its frame");
  if (!late.empty()) {
    std::string list;
    for (size_t i = 0; i < late.size() && i < 10; ++i) list += "\n  " + late[i];
    env.fail(std::to_string(late.size()) + " encoder header beats late, first " + late.front() +
             list);
  }
}

// -----------------------------------------------------------------------------
// Encoder header beats behind a derivation
// -----------------------------------------------------------------------------
// Clocks from the start of a derivation to the frame's first beat, T(l) of
// Architecture Section 8.3
int derive_clocks(int rows) {
  static const int table[9] = {0, 11, 11, 12, 11, 13, 9, 10, 11};
  return table[rows];
}

std::string shape_text(const tkm::Profile& prof) {
  return "(" + std::to_string(prof.rows) + "," + std::to_string(prof.length) + ")";
}

// Every output row a codeword of its code and the header a codeword of the
// header code naming the frame's entry, independent of the model
void check_codewords(Env& env, const std::vector<EncBeat>& beats, const tkm::Profile& prof,
                     const std::string& name) {
  tkm::HeaderWord word{};
  for (int s = 0; s < tkm::kHdrLength; ++s) {
    word[size_t(s)] = beats[size_t(s / 16)].data[size_t(s % 16)];
  }
  const tkm::HeaderResult result = tkm::header_decode(word, hdr_cfg(63), env.erasure_built);
  bool same = result.cause == tkm::kCauseNone && result.fixed == 0 &&
              result.prof.rows == prof.rows && result.prof.length == prof.length;
  for (int r = 0; same && r < prof.rows; ++r) same = result.prof.dim[r] == prof.dim[r];
  require(env, same, name + ": the header is not the codeword of its entry");

  std::vector<tkm::InBeat> data;
  for (size_t b = size_t(tkm::kHdrBeats); b < beats.size(); ++b) {
    tkm::InBeat beat;
    beat.data = beats[b].data;
    data.push_back(beat);
  }
  tkm::Rows rows;
  tkm::from_beats(data, prof.rows, prof.length, &rows, nullptr);
  for (int r = 0; r < prof.rows; ++r) {
    for (uint8_t syndrome : tkm::syndromes(rows[size_t(r)], prof.dim[r])) {
      require(env, syndrome == 0, name + ": row " + std::to_string(r) + " is not a codeword");
    }
  }
}

// Lateness of header beat 0 per pair of frame shapes
struct PairTally {
  uint64_t    frames = 0;
  uint64_t    late = 0;
  int         worst = 0;
  std::string first;
};

struct WaitResult {
  uint64_t frames = 0;
  uint64_t timed = 0;
  uint64_t late = 0;
  int      worst = 0;
  std::string worst_case;
  std::vector<std::string> problems;
  std::map<std::string, PairTally> pairs;
};

// Output and first input beat clocks of the encoder streams
struct EncClocks {
  std::vector<uint64_t> out;
  std::vector<uint64_t> first_in;
  bool next_first = true;

  void sample(const Env& env, const PinsOut& out_pins) {
    if (!env.active()) return;
    const PinsIn& in = env.pins_in();
    if (out_pins.enc_out_tvalid && in.enc_out_tready) out.push_back(env.cycles);
    if (in.enc_in_tvalid && out_pins.enc_in_tready) {
      if (next_first) first_in.push_back(env.cycles);
      next_first = in.enc_in_tlast;
    }
  }
};

// Header frames on every frame, no profile among the two frames ahead, so
// every frame derives into the buffer that the frame two ahead releases.
// Sink and source always ready unless the sink is shaped, in which case only
// the content and order are checked. Expected clocks (Architecture 8.4 and
// 8.5): header beat 0 on the clock after the last beat ahead and beat 1 on
// the next, and the data without a gap. After an empty encoder the data
// follow the header at once. Later data start at most
// max(B(k-1) + 2, T(l) + 1) clocks after the frame ahead, the extra clock
// being that of a derivation which waits for its buffer, and the second
// frame of a stream is left out because it may start late.
void run_wait_stream(Env& env, tkm::Model& model, const std::vector<tkm::Profile>& profiles,
                     const std::vector<int>& order, const std::string& label, bool timed,
                     EncClocks& clocks, WaitResult& result) {
  const size_t from = env.enc_out.size();
  const size_t cycles_from = clocks.out.size();
  const size_t first_from = clocks.first_in.size();
  const std::vector<uint64_t>& out_cycles = clocks.out;
  std::vector<std::vector<tkm::InBeat>> want;
  std::vector<std::string> names;
  for (size_t f = 0; f < order.size(); ++f) {
    const int id = order[f];
    const std::vector<tkm::InBeat> beats = enc_input(env.rng, id, profiles[size_t(id)], true);
    want.push_back(model.encode_frame(beats).beats);
    names.push_back(label + ", frame " + std::to_string(f) + " of profile " + std::to_string(id) +
                    " " + code_text(profiles[size_t(id)]));
    enc_push(env, beats);
  }
  size_t total = 0;
  for (const auto& frame : want) total += frame.size();
  env.wait_for([&] { return env.enc_in.empty() && env.enc_out.size() >= from + total; }, 400000,
               label + ": the encoder output");
  env.run(100);
  enc_compare(env, want, names, from);

  size_t at = from;
  for (size_t f = 0; f < want.size(); ++f) {
    const std::vector<EncBeat> beats(env.enc_out.begin() + long(at),
                                     env.enc_out.begin() + long(at + want[f].size()));
    check_codewords(env, beats, profiles[size_t(order[f])], names[f]);
    at += want[f].size();
  }
  result.frames += want.size();
  if (!timed) return;

  require(env,
          out_cycles.size() - cycles_from == total &&
              clocks.first_in.size() - first_from == want.size(),
          label + ": port clocks not recorded");
  size_t index = cycles_from;
  uint64_t data_ahead = 0;
  for (size_t f = 0; f < want.size(); ++f) {
    const tkm::Profile& prof = profiles[size_t(order[f])];
    const int beats = tkm::frame_beats(prof.rows, prof.length);
    const uint64_t beat0 = out_cycles[index];
    const uint64_t beat1 = out_cycles[index + 1];
    const uint64_t data0 = out_cycles[index + 2];
    for (int b = 1; b < beats; ++b) {
      if (out_cycles[index + 2 + size_t(b)] != data0 + uint64_t(b)) {
        result.problems.push_back(names[f] + ": data beat " + std::to_string(b) + " after a gap");
        break;
      }
    }
    if (beat1 != beat0 + 1) {
      result.problems.push_back(names[f] + ": header beat 1 " + std::to_string(beat1 - beat0 - 1) +
                                " clocks after beat 0");
    }
    if (f == 0) {
      if (data0 != beat1 + 1) {
        result.problems.push_back(names[f] + ": after an empty encoder the data start " +
                                  std::to_string(data0 - beat1 - 1) + " clocks after the header");
      }
    } else {
      const tkm::Profile& ahead = profiles[size_t(order[f - 1])];
      const int beats_ahead = tkm::frame_beats(ahead.rows, ahead.length);
      const uint64_t last_ahead = out_cycles[index - 1];
      const int late = int(beat0 - last_ahead - 1);
      const int period = std::max(beats_ahead + tkm::kHdrBeats, derive_clocks(prof.rows) + 1);
      const uint64_t data_due = data_ahead + uint64_t(period);
      std::string pair = shape_text(prof) + " behind " + shape_text(ahead);
      if (f >= 2) pair += " behind " + shape_text(profiles[size_t(order[f - 2])]);
      PairTally& tally = result.pairs[pair];
      ++tally.frames;
      ++result.timed;
      char text[400];
      std::snprintf(text, sizeof text,
                    "%s, behind %s: first input beat taken at clock %llu, last beat ahead at "
                    "%llu, header beat 0 due at %llu, seen at %llu (%d late), data at %llu, due "
                    "by %llu",
                    names[f].c_str(), code_text(ahead).c_str(),
                    (unsigned long long)clocks.first_in[first_from + f],
                    (unsigned long long)last_ahead, (unsigned long long)(last_ahead + 1),
                    (unsigned long long)beat0, late, (unsigned long long)data0,
                    (unsigned long long)data_due);
      if (late > 0) {
        ++tally.late;
        ++result.late;
        tally.worst = std::max(tally.worst, late);
        if (tally.first.empty()) tally.first = text;
        result.problems.push_back(text);
      }
      if (late > result.worst) {
        result.worst = late;
        result.worst_case = text;
      }

      // The second frame after an empty encoder may start late (Section 8.4)
      if (f >= 2 && data0 > data_due) {
        result.problems.push_back(std::string(text) + ", data late");
      }
    }
    data_ahead = data0;
    index += want[f].size();
  }
}

// Random order over the pool, never a profile of the two frames ahead
std::vector<int> wait_order(Rng& rng, const std::vector<int>& pool, int frames) {
  std::vector<int> order;
  while (int(order.size()) < frames) {
    const int id = pool[size_t(uniform(rng, 0, int(pool.size()) - 1))];
    const size_t n = order.size();
    if ((n >= 1 && order[n - 1] == id) || (n >= 2 && order[n - 2] == id)) continue;
    order.push_back(id);
  }
  return order;
}

// Header frames whose derivation must wait for the vector buffer that the
// frame two ahead releases, behind frames of two to four beats: the three
// shapes (1,255), (1,32) and (1,64) in both rotations, then a random order
// over ten shapes from 2 to 25 beats and T(l) from 9 to 13, then the same
// with the sink stalling at random.
void test_enc_hdr_wait(Env& env, const CornerOptions& options) {
  require(env, env.encoder_built, "the build has no encoder, so the test cannot run");
  tkm::Model model(env.field_poly, tkm::Build{env.erasure_built, true});
  std::vector<tkm::Profile> profiles(16);
  auto commit_both = [&](int id, const tkm::Profile& prof) {
    commit_ok(env, id, prof);
    tkm::Profile taken = prof;
    if (!env.erasure_built) taken.erasure_en = 0;
    model.commit(id, taken);
    profiles[size_t(id)] = prof;
  };
  EncClocks clocks;
  env.sample_hook = [&](const PinsOut& out) { clocks.sample(env, out); };
  env.enc_out_ready.hold(true);

  // Rotations of the three shapes
  commit_both(0, make_profile(1, 255, {223}, -1, 0));
  commit_both(1, make_profile(1, 32, {16}, -1, 0));
  commit_both(2, make_profile(1, 64, {40}, -1, 0));
  const int rounds = options.count > 0 ? options.count : 12;
  WaitResult result;
  for (int turn = 0; turn < 2; ++turn) {
    std::vector<int> order;
    for (int i = 0; i < 3 * rounds; ++i) {
      order.push_back(turn == 0 ? i % 3 : (3 - i % 3) % 3);
    }
    run_wait_stream(env, model, profiles, order,
                    turn == 0 ? "rotation (1,255) (1,32) (1,64)" : "rotation (1,255) (1,64) (1,32)",
                    true, clocks, result);
  }

  // Random order over ten shapes
  commit_both(3, random_code(env.rng, 1, 255));
  commit_both(4, random_code(env.rng, 1, 32));
  commit_both(5, random_code(env.rng, 1, uniform(env.rng, 33, 48)));
  commit_both(6, random_code(env.rng, 1, uniform(env.rng, 49, 64)));
  commit_both(7, random_code(env.rng, 2, 32));
  commit_both(8, random_code(env.rng, 5, 32));
  commit_both(9, random_code(env.rng, 3, 40));
  commit_both(10, random_code(env.rng, 2, 200));
  commit_both(11, random_code(env.rng, 6, 32));
  commit_both(12, random_code(env.rng, 1, 128));
  const std::vector<int> pool = {3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
  for (int run = 0; run < 4; ++run) {
    run_wait_stream(env, model, profiles, wait_order(env.rng, pool, 60),
                    "random order " + std::to_string(run), true, clocks, result);
  }

  std::printf("enc_hdr_wait: %llu header frames, %llu timed, %llu with header beat 0 late, worst "
              "lateness %d clocks\n",
              (unsigned long long)result.frames, (unsigned long long)result.timed,
              (unsigned long long)result.late, result.worst);
  for (const auto& item : result.pairs) {
    if (item.second.late == 0) continue;
    std::printf("enc_hdr_wait:   %-40s %4llu frames, %4llu late, worst %d clocks\n"
                "enc_hdr_wait:     first %s\n",
                item.first.c_str(), (unsigned long long)item.second.frames,
                (unsigned long long)item.second.late, item.second.worst, item.second.first.c_str());
  }
  if (result.worst > 0) std::printf("enc_hdr_wait: worst case %s\n", result.worst_case.c_str());

  // Sink stalling, content and order only
  env.enc_out_ready.shape = ReadyShape{0.35, 0.02, 12};
  env.enc_out_ready.release();
  const std::vector<int> stalled = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
  const uint64_t timed_frames = result.frames;
  for (int run = 0; run < 2; ++run) {
    run_wait_stream(env, model, profiles, wait_order(env.rng, stalled, 60),
                    "stalled sink " + std::to_string(run), false, clocks, result);
  }
  env.enc_out_ready.hold(true);
  std::printf("enc_hdr_wait: %llu header frames with the sink stalling, content checked\n",
              (unsigned long long)(result.frames - timed_frames));
  env.sample_hook = nullptr;

  const uint32_t frames = env.read(TK_IRS_ENC_FRAMES);
  require(env, frames == uint32_t(result.frames),
          "ENC_FRAMES reads " + std::to_string(frames) + ", expected " +
              std::to_string(result.frames));
  if (!result.problems.empty()) {
    std::string list;
    for (size_t i = 0; i < result.problems.size() && i < 10; ++i) {
      list += "\n  " + result.problems[i];
    }
    env.fail(std::to_string(result.problems.size()) + " timing faults, worst header lateness " +
             std::to_string(result.worst) + " clocks, first " + result.problems.front() + list);
  }
}

// -----------------------------------------------------------------------------
// Gaps between the header beats
// -----------------------------------------------------------------------------
// Clocks of dec_in_tvalid low ahead of chosen beats of the queued frames, kept
// in the order the frames were sent. Entry b of a frame's list is the gap
// ahead of its beat b, and entry 0 the gap after the frame ahead. The gaps
// seen at the ports are counted between header beats 0 and 1 and between
// header beat 1 and the first data beat.
struct BeatGaps {
  std::deque<std::vector<int>> plan;
  int      hold = 0;
  int      beat = 0;
  bool     header = false;
  uint64_t last_cycle = 0;
  uint64_t header_starts = 0;
  std::map<int, int> between_header;
  std::map<int, int> before_data;

  // Beat-1 clocks of header frames in the last 13 clocks, the time a locator
  // unit stays busy after its load (Architecture 9.1). Counted only while
  // ENABLE stays 1.
  bool     count_loads = false;
  std::deque<uint64_t> loads;
  size_t   most_loads = 0;
  uint64_t most_loads_cycle = 0;

  static int at(const std::vector<int>& gaps, int index) {
    return index < int(gaps.size()) ? gaps[size_t(index)] : 0;
  }

  void push(const std::vector<int>& gaps) {
    if (plan.empty() && beat == 0) hold = at(gaps, 0);
    plan.push_back(gaps);
  }

  void clear() {
    plan.clear();
    hold = 0;
    beat = 0;
    loads.clear();
  }

  void drive(PinsIn& in) {
    if (hold > 0 && in.dec_in_tvalid) {
      --hold;
      in.dec_in_tvalid = false;
      in.dec_in_tlast = false;
    }
  }

  void sample(Env& env, const PinsOut& out) {
    if (!env.active()) return;
    const PinsIn& in = env.pins_in();
    if (!in.dec_in_tvalid || !out.dec_in_tready) return;
    if (plan.empty()) env.fail("a beat went in with no frame in the gap plan");
    if (beat == 0) {
      header = (in.dec_in_tuser & TK_IRS_DEC_IN_HEADER_MASK) != 0;
      if (header) ++header_starts;
    } else if (header && beat <= 2) {
      const int gap = int(env.cycles - last_cycle - 1);
      ++(beat == 1 ? between_header : before_data)[gap];
    }
    if (header && beat == 1 && count_loads) {
      loads.push_back(env.cycles);
      while (loads.front() + 13 <= env.cycles) loads.pop_front();
      if (loads.size() > most_loads) {
        most_loads = loads.size();
        most_loads_cycle = env.cycles;
      }
    }
    last_cycle = env.cycles;
    if (in.dec_in_tlast) {
      plan.pop_front();
      beat = 0;
      hold = plan.empty() ? 0 : at(plan.front(), 0);
    } else {
      ++beat;
      hold = at(plan.front(), beat);
    }
  }
};

std::string gap_counts(const std::map<int, int>& counts) {
  std::string text;
  for (const auto& item : counts) {
    text += (text.empty() ? "" : ", ") + std::to_string(item.first) + ":" +
            std::to_string(item.second);
  }
  return text;
}

enum class HdrKind { kGood, kCorrectable, kUncorrectable, kSpare, kKinds };

const char* kind_name(HdrKind kind) {
  switch (kind) {
    case HdrKind::kGood: return "good";
    case HdrKind::kCorrectable: return "correctable";
    case HdrKind::kUncorrectable: return "uncorrectable";
    default: return "spare-bit";
  }
}

// Header frames with dec_in_tvalid low for 0, 1, 2, 3 or 7 clocks between
// header beats 0 and 1 and between beat 1 and the data, in every pair, back to
// back with committed frames. Then header frames that end on beat 0 or beat 1
// right behind a header frame still in its decode, each followed at once by
// header or committed frames, and runs of up to five frames that end on beat
// 0. Then the shortest header frames at full rate, alone and behind a two-beat
// header frame whose beat 1 comes late enough that four headers are in their
// locator window at once. Then committed frames between header frames,
// HDR_CFG.ENABLE turned on and off while header frames go in, and every frame
// shape in random order with HDR_CFG and HDR_TRIAL written as they go in.
// Last, reset between header beats 0 and 1 with a header frame still in its
// decode, and header frames straight after it. The scoreboard checks every
// frame against the model.
void test_hdr_beat_gaps(Env& env, const CornerOptions& options) {
  const int gap_set[] = {0, 1, 2, 3, 7};
  const tkm::Profile two_beats = make_profile(1, 32, {20}, -1, 0);
  const tkm::Profile thirteen_beats = make_profile(2, 100, {84, 80}, -1, 1);
  const tkm::HdrCfg on = hdr_cfg(63, 0, 1);
  const tkm::HdrCfg off = hdr_cfg(63, 0, 1, 0);
  const int rounds = options.count > 0 ? options.count : 2;

  BeatGaps gaps;
  env.drive_hook = [&](PinsIn& in) { gaps.drive(in); };
  env.sample_hook = [&](const PinsOut& out) { gaps.sample(env, out); };

  std::map<std::string, int> sent;
  std::map<int, int> outcomes;
  int done = 0;
  env.on_frame_done = [&](const Pending& pending) {
    ++done;
    ++outcomes[tkm::unpack_status(pending.status).outcome];
  };

  auto setup = [&] {
    set_hdr_cfg(env, on);
    commit_ok(env, 3, two_beats);
    commit_ok(env, 5, thirteen_beats);
  };
  auto send = [&](Frame frame, const std::vector<int>& plan, const std::string& where) {
    frame.name = where + ": " + frame.name;
    gaps.push(plan);
    env.send(frame);
  };
  auto minimal = [&] {
    return make_profile(1, 32, {uniform(env.rng, 16, 31)}, -1, 0);
  };
  auto small_code = [&] {
    return random_code(env.rng, uniform(env.rng, 1, 3), uniform(env.rng, 32, 80));
  };
  auto header_of = [&](const tkm::Profile& code, HdrKind kind, int past_cap = 0) {
    Frame frame = clean_frame(env.rng, uniform(env.rng, 0, 15), code);
    const int t = uniform(env.rng, 0, tkm::applied_cap(63, code) + past_cap);
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows(code.rows), false);
    if (past_cap > 0 && chance(env.rng, 0.3)) {
      add_row_erasures(env.rng, frame, 0, uniform(env.rng, 1, 3), 0.5);
    }
    tkm::HeaderInfo info = tkm::header_info(code);
    int errors = 0;
    if (kind == HdrKind::kCorrectable) errors = uniform(env.rng, 1, tkm::kHdrT);
    if (kind == HdrKind::kUncorrectable) errors = uniform(env.rng, tkm::kHdrT + 1, tkm::kHdrLength);
    if (kind == HdrKind::kSpare) {
      std::array<int, 8> fields{};
      for (int r = 0; r < code.rows; ++r) fields[size_t(r)] = code.length - code.dim[r] - 1;
      info = tkm::header_info(code.rows, code.length, fields, 0x08, 0);
      errors = uniform(env.rng, 0, tkm::kHdrT);
    }
    frame.header = true;
    frame.hdr_errors = errors;
    frame.hdr_rx = header_with_errors(env.rng, info, errors, nullptr);
    build_beats(env.rng, frame);
    frame.name = std::string(kind_name(kind)) + " header " + code_text(code) + " t " +
                 std::to_string(t) + ", " + std::to_string(errors) + " header errors";
    ++sent[std::string(kind_name(kind)) + " headers"];
    return frame;
  };
  auto committed_of = [&](int id) {
    const tkm::Profile& prof = id == 3 ? two_beats : thirteen_beats;
    ++sent["committed frames"];
    return committed_frame(env.rng, id, prof, uniform(env.rng, 0, prof.cap));
  };
  auto cut_of = [&](const tkm::Profile& code, HdrKind kind, int keep) {
    Frame frame = header_of(code, kind);
    cut_frame(env.rng, frame, keep);
    ++sent[keep == 1 ? "headers ending on beat 0" : "headers ending on beat 1"];
    return frame;
  };
  auto any_kind = [&] { return HdrKind(uniform(env.rng, 0, int(HdrKind::kKinds) - 1)); };
  auto decodable_kind = [&] {
    return chance(env.rng, 0.5) ? HdrKind::kGood : HdrKind::kCorrectable;
  };
  auto some_gap = [&] { return gap_set[uniform(env.rng, 0, 4)]; };
  auto finish = [&](const std::string& section) {
    env.drain();
    env.check_stats();
    std::printf("hdr_beat_gaps: %s done, %d records so far\n", section.c_str(), done);
  };
  setup();

  // Every pair of gaps, header frames of every kind around a committed frame
  int kind_turn = 0;
  for (int round = 0; round < rounds; ++round) {
    for (int between : gap_set) {
      for (int before : gap_set) {
        const std::string where = "gaps " + std::to_string(between) + "/" + std::to_string(before);
        const std::vector<int> plan = {0, between, before};
        send(header_of(minimal(), HdrKind(kind_turn++ % 4)), plan, where);
        send(header_of(small_code(), HdrKind(kind_turn++ % 4)), plan, where);
        send(committed_of(3), {0, between}, where);
        send(header_of(minimal(), HdrKind(kind_turn++ % 4)), plan, where);
      }
    }
  }
  finish("gap pairs");

  // Header frames ending on beat 0 or beat 1 behind one in its decode, each
  // followed at once by another frame, then by two more frames
  const char* followers[] = {"good shortest header", "header of a random code",
                             "committed frame of 2 beats", "committed frame of 13 beats",
                             "uncorrectable shortest header", "a second cut header"};
  int cut_sequences = 0;
  for (int round = 0; round < rounds; ++round) {
    for (int keep = 1; keep <= 2; ++keep) {
      for (int between : gap_set) {
        if (keep == 1 && between > 0) continue;
        for (int follower = 0; follower < 6; ++follower) {
          const std::string where = "ends on beat " + std::to_string(keep - 1) + ", gap " +
                                    std::to_string(between) + ", then " + followers[follower];
          const tkm::Profile code = chance(env.rng, 0.5) ? minimal() : small_code();
          send(header_of(minimal(), decodable_kind()), {}, where + ", ahead");
          send(cut_of(code, HdrKind(cut_sequences % 4), keep), {0, between}, where);
          const std::string next = where + ", next";
          switch (follower) {
            case 0: send(header_of(minimal(), HdrKind::kGood), {}, next); break;
            case 1: send(header_of(small_code(), HdrKind::kCorrectable), {}, next); break;
            case 2: send(committed_of(3), {}, next); break;
            case 3: send(committed_of(5), {}, next); break;
            case 4: send(header_of(minimal(), HdrKind::kUncorrectable), {}, next); break;
            default: send(cut_of(minimal(), any_kind(), keep), {0, between}, next); break;
          }
          send(header_of(minimal(), decodable_kind()), {}, where + ", after");
          send(committed_of(3), {}, where + ", after");
          ++cut_sequences;
        }
      }
      finish("headers ending on beat " + std::to_string(keep - 1) + ", round " +
             std::to_string(round));
    }
  }

  // Runs of one to five header frames that end on beat 0, each first beat
  // three clocks after the one ahead, behind a header whose beat 1 comes
  // late, then header frames at full rate
  const char* leads[] = {"two-beat header, gap 3", "two-beat header, gap 7",
                         "shortest header, gap 1", "shortest header, no gap"};
  int runs_of_cuts = 0;
  for (int round = 0; round < rounds; ++round) {
    for (int count = 1; count <= 5; ++count) {
      for (int lead = 0; lead < 4; ++lead) {
        const std::string where = std::to_string(count) + " headers ending on beat 0 behind a " +
                                  leads[lead];
        if (lead < 2) {
          send(cut_of(minimal(), decodable_kind(), 2), {0, lead == 0 ? 3 : 7}, where + ", lead");
        } else {
          send(header_of(minimal(), decodable_kind()), {0, lead == 2 ? 1 : 0}, where + ", lead");
        }
        for (int i = 0; i < count; ++i) send(cut_of(minimal(), any_kind(), 1), {}, where);
        for (int i = 0; i < 4; ++i) send(header_of(minimal(), any_kind()), {}, where + ", next");
        send(committed_of(3), {}, where + ", next");
        ++runs_of_cuts;
      }
      finish(std::to_string(count) + " headers ending on beat 0 in a row, round " +
             std::to_string(round));
    }
  }

  // The shortest header frames at full rate, then behind a two-beat header
  // frame whose beat 1 comes 3 or 7 clocks late
  gaps.count_loads = true;
  for (int run = 0; run < 3; ++run) {
    for (int i = 0; i < 48; ++i) send(header_of(minimal(), any_kind()), {}, "full rate");
    finish("full rate run " + std::to_string(run));
  }
  for (int i = 0; i < 8 * rounds; ++i) {
    send(cut_of(minimal(), any_kind(), 2), {0, i % 2 ? 7 : 3}, "four in the window");
    for (int j = 0; j < 3; ++j) send(header_of(minimal(), any_kind()), {}, "four in the window");
    env.drain();
  }
  finish("four headers in the locator window");
  gaps.count_loads = false;

  // Committed frames between header frames
  for (int i = 0; i < 30 * rounds; ++i) {
    const bool shortest = chance(env.rng, 0.7);
    send(header_of(shortest ? minimal() : small_code(), any_kind()),
         {0, some_gap(), some_gap()}, "between committed frames");
    send(committed_of(chance(env.rng, 0.7) ? 3 : 5), {0, some_gap()}, "between header frames");
  }
  finish("committed frames between header frames");

  // ENABLE turned off and on while header frames go in, some cut, with
  // committed frames among them
  uint64_t frames_before = gaps.header_starts;
  for (int i = 0; i < 60 * rounds; ++i) {
    const int pick = uniform(env.rng, 0, 9);
    if (pick < 5) {
      send(header_of(minimal(), any_kind()), {0, some_gap(), some_gap()}, "ENABLE toggled");
    } else if (pick < 7) {
      send(cut_of(minimal(), any_kind(), pick - 4), {0, some_gap()}, "ENABLE toggled");
    } else if (pick < 8) {
      send(header_of(small_code(), any_kind()), {0, some_gap(), some_gap()}, "ENABLE toggled");
    } else {
      send(committed_of(3), {0, some_gap()}, "ENABLE toggled");
    }
  }
  int toggles = 0;
  bool enabled = true;
  while (env.queued() > 0) {
    enabled = !enabled;
    env.apb_queue(true, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(enabled ? on : off));
    env.wait_for([&env] { return env.apb_idle(); }, 1000, "HDR_CFG write");
    env.run(uint64_t(uniform(env.rng, 2, 24)));
    ++toggles;
  }
  env.drain();
  set_hdr_cfg(env, on);
  finish("ENABLE toggled " + std::to_string(toggles) + " times over " +
         std::to_string(gaps.header_starts - frames_before) + " header frames");

  // Every frame shape in random order, with errors past the cap, random
  // gaps, and HDR_CFG and HDR_TRIAL written while the frames go in
  const tkm::TrialCfg trial_words[] = {tkm::TrialCfg{}, make_trials({{2, 4}, {4, 3}}),
                                       make_trials({{1, 2}, {2, 2}, {3, 1}})};
  const tkm::Profile unknown = make_profile(1, 32, {24}, -1, 0);
  for (int i = 0; i < 150 * rounds; ++i) {
    const int pick = uniform(env.rng, 0, 11);
    const tkm::Profile code = chance(env.rng, 0.6) ? minimal() : small_code();
    const int ahead = chance(env.rng, 0.8) ? 0 : some_gap();
    const std::vector<int> plan = {ahead, some_gap(), some_gap(), some_gap()};
    Frame frame;
    if (pick < 5) {
      frame = header_of(code, any_kind(), 2);
    } else if (pick < 7) {
      frame = cut_of(code, any_kind(), pick - 4);
    } else if (pick == 7) {
      frame = header_of(code, decodable_kind(), 2);
      const int beats = int(frame.beats.size());
      if (beats > 3) cut_frame(env.rng, frame, uniform(env.rng, 3, beats - 1));
    } else if (pick == 8) {
      frame = header_of(code, decodable_kind(), 2);
      cut_frame(env.rng, frame, -uniform(env.rng, 1, 3));
    } else if (pick < 11) {
      frame = committed_of(pick == 9 ? 3 : 5);
    } else {
      frame = committed_frame(env.rng, 9, unknown, 0);
      ++sent["uncommitted frames"];
    }
    send(frame, plan, "mixed");
  }
  int cfg_writes = 0;
  while (env.queued() > 0) {
    const int erasure_en = env.erasure_built ? uniform(env.rng, 0, 1) : 0;
    const tkm::HdrCfg cfg = hdr_cfg(uniform(env.rng, 0, 12), erasure_en, uniform(env.rng, 0, 2),
                                    chance(env.rng, 0.85) ? 1 : 0);
    env.apb_queue(true, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(cfg));
    if (env.erasure_built && chance(env.rng, 0.3)) {
      const tkm::TrialCfg& word = trial_words[uniform(env.rng, 0, 2)];
      env.apb_queue(true, TK_IRS_HDR_TRIAL0, trial_word(word, 0));
      env.apb_queue(true, TK_IRS_HDR_TRIAL1, trial_word(word, 1));
    }
    env.wait_for([&env] { return env.apb_idle(); }, 1000, "HDR_CFG write");
    env.run(uint64_t(uniform(env.rng, 2, 30)));
    ++cfg_writes;
  }
  env.drain();
  set_hdr_cfg(env, on);
  env.write_hdr_trial(tkm::TrialCfg{});
  finish("mixed frames with " + std::to_string(cfg_writes) + " HDR_CFG writes");

  // Reset between header beats 0 and 1, the header frame ahead still in its
  // decode, and header frames in the first clocks after it
  int resets = 0;
  for (int between : {1, 2, 3, 7}) {
    for (int wait = 0; wait <= between; ++wait) {
      const std::string where = "reset " + std::to_string(wait) +
                                " clocks after beat 0 of a gap of " + std::to_string(between);
      const uint64_t starts = gaps.header_starts;
      send(header_of(minimal(), decodable_kind()), {}, where + ", ahead");
      const tkm::Profile code = chance(env.rng, 0.5) ? minimal() : small_code();
      send(header_of(code, decodable_kind()), {0, between}, where);
      env.wait_for([&] { return gaps.header_starts == starts + 2; }, 10000, "header beat 0");
      env.run(uint64_t(wait));
      require(env, gaps.beat == 1, where + ": header beat 1 went in before the reset");
      env.assert_reset();
      gaps.clear();
      env.run(uint64_t(uniform(env.rng, 1, 3)));

      // Frames offered from the first clock out of reset, or held until the
      // HDR_CFG write has landed so that the first beat taken is a decoded
      // header's beat 0
      const bool cfg_first = resets % 2 == 1;
      auto after = [&] {
        for (int i = 0; i < 3; ++i) send(header_of(minimal(), any_kind()), {}, where + ", after");
        send(cut_of(minimal(), decodable_kind(), 2), {0, some_gap()}, where + ", after");
        send(header_of(small_code(), any_kind()), {0, some_gap(), some_gap()}, where + ", after");
        send(header_of(minimal(), HdrKind::kCorrectable), {}, where + ", after");
      };
      env.apb_queue(true, TK_IRS_HDR_CFG, tkm::hdr_cfg_word(on));
      if (!cfg_first) after();
      env.release_reset();
      if (cfg_first) {
        env.wait_for([&env] { return env.apb_idle(); }, 100, "the HDR_CFG write after reset");
        after();
      }
      env.drain();
      env.check_stats();
      commit_ok(env, 3, two_beats);
      commit_ok(env, 5, thirteen_beats);
      send(header_of(minimal(), decodable_kind()), {0, between}, where + ", later");
      send(committed_of(3), {}, where + ", later");
      env.drain();
      env.check_stats();
      ++resets;
    }
  }
  std::printf("hdr_beat_gaps: %d resets between header beats 0 and 1\n", resets);

  env.drive_hook = nullptr;
  env.sample_hook = nullptr;
  env.on_frame_done = nullptr;
  for (const auto& item : sent) {
    std::printf("hdr_beat_gaps: %s sent: %d\n", item.first.c_str(), item.second);
  }
  std::printf("hdr_beat_gaps: %d cut-header sequences, %d records, outcomes", cut_sequences, done);
  for (const auto& item : outcomes) std::printf(" %d:%d", item.first, item.second);
  std::printf("\nhdr_beat_gaps: gaps between header beats 0 and 1 (clocks:frames) %s\n",
              gap_counts(gaps.between_header).c_str());
  std::printf("hdr_beat_gaps: gaps between header beat 1 and the data %s\n",
              gap_counts(gaps.before_data).c_str());
  std::printf("hdr_beat_gaps: at most %zu headers in the locator window, first at cycle %llu\n",
              gaps.most_loads, (unsigned long long)gaps.most_loads_cycle);
  for (int gap : gap_set) {
    require(env, gaps.between_header.count(gap) && gaps.before_data.count(gap),
            "no header frame with a gap of " + std::to_string(gap) + " at both places");
  }
  require(env, gaps.most_loads >= 4, "never four headers in the locator window");
}

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
const std::map<std::string, CornerTestFn>& corner_registry() {
  static const std::map<std::string, CornerTestFn> tests = {
      {"hdr_cfg_mid", test_hdr_cfg_mid},
      {"hdr_priority", test_hdr_priority},
      {"hdr_header_flags", test_hdr_header_flags},
      {"hdr_egress_gapless", test_hdr_egress_gapless},
      {"hdr_ingress_b2b", test_hdr_ingress_b2b},
      {"hdr_ring_full", test_hdr_ring_full},
      {"hdr_reset_wait", test_hdr_reset_wait},
      {"hdr_irq", test_hdr_irq},
      {"hdr_enc_corner", test_hdr_enc_corner},
      {"enc_hdr_wait", test_enc_hdr_wait},
      {"hdr_beat_gaps", test_hdr_beat_gaps},
  };
  return tests;
}

}  // namespace

bool header_corner_test_known(const std::string& test) {
  return corner_registry().count(test) != 0;
}

int run_header_corner_test(int argc, char** argv) {
  CornerOptions options;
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
  const std::string name = options.name.empty() ? options.test : options.name;
  const auto found = corner_registry().find(options.test);
  if (found == corner_registry().end()) {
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
