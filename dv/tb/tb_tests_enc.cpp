// =============================================================================
// tb_tests_enc.cpp : encoder, register and build option tests
// =============================================================================
#include "tb_tests_enc.h"

#include <algorithm>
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
// Options
// -----------------------------------------------------------------------------
struct EncOptions {
  std::string test;
  std::string name;
  std::string build = "enc1_era1";
  uint64_t    seed = 1;
  int         count = 0;

  bool encoder_expected() const { return build.find("enc1") != std::string::npos; }
  bool erasure_expected() const { return build.find("era1") != std::string::npos; }
};

using EncTestFn = std::function<void(Env&, const EncOptions&)>;

constexpr int kLanes = 16;

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string lanes_text(const Lanes& lanes) {
  std::string text;
  char byte[4];
  for (int k = kLanes - 1; k >= 0; --k) {
    std::snprintf(byte, sizeof byte, "%02x", lanes[k]);
    text += byte;
  }
  return text;
}

void require(Env& env, bool condition, const std::string& what) {
  if (!condition) env.fail(what);
}

// -----------------------------------------------------------------------------
// Register access
// -----------------------------------------------------------------------------
// Every access is checked for a wait state, COMMIT included
uint32_t reg_read(Env& env, uint32_t addr) {
  const uint32_t value = env.read(addr);
  if (env.last_waits() != 0) {
    env.fail("read of " + hex32(addr) + " took " + std::to_string(env.last_waits()) +
             " wait states");
  }
  return value;
}

void reg_write(Env& env, uint32_t addr, uint32_t data) {
  env.write(addr, data);
  if (env.last_waits() != 0) {
    env.fail("write of " + hex32(addr) + " took " + std::to_string(env.last_waits()) +
             " wait states");
  }
}

void expect_reg(Env& env, uint32_t addr, uint32_t want, const std::string& name) {
  const uint32_t seen = reg_read(env, addr);
  if (seen != want) env.fail(name + " reads " + hex32(seen) + ", expected " + hex32(want));
}

void commit_ok(Env& env, int id, const tkm::Profile& prof) {
  const int reason = env.commit(id, prof);
  if (reason != 0) {
    env.fail("commit of profile " + std::to_string(id) + " refused, reason " +
             std::to_string(reason));
  }
}

void stage(Env& env, const tkm::Profile& prof) {
  reg_write(env, TK_IRS_STAGE_CFG, cfg_word(prof));
  reg_write(env, TK_IRS_STAGE_DIM0, dim_word(prof, 0));
  reg_write(env, TK_IRS_STAGE_DIM1, dim_word(prof, 1));
}

uint32_t wait_commit(Env& env, const std::string& what) {
  uint32_t status = TK_IRS_STATUS_COMMIT_BUSY_MASK;
  for (int poll = 0; status & TK_IRS_STATUS_COMMIT_BUSY_MASK; ++poll) {
    if (poll > 2000) env.fail("COMMIT_BUSY stuck after " + what);
    status = reg_read(env, TK_IRS_STATUS);
  }
  return status;
}

