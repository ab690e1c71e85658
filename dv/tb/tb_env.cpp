// =============================================================================
// tb_env.cpp : drivers, monitors and scoreboard around tk_irs_top
// =============================================================================
#include "tb_env.h"

#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "tb_regs.h"

namespace tb {

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
bool ReadyGen::next(Rng& rng) {
  if (held_) return level_;
  if (stall_left_ > 0) {
    --stall_left_;
    return false;
  }
  if (shape.stall > 0.0 && chance(rng, shape.stall)) {
    stall_left_ = uniform(rng, 1, std::max(1, shape.stall_max)) - 1;
    return false;
  }
  return !(shape.low > 0.0 && chance(rng, shape.low));
}

std::string status_text(uint64_t record) {
  const tkm::Status st = tkm::unpack_status(record);
  char text[200];
  std::snprintf(text, sizeof text,
                "seq %d profile %d outcome %d cause %d t %d erasures %d corrected %d header %d "
                "hdr_fixed %d trial %d (0x%016llx)",
                st.seq, st.profile, st.outcome, st.cause, st.t, st.erasures, st.corrected,
                st.header, st.hdr_fixed, st.trial, static_cast<unsigned long long>(record));
  return text;
}

namespace {

std::string beat_text(const tkm::OutBeat& beat) {
  std::string text;
  char byte[4];
  for (int k = 15; k >= 0; --k) {
    std::snprintf(byte, sizeof byte, "%02x", beat.data[k]);
    text += byte;
  }
  char tail[64];
  std::snprintf(tail, sizeof tail, " flags %04x mark %d header %d last %d", beat.flags,
                beat.mark ? 1 : 0, beat.header ? 1 : 0, beat.last ? 1 : 0);
  return text + tail;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

// -----------------------------------------------------------------------------
// Construction and power-on
// -----------------------------------------------------------------------------
Env::Env(int argc, char** argv, uint64_t seed)
    : rng(seed),
      trace_(std::getenv("TB_TRACE") != nullptr),
      dut_(make_dut(argc, argv)),
      start_(std::chrono::steady_clock::now()) {
  in_.rst_n = false;
  run(4);
  release_reset();

  build = read(TK_IRS_BUILD);
  field_poly = 0x100u | ((build & TK_IRS_BUILD_FIELD_POLY_MASK) >> TK_IRS_BUILD_FIELD_POLY_SHIFT);
  engines = int((build & TK_IRS_BUILD_ENGINES_MASK) >> TK_IRS_BUILD_ENGINES_SHIFT);
  encoder_built = (build & TK_IRS_BUILD_ENCODER_EN_MASK) != 0;
  erasure_built = (build & TK_IRS_BUILD_ERASURE_EN_MASK) != 0;
  model_ = tkm::Model(field_poly, tkm::Build{erasure_built, encoder_built});
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]) == "--model-only") model_only = true;
  }
  if (model_only) std::printf("model-only run: frames checked against the model, not the RTL\n");
}

Env::~Env() {
  dut_->finish();
}

void Env::fail(const std::string& message) {
  const size_t end = message.find('\n');
  const std::string stamp = " (cycle " + std::to_string(cycles) + ")";
  if (end == std::string::npos) throw TestFailure(message + stamp);
  throw TestFailure(message.substr(0, end) + stamp + message.substr(end));
}

void Env::report_rate(const std::string& name) const {
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start_).count();
  std::printf("%s: %llu cycles in %.2f s, %.0f simulated cycles per second\n", name.c_str(),
              static_cast<unsigned long long>(cycles), seconds,
              seconds > 0.0 ? double(cycles) / seconds : 0.0);
}

// -----------------------------------------------------------------------------
// Clock
// -----------------------------------------------------------------------------
void Env::cycle() {
  const bool was_active = active();
  drive_inputs();
  if (drive_hook) drive_hook(in_);
  dut_->drive(in_);
  dut_->settle();
  out_ = dut_->sample();
  if (dut_->assertion_failed()) fail("assertion failed in the RTL");

  if (!active()) {
    if (cycles > 0) check_quiet();
  } else {
    if (was_active) check_holds();
    observe();
  }
  if (sample_hook) sample_hook(out_);
  prev_out_ = out_;
  prev_in_ = in_;

  dut_->rise();
  ++cycles;

  // At power-on a flop reset through the synchronizer sees no reset edge in a
  // two-state simulator until the first clock, so checks on the ports and the
  // RTL assertions start after that clock.
  if (cycles == 1 && dut_->assertion_failed()) {
    std::printf("power-on: RTL assertion reports before the first clock are discarded\n");
    dut_->clear_assertions();
  }
  if (in_.rst_n && edges_since_release_ < 2) ++edges_since_release_;

  if ((!idle() || !apb_idle()) && cycles - last_progress_ > watchdog_limit) {
    fail("watchdog, no transfer for " + std::to_string(watchdog_limit) +
         " cycles with work pending (" + std::to_string(pending_.size()) + " frames open, " +
         std::to_string(in_frames_.size()) + " queued)");
  }
}

void Env::run(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) cycle();
}

void Env::wait_for(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = cycles;
  while (!done()) {
    if (cycles - start > limit) fail("timeout waiting for " + what);
    cycle();
  }
}

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
void Env::assert_reset() {
  in_.rst_n = false;
  edges_since_release_ = 0;
  flush();

  // Assertion is asynchronous, so the ports must be quiet before any edge
  drive_inputs();
  dut_->drive(in_);
  dut_->settle();
  out_ = dut_->sample();
  check_quiet();
}

void Env::release_reset() {
  in_.rst_n = true;
  edges_since_release_ = 0;
  last_progress_ = cycles;
  run(2);
}

void Env::reset(int low_cycles) {
  assert_reset();
  run(low_cycles);
  release_reset();
}

void Env::flush() {
  in_frames_.clear();
  in_beat_ = 0;
  in_presenting_ = false;
  in_gap_left_ = 0;
  in_frame_open_ = false;
  pending_.clear();
  status_order_.clear();
  data_order_.clear();
  apb_ops_.clear();
  apb_phase_ = 0;
  enc_in.clear();
  tb_seq_ = 0;
  sts_ever_low_ = false;
  hdr_cfg_due_ = false;
  hdr_trial_due_ = false;
  hdr_trial_[0] = hdr_trial_[1] = 0;
  staged_trial_[0] = staged_trial_[1] = 0;
  trial_staged_ = false;
  for (bool& flag : committed_) flag = false;
  model_ = tkm::Model(field_poly, tkm::Build{erasure_built, encoder_built});
  tally = Tally{};
}

void Env::check_quiet() {
  std::string loud;
  if (out_.dec_in_tready) loud += " dec_in_tready_o";
  if (out_.dec_out_tvalid) loud += " dec_out_tvalid_o";
  if (out_.sts_tvalid) loud += " sts_tvalid_o";
  if (out_.apb_pready) loud += " apb_pready_o";
  if (out_.irq) loud += " irq_o";
  if (out_.enc_in_tready) loud += " enc_in_tready_o";
  if (out_.enc_out_tvalid) loud += " enc_out_tvalid_o";
  if (!loud.empty()) fail("high while in reset:" + loud);
}

// -----------------------------------------------------------------------------
// Drivers
// -----------------------------------------------------------------------------
void Env::drive_inputs() {
  const bool live = active();

  // Decoder ingress
  in_.dec_in_tvalid = false;
  if (live && !in_frames_.empty()) {
    if (!in_presenting_) {
      if (in_gap_left_ > 0) {
        --in_gap_left_;
      } else {
        in_presenting_ = true;
      }
    }
    if (in_presenting_) {
      const tkm::InBeat& beat = in_frames_.front().beats[in_beat_];
      in_.dec_in_tvalid = true;
      in_.dec_in_tdata = beat.data;
      in_.dec_in_tuser = uint32_t(beat.flags) |
                         ((uint32_t(beat.profile) << TK_IRS_DEC_IN_PROFILE_SHIFT) &
                          TK_IRS_DEC_IN_PROFILE_MASK) |
                         (beat.header ? TK_IRS_DEC_IN_HEADER_MASK : 0u);
      uint64_t rel = 0;
      for (int k = 0; k < tkm::kLanes; ++k) {
        rel |= uint64_t(beat.rel[size_t(k)] & tkm::kRelMax) << (TK_IRS_DEC_IN_REL_W * unsigned(k));
      }
      in_.dec_in_rel = rel;
      in_.dec_in_tlast = beat.last;
    }
  }
  if (!in_.dec_in_tvalid) in_.dec_in_tlast = false;

  // Egress and status backpressure
  in_.dec_out_tready = dec_out_ready.next(rng);
  if (data_after_status && !model_only &&
      (data_order_.empty() || !data_order_.front()->status_seen)) {
    in_.dec_out_tready = false;
  }
  in_.sts_tready = sts_ready.next(rng);
  in_.enc_out_tready = enc_out_ready.next(rng);

  // Registers
  if (!live) apb_phase_ = 0;
  if (live && apb_phase_ == 0 && !apb_ops_.empty()) apb_phase_ = 1;
  in_.apb_psel = apb_phase_ != 0;
  in_.apb_penable = apb_phase_ == 2;
  in_.apb_pstrb = 0xf;
  in_.apb_pprot = 0;
  if (apb_phase_ != 0) {
    const ApbOp& op = apb_ops_.front();
    in_.apb_pwrite = op.write;
    in_.apb_paddr = op.addr;
    in_.apb_pwdata = op.write ? op.data : 0;
  }

  // Encoder ingress
  in_.enc_in_tvalid = live && !enc_in.empty();
  if (in_.enc_in_tvalid) {
    in_.enc_in_tdata = enc_in.front().data;
    in_.enc_in_tuser = enc_in.front().user;
    in_.enc_in_tlast = enc_in.front().last;
  } else {
    in_.enc_in_tlast = false;
  }
}

void Env::apb_queue(bool write, uint32_t addr, uint32_t data) {
  apb_ops_.push_back(ApbOp{write, addr, data});
}

uint32_t Env::read(uint32_t addr) {
  apb_queue(false, addr, 0);
  wait_for([this] { return apb_idle(); }, 200000, "APB read of " + hex32(addr));
  return apb_last_read_;
}

void Env::write(uint32_t addr, uint32_t data) {
  apb_queue(true, addr, data);
  wait_for([this] { return apb_idle(); }, 200000, "APB write of " + hex32(addr));
}

// -----------------------------------------------------------------------------
// Monitors
// -----------------------------------------------------------------------------
void Env::check_holds() {
  if (prev_out_.dec_out_tvalid && !prev_in_.dec_out_tready) {
    if (!out_.dec_out_tvalid) fail("dec_out_tvalid_o dropped before the transfer");
    if (out_.dec_out_tdata != prev_out_.dec_out_tdata ||
        out_.dec_out_tuser != prev_out_.dec_out_tuser ||
        out_.dec_out_tlast != prev_out_.dec_out_tlast) {
      fail("dec_out payload changed while waiting for ready");
    }
  }
  if (prev_out_.sts_tvalid && !prev_in_.sts_tready) {
    if (!out_.sts_tvalid) fail("sts_tvalid_o dropped before the transfer");
    if (out_.sts_tdata != prev_out_.sts_tdata) fail("sts payload changed while waiting for ready");
  }
  if (prev_out_.enc_out_tvalid && !prev_in_.enc_out_tready) {
    if (!out_.enc_out_tvalid) fail("enc_out_tvalid_o dropped before the transfer");
    if (out_.enc_out_tdata != prev_out_.enc_out_tdata ||
        out_.enc_out_tuser != prev_out_.enc_out_tuser ||
        out_.enc_out_tlast != prev_out_.enc_out_tlast) {
      fail("enc_out payload changed while waiting for ready");
    }
  }
}