// Stages and commits without the harness model, returns the refusal reason
int commit_raw(Env& env, int id, const tkm::Profile& prof) {
  stage(env, prof);
  reg_write(env, TK_IRS_COMMIT, uint32_t(id));
  const uint32_t status = wait_commit(env, "commit of profile " + std::to_string(id));
  if (!(status & TK_IRS_STATUS_REFUSED_MASK)) return 0;
  return int((status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT);
}

struct Entry {
  uint32_t cfg = 0;
  uint32_t dim0 = 0;
  uint32_t dim1 = 0;
  bool operator==(const Entry& other) const {
    return cfg == other.cfg && dim0 == other.dim0 && dim1 == other.dim1;
  }
};

Entry read_entry(Env& env, int id) {
  Entry entry;
  entry.cfg = reg_read(env, TK_IRS_PROF_CFG(id));
  entry.dim0 = reg_read(env, TK_IRS_PROF_DIM0(id));
  entry.dim1 = reg_read(env, TK_IRS_PROF_DIM1(id));
  return entry;
}

Entry entry_of(const Env& env, const tkm::Profile& prof) {
  tkm::Profile shown = prof;
  if (!env.erasure_built) shown.erasure_en = 0;
  return Entry{cfg_word(shown) | TK_IRS_CFG_VALID_MASK, dim_word(shown, 0), dim_word(shown, 1)};
}

std::string entry_text(const Entry& entry) {
  return hex32(entry.cfg) + " " + hex32(entry.dim0) + " " + hex32(entry.dim1);
}

void irq_check(Env& env, const std::string& when) {
  env.run(2);
  const uint32_t status = reg_read(env, TK_IRS_IRQ_STATUS);
  const uint32_t enable = reg_read(env, TK_IRS_IRQ_ENABLE);
  env.run(2);
  const bool want = (status & enable & TK_IRS_IRQ_ALL_MASK) != 0;
  if (env.pins_out().irq != want) {
    env.fail("irq_o " + std::to_string(env.pins_out().irq) + " with IRQ_STATUS " + hex32(status) +
             " and IRQ_ENABLE " + hex32(enable) + ", " + when);
  }
}

// -----------------------------------------------------------------------------
// Encoder frames
// -----------------------------------------------------------------------------
struct EncFrame {
  int                  profile = 0;
  tkm::Profile         prof;
  Rows                 info;
  std::vector<EncBeat> in;
  std::vector<EncBeat> out;
  std::string          what;
};

std::vector<uint8_t> egress_stream(const tkm::Profile& prof, const Rows& info) {
  std::vector<uint8_t> stream;
  for (int c = prof.length - 1; c >= 0; --c) {
    for (int r = 0; r < prof.rows; ++r) {
      const int index = prof.length - 1 - c;
      if (index < prof.dim[r]) stream.push_back(info[r][index]);
    }
  }
  return stream;
}

// Rows from a stream in egress order, missing symbols are 0
Rows info_rows(const tkm::Profile& prof, const std::vector<uint8_t>& stream) {
  Rows info(prof.rows);
  size_t next = 0;
  for (int c = prof.length - 1; c >= 0; --c) {
    for (int r = 0; r < prof.rows; ++r) {
      if (prof.length - 1 - c >= prof.dim[r]) continue;
      info[r].push_back(next < stream.size() ? stream[next] : 0);
      ++next;
    }
  }
  return info;
}

void set_output(EncFrame& frame, const Rows& info) {
  Rows words(frame.prof.rows);
  for (int r = 0; r < frame.prof.rows; ++r) {
    words[r] = tkm::encode(info[r], frame.prof.length, frame.prof.dim[r]);
  }
  frame.out.clear();
  for (const tkm::InBeat& beat : tkm::to_beats(words, frame.profile)) {
    frame.out.push_back(
        EncBeat{beat.data, uint32_t(frame.profile) << TK_IRS_DEC_IN_PROFILE_SHIFT, beat.last});
  }
}

// Later beats carry a random profile field because only the first is sampled
EncFrame enc_frame(Rng& rng, int id, const tkm::Profile& prof, bool random_pad) {
  EncFrame frame;
  frame.profile = id;
  frame.prof = prof;
  frame.info.resize(prof.rows);
  for (int r = 0; r < prof.rows; ++r) {
    frame.info[r].resize(prof.dim[r]);
    for (auto& symbol : frame.info[r]) symbol = uint8_t(uniform(rng, 0, 255));
  }
  const std::vector<uint8_t> stream = egress_stream(prof, frame.info);
  const size_t beats = (stream.size() + kLanes - 1) / kLanes;
  for (size_t b = 0; b < beats; ++b) {
    EncBeat beat;
    for (int k = 0; k < kLanes; ++k) {
      const size_t s = b * kLanes + size_t(k);
      beat.data[k] = s < stream.size() ? stream[s] : random_pad ? uint8_t(uniform(rng, 0, 255)) : 0;
    }
    beat.user = b == 0 ? uint32_t(id) : uint32_t(uniform(rng, 0, 15));
    beat.last = b + 1 == beats;
    frame.in.push_back(beat);
  }
  set_output(frame, frame.info);
  frame.what = "profile " + std::to_string(id) + " l " + std::to_string(prof.rows) + " N " +
               std::to_string(prof.length);
  return frame;
}

// HEADER on the first input beat, two header beats ahead of the output
void enc_add_header(EncFrame& frame) {
  frame.in.front().user |= TK_IRS_ENC_IN_HEADER_MASK;
  tkm::Profile bare = frame.prof;
  for (int r = bare.rows; r < tkm::kMaxRows; ++r) bare.dim[r] = 0;
  const tkm::HeaderWord word = tkm::header_encode(tkm::header_info(bare));
  std::vector<EncBeat> head(tkm::kHdrBeats);
  for (int s = 0; s < tkm::kHdrLength; ++s) head[size_t(s / kLanes)].data[s % kLanes] = word[s];
  for (EncBeat& beat : head) beat.user = uint32_t(frame.profile) << TK_IRS_ENC_OUT_PROFILE_SHIFT;
  head[0].user |= TK_IRS_ENC_OUT_HEADER_MASK;
  frame.out.insert(frame.out.begin(), head.begin(), head.end());
  frame.what += " with header";
}

// tlast after keep beats, the rest of the information is 0
void enc_make_short(EncFrame& frame, int keep) {
  frame.in.resize(size_t(keep));
  frame.in.back().last = true;
  std::vector<uint8_t> stream;
  for (const EncBeat& beat : frame.in) stream.insert(stream.end(), beat.data.begin(), beat.data.end());
  stream.resize(std::min(stream.size(), size_t(info_symbols(frame.prof))));
  frame.info = info_rows(frame.prof, stream);
  set_output(frame, frame.info);
  frame.what += " short " + std::to_string(keep);
}

void enc_make_long(Rng& rng, EncFrame& frame, int extra) {
  frame.in.back().last = false;
  for (int i = 0; i < extra; ++i) {
    EncBeat beat;
    for (auto& lane : beat.data) lane = uint8_t(uniform(rng, 0, 255));
    beat.user = uint32_t(uniform(rng, 0, 15));
    frame.in.push_back(beat);
  }
  frame.in.back().last = true;
  frame.what += " long " + std::to_string(extra);
}

// -----------------------------------------------------------------------------
// Encoder scoreboard
// -----------------------------------------------------------------------------
class EncBoard {
 public:
  uint64_t frames_done = 0;
  std::deque<std::vector<EncBeat>> completed;
  bool keep_completed = false;

  // Optional second opinion: the model's encoder with the same commits
  tkm::Model* model = nullptr;

  void expect(Env& env, const EncFrame& frame, bool output) {
    if (model) {
      std::vector<tkm::InBeat> beats;
      for (const EncBeat& beat : frame.in) {
        tkm::InBeat copy;
        copy.data = beat.data;
        copy.profile = uint8_t(beat.user & TK_IRS_ENC_IN_PROFILE_MASK);
        copy.header = (beat.user & TK_IRS_ENC_IN_HEADER_MASK) != 0;
        copy.last = beat.last;
        beats.push_back(copy);
      }
      const tkm::EncOut reference = model->encode_frame(beats);
      bool same = reference.output == output;
      if (same && output) {
        same = reference.beats.size() == frame.out.size();
        for (size_t b = 0; same && b < frame.out.size(); ++b) {
          same = reference.beats[b].data == frame.out[b].data &&
                 reference.beats[b].last == frame.out[b].last && reference.beats[b].flags == 0 &&
                 reference.beats[b].header ==
                     ((frame.out[b].user & TK_IRS_ENC_OUT_HEADER_MASK) != 0);
        }
      }
      if (!same) env.fail("the model encoder disagrees with the expected frame, " + frame.what);
    }
    if (output) frames_.push_back(frame);
  }
  bool empty() const { return frames_.empty(); }
  size_t open() const { return frames_.size(); }

  void reset(Env& env) {
    frames_.clear();
    beats_.clear();
    env.enc_out.clear();
  }

  void poll(Env& env) {
    for (const EncBeat& beat : env.enc_out) take(env, beat);
    env.enc_out.clear();
  }

 private:
  std::deque<EncFrame>  frames_;
  std::vector<EncBeat>  beats_;

  void take(Env& env, const EncBeat& beat) {
    if (frames_.empty()) {
      env.fail("encoder beat with no frame expected: " + lanes_text(beat.data) + " user " +
               hex32(beat.user));
    }
    const EncFrame& frame = frames_.front();
    const size_t index = beats_.size();
    const EncBeat& want = frame.out[index];
    if (beat.data != want.data || beat.user != want.user || beat.last != want.last) {
      env.fail("encoder output mismatch, " + frame.what + ", beat " + std::to_string(index) +
               " of " + std::to_string(frame.out.size()) + "\n  expected " +
               lanes_text(want.data) + " user " + hex32(want.user) + " last " +
               std::to_string(want.last) + "\n  seen     " + lanes_text(beat.data) + " user " +
               hex32(beat.user) + " last " + std::to_string(beat.last));
    }
    beats_.push_back(beat);
    if (!beat.last) return;

    // Every row a codeword of its own code, independent of the model
    // encoder, and a header a codeword of the header code
    const bool header = (frame.out.front().user & TK_IRS_ENC_OUT_HEADER_MASK) != 0;
    const size_t skip = header ? size_t(tkm::kHdrBeats) : 0;
    if (header) {
      tkm::HeaderWord word{};
      for (int s = 0; s < tkm::kHdrLength; ++s) word[s] = beats_[size_t(s / kLanes)].data[s % kLanes];
      const tkm::HeaderResult decoded = tkm::header_decode(word, tkm::HdrCfg{1, 63, 0, 0});
      if (decoded.fixed != 0 || decoded.cause != tkm::kCauseNone) {
        env.fail("encoder header is not a valid header codeword, " + frame.what);
      }
    }
    std::vector<tkm::InBeat> in;
    for (size_t b = skip; b < beats_.size(); ++b) {
      tkm::InBeat copy;
      copy.data = beats_[b].data;
      in.push_back(copy);
    }
    Rows rows;
    tkm::from_beats(in, frame.prof.rows, frame.prof.length, &rows, nullptr);
    for (int r = 0; r < frame.prof.rows; ++r) {
      for (uint8_t syndrome : tkm::syndromes(rows[r], frame.prof.dim[r])) {
        if (syndrome != 0) {
          env.fail("encoder row " + std::to_string(r) + " is not a codeword, " + frame.what);
        }
      }
    }
    if (keep_completed) completed.push_back(beats_);
    beats_.clear();
    frames_.pop_front();
    ++frames_done;
  }
};

// -----------------------------------------------------------------------------
// Stream shaping around the harness drivers
// -----------------------------------------------------------------------------
// Gaps on the encoder ingress, and a gate that keeps new frames from starting
// at either ingress while a commit runs. A beat once offered is never
// withdrawn, so the gate waits for the offered first beat to be taken.
struct Traffic {
  double enc_gap = 0.0;
  int    enc_gap_max = 1;
  bool   hold_starts = false;

  bool enc_offered = false;
  int  enc_gap_left = 0;
  bool enc_next_first = true;
  bool dec_offered = false;
  bool dec_next_first = true;

  uint64_t out_beats = 0;
  uint64_t out_first = 0;
  uint64_t out_last = 0;
  std::vector<std::pair<uint64_t, uint64_t>> out_gaps;  // beat index, empty cycles before it

  std::function<void(const PinsOut&)> extra;

  bool start_pending() const {
    return (enc_offered && enc_next_first) || (dec_offered && dec_next_first);
  }

  void restart() {
    enc_offered = false;
    enc_gap_left = 0;
    enc_next_first = true;
    dec_offered = false;
    dec_next_first = true;
    hold_starts = false;
  }

  void attach(Env& env, EncBoard& board) {
    env.drive_hook = [this](PinsIn& in) {
      if (in.enc_in_tvalid && !enc_offered) {
        if ((hold_starts && enc_next_first) || enc_gap_left > 0) {
          if (enc_gap_left > 0) --enc_gap_left;
          in.enc_in_tvalid = false;
          in.enc_in_tlast = false;
        } else {
          enc_offered = true;
        }
      }
      if (in.dec_in_tvalid && !dec_offered) {
        if (hold_starts && dec_next_first) {
          in.dec_in_tvalid = false;
          in.dec_in_tlast = false;
        } else {
          dec_offered = true;
        }
      }
    };
    env.sample_hook = [this, &env, &board](const PinsOut& out) {
      const PinsIn& in = env.pins_in();
      if (!env.active()) return;
      if (in.enc_in_tvalid && out.enc_in_tready) {
        enc_offered = false;
        enc_next_first = in.enc_in_tlast;
        if (enc_gap > 0.0 && chance(env.rng, enc_gap)) {
          enc_gap_left = uniform(env.rng, 1, std::max(1, enc_gap_max));
        }
      }
      if (in.dec_in_tvalid && out.dec_in_tready) {
        dec_offered = false;
        dec_next_first = in.dec_in_tlast;
      }
      if (out.enc_out_tvalid && in.enc_out_tready) {
        if (out_beats == 0) {
          out_first = env.cycles;
          out_gaps.clear();
        } else if (env.cycles > out_last + 1) {
          out_gaps.emplace_back(out_beats, env.cycles - out_last - 1);
        }
        out_last = env.cycles;
        ++out_beats;
      }
      board.poll(env);
      if (extra) extra(out);
    };
  }

  void detach(Env& env) {
    env.drive_hook = nullptr;
    env.sample_hook = nullptr;
  }

  // Closes the gate once no first beat is on offer
  void hold(Env& env) {
    hold_starts = true;
    env.wait_for([this] { return !start_pending(); }, 200000, "an offered first beat");
  }
};

void push(Env& env, EncBoard& board, const EncFrame& frame, bool output = true) {
  for (const EncBeat& beat : frame.in) env.enc_in.push_back(beat);
  board.expect(env, frame, output);
}

void enc_drain(Env& env, EncBoard& board, uint64_t limit = 2000000) {
  env.wait_for([&] { return env.enc_in.empty() && board.empty(); }, limit,
               "the encoder to drain (" + std::to_string(env.enc_in.size()) + " beats queued, " +
                   std::to_string(board.open()) + " frames open)");
}

std::vector<int> all_rows_of(const tkm::Profile& prof) {
  std::vector<int> rows(size_t(prof.rows));
  for (int r = 0; r < prof.rows; ++r) rows[size_t(r)] = r;
  return rows;
}

// Row dimensions with N - K drawn from 1 to 32, one row forced to each end
tkm::Profile mixed_profile(Rng& rng, int rows, int length, int policy) {
  std::vector<int> dims(rows);
  const int top = std::min(32, length - 1);
  for (int r = 0; r < rows; ++r) dims[r] = length - uniform(rng, 1, top);
  if (rows > 1) {
    dims[uniform(rng, 0, rows - 1)] = length - 1;
    dims[uniform(rng, 0, rows - 1)] = length - top;
  }
  return make_profile(rows, length, dims, -1, policy);
}

void expect_enc_counters(Env& env, uint64_t frames, uint64_t errors, const std::string& when) {
  env.run(4);
  expect_reg(env, TK_IRS_ENC_FRAMES, uint32_t(frames), "ENC_FRAMES " + when);
  expect_reg(env, TK_IRS_ENC_LEN_ERR, uint32_t(errors), "ENC_LEN_ERR " + when);
}

bool skip_without_encoder(Env& env, const EncOptions& options) {
  if (env.encoder_built) return false;
  require(env, !options.encoder_expected(), "BUILD.ENCODER_EN is 0 in a build with the encoder");
  std::printf("%s: no encoder in this build, ports checked idle only\n", options.test.c_str());
  env.enc_out_ready.hold(true);
  env.enc_in.push_back(EncBeat{Lanes{}, 1, true});
  for (int i = 0; i < 200; ++i) {
    env.cycle();
    require(env, !env.pins_out().enc_in_tready, "enc_in_tready_o high without the encoder");
    require(env, !env.pins_out().enc_out_tvalid, "enc_out_tvalid_o high without the encoder");
  }
  env.enc_in.clear();
  env.enc_out_ready.release();
  return true;
}

// -----------------------------------------------------------------------------
// Encoder tests
// -----------------------------------------------------------------------------
// Expected frames of every kind against the model encoder, no traffic. This
// checks the test's own expectations, so it runs in every build.
void test_enc_selfcheck(Env& env, const EncOptions& options) {
  tkm::Model model(env.field_poly);
  tkm::Profile profs[16];
  for (int id = 0; id < 16; ++id) {
    profs[id] = mixed_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255), 0);
    if (id < 12) model.commit(id, profs[id]);
  }
  EncBoard board;
  board.model = &model;
  const int frames = options.count > 0 ? options.count : 400;
  int kinds[4] = {};
  for (int i = 0; i < frames; ++i) {
    const int id = uniform(env.rng, 0, 15);
    EncFrame frame = enc_frame(env.rng, id, profs[id], uniform(env.rng, 0, 1) != 0);
    int kind = id >= 12 ? 3 : uniform(env.rng, 0, 2);
    if (kind == 1 && frame.in.size() < 2) kind = 0;
    if (kind == 1) enc_make_short(frame, uniform(env.rng, 1, int(frame.in.size()) - 1));
    if (kind == 2) enc_make_long(env.rng, frame, uniform(env.rng, 1, 8));
    ++kinds[kind];
    board.expect(env, frame, kind != 3);

    // The expected output decodes as a codeword of every row
    if (kind == 3) continue;
    Rows rows;
    std::vector<tkm::InBeat> beats;
    for (const EncBeat& beat : frame.out) {
      tkm::InBeat copy;
      copy.data = beat.data;
      beats.push_back(copy);
    }
    tkm::from_beats(beats, frame.prof.rows, frame.prof.length, &rows, nullptr);
    for (int r = 0; r < frame.prof.rows; ++r) {
      for (uint8_t syndrome : tkm::syndromes(rows[r], frame.prof.dim[r])) {
        require(env, syndrome == 0, "expected row is not a codeword, " + frame.what);
      }
    }
  }
  require(env, model.enc_len_err() == uint32_t(kinds[1] + kinds[2] + kinds[3]),
          "model ENC_LEN_ERR " + std::to_string(model.enc_len_err()));
  require(env, model.enc_frames() == uint32_t(frames - kinds[3]), "model ENC_FRAMES");
  std::printf("enc_selfcheck: %d good, %d short, %d long, %d uncommitted frames agree with the "
              "model\n", kinds[0], kinds[1], kinds[2], kinds[3]);
}

// Heterogeneous profiles, every output row a codeword of its own code
void test_enc_codeword(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  EncBoard board;
  Traffic traffic;
  traffic.attach(env, board);
  env.enc_out_ready.hold(true);

  std::vector<tkm::Profile> profs = {
      make_profile(8, 255, {254, 223, 240, 230, 250, 224, 253, 235}, -1, 0),
      make_profile(1, 255, {254}, -1, 0),
      make_profile(1, 32, {31}, -1, 0),
      make_profile(1, 33, {1}, -1, 0),
      make_profile(1, 64, {32}, -1, 0),
      make_profile(3, 100, {99, 68, 85}, -1, 0),
      make_profile(5, 37, {36, 5, 20, 33, 10}, -1, 0),
      make_profile(2, 200, {168, 199}, -1, 0),
  };
  while (profs.size() < 16) {
    profs.push_back(mixed_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255), 0));
  }
  for (int id = 0; id < 16; ++id) commit_ok(env, id, profs[size_t(id)]);

  const int frames = options.count > 0 ? options.count : 64;
  for (int i = 0; i < frames; ++i) {
    const int id = i < 16 ? i : uniform(env.rng, 0, 15);
    push(env, board, enc_frame(env.rng, id, profs[size_t(id)], false));
  }
  enc_drain(env, board);
  traffic.detach(env);
  expect_enc_counters(env, uint64_t(frames), 0, "after the codeword frames");
  std::printf("enc_codeword: %llu frames checked on 16 profiles\n",
              (unsigned long long)board.frames_done);
}

// Encoder output fed to the decoder ingress decodes clean to the same information
void test_enc_loopback(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  EncBoard board;
  board.keep_completed = true;
  Traffic traffic;
  traffic.enc_gap = 0.1;
  traffic.enc_gap_max = 4;
  traffic.attach(env, board);
  env.enc_out_ready.shape = ReadyShape{0.2, 0.01, 30};
  env.dec_out_ready.shape = ReadyShape{0.1, 0.0, 0};

  std::vector<tkm::Profile> profs = {
      make_profile(8, 255, {254, 223, 240, 230, 250, 224, 253, 235}, -1, 0),
      make_profile(1, 255, {223}, -1, 0),
      make_profile(3, 90, {60, 89, 75}, -1, 1),
      make_profile(1, 32, {16}, -1, 2),
  };
  while (profs.size() < 8) {
    profs.push_back(mixed_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255),
                                  uniform(env.rng, 0, 2)));
  }
  for (int id = 0; id < 8; ++id) commit_ok(env, id, profs[size_t(id)]);

  std::deque<EncFrame> sent;
  uint64_t clean = 0;
  env.on_frame_done = [&](const Pending& pending) {
    const tkm::Status st = tkm::unpack_status(pending.status);
    if (st.outcome != tkm::kOutClean) {
      env.fail("looped frame " + pending.frame.name + " ends " + status_text(pending.status));
    }
    const Rows info = unpack_info(pending.prof, pending.beats);
    if (info != pending.frame.info) env.fail("looped frame " + pending.frame.name + " info changed");
    ++clean;
  };

  const int frames = options.count > 0 ? options.count : 60;
  for (int i = 0; i < frames; ++i) {
    const int id = i < 8 ? i : uniform(env.rng, 0, 7);
    EncFrame frame = enc_frame(env.rng, id, profs[size_t(id)], true);
    frame.what += " loop " + std::to_string(i);
    sent.push_back(frame);
    push(env, board, frame);
  }
  env.wait_for(
      [&] {
        while (!board.completed.empty()) {
          const EncFrame& source = sent.front();
          Frame frame;
          frame.kind = Kind::kGood;
          frame.profile = source.profile;
          frame.prof = source.prof;
          frame.truth = true;
          frame.info = source.info;
          frame.name = source.what;
          for (int r = 0; r < source.prof.rows; ++r) {
            frame.cw.push_back(tkm::encode(source.info[r], source.prof.length, source.prof.dim[r]));
          }
          frame.rx = frame.cw;
          frame.flags.assign(size_t(source.prof.rows), Row(size_t(source.prof.length), 0));
          for (const EncBeat& beat : board.completed.front()) {
            tkm::InBeat in;
            in.data = beat.data;
            in.flags = uint16_t(beat.user & TK_IRS_DEC_IN_ERASE_MASK);
            in.profile = uint8_t((beat.user & TK_IRS_DEC_IN_PROFILE_MASK) >>
                                 TK_IRS_DEC_IN_PROFILE_SHIFT);
            in.last = beat.last;
            frame.beats.push_back(in);
          }
          env.send(frame);
          board.completed.pop_front();
          sent.pop_front();
        }
        return sent.empty() && env.idle();
      },
      5000000, "the loopback frames");
  env.on_frame_done = nullptr;
  traffic.detach(env);
  require(env, clean == uint64_t(frames), "looped frames decoded " + std::to_string(clean));
  std::printf("enc_loopback: %llu frames clean after the loop\n", (unsigned long long)clean);
}

// Clocks from the start of one derivation to the next, T(l) = 3 + l * c with
// c = 1 + (D - 2) / 2 clocks per row and D = ceil(16 / l)
int enc_derive_clocks(int rows) {
  const int depth = (kLanes + rows - 1) / rows;
  return 3 + rows * (1 + (depth - 2) / 2);
}

// 16 output symbols per clock with the source and the sink always ready
void test_enc_rate(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  struct Case {
    tkm::Profile prof;
    int          frames;
  };
  const std::vector<Case> cases = {
      {make_profile(1, 255, {223}, -1, 0), 40},
      {make_profile(1, 255, {254}, -1, 0), 40},
      {make_profile(1, 64, {32}, -1, 0), 80},
      {make_profile(1, 33, {1}, -1, 0), 80},
      {make_profile(1, 32, {16}, -1, 0), 80},
      {make_profile(3, 250, {218, 230, 249}, -1, 0), 20},
      {make_profile(3, 45, {30}, -1, 0), 60},
      {make_profile(2, 64, {40, 63}, -1, 0), 60},
      {make_profile(8, 255, {223}, -1, 0), 10},
      {make_profile(8, 255, {254, 223, 240, 230, 250, 224, 253, 235}, -1, 0), 10},
  };
  EncBoard board;
  Traffic traffic;
  traffic.attach(env, board);
  env.enc_out_ready.hold(true);
  std::vector<std::string> slow;
  int id = 0;
  for (const Case& item : cases) {
    const tkm::Profile& prof = item.prof;
    id = (id + 1) % 16;
    commit_ok(env, id, prof);
    traffic.out_beats = 0;
    for (int i = 0; i < item.frames; ++i) push(env, board, enc_frame(env.rng, id, prof, false));
    enc_drain(env, board);
    const uint64_t span = traffic.out_last - traffic.out_first + 1;
    const uint64_t bubbles = span - traffic.out_beats;
    char text[200];
    std::snprintf(text, sizeof text,
                  "ENC_RATE l %d N %d sum K %d: %d frames, %llu output beats in %llu cycles, "
                  "%llu empty cycles, %.3f symbols per cycle",
                  prof.rows, prof.length, info_symbols(prof), item.frames,
                  (unsigned long long)traffic.out_beats, (unsigned long long)span,
                  (unsigned long long)bubbles,
                  double(item.frames) * prof.rows * prof.length / double(span));
    std::string where;
    for (size_t i = 0; i < traffic.out_gaps.size() && i < 4; ++i) {
      const uint64_t beat = traffic.out_gaps[i].first;
      const int per_frame = tkm::frame_beats(prof.rows, prof.length);
      where += (where.empty() ? ", " : " ") + std::to_string(traffic.out_gaps[i].second) +
               " before frame " + std::to_string(beat / uint64_t(per_frame)) + " beat " +
               std::to_string(beat % uint64_t(per_frame));
    }
    std::printf("%s%s\n", text, where.c_str());
    if (bubbles != 0) slow.push_back(text + where);
  }

  // A new profile on every frame at N = 255, l and K changing each time, so
  // every frame derives its own vectors. The hard cases are a slow derivation
  // (l = 5, 3 or 7) behind a frame of 16 beats whose input fills them.
  std::vector<tkm::Profile> cycle = {
      mixed_profile(env.rng, 8, 255, 0),       make_profile(1, 255, {254}, -1, 0),
      mixed_profile(env.rng, 5, 255, 0),       make_profile(2, 255, {254}, -1, 0),
      mixed_profile(env.rng, 5, 255, 0),       make_profile(1, 255, {223}, -1, 0),
      mixed_profile(env.rng, 3, 255, 0),       mixed_profile(env.rng, 7, 255, 0),
      make_profile(1, 255, {240}, -1, 0),      mixed_profile(env.rng, 6, 255, 0),
      mixed_profile(env.rng, 4, 255, 0),       make_profile(1, 255, {250}, -1, 0),
      mixed_profile(env.rng, 7, 255, 0),       mixed_profile(env.rng, 2, 255, 0),
      mixed_profile(env.rng, 3, 255, 0),       mixed_profile(env.rng, 6, 255, 0),
  };
  for (int p = 0; p < 16; ++p) commit_ok(env, p, cycle[size_t(p)]);
  const int rounds = options.count > 0 ? options.count : 3;
  uint64_t symbols = 0;
  traffic.out_beats = 0;
  for (int i = 0; i < 16 * rounds; ++i) {
    const tkm::Profile& prof = cycle[size_t(i % 16)];
    push(env, board, enc_frame(env.rng, i % 16, prof, false));
    symbols += uint64_t(prof.rows * prof.length);
  }
  enc_drain(env, board);
  {
    const uint64_t span = traffic.out_last - traffic.out_first + 1;
    const uint64_t bubbles = span - traffic.out_beats;
    char text[200];
    std::snprintf(text, sizeof text,
                  "ENC_RATE 16 profiles in turn, N 255: %d frames, %llu output beats in %llu "
                  "cycles, %llu empty cycles, %.3f symbols per cycle",
                  16 * rounds, (unsigned long long)traffic.out_beats, (unsigned long long)span,
                  (unsigned long long)bubbles, double(symbols) / double(span));
    std::string where;
    for (size_t i = 0; i < traffic.out_gaps.size() && i < 4; ++i) {
      where += (where.empty() ? ", " : " ") + std::to_string(traffic.out_gaps[i].second) +
               " before output beat " + std::to_string(traffic.out_gaps[i].first);
    }
    std::printf("%s%s\n", text, where.c_str());
    if (bubbles != 0) slow.push_back(text + where);
  }

  // Shorter frames with a new profile on every frame, against the frame
  // period max(B, T(l)) of the encoder specification
  struct Short {
    int rows;
    int length;
  };
  const std::vector<Short> shorts = {{1, 64}, {1, 128}, {1, 176}, {2, 64}, {3, 48},
                                     {4, 32}, {5, 32},  {6, 32},  {8, 32}};
  const int short_frames = 30;
  std::vector<std::string> off;
  for (const Short& item : shorts) {
    std::vector<tkm::Profile> profs;
    for (int p = 0; p < 3; ++p) {
      profs.push_back(mixed_profile(env.rng, item.rows, item.length, 0));
      id = (id + 1) % 16;
      commit_ok(env, id, profs.back());
    }
    const int first_id = (id + 14) % 16;
    traffic.out_beats = 0;
    for (int i = 0; i < short_frames; ++i) {
      const int p = i % 3;
      push(env, board, enc_frame(env.rng, (first_id + p) % 16, profs[size_t(p)], false));
    }
    enc_drain(env, board);
    const int beats = tkm::frame_beats(item.rows, item.length);
    const uint64_t span = traffic.out_last - traffic.out_first + 1;
    const double period = double(span - uint64_t(beats)) / double(short_frames - 1);
    const double formula = double(std::max(beats, enc_derive_clocks(item.rows)));
    const double error = (period - formula) / formula;
    char text[200];
    std::snprintf(text, sizeof text,
                  "ENC_RATE new profile every frame, l %d N %d: %.2f cycles per frame, formula "
                  "%.0f (%+.1f%%), %.3f symbols per cycle, formula %.3f",
                  item.rows, item.length, period, formula, 100.0 * error,
                  double(item.rows * item.length) / period,
                  double(item.rows * item.length) / formula);
    std::printf("%s\n", text);
    if (error > 0.10 || error < -0.10) off.push_back(text);
  }

  traffic.detach(env);
  if (!slow.empty()) {
    std::string list;
    for (const auto& line : slow) list += "\n  " + line;
    env.fail(std::to_string(slow.size()) + " runs below one output beat per clock, first " +
             slow.front() + list);
  }
  if (!off.empty()) {
    std::string list;
    for (const auto& line : off) list += "\n  " + line;
    env.fail(std::to_string(off.size()) + " frame periods off the formula by over 10%" + list);
  }
}