void Env::observe() {
  // Registers
  if (apb_phase_ == 1) {
    apb_phase_ = 2;
    apb_wait_ = 0;
  } else if (apb_phase_ == 2) {
    const ApbOp op = apb_ops_.front();
    if (out_.apb_pready) {
      if (out_.apb_pslverr) fail("apb_pslverr_o high at " + hex32(op.addr));
      if (!op.write) apb_last_read_ = out_.apb_prdata;
      if (op.write && op.addr == TK_IRS_HDR_CFG) {
        hdr_cfg_due_ = true;
        hdr_cfg_next_ = op.data;
      }
      if (op.write && (op.addr == TK_IRS_HDR_TRIAL0 || op.addr == TK_IRS_HDR_TRIAL1)) {
        hdr_trial_due_ = true;
        hdr_trial_[op.addr == TK_IRS_HDR_TRIAL1 ? 1 : 0] = op.data;
      }
      if (op.write && op.addr == TK_IRS_STAGE_TRIAL0) staged_trial_[0] = op.data;
      if (op.write && op.addr == TK_IRS_STAGE_TRIAL1) staged_trial_[1] = op.data;
      if (op.write && (op.addr == TK_IRS_STAGE_TRIAL0 || op.addr == TK_IRS_STAGE_TRIAL1)) {
        trial_staged_ = true;
      }
      apb_ops_.pop_front();
      apb_phase_ = 0;
      ++apb_done_count_;
      last_progress_ = cycles;
    } else {
      ++apb_wait_;
      ++apb_wait_cycles;
      if (!(op.write && op.addr == TK_IRS_COMMIT)) {
        fail("apb_pready_o low in the access phase at " + hex32(op.addr));
      }
    }
  }

  // Status before data, so a record and a first beat in one clock pass
  if (!in_.sts_tready) sts_ever_low_ = true;
  if (out_.sts_tvalid && in_.sts_tready) {
    last_progress_ = cycles;
    if (!model_only) status_seen(out_.sts_tdata);
  }
  if (out_.dec_out_tvalid && in_.dec_out_tready) {
    last_progress_ = cycles;
    tkm::OutBeat beat;
    beat.data = out_.dec_out_tdata;
    beat.flags = uint16_t(out_.dec_out_tuser & TK_IRS_DEC_OUT_ERASE_MASK);
    beat.mark = (out_.dec_out_tuser & TK_IRS_DEC_OUT_MARK_MASK) != 0;
    beat.header = (out_.dec_out_tuser & TK_IRS_DEC_OUT_HEADER_MASK) != 0;
    beat.last = out_.dec_out_tlast;
    if (out_.dec_out_tuser &
        ~(TK_IRS_DEC_OUT_ERASE_MASK | TK_IRS_DEC_OUT_MARK_MASK | TK_IRS_DEC_OUT_HEADER_MASK)) {
      fail("dec_out_tuser_o has bits above HEADER");
    }
    if (!model_only) data_seen(beat);
  }

  // Decoder ingress
  if (in_frame_open_ && !out_.dec_in_tready) fail("dec_in_tready_o low inside a frame");
  if (in_.dec_in_tvalid && out_.dec_in_tready) {
    last_progress_ = cycles;
    Frame& frame = in_frames_.front();
    if (in_beat_ == 0) {
      frame_started(frame);
      last_first_beat_cycle_ = cycles;
      in_frame_open_ = true;
    }
    const bool last = frame.beats[in_beat_].last;
    in_presenting_ = false;
    if (dec_in_gaps.gap > 0.0 && chance(rng, dec_in_gaps.gap)) {
      in_gap_left_ = uniform(rng, 1, std::max(1, dec_in_gaps.gap_max));
    }
    if (last) {
      pending_.back()->last_in_cycle = cycles;
      pending_.back()->in_done = true;
      if (model_only) pending_.back()->last_out_cycle = cycles;
      in_frame_open_ = false;
      in_frames_.pop_front();
      in_beat_ = 0;
    } else {
      ++in_beat_;
    }
  }

  if (model_only) {
    try_complete();
  } else {
    check_locate();
  }

  // A frame whose first beat goes in with the HDR_CFG write keeps the old value
  if (hdr_cfg_due_) {
    model_.set_hdr_cfg(tkm::hdr_cfg_of(hdr_cfg_next_));
    hdr_cfg_due_ = false;
  }
  if (hdr_trial_due_) {
    model_.set_hdr_trial(trial_cfg(hdr_trial_[0], hdr_trial_[1]));
    hdr_trial_due_ = false;
  }

  // Encoder streams
  if (in_.enc_in_tvalid && out_.enc_in_tready) {
    last_progress_ = cycles;
    enc_in.pop_front();
  }
  if (out_.enc_out_tvalid && in_.enc_out_tready) {
    last_progress_ = cycles;
    if (out_.enc_out_rel != 0xFFFFFFFFFFFFull) {
      char text[40];
      std::snprintf(text, sizeof text, "0x%012llx", static_cast<unsigned long long>(out_.enc_out_rel));
      fail(std::string("enc_out REL ") + text + " on an encoder beat, every lane must be 7");
    }
    enc_out.push_back(EncBeat{out_.enc_out_tdata, out_.enc_out_tuser, out_.enc_out_tlast});
  }
}

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
void Env::send(Frame frame) {
  if (frame.beats.empty()) build_beats(rng, frame);
  in_frames_.push_back(std::move(frame));
}

bool Env::idle() const {
  return in_frames_.empty() && pending_.empty() && enc_in.empty();
}

void Env::drain(uint64_t limit) {
  if (limit == 0) limit = 2000000;
  wait_for([this] { return idle() && apb_idle(); }, limit, "the decoder to drain");
}

void Env::expect_silence(uint64_t count) {
  run(count);
}

void Env::frame_started(Frame& frame) {
  auto pending = std::make_shared<Pending>();
  pending->frame = frame;
  pending->seq = tb_seq_++;
  pending->expected = model_.frame(frame.beats);
  if (frame.header) {
    pending->committed = pending->expected.has_profile;
    pending->prof = pending->expected.prof;
  } else {
    pending->committed = committed_[frame.profile];
    if (pending->committed) pending->prof = model_.profile(frame.profile);
  }
  pending->first_in_cycle = cycles;
  if (trace_) {
    std::printf("[%llu] frame seq %u profile %d kind %d beats %zu expected %s\n",
                static_cast<unsigned long long>(cycles), pending->seq, frame.profile,
                static_cast<int>(frame.kind), frame.beats.size(),
                status_text(pending->expected.status).c_str());
  }
  pending_.push_back(pending);
  if (model_only) {
    pending->status_seen = true;
    pending->status = pending->expected.status;
    pending->status_cycle = cycles;
    pending->beats = pending->expected.beats;
    return;
  }
  status_order_.push_back(pending);
  if (!pending->expected.beats.empty()) data_order_.push_back(pending);
}

void Env::status_seen(uint64_t record) {
  if (status_order_.empty()) fail("status record with no open frame: " + status_text(record));
  auto pending = status_order_.front();
  status_order_.pop_front();
  pending->status_seen = true;
  pending->status = record;
  pending->status_cycle = cycles;
  if (record != pending->expected.status) {
    fail("status mismatch on seq " + std::to_string(pending->seq) + " " + pending->frame.name +
         "\n  expected " + status_text(pending->expected.status) + "\n  seen     " +
         status_text(record));
  }
  try_complete();
}

void Env::data_seen(const tkm::OutBeat& beat) {
  if (data_order_.empty()) fail("data beat with no open frame: " + beat_text(beat));
  auto pending = data_order_.front();
  const size_t index = pending->beats.size();
  if (index == 0 && !sts_ever_low_ && !pending->status_seen) {
    fail("first data beat of seq " + std::to_string(pending->seq) + " before its status record");
  }
  const tkm::OutBeat& want = pending->expected.beats[index];
  if (beat.data != want.data || beat.flags != want.flags || beat.mark != want.mark ||
      beat.header != want.header || beat.last != want.last) {
    fail("data mismatch on seq " + std::to_string(pending->seq) + " beat " +
         std::to_string(index) + " of " + std::to_string(pending->expected.beats.size()) +
         "\n  expected " + beat_text(want) + "\n  seen     " + beat_text(beat) +
         "\n  status   " + status_text(pending->expected.status));
  }
  pending->beats.push_back(beat);
  if (pending->beats.size() == pending->expected.beats.size()) {
    pending->last_out_cycle = cycles;
    data_order_.pop_front();
  }
  try_complete();
}

void Env::try_complete() {
  while (!pending_.empty()) {
    Pending& head = *pending_.front();
    if (!head.status_seen || head.beats.size() != head.expected.beats.size()) break;
    if (model_only && !head.in_done) break;
    complete(head);
    pending_.pop_front();
  }
}