// HEADER on every frame, all 16 profiles in turn at full rate, then every
// output frame looped into the decoder as a header frame
void test_enc_header(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  EncBoard board;
  board.keep_completed = true;
  tkm::Model model(env.field_poly, tkm::Build{env.erasure_built, true});
  board.model = &model;
  Traffic traffic;
  traffic.attach(env, board);
  env.enc_out_ready.hold(true);

  std::vector<tkm::Profile> cycle = {
      mixed_profile(env.rng, 8, 255, 0),  make_profile(1, 255, {254}, -1, 0),
      mixed_profile(env.rng, 5, 255, 0),  make_profile(2, 255, {254}, -1, 0),
      mixed_profile(env.rng, 5, 255, 0),  make_profile(1, 255, {223}, -1, 0),
      mixed_profile(env.rng, 3, 255, 0),  mixed_profile(env.rng, 7, 255, 0),
      make_profile(1, 255, {240}, -1, 0), mixed_profile(env.rng, 6, 255, 0),
      mixed_profile(env.rng, 4, 255, 0),  make_profile(1, 255, {250}, -1, 0),
      mixed_profile(env.rng, 7, 255, 0),  mixed_profile(env.rng, 2, 255, 0),
      mixed_profile(env.rng, 3, 255, 0),  mixed_profile(env.rng, 6, 255, 0),
  };
  for (int p = 0; p < 16; ++p) {
    commit_ok(env, p, cycle[size_t(p)]);
    tkm::Profile taken = cycle[size_t(p)];
    if (!env.erasure_built) taken.erasure_en = 0;
    model.commit(p, taken);
  }

  const int rounds = options.count > 0 ? options.count : 3;
  std::deque<EncFrame> sent;
  traffic.out_beats = 0;
  for (int i = 0; i < 16 * rounds; ++i) {
    EncFrame frame = enc_frame(env.rng, i % 16, cycle[size_t(i % 16)], true);
    enc_add_header(frame);
    sent.push_back(frame);
    push(env, board, frame);
  }
  enc_drain(env, board);
  const uint64_t span = traffic.out_last - traffic.out_first + 1;
  const uint64_t bubbles = span - traffic.out_beats;
  std::string where;
  for (size_t i = 0; i < traffic.out_gaps.size() && i < 4; ++i) {
    where += (where.empty() ? ", " : " ") + std::to_string(traffic.out_gaps[i].second) +
             " before output beat " + std::to_string(traffic.out_gaps[i].first);
  }
  std::printf("ENC_HEADER 16 profiles in turn with HEADER, N 255: %d frames, %llu output beats in "
              "%llu cycles, %llu empty cycles%s\n",
              16 * rounds, (unsigned long long)traffic.out_beats, (unsigned long long)span,
              (unsigned long long)bubbles, where.c_str());
  traffic.detach(env);
  require(env, bubbles == 0, std::to_string(bubbles) + " empty output cycles" + where);

  // Loop into the decoder
  env.write_hdr_cfg(tkm::HdrCfg{1, 63, 0, 0});
  uint64_t clean = 0;
  env.on_frame_done = [&](const Pending& pending) {
    const tkm::Status st = tkm::unpack_status(pending.status);
    if (st.outcome != tkm::kOutClean || st.header != 1) {
      env.fail("looped header frame " + pending.frame.name + " ends " + status_text(pending.status));
    }
    ++clean;
  };
  while (!board.completed.empty()) {
    const EncFrame& source = sent.front();
    Frame frame = clean_frame(env.rng, source.profile, source.prof);
    frame.info = source.info;
    for (int r = 0; r < source.prof.rows; ++r) {
      frame.cw[size_t(r)] = tkm::encode(source.info[size_t(r)], source.prof.length, source.prof.dim[r]);
    }
    frame.rx = frame.cw;
    frame.name = source.what;
    frame.header = true;
    for (const EncBeat& beat : board.completed.front()) {
      tkm::InBeat in;
      in.data = beat.data;
      in.flags = uint16_t(beat.user & TK_IRS_DEC_IN_ERASE_MASK);
      in.profile = uint8_t((beat.user & TK_IRS_DEC_IN_PROFILE_MASK) >> TK_IRS_DEC_IN_PROFILE_SHIFT);
      in.header = (beat.user & TK_IRS_DEC_IN_HEADER_MASK) != 0;
      in.last = beat.last;
      frame.beats.push_back(in);
    }
    for (int s = 0; s < tkm::kHdrLength; ++s) {
      frame.hdr_rx[size_t(s)] = frame.beats[size_t(s / kLanes)].data[s % kLanes];
    }
    env.send(frame);
    board.completed.pop_front();
    sent.pop_front();
  }
  env.drain();
  env.on_frame_done = nullptr;
  require(env, clean == uint64_t(16 * rounds), "looped header frames clean: " + std::to_string(clean));
  std::printf("enc_header: %llu looped header frames clean\n", (unsigned long long)clean);

  // Wrong lengths with HEADER: completed or cut, the header still ahead
  board.keep_completed = false;
  traffic.attach(env, board);
  int wrong = 0;
  for (int p = 0; p < 16; p += 3) {
    EncFrame frame = enc_frame(env.rng, p, cycle[size_t(p)], true);
    if (frame.in.size() > 1) {
      enc_make_short(frame, uniform(env.rng, 1, int(frame.in.size()) - 1));
    } else {
      enc_make_long(env.rng, frame, uniform(env.rng, 1, 3));
    }
    enc_add_header(frame);
    push(env, board, frame);
    frame = enc_frame(env.rng, p, cycle[size_t(p)], true);
    enc_make_long(env.rng, frame, uniform(env.rng, 1, 3));
    enc_add_header(frame);
    push(env, board, frame);
    wrong += 2;
  }
  enc_drain(env, board);
  traffic.detach(env);
  expect_enc_counters(env, uint64_t(16 * rounds + wrong), uint64_t(wrong),
                      "after header frames of the wrong length");

  // Short header frames with a new profile on every frame. Each derives its
  // vectors for longer than the previous frame lasts, so its header beats
  // leave while the derivation still runs.
  std::vector<tkm::Profile> short_cycle = {
      make_profile(1, 32, {16}, -1, 0), make_profile(1, 64, {40}, -1, 0),
      make_profile(2, 32, {20, 24}, -1, 0), make_profile(1, 48, {30}, -1, 0),
  };
  for (int p = 0; p < 4; ++p) {
    commit_ok(env, p, short_cycle[size_t(p)]);
    tkm::Profile taken = short_cycle[size_t(p)];
    if (!env.erasure_built) taken.erasure_en = 0;
    model.commit(p, taken);
  }
  traffic.attach(env, board);
  const int short_frames = 24;
  for (int i = 0; i < short_frames; ++i) {
    EncFrame frame = enc_frame(env.rng, i % 4, short_cycle[size_t(i % 4)], true);
    enc_add_header(frame);
    push(env, board, frame);
  }
  enc_drain(env, board);
  traffic.detach(env);
  expect_enc_counters(env, uint64_t(16 * rounds + wrong + short_frames), uint64_t(wrong),
                      "after short header frames");
  std::printf("enc_header: %d short header frames, a new profile on every frame\n", short_frames);
}

void test_enc_backpressure(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  EncBoard board;
  Traffic traffic;
  traffic.enc_gap = 0.2;
  traffic.enc_gap_max = 6;
  traffic.attach(env, board);
  env.enc_out_ready.shape = ReadyShape{0.3, 0.01, 200};
  env.watchdog_limit = 20000;

  std::vector<tkm::Profile> profs;
  for (int id = 0; id < 16; ++id) {
    profs.push_back(mixed_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255), 0));
    commit_ok(env, id, profs.back());
  }
  const int frames = options.count > 0 ? options.count : 150;
  for (int i = 0; i < frames; ++i) {
    const int id = uniform(env.rng, 0, 15);
    push(env, board, enc_frame(env.rng, id, profs[size_t(id)], true));
    if (env.enc_in.size() > 400) {
      env.wait_for([&env] { return env.enc_in.size() < 100; }, 200000, "encoder ingress");
    }
  }
  enc_drain(env, board, 5000000);

  // Sink held off for a long time, then released
  env.enc_out_ready.hold(false);
  for (int i = 0; i < 6; ++i) {
    const int id = uniform(env.rng, 0, 15);
    push(env, board, enc_frame(env.rng, id, profs[size_t(id)], true));
  }
  env.run(5000);
  env.enc_out_ready.release();
  enc_drain(env, board);
  traffic.detach(env);
  expect_enc_counters(env, uint64_t(frames) + 6, 0, "after the backpressure run");
  std::printf("enc_backpressure: %llu frames\n", (unsigned long long)board.frames_done);
}