void Env::complete(Pending& pending) {
  const tkm::Status st = tkm::unpack_status(pending.status);
  const Frame& frame = pending.frame;
  const std::string where = "seq " + std::to_string(pending.seq) +
                            (frame.name.empty() ? "" : " (" + frame.name + ")");

  // Counters mirrored for the statistics registers
  ++tally.frames;
  ++tally.outcome[st.outcome & 7];
  if (st.outcome == tkm::kOutCorrected) ++corrected_frames_;
  if (st.outcome == tkm::kOutFailed) ++tally.cause[st.cause & 15];
  if (st.outcome == tkm::kOutCorrected && st.t <= 32) ++tally.hist_t[st.t];
  tally.symbols_corrected += uint64_t(st.corrected);
  tally.erasures += uint64_t(st.erasures);
  tally.trials_run += uint64_t(st.trial);
  ++tally.by_trial[st.trial & 3];
  if (st.outcome == tkm::kOutCorrected && st.trial > 0) ++tally.frames_trial;
  if (!pending.beats.empty()) tally.latency.push_back(pending.last_out_cycle - pending.last_in_cycle);

  // Checks that do not lean on the model
  if (st.seq != pending.seq) fail("SEQ " + std::to_string(st.seq) + " on " + where);
  if (st.profile != frame.profile) fail("PROFILE field wrong on " + where);
  if (pending.status & TK_IRS_STS_RESERVED_MASK) fail("reserved status bits set on " + where);
  if (st.header != (frame.header ? 1 : 0)) fail("HEADER field wrong on " + where);
  if (!frame.header && st.hdr_fixed != 0) fail("HDR_FIXED set on a committed-profile frame, " + where);

  // The profile beat of a header frame, then data beats only
  std::vector<tkm::OutBeat> data = pending.beats;
  if (frame.header && !data.empty()) {
    const tkm::OutBeat& head = data.front();
    if (!head.header || head.last || head.flags != 0) fail("header beat wrong on " + where);
    data.erase(data.begin());
  }
  for (const auto& beat : data) {
    if (beat.header) fail("HEADER set on a data beat of " + where);
  }

  int want_outcome = -1;
  if (frame.header) {
    if (!pending.committed) {
      if (!data.empty()) fail("data beats for a header frame without a profile, " + where);
      if (on_frame_done) on_frame_done(pending);
      return;
    }
    // Inside the header's radius the header gives the sent profile
    const tkm::Profile& got = pending.prof;
    bool same = got.rows == frame.prof.rows && got.length == frame.prof.length;
    for (int r = 0; r < frame.prof.rows; ++r) same = same && got.dim[r] == frame.prof.dim[r];
    if (frame.hdr_errors <= tkm::kHdrT && frame.beats.size() > size_t(tkm::kHdrBeats)) {
      if (!same) fail("header decoded to another profile, " + where);
      if (st.hdr_fixed != frame.hdr_errors) {
        fail("HDR_FIXED " + std::to_string(st.hdr_fixed) + " for " +
             std::to_string(frame.hdr_errors) + " header errors, " + where);
      }
    }
    if (!same) {
      if (on_frame_done) on_frame_done(pending);
      return;
    }
  } else if (!pending.committed) {
    want_outcome = tkm::kOutProfile;
  }
  if (pending.committed && frame.kind == Kind::kShort) {
    want_outcome = tkm::kOutShort;
  } else if (pending.committed && frame.kind == Kind::kLong) {
    want_outcome = tkm::kOutLong;
  }
  if (want_outcome >= 0 && st.outcome != want_outcome) {
    fail("outcome " + std::to_string(st.outcome) + " instead of " + std::to_string(want_outcome) +
         " on " + where);
  }
  if (want_outcome >= 0 && !pending.beats.empty()) fail("data beats for a bad frame, " + where);
  if (frame.kind != Kind::kGood || !pending.committed) {
    if (on_frame_done) on_frame_done(pending);
    return;
  }

  const tkm::Profile& prof = pending.prof;
  const bool success = st.outcome == tkm::kOutClean || st.outcome == tkm::kOutCorrected;
  const bool erasures_on = prof.erasure_en != 0;
  const Errata errata = errata_of(frame, prof, erasures_on);

  // ERASURES counts the flags taken, overflow frames included, and every row
  // of the last trial's columns
  const int trial = st.trial;
  const int trial_erase = trial > 0 ? prof.trial.erase[trial - 1] : 0;
  const int want_erasures = errata.flags_taken + prof.rows * trial_erase;
  if (st.erasures != want_erasures) {
    fail("ERASURES " + std::to_string(st.erasures) + " for " + std::to_string(errata.flags_taken) +
         " flags taken and trial " + std::to_string(trial) + ", " + where + ": " +
         status_text(pending.status));
  }
  check_trial(pending, st, where);
  std::vector<int> trial_cols;
  if (trial > 0) trial_cols = ranked_trial_columns(frame, prof, erasures_on, trial);
  if (errata.overflow && (st.outcome != tkm::kOutFailed || st.cause != tkm::kCauseOverflow)) {
    fail("erasure overflow not failed with cause 9, " + where + ": " + status_text(pending.status));
  }

  if (success) {
    const Rows info = unpack_info(prof, data);
    for (const auto& beat : data) {
      if (beat.flags || beat.mark) fail("flags or MARK on a decoded frame, " + where);
    }

    // Re-encoded output against the received frame, within the radius of
    // the deciding pass outside the flags and the trial's columns
    Rows words(prof.rows);
    for (int r = 0; r < prof.rows; ++r) words[r] = tkm::encode(info[r], prof.length, prof.dim[r]);
    std::vector<bool> trial_column(size_t(prof.length), false);
    for (int c : trial_cols) trial_column[size_t(c)] = true;
    int columns = 0;
    for (int c = 0; c < prof.length; ++c) {
      bool differs = false;
      for (int r = 0; r < prof.rows; ++r) {
        const Row& word = words[r];
        const bool erased = (erasures_on && frame.flags[r][c]) || trial_column[size_t(c)];
        if (!erased && word[c] != frame.rx[r][c]) differs = true;
      }
      if (differs) ++columns;
    }
    const int radius = trial > 0 ? trial_radius_of(prof, errata, trial) : prof.cap;
    if (columns > radius) {
      fail("declared success differs from the received frame in " + std::to_string(columns) +
           " columns outside its erasures, radius " + std::to_string(radius) + " of pass " +
           std::to_string(trial) + ", " + where);
    }
    if (trial > 0) ++tally.trial_checks;

    if (frame.truth) {
      ++tally.with_truth;
      if (info == frame.info) {
        ++tally.decoded;
        ++tally.decoded_by_trial[trial & 3];
      } else {
        ++tally.miscorrected;
      }
    }

    // Single-row decodes inside the radius of every row
    if (frame.galois && errata.within) {
      for (int r = 0; r < prof.rows; ++r) {
        if (!frame.galois_ok[r]) fail("galois failed row " + std::to_string(r) + " inside its radius");
        Row expect;
        for (int c = prof.length - 1; c >= prof.length - prof.dim[r]; --c) {
          expect.push_back(frame.galois_cw[r][c]);
        }
        if (info[r] != expect) fail("row " + std::to_string(r) + " differs from galois, " + where);
      }
    }
  } else if (st.outcome == tkm::kOutFailed) {
    if (frame.truth) {
      ++tally.with_truth;
      ++tally.declared_failed;
    }
    if (prof.policy == tkm::kPolicyDrop && !data.empty()) {
      fail("failed frame under drop policy sent data, " + where);
    }
    for (const auto& beat : data) {
      if (beat.mark != (prof.policy == tkm::kPolicyMarked)) fail("MARK wrong on " + where);
    }

    // Forwarded frames carry the received information and the received
    // flags, whatever the erasure enable, and never a trial column that was
    // not flagged. A build without erasures stores no flags, so ERASE is 0.
    if (prof.policy != tkm::kPolicyDrop) {
      Rows received(prof.rows);
      Rows flags(prof.rows);
      for (int r = 0; r < prof.rows; ++r) {
        for (int c = prof.length - 1; c >= prof.length - prof.dim[r]; --c) {
          received[r].push_back(frame.rx[r][c]);
          flags[r].push_back(erasure_built ? frame.flags[r][c] : 0);
        }
      }
      if (unpack_info(prof, data) != received) {
        fail("forwarded failed frame differs from the received information, " + where);
      }
      if (unpack_info_flags(prof, data) != flags) {
        fail("ERASE bits of a forwarded failed frame differ from the received flags, " + where);
      }
    }
  } else {
    fail("outcome " + std::to_string(st.outcome) + " on a good frame, " + where);
  }

  // Inside the radius of every row, errors counted twice and erasures once
  if (frame.truth && errata.within) {
    if (!success || unpack_info(prof, data) != frame.info) {
      fail(std::to_string(errata.columns) + " error columns and " +
           std::to_string(errata.flags_taken) + " erasures inside the radius, not decoded, " +
           where + ": " + status_text(pending.status));
    }
    const int want = errata.changed == 0 ? tkm::kOutClean : tkm::kOutCorrected;
    if (st.outcome != want || st.t != errata.columns || st.corrected != errata.changed ||
        st.trial != 0) {
      fail("status of a frame inside the radius is wrong, " + where + ": " +
           status_text(pending.status) + ", expected T " + std::to_string(errata.columns) +
           " CORRECTED " + std::to_string(errata.changed) + " TRIAL 0");
    }
  }
  if (frame.must_fail && st.outcome != tkm::kOutFailed) fail("frame declared success, " + where);
  if (frame.must_decode && (!success || unpack_info(prof, data) != frame.info)) {
    fail("frame that must decode was not decoded, " + where + ": " + status_text(pending.status));
  }
  if (frame.want_cause >= 0 && (st.outcome != tkm::kOutFailed || st.cause != frame.want_cause)) {
    fail("expected failure with cause " + std::to_string(frame.want_cause) + ", " + where + ": " +
         status_text(pending.status));
  }

  if (on_frame_done) on_frame_done(pending);
}

// -----------------------------------------------------------------------------
// Trials
// -----------------------------------------------------------------------------
// TRIAL against the rules of the decode flow, the generator's ranking against
// the harness's own, and the reedsolo schedule of a tdec block
void Env::check_trial(const Pending& pending, const tkm::Status& st, const std::string& where) {
  const Frame& frame = pending.frame;
  const tkm::Profile& prof = pending.prof;
  const bool erasures_on = prof.erasure_en != 0;
  const Errata errata = errata_of(frame, prof, erasures_on);
  const std::string seen = ", " + where + ": " + status_text(pending.status);
  const bool success = st.outcome == tkm::kOutClean || st.outcome == tkm::kOutCorrected;

  bool any_flag = false;
  for (const Row& row : frame.flags) {
    for (uint8_t flag : row) any_flag = any_flag || flag != 0;
  }
  if (erasures_on || !any_flag) {
    for (size_t j = 0; j < frame.gen_trial_cols.size() && int(j) < prof.trial.count; ++j) {
      const std::vector<int>& sent = frame.gen_trial_cols[j];
      if (int(sent.size()) != prof.trial.erase[j]) continue;
      if (ranked_trial_columns(frame, prof, erasures_on, int(j) + 1) != sent) {
        fail("trial " + std::to_string(j + 1) + " columns of the generator differ from the "
             "harness's ranking, " + where);
      }
    }
  }

  const int k = st.trial;
  if (k > 0) {
    if (!erasure_built) fail("TRIAL " + std::to_string(k) + " in a build without erasures" + seen);
    if (k > prof.trial.count) fail("TRIAL above the frame's TRIALS" + seen);
    if (errata.overflow) fail("trial run on a frame with an erasure overflow" + seen);
    for (int r = 0; r < prof.rows; ++r) {
      if (errata.erased[r] + prof.trial.erase[k - 1] > prof.length - prof.dim[r]) {
        fail("trial " + std::to_string(k) + " run although it does not fit row " +
             std::to_string(r) + seen);
      }
    }
    if (ranked_trial_columns(frame, prof, erasures_on, k).empty()) {
      fail("trial " + std::to_string(k) + " run with fewer candidates than e_k" + seen);
    }
    if (success && st.t > trial_radius_of(prof, errata, k)) {
      fail("T above the radius of trial " + std::to_string(k) + seen);
    }
  }

  // l = 1 blocks carry the result of the decoder's schedule run with reedsolo
  if (frame.gen_trial < 0 || !frame.galois || prof.rows != 1) return;
  if (!erasures_on && any_flag) return;
  std::vector<tkm::OutBeat> data = pending.beats;
  if (frame.header && !data.empty()) data.erase(data.begin());
  if (frame.galois_ok[0]) {
    Row expect;
    for (int c = prof.length - 1; c >= prof.length - prof.dim[0]; --c) {
      expect.push_back(frame.galois_cw[0][c]);
    }
    if (!success || unpack_info(prof, data)[0] != expect || k != frame.gen_trial) {
      fail("reedsolo decodes in trial " + std::to_string(frame.gen_trial) +
           ", the block does not give that result" + seen);
    }
    return;
  }
  const bool evaluator = st.cause == tkm::kCauseErrata || st.cause == tkm::kCauseZero ||
                         st.cause == tkm::kCauseConsistent;
  if (success || (evaluator ? k > frame.gen_trial : k != frame.gen_trial)) {
    fail("reedsolo fails after trial " + std::to_string(frame.gen_trial) +
         ", the block does not" + seen);
  }
}