void test_enc_reset(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  EncBoard board;
  Traffic traffic;
  traffic.enc_gap = 0.05;
  traffic.enc_gap_max = 3;
  traffic.attach(env, board);
  env.watchdog_limit = 50000;
  const tkm::Profile a = make_profile(8, 255, {223, 240, 254, 224, 230, 250, 235, 253}, -1, 0);
  const tkm::Profile b = make_profile(1, 255, {223}, -1, 0);
  for (int round = 0; round < 6; ++round) {
    commit_ok(env, 3, a);
    commit_ok(env, 9, b);
    env.enc_out_ready.shape = ReadyShape{round & 1 ? 0.3 : 0.0, 0.0, 0};
    for (int i = 0; i < 8; ++i) {
      push(env, board, i & 1 ? enc_frame(env.rng, 9, b, true) : enc_frame(env.rng, 3, a, true));
    }
    env.send(Frame(clean_frame(env.rng, 3, a)));
    env.run(uint64_t(uniform(env.rng, 20, 600)));
    require(env, !env.enc_in.empty() || !board.empty(), "encoder finished before the reset");

    env.assert_reset();
    board.reset(env);
    traffic.restart();
    env.run(uint64_t(uniform(env.rng, 1, 4)));
    env.release_reset();
    env.enc_out_ready.shape = ReadyShape{};

    // Nothing of the old frames comes out, counters and profiles start again
    env.run(300);
    board.poll(env);
    expect_enc_counters(env, 0, 0, "after reset");
    expect_reg(env, TK_IRS_PROF_CFG(3), 0, "PROF_CFG(3) after reset");
    expect_reg(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after reset");

    commit_ok(env, 3, a);
    for (int i = 0; i < 3; ++i) push(env, board, enc_frame(env.rng, 3, a, true));
    enc_drain(env, board);
    expect_enc_counters(env, 3, 0, "after the frames that follow reset");
  }
  traffic.detach(env);
}

// Short, long and uncommitted encoder frames, each counted and flagged
void test_enc_length(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  EncBoard board;
  Traffic traffic;
  traffic.attach(env, board);
  env.enc_out_ready.hold(true);

  const tkm::Profile pad = make_profile(2, 60, {50, 45}, -1, 0);    // 6 beats, 95 symbols
  const tkm::Profile full = make_profile(3, 100, {80, 84, 76}, -1, 0);  // 15 beats
  const tkm::Profile one = make_profile(1, 32, {16}, -1, 0);        // 1 beat
  commit_ok(env, 1, pad);
  commit_ok(env, 2, full);
  commit_ok(env, 3, one);
  tkm::Model model(env.field_poly);
  model.commit(1, pad);
  model.commit(2, full);
  model.commit(3, one);
  board.model = &model;
  reg_write(env, TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_ENC_LEN_ERR_MASK);

  uint64_t frames = 0;
  uint64_t errors = 0;
  struct Case {
    int  kind;  // 0 short, 1 long, 2 uncommitted
    int  id;
    int  amount;
  };
  const std::vector<Case> cases = {
      {0, 1, 1}, {0, 1, 5}, {0, 2, 1}, {0, 2, 7}, {0, 2, 14}, {1, 1, 1}, {1, 2, 3},
      {1, 3, 1}, {1, 3, 6}, {2, 7, 1}, {2, 7, 40}, {2, 12, 6}, {0, 1, 3}, {1, 1, 9},
  };
  const tkm::Profile* profs[16] = {};
  profs[1] = &pad;
  profs[2] = &full;
  profs[3] = &one;
  for (const Case& item : cases) {
    EncFrame frame;
    std::string what;
    if (item.kind == 2) {
      frame = enc_frame(env.rng, 1, pad, true);
      frame.in.resize(size_t(item.amount), frame.in.back());
      for (auto& beat : frame.in) beat.last = false;
      frame.in.front().user = uint32_t(item.id);
      frame.in.back().last = true;
      what = "uncommitted profile " + std::to_string(item.id);
    } else {
      frame = enc_frame(env.rng, item.id, *profs[item.id], true);
      if (item.kind == 0) enc_make_short(frame, item.amount);
      if (item.kind == 1) enc_make_long(env.rng, frame, item.amount);
      what = frame.what;
    }
    const bool output = item.kind != 2;
    push(env, board, frame, output);

    // A good frame right behind, so recovery is checked back to back
    const int next = 1 + uniform(env.rng, 0, 2);
    push(env, board, enc_frame(env.rng, next, *profs[next], true));
    enc_drain(env, board);
    frames += output ? 2 : 1;
    ++errors;
    require(env, model.enc_frames() == frames && model.enc_len_err() == errors,
            "the model counts differ from the test, " + what);
    expect_enc_counters(env, frames, errors, "after " + what);
    expect_reg(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ENC_LEN_ERR_MASK, "IRQ_STATUS after " + what);
    require(env, env.pins_out().irq, "irq_o low after " + what);
    reg_write(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ENC_LEN_ERR_MASK);
    expect_reg(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after W1C, " + what);
    irq_check(env, "after W1C of ENC_LEN_ERR");
  }

  // Counted while disabled, no interrupt
  reg_write(env, TK_IRS_IRQ_ENABLE, 0);
  EncFrame frame = enc_frame(env.rng, 2, full, true);
  enc_make_short(frame, 2);
  push(env, board, frame);
  enc_drain(env, board);
  expect_enc_counters(env, frames + 1, errors + 1, "after a short frame with the interrupt off");
  irq_check(env, "ENC_LEN_ERR not enabled");

  // The decoder is not disturbed by encoder length errors
  Frame decoded = clean_frame(env.rng, 2, full);
  build_beats(env.rng, decoded);
  env.send(decoded);
  env.drain();
  traffic.detach(env);
}

// Clocks from a frame's first accepted input beat to its first output beat,
// with one frame in the encoder at a time
struct FrameLatency {
  bool             in_open = false;
  bool             out_due = false;
  uint64_t         first_in = 0;
  std::vector<int> clocks;

  void attach(Env& env, Traffic& traffic) {
    traffic.extra = [this, &env](const PinsOut& out) {
      const PinsIn& in = env.pins_in();
      if (in.enc_in_tvalid && out.enc_in_tready) {
        if (!in_open) {
          first_in = env.cycles;
          out_due = true;
        }
        in_open = !in.enc_in_tlast;
      }
      if (out_due && out.enc_out_tvalid && in.enc_out_tready) {
        clocks.push_back(int(env.cycles - first_in));
        out_due = false;
      }
    };
  }
};

// Two profiles of different l in turn, each frame sent once the previous one
// has left, so both vector buffers are unused at every admission. Only the
// first frame of a profile after its commit may read the generator table.
void test_enc_reuse(Env& env, const EncOptions& options) {
  if (skip_without_encoder(env, options)) return;
  EncBoard board;
  tkm::Model model(env.field_poly);
  board.model = &model;
  Traffic traffic;
  traffic.attach(env, board);
  FrameLatency latency;
  latency.attach(env, traffic);
  env.enc_out_ready.hold(true);

  struct Code {
    int          id;
    tkm::Profile prof;
  };
  struct Pair {
    Code a;
    Code b;
  };
  const std::vector<Pair> pairs = {
      {{1, make_profile(8, 32, {24, 30, 16, 28, 31, 20, 26, 22}, -1, 0)},
       {2, make_profile(1, 64, {32}, -1, 0)}},
      {{3, make_profile(5, 40, {30, 38, 20, 35, 25}, -1, 0)},
       {4, make_profile(3, 48, {40, 30, 47}, -1, 0)}},
  };
  const int turns = options.count > 0 ? options.count : 14;
  uint64_t frames = 0;
  int first_offset = -1;
  std::vector<std::string> wrong;

  auto commit = [&](const Code& code) {
    commit_ok(env, code.id, code.prof);
    model.commit(code.id, code.prof);
  };

  // The idle clocks after the drain let the last frame release its buffer
  auto send = [&](const Code& code) {
    const size_t before = latency.clocks.size();
    push(env, board, enc_frame(env.rng, code.id, code.prof, true));
    enc_drain(env, board);
    env.run(4);
    ++frames;
    require(env, latency.clocks.size() == before + 1,
            "no first output beat seen for a frame of profile " + std::to_string(code.id));
    return latency.clocks.back();
  };

  for (const Pair& pair : pairs) {
    const Code* codes[2] = {&pair.a, &pair.b};
    const char* label[2] = {"A", "B"};
    int miss[2] = {};
    int hit[2] = {};
    auto name = [&](int p) {
      return "profile " + std::to_string(codes[p]->id) + " (l " +
             std::to_string(codes[p]->prof.rows) + ")";
    };
    auto expect = [&](int p, int seen, bool derives, const std::string& where) {
      const int want = derives ? miss[p] : hit[p];
      if (seen == want) return;
      wrong.push_back(name(p) + " " + where + ": " + std::to_string(seen) + " clocks, expected " +
                      std::to_string(want) + (derives ? " (derives)" : " (tag hit)"));
    };

    // Reference latencies, the first frame derives and the second hits
    commit(pair.a);
    commit(pair.b);
    for (int p = 0; p < 2; ++p) {
      miss[p] = send(*codes[p]);
      hit[p] = send(*codes[p]);
      const int derive = enc_derive_clocks(codes[p]->prof.rows);
      std::printf("ENC_REUSE %s N %d: derive %d clocks, hit %d, saved %d, T(l) %d\n",
                  name(p).c_str(), codes[p]->prof.length, miss[p], hit[p], miss[p] - hit[p],
                  derive);

      // Architecture 8.3 gives the derivation time but no latency of a hit,
      // whose intake stages overlap what a derivation waits for. A hit must
      // be faster, and every later frame of the profile must repeat it.
      if (hit[p] >= miss[p]) {
        wrong.push_back(name(p) + ": a tag hit takes " + std::to_string(hit[p]) +
                        " clocks, not less than the " + std::to_string(miss[p]) +
                        " of a derived frame");
      }

      // A derived frame waits T(l) plus a fixed path, the same at every l
      const int offset = miss[p] - derive;
      if (first_offset < 0) first_offset = offset;
      if (offset != first_offset) {
        wrong.push_back(name(p) + ": a derived frame takes T(l) + " + std::to_string(offset) +
                        " clocks, T(l) + " + std::to_string(first_offset) + " at the first l");
      }
    }

    // Alternation after both tags die on commit
    commit(pair.a);
    commit(pair.b);
    std::string series;
    for (int i = 0; i < turns; ++i) {
      const int p = i % 2;
      const int seen = send(*codes[p]);
      series += (i == 0 ? "" : " ") + std::to_string(seen);
      expect(p, seen, i < 2, "frame " + std::to_string(i) + " in turn");
    }
    std::printf("ENC_REUSE in turn, l %d and %d: %s\n", pair.a.prof.rows, pair.b.prof.rows,
                series.c_str());

    // Commits of A between frames. No B frame follows the last A frames,
    // because with both buffers unused A may derive into the one that holds
    // the live tag of B.
    struct Step {
      int  p;
      bool commit;
      bool derives;
    };
    const std::vector<Step> steps = {
        {0, false, false}, {0, true, false}, {1, false, false}, {0, false, true},
        {1, false, false}, {0, false, false}, {0, true, false}, {0, false, true},
        {0, false, false},
    };
    series.clear();
    for (size_t i = 0; i < steps.size(); ++i) {
      const Step& step = steps[i];
      series += std::string(i == 0 ? "" : ", ") + (step.commit ? "commit " : "") + label[step.p];
      if (step.commit) {
        commit(*codes[step.p]);
        continue;
      }
      const int seen = send(*codes[step.p]);
      series += " " + std::to_string(seen);
      expect(step.p, seen, step.derives, "step " + std::to_string(i) + " around commits");
    }
    std::printf("ENC_REUSE around commits, A l %d, B l %d: %s\n", pair.a.prof.rows,
                pair.b.prof.rows, series.c_str());
  }

  traffic.detach(env);
  expect_enc_counters(env, frames, 0, "after the reuse frames");
  std::printf("enc_reuse: %llu frames on %zu pairs of profiles, %zu latencies off\n",
              (unsigned long long)frames, pairs.size(), wrong.size());
  if (!wrong.empty()) {
    std::string list;
    for (const auto& line : wrong) list += "\n  " + line;
    env.fail(std::to_string(wrong.size()) + " frame latencies off, first " + wrong.front() + list);
  }
}

// -----------------------------------------------------------------------------
// Register tests
// -----------------------------------------------------------------------------
enum class Access { kRo, kRw, kW1c, kWo };

struct RegSpec {
  uint32_t    addr;
  std::string name;
  Access      access;
  uint32_t    reset;
  uint32_t    mask;  // bits that hold a written value
};

uint32_t expected_build(const Env& env, const EncOptions& options) {
  uint32_t build = TB_VERSION_VALUE << TK_IRS_BUILD_VERSION_SHIFT;
  if (options.encoder_expected()) build |= TK_IRS_BUILD_ENCODER_EN_MASK;
  if (options.erasure_expected()) build |= TK_IRS_BUILD_ERASURE_EN_MASK;
  build |= env.build & (TK_IRS_BUILD_ENGINES_MASK | TK_IRS_BUILD_FIELD_POLY_MASK);
  return build;
}

std::vector<RegSpec> register_map(const Env& env, const EncOptions& options) {
  uint32_t cfg_mask = TK_IRS_CFG_ROWS_MASK | TK_IRS_CFG_LENGTH_MASK | TK_IRS_CFG_CAP_MASK |
                      TK_IRS_CFG_POLICY_MASK;
  if (options.erasure_expected()) cfg_mask |= TK_IRS_CFG_ERASURE_EN_MASK;
  uint32_t hdr_mask = TK_IRS_HDR_ENABLE_MASK | TK_IRS_HDR_CAP_MASK |
                      TK_IRS_HDR_POLICY_MASK;
  if (options.erasure_expected()) hdr_mask |= TK_IRS_HDR_ERASURE_EN_MASK;
  uint32_t trial0_mask = 0;
  uint32_t trial1_mask = 0;
  if (options.erasure_expected()) {
    trial0_mask = TK_IRS_TRIAL0_TRIALS_MASK;
    for (unsigned k = 1; k <= 3; ++k) {
      trial0_mask |= TK_IRS_TRIAL0_E_MASK(k);
      trial1_mask |= TK_IRS_TRIAL1_C_MASK(k);
    }
  }
  std::vector<RegSpec> map = {
      {TK_IRS_ID, "ID", Access::kRo, TK_IRS_ID_VALUE, 0},
      {TK_IRS_BUILD, "BUILD", Access::kRo, expected_build(env, options), 0},
      {TK_IRS_CTRL, "CTRL", Access::kRw, 0, 0},
      {TK_IRS_STATUS, "STATUS", Access::kRo, 0, 0},
      {TK_IRS_IRQ_STATUS, "IRQ_STATUS", Access::kW1c, 0, TK_IRS_IRQ_ALL_MASK},
      {TK_IRS_IRQ_ENABLE, "IRQ_ENABLE", Access::kRw, 0, TK_IRS_IRQ_ALL_MASK},
      {TK_IRS_STAGE_CFG, "STAGE_CFG", Access::kRw, 0, cfg_mask},
      {TK_IRS_STAGE_DIM0, "STAGE_DIM0", Access::kRw, 0, 0xFFFFFFFFu},
      {TK_IRS_STAGE_DIM1, "STAGE_DIM1", Access::kRw, 0, 0xFFFFFFFFu},
      {TK_IRS_COMMIT, "COMMIT", Access::kWo, 0, 0},
      {TK_IRS_HDR_CFG, "HDR_CFG", Access::kRw, 0, hdr_mask},
      {TK_IRS_STAGE_TRIAL0, "STAGE_TRIAL0", Access::kRw, 0, trial0_mask},
      {TK_IRS_STAGE_TRIAL1, "STAGE_TRIAL1", Access::kRw, 0, trial1_mask},
      {TK_IRS_HDR_TRIAL0, "HDR_TRIAL0", Access::kRw, 0, trial0_mask},
      {TK_IRS_HDR_TRIAL1, "HDR_TRIAL1", Access::kRw, 0, trial1_mask},
  };
  for (unsigned p = 0; p < TK_IRS_PROFILES; ++p) {
    const std::string index = "(" + std::to_string(p) + ")";
    map.push_back({TK_IRS_PROF_CFG(p), "PROF_CFG" + index, Access::kRo, 0, 0});
    map.push_back({TK_IRS_PROF_DIM0(p), "PROF_DIM0" + index, Access::kRo, 0, 0});
    map.push_back({TK_IRS_PROF_DIM1(p), "PROF_DIM1" + index, Access::kRo, 0, 0});
    map.push_back({TK_IRS_PROF_TRIAL0(p), "PROF_TRIAL0" + index, Access::kRo, 0, 0});
    map.push_back({TK_IRS_PROF_TRIAL1(p), "PROF_TRIAL1" + index, Access::kRo, 0, 0});
  }
  for (uint32_t addr = TK_IRS_STATS_BASE; addr <= TK_IRS_STATS_END; addr += 4) {
    map.push_back({addr, "statistics " + hex32(addr), Access::kRo, 0, 0});
  }
  return map;
}

std::vector<uint32_t> unmapped_words() {
  std::vector<uint32_t> list;
  for (uint32_t addr = 0x03C; addr < TK_IRS_PROF_BASE; addr += 4) list.push_back(addr);
  for (unsigned p = 0; p < TK_IRS_PROFILES; ++p) {
    list.push_back(TK_IRS_PROF_CFG(p) + 0xC);
    list.push_back(TK_IRS_PROF_TRIAL0(p) + 0x8);
    list.push_back(TK_IRS_PROF_TRIAL0(p) + 0xC);
  }
  for (uint32_t addr = 0x500; addr < 0x1000; addr += 0x44) list.push_back(addr & ~3u);
  list.push_back(0xFFC);
  return list;
}

// Access types and reset values, every write with random strobes and protection
void test_regs_fields(Env& env, const EncOptions& options) {
  env.drive_hook = [&env](PinsIn& in) {
    if (in.apb_psel) {
      in.apb_pstrb = uint32_t(uniform(env.rng, 0, 15));
      in.apb_pprot = uint32_t(uniform(env.rng, 0, 7));
    }
  };
  const std::vector<RegSpec> map = register_map(env, options);
  for (const RegSpec& reg : map) expect_reg(env, reg.addr, reg.reset, reg.name + " at reset");
  for (uint32_t addr : unmapped_words()) expect_reg(env, addr, 0, "unmapped " + hex32(addr));

  const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au,
                               uint32_t(env.rng()), uint32_t(env.rng())};
  for (const RegSpec& reg : map) {
    switch (reg.access) {
      case Access::kRw:
        for (uint32_t pattern : patterns) {
          reg_write(env, reg.addr, pattern & ~(reg.addr == TK_IRS_CTRL ? 1u : 0u));
          expect_reg(env, reg.addr, pattern & reg.mask, reg.name + " after writing " + hex32(pattern));
        }
        reg_write(env, reg.addr, 0);
        break;
      case Access::kRo:
        for (uint32_t pattern : {~reg.reset, 0u, uint32_t(env.rng())}) {
          reg_write(env, reg.addr, pattern);
          expect_reg(env, reg.addr, reg.reset, reg.name + " after writing " + hex32(pattern));
        }
        break;
      case Access::kW1c:
        reg_write(env, reg.addr, 0xFFFFFFFFu);
        expect_reg(env, reg.addr, 0, reg.name + " after writing ones to clear bits");
        break;
      case Access::kWo:
        expect_reg(env, reg.addr, 0, reg.name + " read");
        break;
    }
  }
  for (uint32_t addr : unmapped_words()) {
    reg_write(env, addr, 0xFFFFFFFFu);
    expect_reg(env, addr, 0, "unmapped " + hex32(addr) + " after a write");
  }
  for (const RegSpec& reg : map) {
    if (reg.access != Access::kWo) expect_reg(env, reg.addr, reg.reset, reg.name + " at the end");
  }

  // STATS_CLEAR reads 0 and clears
  reg_write(env, TK_IRS_CTRL, 0xFFFFFFFFu);
  expect_reg(env, TK_IRS_CTRL, 0, "CTRL after STATS_CLEAR");

  // W1C bit by bit: profile error and refused commit
  env.drive_hook = nullptr;
  env.send(noise_frame(env.rng, 6, 3));
  env.drain();
  tkm::Profile bad = make_profile(2, 64, {48}, 5, 3);
  require(env, commit_raw(env, 4, bad) == int(TK_IRS_REASON_POLICY), "POLICY 3 not refused");
  const uint32_t both = TK_IRS_IRQ_PROF_ERR_MASK | TK_IRS_IRQ_REFUSED_MASK;
  expect_reg(env, TK_IRS_IRQ_STATUS, both, "IRQ_STATUS after two events");
  reg_write(env, TK_IRS_IRQ_STATUS, ~both);
  expect_reg(env, TK_IRS_IRQ_STATUS, both, "IRQ_STATUS after writing 1 to the clear bits");
  reg_write(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_PROF_ERR_MASK);
  expect_reg(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK, "IRQ_STATUS after W1C of PROF_ERR");
  reg_write(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
  expect_reg(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after W1C of REFUSED");
  require(env, env.apb_wait_cycles == 0, "APB wait states seen");
}

struct Refusal {
  std::string  name;
  tkm::Profile prof;
  int          reason;
};

std::vector<Refusal> refusal_cases(Rng& rng) {
  std::vector<Refusal> cases;
  auto add = [&](const std::string& name, const tkm::Profile& prof, int reason) {
    cases.push_back({name, prof, reason});
  };
  tkm::Profile p;
  for (int rows : {0, 9, 12, 15}) {
    p = make_profile(4, 100, {80}, 5, 0);
    p.rows = rows;
    add("ROWS " + std::to_string(rows), p, TK_IRS_REASON_ROWS);
  }
  for (int length : {0, 1, 16, 31}) {
    p = make_profile(1, 40, {30}, 0, 0);
    p.length = length;
    p.dim[0] = std::max(1, length - 1);
    for (int r = 1; r < 8; ++r) p.dim[r] = 0;
    add("LENGTH " + std::to_string(length), p, TK_IRS_REASON_LENGTH);
  }
  for (int rows : {1, 3, 8}) {
    for (int row = 0; row < rows; ++row) {
      p = make_profile(rows, 255, {223}, 1, 0);
      p.dim[row] = 0;
      add("l " + std::to_string(rows) + " K 0 in row " + std::to_string(row), p, TK_IRS_REASON_DIM);
    }
  }
  p = make_profile(3, 60, {50}, 2, 0);
  p.dim[1] = 60;
  add("K equal to N", p, TK_IRS_REASON_DIM);
  p = make_profile(3, 60, {50}, 2, 0);
  p.dim[2] = 255;
  add("K above N", p, TK_IRS_REASON_DIM);
  for (int parity : {33, 34, 100, 254}) {
    p = make_profile(4, 255, {223}, 1, 0);
    p.dim[uniform(rng, 0, 3)] = 255 - parity;
    add("N - K of " + std::to_string(parity), p, TK_IRS_REASON_PARITY);
  }

  // Cap one above t_max on either bound
  p = make_profile(1, 255, {223}, -1, 0);
  p.cap = t_max(p) + 1;
  add("l 1 cap t_max + 1", p, TK_IRS_REASON_CAP_SUM);
  p = make_profile(8, 255, {223}, -1, 0);
  p.cap = t_max(p) + 1;
  add("l 8 cap t_max + 1", p, TK_IRS_REASON_CAP_SUM);
  p = make_profile(4, 100, {70, 80, 90, 75}, -1, 0);
  p.cap = 63;
  add("cap 63", p, TK_IRS_REASON_CAP_SUM);
  p = make_profile(8, 255, {223}, 6, 0);
  p.dim[6] = 250;
  add("cap above N - max K", p, TK_IRS_REASON_CAP_MAX);
  p = make_profile(8, 255, {223, 223, 223, 223, 223, 223, 223, 254}, 1, 0);
  p.cap = 2;
  add("cap 2 with N - max K of 1", p, TK_IRS_REASON_CAP_MAX);
  p = make_profile(2, 255, {223}, 10, 3);
  add("POLICY 3", p, TK_IRS_REASON_POLICY);
  return cases;
}

// Every reason 1 to 7, each leaving the committed entry alone
void test_regs_refuse(Env& env, const EncOptions&) {
  const tkm::Profile base = make_profile(8, 255, {223}, 28, 1);
  commit_ok(env, 5, base);
  const Entry kept = entry_of(env, base);
  reg_write(env, TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_REFUSED_MASK);

  for (const Refusal& item : refusal_cases(env.rng)) {
    const int model = tkm::validate(item.prof);
    if (model != item.reason) {
      env.fail(item.name + ": the model gives reason " + std::to_string(model) + ", the case " +
               std::to_string(item.reason));
    }
    const int reason = commit_raw(env, 5, item.prof);
    if (reason != item.reason) {
      env.fail(item.name + ": reason " + std::to_string(reason) + ", expected " +
               std::to_string(item.reason));
    }
    const Entry seen = read_entry(env, 5);
    if (!(seen == kept)) {
      env.fail(item.name + ": refused commit changed PROF(5) to " + entry_text(seen));
    }
    expect_reg(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK, item.name + ": IRQ_STATUS");
    require(env, env.pins_out().irq, item.name + ": irq_o low");
    reg_write(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
    irq_check(env, item.name + " after W1C");
  }

  // Cap exactly t_max, K of 0 above l, both accepted
  tkm::Profile edge = make_profile(8, 255, {223}, -1, 0);
  commit_ok(env, 6, edge);
  edge = make_profile(3, 200, {170, 180, 190}, -1, 2);
  edge.dim[3] = 0;
  edge.dim[6] = 0;
  edge.dim[7] = 255;
  commit_ok(env, 6, edge);
  const uint32_t status = reg_read(env, TK_IRS_STATUS);
  require(env, (status & (TK_IRS_STATUS_REFUSED_MASK | TK_IRS_STATUS_COMMIT_BUSY_MASK)) == 0,
          "STATUS after an accepted commit reads " + hex32(status));
  require(env, env.apb_wait_cycles == 0, "APB wait states seen");
}

// The COMMIT write copies the staging registers, later staging writes do not reach it
void test_regs_staging(Env& env, const EncOptions&) {
  for (int round = 0; round < 8; ++round) {
    const tkm::Profile a = mixed_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255),
                                         uniform(env.rng, 0, 2));
    const tkm::Profile b = mixed_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255),
                                         uniform(env.rng, 0, 2));
    const int id = uniform(env.rng, 0, 15);
    const int other = (id + 1 + uniform(env.rng, 0, 14)) % 16;
    env.apb_queue(true, TK_IRS_STAGE_CFG, cfg_word(a));
    env.apb_queue(true, TK_IRS_STAGE_DIM0, dim_word(a, 0));
    env.apb_queue(true, TK_IRS_STAGE_DIM1, dim_word(a, 1));
    env.apb_queue(true, TK_IRS_COMMIT, uint32_t(id));
    env.apb_queue(true, TK_IRS_STAGE_DIM1, dim_word(b, 1));
    env.apb_queue(true, TK_IRS_STAGE_DIM0, dim_word(b, 0));
    env.apb_queue(true, TK_IRS_STAGE_CFG, cfg_word(b));
    env.wait_for([&env] { return env.apb_idle(); }, 1000, "the staging writes");
    wait_commit(env, "the commit of A");
    const Entry seen = read_entry(env, id);
    if (!(seen == entry_of(env, a))) {
      env.fail("PROF(" + std::to_string(id) + ") reads " + entry_text(seen) + ", committed " +
               entry_text(entry_of(env, a)));
    }
    tkm::Profile shown = b;
    if (!env.erasure_built) shown.erasure_en = 0;
    expect_reg(env, TK_IRS_STAGE_CFG, cfg_word(shown), "STAGE_CFG holds B");
    expect_reg(env, TK_IRS_STAGE_DIM0, dim_word(b, 0), "STAGE_DIM0 holds B");
    reg_write(env, TK_IRS_COMMIT, uint32_t(other));
    wait_commit(env, "the commit of B");
    const Entry second = read_entry(env, other);
    if (!(second == entry_of(env, b))) {
      env.fail("PROF(" + std::to_string(other) + ") reads " + entry_text(second) + ", staged " +
               entry_text(entry_of(env, b)));
    }
  }
  require(env, env.apb_wait_cycles == 0, "APB wait states seen");
}