// -----------------------------------------------------------------------------
// Locator
// -----------------------------------------------------------------------------
void Env::check_locate() {
  LocateProbe job;
  if (!dut_->probe_locate(&job)) return;
  if (!job.valid || !job.ready || !job.decode || job.capacity) return;

  const std::string where = "Lambda of seq " + std::to_string(job.seq);
  std::shared_ptr<Pending> pending;
  for (const auto& open : pending_) {
    if (open->seq == job.seq) pending = open;
  }
  if (!pending) fail(where + " has no open frame");
  if (!pending->committed) fail(where + " belongs to a frame without a profile");
  const tkm::Profile& prof = pending->prof;
  const std::vector<tkm::InBeat> beats = data_beats(pending->frame);
  if (int(beats.size()) < tkm::frame_beats(prof.rows, prof.length)) {
    fail(where + " belongs to a short frame");
  }

  // Erased symbols turn the sequences into modified syndromes. The sequence
  // alignment inside the block is not specified, so those jobs are checked
  // only inside the radius, where Lambda is the error locator itself.
  const bool erasures_on = prof.erasure_en != 0;
  bool any_erased = false;
  const Errata errata = errata_of(pending->frame, prof, erasures_on);
  if (errata.overflow) fail(where + " decodes a frame with an erasure overflow");

  // The uniqueness flag follows the model's synthesis of the same sequences.
  // It decides nothing in a frame that fails an earlier check, so it is
  // compared only where the model's verdict depends on it.
  const tkm::FrameOut& model = pending->expected;
  const int model_cause = tkm::unpack_status(model.status).cause;
  const bool earlier_cause = model_cause == tkm::kCauseCapacity ||
                             model_cause == tkm::kCauseRadius ||
                             model_cause == tkm::kCauseEquation;
  if (job.pass > prof.trial.count) {
    fail(where + " is pass " + std::to_string(job.pass) + " of a frame with TRIALS " +
         std::to_string(prof.trial.count));
  }
  const int trial_erase = job.pass > 0 ? prof.trial.erase[job.pass - 1] : 0;
  if (job.erase != trial_erase) {
    fail(where + " of pass " + std::to_string(job.pass) + " erases " + std::to_string(job.erase) +
         " columns, e_k is " + std::to_string(trial_erase));
  }
  if (!earlier_cause && job.pass == model.trial && model.L == job.len &&
      model.ambiguous != job.ambiguous) {
    fail(where + " has ambiguous " + std::to_string(job.ambiguous) + ", the model says " +
         std::to_string(model.ambiguous));
  }
  for (int r = 0; r < kProbeRows; ++r) {
    const int want = r < prof.rows ? errata.erased[r] : 0;
    if (r < prof.rows && job.erased[r] != want) {
      fail(where + " carries " + std::to_string(job.erased[r]) + " erasures in row " +
           std::to_string(r) + ", the frame has " + std::to_string(want));
    }
    any_erased = any_erased || job.erased[r] != 0;
  }
  // A trial pass erases its columns in every row as well, and is checked
  // inside the trial's own radius
  std::vector<int> trial_cols;
  bool within = errata.within;
  if (job.pass > 0) {
    trial_cols = ranked_trial_columns(pending->frame, prof, erasures_on, job.pass);
    if (trial_cols.empty()) fail(where + " is a trial with fewer candidates than e_k");
    within = trial_errata_of(pending->frame, prof, erasures_on, trial_cols, job.pass).within;
    any_erased = true;
  }
  if (any_erased && !within) {
    ++lambda_skipped;
    return;
  }

  const std::vector<uint8_t> lambda(job.lambda.begin(), job.lambda.end());
  if (lambda[0] != 1) fail(where + " has Lambda_0 = " + std::to_string(lambda[0]));
  for (int j = job.len + 1; j < kProbeTaps; ++j) {
    if (lambda[j] != 0) {
      fail(where + " has coefficient " + std::to_string(j) + " above L = " +
           std::to_string(job.len));
    }
  }

  Rows rows;
  Rows flags;
  tkm::from_beats(beats, prof.rows, prof.length, &rows, &flags);
  for (int r = 0; r < prof.rows; ++r) {
    if (!erasures_on) flags[r].assign(prof.length, 0);
    for (int c : trial_cols) flags[r][size_t(c)] = 1;
    const Rows sequence = {modified_syndromes(rows[r], prof.dim[r], flags[r])};
    if (!tkm::generates(lambda, job.len, sequence)) {
      fail(where + " (L " + std::to_string(job.len) + ") does not generate row " +
           std::to_string(r));
    }
  }
  ++lambda_checks;
}

void Env::check_lambda_coverage() {
  if (model_only) return;
  if (!dut_->has_probes()) {
    std::printf("locator checks off, the binding has no internal probes\n");
    return;
  }
  if (corrected_frames_ > 0 && lambda_checks + lambda_skipped == 0) {
    fail("no Lambda checked on " + std::to_string(corrected_frames_) + " corrected frames");
  }
}

// -----------------------------------------------------------------------------
// Profiles and statistics
// -----------------------------------------------------------------------------
int Env::commit(int id, const tkm::Profile& prof) {
  write(TK_IRS_STAGE_CFG, cfg_word(prof));
  write(TK_IRS_STAGE_DIM0, dim_word(prof, 0));
  write(TK_IRS_STAGE_DIM1, dim_word(prof, 1));
  for (int word = 0; word < 2; ++word) {
    const uint32_t value = trial_word(prof.trial, word);
    if (value != staged_trial_[word]) {
      write(word == 0 ? TK_IRS_STAGE_TRIAL0 : TK_IRS_STAGE_TRIAL1, value);
    }
  }
  write(TK_IRS_COMMIT, uint32_t(id));

  uint32_t status = 0;
  for (int poll = 0;; ++poll) {
    status = read(TK_IRS_STATUS);
    if (!(status & TK_IRS_STATUS_COMMIT_BUSY_MASK)) break;
    if (poll > 1000) fail("COMMIT_BUSY stuck");
  }
  const bool refused = (status & TK_IRS_STATUS_REFUSED_MASK) != 0;
  const int reason =
      refused ? int((status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT) : 0;

  // Without erasures the trial words read 0 and a commit takes TRIALS as 0
  tkm::Profile taken = prof;
  if (!erasure_built) taken.erasure_en = 0;
  if (!erasure_built) taken.trial = tkm::TrialCfg{};
  const int model_reason = tkm::validate(taken);
  if (model_reason != reason) {
    fail("commit of profile " + std::to_string(id) + " gave reason " + std::to_string(reason) +
         ", expected " + std::to_string(model_reason) + " (STATUS " + hex32(status) + ")");
  }
  if (reason != 0) return reason;

  const uint32_t cfg = read(TK_IRS_PROF_CFG(id));
  const uint32_t dim0 = read(TK_IRS_PROF_DIM0(id));
  const uint32_t dim1 = read(TK_IRS_PROF_DIM1(id));
  if (cfg != (cfg_word(taken) | TK_IRS_CFG_VALID_MASK) || dim0 != dim_word(taken, 0) ||
      dim1 != dim_word(taken, 1)) {
    fail("PROF(" + std::to_string(id) + ") reads " + hex32(cfg) + " " + hex32(dim0) + " " +
         hex32(dim1) + " after commit of " + hex32(cfg_word(taken)));
  }
  if (!model_only && trial_staged_) {
    const uint32_t trial0 = read(TK_IRS_PROF_TRIAL0(id));
    const uint32_t trial1 = read(TK_IRS_PROF_TRIAL1(id));
    const uint32_t want0 = trial_word(taken.trial, 0);
    const uint32_t want1 = trial_word(taken.trial, 1);
    if (trial0 != want0 || trial1 != want1) {
      fail("PROF_TRIAL(" + std::to_string(id) + ") reads " + hex32(trial0) + " " + hex32(trial1) +
           " after commit of " + hex32(want0) + " " + hex32(want1));
    }
  }
  model_.commit(id, taken);
  committed_[id] = true;
  return 0;
}

void Env::write_hdr_cfg(const tkm::HdrCfg& cfg) {
  write(TK_IRS_HDR_CFG, tkm::hdr_cfg_word(cfg));
}

void Env::write_hdr_trial(const tkm::TrialCfg& cfg) {
  write(TK_IRS_HDR_TRIAL0, trial_word(cfg, 0));
  write(TK_IRS_HDR_TRIAL1, trial_word(cfg, 1));
}

void Env::model_commit(int id, const tkm::Profile& prof) {
  tkm::Profile taken = prof;
  if (!erasure_built) taken.erasure_en = 0;
  if (!erasure_built) taken.trial = tkm::TrialCfg{};
  model_.commit(id, taken);
  committed_[id] = true;
}

void Env::check_stats() {
  if (model_only) {
    std::printf("statistics counters not checked in a model-only run\n");
    return;
  }
  struct Counter {
    uint32_t    addr;
    uint64_t    want;
    std::string name;
  };
  std::vector<Counter> counters = {
      {TK_IRS_FRAMES_CLEAN, tally.outcome[0], "FRAMES_CLEAN"},
      {TK_IRS_FRAMES_CORRECTED, tally.outcome[1], "FRAMES_CORRECTED"},
      {TK_IRS_FRAMES_FAILED, tally.outcome[2], "FRAMES_FAILED"},
      {TK_IRS_FRAMES_SHORT, tally.outcome[3], "FRAMES_SHORT"},
      {TK_IRS_FRAMES_LONG, tally.outcome[4], "FRAMES_LONG"},
      {TK_IRS_FRAMES_PROFILE, tally.outcome[5], "FRAMES_PROFILE"},
      {TK_IRS_FRAMES_HEADER, tally.outcome[6], "FRAMES_HEADER"},
      {TK_IRS_SYMBOLS_CORRECTED, tally.symbols_corrected, "SYMBOLS_CORRECTED"},
      {TK_IRS_ERASURES, tally.erasures, "ERASURES"},
      {TK_IRS_FRAMES_TRIAL, tally.frames_trial, "FRAMES_TRIAL"},
      {TK_IRS_TRIALS_RUN, tally.trials_run, "TRIALS_RUN"},
  };
  for (unsigned c = TK_IRS_FAIL_CAUSE_FIRST; c <= TK_IRS_FAIL_CAUSE_LAST; ++c) {
    counters.push_back({TK_IRS_FAIL_CAUSE(c), tally.cause[c], "FAIL_CAUSE(" + std::to_string(c) + ")"});
  }
  for (unsigned t = 0; t <= TK_IRS_HIST_T_LAST; ++t) {
    counters.push_back({TK_IRS_HIST_T(t), tally.hist_t[t], "HIST_T(" + std::to_string(t) + ")"});
  }
  std::vector<std::string> wrong;
  for (const auto& counter : counters) {
    const uint32_t seen = read(counter.addr);
    if (seen != counter.want) {
      wrong.push_back(counter.name + " reads " + std::to_string(seen) + " not " +
                      std::to_string(counter.want));
    }
  }
  if (!wrong.empty()) {
    std::string list;
    for (const auto& item : wrong) list += "\n  " + item;
    fail(std::to_string(wrong.size()) + " statistics counters wrong, first " + wrong.front() + list);
  }
}

}  // namespace tb