// A commit to the profile in use at both streams, frames switching l and K
// around it (DR-3), and a COMMIT while COMMIT_BUSY (reason 8)
void test_commit_live(Env& env, const EncOptions& options) {
  const bool encoder = env.encoder_built;
  require(env, encoder == options.encoder_expected(), "BUILD.ENCODER_EN does not match the build");
  EncBoard board;
  Traffic traffic;
  traffic.enc_gap = 0.1;
  traffic.enc_gap_max = 3;
  traffic.attach(env, board);
  env.watchdog_limit = 50000;
  env.enc_out_ready.shape = ReadyShape{0.2, 0.005, 60};
  env.dec_out_ready.shape = ReadyShape{0.1, 0.0, 0};

  tkm::Profile live = make_profile(8, 255, {223, 240, 254, 224, 230, 250, 235, 253}, -1, 0);
  const tkm::Profile steady = make_profile(3, 100, {80, 84, 76}, -1, 1);
  commit_ok(env, 1, live);
  commit_ok(env, 2, steady);

  // Frame at each ingress, and encoder frames of profile 1 started
  int enc_straddles = 0;
  int dec_straddles = 0;
  uint64_t enc_frame_beats = 0;
  uint64_t dec_frame_beats = 0;
  int enc_profile = -1;
  int dec_profile = -1;
  int enc_live_started = 0;
  int dec_live_started = 0;
  traffic.extra = [&](const PinsOut& out) {
    const PinsIn& in = env.pins_in();
    if (in.enc_in_tvalid && out.enc_in_tready) {
      if (enc_frame_beats == 0) {
        enc_profile = int(in.enc_in_tuser & TK_IRS_ENC_IN_PROFILE_MASK);
        if (enc_profile == 1) ++enc_live_started;
      }
      enc_frame_beats = in.enc_in_tlast ? 0 : enc_frame_beats + 1;
    }
    if (in.dec_in_tvalid && out.dec_in_tready) {
      if (dec_frame_beats == 0) {
        dec_profile = int((in.dec_in_tuser & TK_IRS_DEC_IN_PROFILE_MASK) >>
                          TK_IRS_DEC_IN_PROFILE_SHIFT);
        if (dec_profile == 1) ++dec_live_started;
      }
      dec_frame_beats = in.dec_in_tlast ? 0 : dec_frame_beats + 1;
    }
  };

  // One profile 1 frame per stream and round, so no frame built for the old
  // entry starts after the switch
  auto decoder_frame = [&](int id, const tkm::Profile& prof) {
    Frame frame = clean_frame(env.rng, id, prof);
    const int t = uniform(env.rng, 0, t_guaranteed(prof));
    if (t > 0) add_column_errors(env.rng, frame, t, all_rows_of(prof), false);
    build_beats(env.rng, frame);
    env.send(frame);
  };
  const int rounds = options.count > 0 ? options.count : 12;
  for (int round = 0; round < rounds; ++round) {
    // The encoder takes up to 17 beats ahead of its output, so it is drained
    // too, or the next profile 1 frame waits for a vector buffer and the
    // commit comes after the decoder frame has ended
    env.wait_for([&] { return env.queued() == 0 && env.enc_in.empty() && board.empty(); },
                 400000, "both ingress queues and the encoder to empty");
    if (encoder) {
      push(env, board, enc_frame(env.rng, 1, live, true));
      for (int i = 0; i < 3; ++i) push(env, board, enc_frame(env.rng, 2, steady, true));
    }
    decoder_frame(1, live);
    for (int i = 0; i < 3; ++i) decoder_frame(2, steady);

    env.wait_for(
        [&] {
          return dec_live_started == round + 1 && dec_frame_beats > 2 &&
                 (!encoder || enc_live_started == round + 1);
        },
        400000, "profile 1 frames at both ingresses");
    // Two commits in a row, so the second one targets the bank of the frames
    // in flight
    traffic.hold(env);
    for (int commit = 0; commit < 2; ++commit) {
      live = mixed_profile(env.rng, uniform(env.rng, 2, 8), uniform(env.rng, 150, 255),
                           uniform(env.rng, 0, 1));
      commit_ok(env, 1, live);
      if (commit > 0) continue;
      if (encoder && enc_frame_beats > 0 && enc_profile == 1) ++enc_straddles;
      if (dec_frame_beats > 0 && dec_profile == 1) ++dec_straddles;
    }
    traffic.hold_starts = false;
  }
  env.drain(5000000);
  enc_drain(env, board, 5000000);
  std::printf("commit_live: %d rounds, commits inside a profile 1 frame: decoder %d, encoder %d\n",
              rounds, dec_straddles, enc_straddles);
  require(env, dec_straddles > 0, "no commit landed inside a decoder frame");
  if (encoder) require(env, enc_straddles > 0, "no commit landed inside an encoder frame");

  // An encoder frame held at its egress over two commits to its profile. The
  // second one takes the bank the frame captured, so it must either wait for
  // the frame or find it no longer reading the bank. Either way the frame
  // must come out a codeword of its own entry.
  env.enc_out_ready.shape = ReadyShape{};
  env.dec_out_ready.shape = ReadyShape{};
  const Entry steady_entry = entry_of(env, steady);
  bool waited = false;
  if (encoder) {
    const tkm::Profile v1 = make_profile(8, 255, {223}, -1, 0);
    const tkm::Profile v2 = make_profile(4, 120, {100, 110, 90, 119}, -1, 0);
    const tkm::Profile v3 = make_profile(2, 64, {40, 50}, -1, 2);
    commit_ok(env, 1, v1);
    env.enc_out_ready.hold(false);
    push(env, board, enc_frame(env.rng, 1, v1, true));
    const size_t held_beats = env.enc_in.size();
    env.wait_for([&] { return env.enc_in.size() < held_beats; }, 10000, "the held frame to start");
    env.run(200);
    require(env, !board.empty(), "held encoder frame finished with its egress held");
    require(env, !env.enc_in.empty(),
            "the encoder took a whole l = 8 frame with its egress held, so no frame is in flight");

    // v2 goes to the idle bank
    uint64_t start = env.cycles;
    commit_ok(env, 1, v2);
    std::printf("commit_live: commit of v2 beside the held frame took %llu cycles\n",
                (unsigned long long)(env.cycles - start));

    // v3 goes to the bank of the held frame
    start = env.cycles;
    stage(env, v3);
    reg_write(env, TK_IRS_COMMIT, 1);
    env.run(100);
    uint32_t status = reg_read(env, TK_IRS_STATUS);
    waited = (status & TK_IRS_STATUS_COMMIT_BUSY_MASK) != 0;
    if (waited) {
      reg_write(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);
      stage(env, make_profile(1, 40, {30}, -1, 0));
      reg_write(env, TK_IRS_COMMIT, 2);
      status = reg_read(env, TK_IRS_STATUS);
      require(env, (status & TK_IRS_STATUS_COMMIT_BUSY_MASK) != 0, "the waiting commit ended early");
      require(env, (status & TK_IRS_STATUS_REFUSED_MASK) != 0, "COMMIT while busy not refused");
      require(env, ((status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT) ==
                       TK_IRS_REASON_BUSY,
              "COMMIT while busy refused with STATUS " + hex32(status));
      expect_reg(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK, "IRQ_STATUS after reason 8");
      require(env, read_entry(env, 2) == steady_entry, "reason 8 commit changed PROF(2)");
      require(env, read_entry(env, 1) == entry_of(env, v2), "PROF(1) is not v2 while v3 waits");
    } else {
      std::printf("commit_live: commit of v3 into the bank of the held frame took %llu cycles "
                  "without waiting for it\n", (unsigned long long)(env.cycles - start));
      require(env, read_entry(env, 1) == entry_of(env, v3), "PROF(1) is not v3");
    }

    // The held frame ends as a v1 codeword
    env.enc_out_ready.release();
    status = wait_commit(env, "the release of the held frame");
    if (waited) {
      require(env, (status & TK_IRS_STATUS_REFUSED_MASK) &&
                       ((status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT) ==
                           TK_IRS_REASON_BUSY,
              "STATUS " + hex32(status) + " after the waiting commit, reason 8 not kept");
    }
    enc_drain(env, board);
    require(env, read_entry(env, 1) == entry_of(env, v3), "PROF(1) is not v3 after the held frame");
    commit_ok(env, 1, v3);
    push(env, board, enc_frame(env.rng, 1, v3, true));
    enc_drain(env, board);
  }

  // Back-to-back COMMIT writes, the second refused only if the first still runs
  if (!waited) {
    stage(env, make_profile(5, 150, {130}, -1, 0));
    env.apb_queue(true, TK_IRS_COMMIT, 1);
    env.apb_queue(false, TK_IRS_STATUS, 0);
    env.apb_queue(true, TK_IRS_COMMIT, 2);
    env.wait_for([&env] { return env.apb_idle(); }, 1000, "two commits");
    const uint32_t between = env.last_read();
    const uint32_t status = wait_commit(env, "two commits");
    require(env, (between & TK_IRS_STATUS_COMMIT_BUSY_MASK) != 0,
            "COMMIT_BUSY clear two clocks after COMMIT, reason 8 cannot be reached");
    require(env, ((status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT) ==
                     TK_IRS_REASON_BUSY,
            "COMMIT while busy gave STATUS " + hex32(status));
    require(env, read_entry(env, 2) == steady_entry, "reason 8 commit changed PROF(2)");
  }
  traffic.detach(env);
  require(env, env.apb_wait_cycles == 0, "APB wait states seen");
}

// -----------------------------------------------------------------------------
// Statistics and interrupts
// -----------------------------------------------------------------------------
// One corrected frame against a clear at a swept offset: every counter of the
// frame must read all or nothing, and never keep the count from before
void clear_sweep(Env& env, const tkm::Profile& prof) {
  env.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
  Frame probe = clean_frame(env.rng, 1, prof);
  add_column_errors(env.rng, probe, 3, {0}, false);
  build_beats(env.rng, probe);

  // Calibrate the status arrival
  uint64_t sent_at = env.cycles;
  uint64_t status_at = 0;
  env.sample_hook = [&](const PinsOut& out) {
    if (out.sts_tvalid && env.pins_in().sts_tready && status_at == 0) status_at = env.cycles;
  };
  env.send(probe);
  env.drain();
  const uint64_t delay = status_at - sent_at;
  env.sample_hook = nullptr;

  // Early clears leave the frame counted, late ones clear it
  constexpr int kFirst = -12;
  constexpr int kLast = 8;
  int first_cleared = kLast + 1;
  for (int offset = kFirst; offset <= kLast; ++offset) {
    for (int i = 0; i < 2; ++i) env.send(probe);
    env.drain();
    env.run(4);
    sent_at = env.cycles;
    env.send(probe);
    const uint64_t target = uint64_t(int64_t(sent_at + delay) + offset);
    while (env.cycles + 1 < target) env.cycle();
    env.apb_queue(true, TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
    env.drain();
    env.run(4);
    const uint32_t frames = env.read(TK_IRS_FRAMES_CORRECTED);
    const uint32_t symbols = env.read(TK_IRS_SYMBOLS_CORRECTED);
    const uint32_t hist = env.read(TK_IRS_HIST_T(3));
    const std::string where = "clear at offset " + std::to_string(offset) + " from the status";
    require(env, frames <= 1, where + ": FRAMES_CORRECTED " + std::to_string(frames));
    require(env, symbols == frames * 3 && hist == frames,
            where + ": counters disagree, frames " + std::to_string(frames) + " symbols " +
                std::to_string(symbols) + " HIST_T(3) " + std::to_string(hist));
    if (frames == 0 && first_cleared > kLast) first_cleared = offset;
    require(env, frames == 0 || first_cleared > kLast,
            where + ": frame counted although an earlier clear removed it");
  }
  std::printf("stats_clear: clear sweep, the frame is cleared from offset %d on\n", first_cleared);
  require(env, first_cleared > kFirst && first_cleared <= kLast,
          "the clear sweep never crossed the increment");
  env.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
  env.tally = Tally{};
}

// Counters and the t histogram against the scoreboard over a random run
void test_stats_model(Env& env, const EncOptions& options) {
  env.dec_in_gaps = GapShape{0.02, 8};
  env.dec_out_ready.shape = ReadyShape{0.1, 0.001, 300};
  env.sts_ready.shape = ReadyShape{0.1, 0.001, 300};
  env.watchdog_limit = 30000;
  tkm::Profile profs[8];
  for (int id = 0; id < 8; ++id) {
    profs[id] = mixed_profile(env.rng, uniform(env.rng, 1, 8), uniform(env.rng, 32, 255),
                              uniform(env.rng, 0, 2));
    if (id == 0) profs[id] = make_profile(2, 255, {223}, -1, 0);
    if (id == 1) profs[id] = make_profile(4, 200, {170}, -1, 1);
    if (id == 2) profs[id] = make_profile(2, 255, {252}, 2, 0);
    if (id == 3) {
      profs[id] = make_profile(2, 64, {60}, 2, 0);
      profs[id].erasure_en = env.erasure_built ? 1 : 0;
    }
    commit_ok(env, id, profs[id]);
  }
  EncBoard board;
  tkm::Model model(env.field_poly);
  for (int id = 0; id < 8; ++id) model.commit(id, profs[id]);
  board.model = &model;
  uint64_t enc_frames = 0;
  uint64_t enc_errors = 0;
  const int frames = options.count > 0 ? options.count : 240;
  for (int i = 0; i < frames; ++i) {
    const int id = uniform(env.rng, 0, 9);
    if (id >= 8) {
      env.send(noise_frame(env.rng, 8 + uniform(env.rng, 0, 7), uniform(env.rng, 1, 20)));
      continue;
    }
    const tkm::Profile& prof = profs[id];
    Frame frame = clean_frame(env.rng, id, prof);
    int t = uniform(env.rng, 0, std::min(32, prof.cap + 3));

    // Every eighth frame has two proportional error columns on profile 2,
    // whose rows hold three syndromes each, so the locator is not unique
    if (i % 8 == 7) {
      frame = clean_frame(env.rng, 2, profs[2]);
      add_column_errors(env.rng, frame, 2, {0, 1}, true);
      t = 0;
    }

    // With erasures, row 0 erased at three columns and wrong at a fourth,
    // row 1 wrong at one of the erased columns: no errata locator of row 0
    // generates its syndromes (cause 11)
    if (i % 8 == 3 && env.erasure_built) {
      frame = clean_frame(env.rng, 3, profs[3]);
      std::vector<int> columns(size_t(profs[3].length));
      for (int c = 0; c < profs[3].length; ++c) columns[size_t(c)] = c;
      std::shuffle(columns.begin(), columns.end(), env.rng);
      for (int k : {0, 2, 3}) frame.flags[0][size_t(columns[size_t(k)])] = 1;
      frame.rx[0][size_t(columns[1])] ^= uint8_t(uniform(env.rng, 1, 255));
      frame.rx[1][size_t(columns[0])] ^= uint8_t(uniform(env.rng, 1, 255));
      t = 0;
    }
    if (t > 0) {
      const bool proportional = prof.rows >= 2 && t > t_guaranteed(prof) && uniform(env.rng, 0, 2) == 0;
      std::vector<int> rows_hit;
      for (int r = 0; r < prof.rows; ++r) rows_hit.push_back(r);
      if (proportional) rows_hit = {0, 1};
      add_column_errors(env.rng, frame, t, rows_hit, proportional);
    }
    build_beats(env.rng, frame);
    const int kind = uniform(env.rng, 0, 30);
    if (kind == 0) make_short(env.rng, frame);
    if (kind == 1) make_long(env.rng, frame);
    env.send(frame);

    if (env.encoder_built && uniform(env.rng, 0, 3) == 0) {
      EncFrame enc = enc_frame(env.rng, id, prof, true);
      if (uniform(env.rng, 0, 5) == 0 && enc.in.size() > 1) {
        enc_make_short(enc, uniform(env.rng, 1, int(enc.in.size()) - 1));
        ++enc_errors;
      }
      push(env, board, enc);
      ++enc_frames;
    }
    if (env.queued() > 20) env.wait_for([&env] { return env.queued() < 10; }, 500000, "ingress");
    board.poll(env);
  }
  env.enc_out_ready.hold(true);
  env.drain(10000000);
  env.wait_for([&] { board.poll(env); return board.empty(); }, 1000000, "encoder frames");
  env.enc_out_ready.release();
  env.run(4);
  env.check_stats();
  require(env, model.enc_frames() == enc_frames && model.enc_len_err() == enc_errors,
          "the model encoder counts differ from the test");
  expect_enc_counters(env, enc_frames, enc_errors, "after the random run");
  std::printf("stats_model: frames %llu, causes", (unsigned long long)env.tally.frames);
  for (int cause = 1; cause <= 11; ++cause) {
    std::printf(" %d:%llu", cause, (unsigned long long)env.tally.cause[cause]);
  }
  std::printf(", encoder frames %llu with %llu short\n", (unsigned long long)enc_frames,
              (unsigned long long)enc_errors);
  require(env, env.tally.cause[TK_IRS_CAUSE_AMBIGUOUS] > 0, "no frame failed with cause 10");
  if (env.erasure_built) {
    require(env, env.tally.cause[TK_IRS_CAUSE_CONSISTENT] > 0, "no frame failed with cause 11");
  }

  // A clear empties every counter, the encoder ones included
  env.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
  env.tally = Tally{};
  env.run(4);
  env.check_stats();
  expect_enc_counters(env, 0, 0, "after STATS_CLEAR");
}

// A clear swept across the increment of one frame, with both sinks always ready
void test_stats_clear(Env& env, const EncOptions&) {
  const tkm::Profile prof = make_profile(2, 255, {223}, -1, 0);
  commit_ok(env, 1, prof);
  if (env.encoder_built) {
    EncBoard board;
    for (int i = 0; i < 3; ++i) push(env, board, enc_frame(env.rng, 1, prof, true));
    env.enc_out_ready.hold(true);
    env.wait_for([&] { board.poll(env); return board.empty(); }, 100000, "encoder frames");
    expect_enc_counters(env, 3, 0, "before STATS_CLEAR");
    env.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
    expect_enc_counters(env, 0, 0, "after STATS_CLEAR");
  }
  env.dec_out_ready.hold(true);
  env.sts_ready.hold(true);
  clear_sweep(env, prof);
  env.dec_out_ready.release();
  env.sts_ready.release();
}

// Every reachable event, one enable bit at a time
void test_irq_all(Env& env, const EncOptions&) {
  const tkm::Profile prof = make_profile(2, 64, {48}, 10, 0);
  commit_ok(env, 3, prof);
  EncBoard board;
  env.enc_out_ready.hold(true);

  struct Event {
    uint32_t    mask;
    std::string name;
    std::function<void()> raise;
  };
  std::vector<Event> events = {
      {TK_IRS_IRQ_DEC_FAIL_MASK, "DEC_FAIL",
       [&] {
         Frame frame = clean_frame(env.rng, 3, prof);
         add_column_errors(env.rng, frame, 20, {0, 1}, false);
         frame.must_fail = true;
         build_beats(env.rng, frame);
         env.send(frame);
         env.drain();
       }},
      {TK_IRS_IRQ_LEN_ERR_MASK, "LEN_ERR",
       [&] {
         Frame frame = clean_frame(env.rng, 3, prof);
         build_beats(env.rng, frame);
         make_long(env.rng, frame);
         env.send(frame);
         env.drain();
       }},
      {TK_IRS_IRQ_PROF_ERR_MASK, "PROF_ERR",
       [&] {
         env.send(noise_frame(env.rng, 11, 2));
         env.drain();
       }},
      {TK_IRS_IRQ_REFUSED_MASK, "REFUSED",
       [&] { require(env, commit_raw(env, 4, make_profile(0, 64, {48}, 0, 0)) == 1, "ROWS 0"); }},
  };
  if (env.encoder_built) {
    events.push_back({TK_IRS_IRQ_ENC_LEN_ERR_MASK, "ENC_LEN_ERR", [&] {
                        EncFrame frame = enc_frame(env.rng, 3, prof, true);
                        enc_make_long(env.rng, frame, 2);
                        push(env, board, frame);
                        env.wait_for([&] { board.poll(env); return board.empty(); }, 10000,
                                     "the long encoder frame");
                      }});
  }
  for (const Event& event : events) {
    for (uint32_t enable : {0u, event.mask, TK_IRS_IRQ_ALL_MASK & ~event.mask, TK_IRS_IRQ_ALL_MASK}) {
      reg_write(env, TK_IRS_IRQ_ENABLE, enable);
      event.raise();
      expect_reg(env, TK_IRS_IRQ_STATUS, event.mask, "IRQ_STATUS after " + event.name);
      irq_check(env, event.name + " with IRQ_ENABLE " + hex32(enable));
      reg_write(env, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK & ~event.mask);
      expect_reg(env, TK_IRS_IRQ_STATUS, event.mask, "IRQ_STATUS after W1C of other bits");
      reg_write(env, TK_IRS_IRQ_STATUS, event.mask);
      expect_reg(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after W1C of " + event.name);
      irq_check(env, event.name + " cleared");
    }
  }

  // All at once, then enable bit by bit
  reg_write(env, TK_IRS_IRQ_ENABLE, 0);
  uint32_t all = 0;
  for (const Event& event : events) {
    event.raise();
    all |= event.mask;
  }
  expect_reg(env, TK_IRS_IRQ_STATUS, all, "IRQ_STATUS after every event");
  for (int bit = 0; bit < 6; ++bit) {
    reg_write(env, TK_IRS_IRQ_ENABLE, 1u << bit);
    irq_check(env, "IRQ_ENABLE bit " + std::to_string(bit));
  }
  reg_write(env, TK_IRS_IRQ_STATUS, all);
  reg_write(env, TK_IRS_IRQ_ENABLE, 0);
  std::printf("irq_all: %zu events raised, SATURATED needs 2^32 events and is not reached\n",
              events.size());
}

// -----------------------------------------------------------------------------
// Build options
// -----------------------------------------------------------------------------
void test_build_options(Env& env, const EncOptions& options) {
  const uint32_t build = reg_read(env, TK_IRS_BUILD);
  std::printf("build_options: build %s, BUILD %s, engines %d, field 0x%03x\n",
              options.build.c_str(), hex32(build).c_str(), env.engines, env.field_poly);
  const uint32_t want = expected_build(env, options);
  require(env, build == want, "BUILD reads " + hex32(build) + ", expected " + hex32(want) +
                                  " for " + options.build);
  require(env, env.engines >= 1, "BUILD.ENGINES is 0");
  require(env, (env.field_poly & 1u) != 0, "BUILD.FIELD_POLY has no constant term");

  const tkm::Profile prof = make_profile(3, 128, {112, 100, 120}, -1, 0);
  tkm::Profile flagged = prof;
  flagged.erasure_en = 1;
  commit_ok(env, 2, flagged);
  const uint32_t cfg = reg_read(env, TK_IRS_PROF_CFG(2));
  require(env, ((cfg & TK_IRS_CFG_ERASURE_EN_MASK) != 0) == options.erasure_expected(),
          "PROF_CFG.ERASURE_EN reads " + hex32(cfg));

  // Encoder ports
  EncBoard board;
  env.enc_out_ready.hold(true);
  if (!env.encoder_built) {
    for (int i = 0; i < 3; ++i) {
      EncFrame frame = enc_frame(env.rng, 2, prof, true);
      if (i == 1) enc_make_short(frame, 1);
      for (const EncBeat& beat : frame.in) env.enc_in.push_back(beat);
    }
    const size_t queued = env.enc_in.size();
    for (int i = 0; i < 500; ++i) {
      env.cycle();
      require(env, !env.pins_out().enc_in_tready, "enc_in_tready_o high without the encoder");
      require(env, !env.pins_out().enc_out_tvalid, "enc_out_tvalid_o high without the encoder");
    }
    require(env, env.enc_in.size() == queued, "encoder ingress took a beat");
    env.enc_in.clear();
    expect_enc_counters(env, 0, 0, "without the encoder");
    expect_reg(env, TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS without the encoder");
  } else {
    push(env, board, enc_frame(env.rng, 2, flagged, true));
    env.wait_for([&] { board.poll(env); return board.empty(); }, 10000, "an encoder frame");
    expect_enc_counters(env, 1, 0, "after one encoder frame");
  }
  env.enc_out_ready.release();

  // Flags on a profile with ERASURE_EN set. Without erasure support the
  // harness model decodes them as unflagged, and ERASURES stays 0. Erasure
  // decoding itself is the subject of the erasures test.
  if (env.erasure_built) return;
  tkm::Profile raw = flagged;
  raw.cap = t_guaranteed(raw) + 4;
  commit_ok(env, 3, raw);
  uint64_t flags_sent = 0;
  env.on_frame_done = [&](const Pending& pending) {
    const tkm::Status st = tkm::unpack_status(pending.status);
    require(env, st.erasures == 0, "ERASURES " + std::to_string(st.erasures) + " without erasures");
    for (const auto& beat : pending.beats) require(env, beat.flags == 0, "egress ERASE set");
  };
  for (int i = 0; i < 24; ++i) {
    const int id = i & 1 ? 3 : 2;
    const tkm::Profile& use = i & 1 ? raw : flagged;
    Frame frame = clean_frame(env.rng, id, use);
    const int t = uniform(env.rng, 0, use.cap + 4);
    if (t > 0) add_column_errors(env.rng, frame, t, {0, 1, 2}, false);
    add_erasures(env.rng, frame, uniform(env.rng, 1, 12), uniform(env.rng, 0, 1) != 0);
    build_beats(env.rng, frame);
    for (const auto& row : frame.flags) {
      for (uint8_t flag : row) flags_sent += flag;
    }
    env.send(frame);
  }
  env.drain();
  env.on_frame_done = nullptr;
  env.run(4);
  expect_reg(env, TK_IRS_ERASURES, 0, "ERASURES counter");
  env.check_stats();
  std::printf("build_options: %llu flags sent, %llu erasures counted, %llu frames failed\n",
              (unsigned long long)flags_sent, (unsigned long long)env.tally.erasures,
              (unsigned long long)env.tally.outcome[tkm::kOutFailed]);
  require(env, env.tally.outcome[tkm::kOutFailed] > 0, "no failed frame forwarded raw");
}

// -----------------------------------------------------------------------------
// Registry and runner
// -----------------------------------------------------------------------------
const std::map<std::string, EncTestFn>& enc_registry() {
  static const std::map<std::string, EncTestFn> tests = {
      {"enc_selfcheck", test_enc_selfcheck},
      {"enc_codeword", test_enc_codeword},
      {"enc_loopback", test_enc_loopback},
      {"enc_rate", test_enc_rate},
      {"enc_header", test_enc_header},
      {"enc_backpressure", test_enc_backpressure},
      {"enc_reset", test_enc_reset},
      {"enc_length", test_enc_length},
      {"enc_reuse", test_enc_reuse},
      {"regs_fields", test_regs_fields},
      {"regs_refuse", test_regs_refuse},
      {"regs_staging", test_regs_staging},
      {"commit_live", test_commit_live},
      {"stats_model", test_stats_model},
      {"stats_clear", test_stats_clear},
      {"irq_all", test_irq_all},
      {"build_options", test_build_options},
  };
  return tests;
}

}  // namespace

bool encoder_test_known(const std::string& test) {
  return enc_registry().count(test) != 0;
}

int run_encoder_test(int argc, char** argv) {
  EncOptions options;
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
    } else if (arg == "--build") {
      options.build = value();
    }
  }
  const std::string name = options.name.empty() ? options.test : options.name;
  const auto found = enc_registry().find(options.test);
  if (found == enc_registry().end()) {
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
      if (!env.enc_out.empty()) env.fail("encoder output after the test ended");
      env.check_lambda_coverage();
      if (env.apb_wait_cycles != 0) {
        env.fail("APB access phases with a wait state: " + std::to_string(env.apb_wait_cycles));
      }
    } catch (const TestFailure& error) {
      failure = error.what();
    }
    env.report_rate(name);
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
