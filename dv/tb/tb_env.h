// =============================================================================
// tb_env.h : drivers, monitors and scoreboard around tk_irs_top
// =============================================================================
#ifndef TB_ENV_H
#define TB_ENV_H

#include <chrono>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "tb_dut.h"
#include "tb_frames.h"
#include "tk_model.h"

namespace tb {

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

// -----------------------------------------------------------------------------
// Flow control shapes
// -----------------------------------------------------------------------------
struct GapShape {
  double gap     = 0.0;
  int    gap_max = 1;
};

struct ReadyShape {
  double low       = 0.0;
  double stall     = 0.0;
  int    stall_max = 0;
};

class ReadyGen {
 public:
  ReadyShape shape;
  bool next(Rng& rng);
  void hold(bool level) { held_ = true; level_ = level; }
  void release() { held_ = false; }

 private:
  int  stall_left_ = 0;
  bool held_ = false;
  bool level_ = false;
};

// -----------------------------------------------------------------------------
// Scoreboard records
// -----------------------------------------------------------------------------
// committed is set when the frame has a profile for its data beats, its
// committed entry or the profile its header gave, and prof holds it.
struct Pending {
  Frame                      frame;
  tkm::FrameOut              expected;
  uint16_t                   seq = 0;
  bool                       committed = false;
  tkm::Profile               prof;
  uint64_t                   first_in_cycle = 0;
  uint64_t                   last_in_cycle = 0;
  bool                       in_done = false;
  bool                       status_seen = false;
  uint64_t                   status = 0;
  uint64_t                   status_cycle = 0;
  std::vector<tkm::OutBeat>  beats;
  uint64_t                   last_out_cycle = 0;
};

struct Tally {
  uint64_t frames = 0;
  uint64_t outcome[8] = {};
  uint64_t cause[16] = {};
  uint64_t hist_t[33] = {};
  uint64_t symbols_corrected = 0;
  uint64_t erasures = 0;
  uint64_t with_truth = 0;
  uint64_t decoded = 0;
  uint64_t miscorrected = 0;
  uint64_t declared_failed = 0;
  uint64_t frames_trial = 0;                  // corrected with TRIAL above 0
  uint64_t trials_run = 0;                    // sum of TRIAL
  uint64_t by_trial[4] = {};                  // frames by TRIAL, every outcome
  uint64_t decoded_by_trial[4] = {};          // decoded to the sent information
  uint64_t trial_checks = 0;                  // successes checked against their trial columns
  std::vector<uint64_t> latency;
};

struct EncBeat {
  Lanes    data{};
  uint32_t user = 0;
  bool     last = false;
};

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
class Env {
 public:
  Env(int argc, char** argv, uint64_t seed);
  ~Env();

  Rng rng;

  GapShape   dec_in_gaps;
  ReadyGen   dec_out_ready;
  ReadyGen   sts_ready;
  ReadyGen   enc_out_ready;
  uint64_t   watchdog_limit = 20000;

  // Sink that takes no data of a frame before its status record
  bool       data_after_status = false;

  // --model-only: every frame is checked with the model's status record and
  // beats in place of the block's, as soon as its last beat is in. The block
  // still takes the beats and its outputs are drained unchecked, so the
  // frame checks, the tallies and the test's own verdicts can be tried on
  // stimulus that the RTL does not yet decode. Statistics and locator checks
  // are left out, as is the read-back of PROF_TRIAL, and a run in this mode
  // never stands for the RTL.
  bool       model_only = false;

  // Build options read after power-on
  uint32_t build = 0;
  unsigned field_poly = 0x11d;
  int      engines = 0;
  bool     encoder_built = false;
  bool     erasure_built = false;

  Tally    tally;
  uint64_t cycles = 0;

  // Locator checks on the root search handshake, kept across resets
  uint64_t lambda_checks = 0;
  uint64_t lambda_skipped = 0;
  void     check_lambda_coverage();

  // Clock
  void cycle();
  void run(uint64_t count);
  void wait_for(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  // Reset
  void assert_reset();
  void release_reset();
  void reset(int low_cycles = 4);
  bool active() const { return in_.rst_n && edges_since_release_ >= 2; }

  // Registers
  void     apb_queue(bool write, uint32_t addr, uint32_t data);
  bool     apb_idle() const { return apb_ops_.empty() && apb_phase_ == 0; }
  uint32_t read(uint32_t addr);
  void     write(uint32_t addr, uint32_t data);
  uint32_t last_read() const { return apb_last_read_; }
  int      last_waits() const { return apb_wait_; }
  uint64_t apb_wait_cycles = 0;
  // Stages and commits prof, trial word included. STAGE_TRIAL0/1 are written
  // only when prof.trial differs from the staged words, which the monitor
  // follows on every APB write, so a profile without trials writes nothing
  // new. PROF_TRIAL0/1 are read back after every commit once STAGE_TRIAL0
  // or STAGE_TRIAL1 has been written since the reset.
  int      commit(int id, const tkm::Profile& prof);
  // HDR_CFG write, taken by the model for frames that start after its access
  void     write_hdr_cfg(const tkm::HdrCfg& cfg);
  const tkm::HdrCfg& hdr_cfg() const { return model_.hdr_cfg(); }
  // HDR_TRIAL0 then HDR_TRIAL1. Like HDR_CFG, the model takes each word for
  // frames whose first beat goes in after the clock of its access phase, so
  // a frame may start between the two writes with half the new word.
  void     write_hdr_trial(const tkm::TrialCfg& cfg);
  const tkm::TrialCfg& hdr_trial() const { return model_.hdr_trial(); }
  // STAGE_TRIAL0/1 as the monitor last saw them written
  tkm::TrialCfg staged_trial() const { return trial_cfg(staged_trial_[0], staged_trial_[1]); }
  // Entry given to the model alone, for a test that drives COMMIT itself and
  // knows the clock of the switch
  void     model_commit(int id, const tkm::Profile& prof);
  void     check_stats();

  // Decoder streams
  void   send(Frame frame);
  size_t queued() const { return in_frames_.size(); }
  size_t outstanding() const { return pending_.size(); }
  bool   idle() const;
  void   drain(uint64_t limit = 0);
  void   expect_silence(uint64_t count);
  bool   accepted_first_beat() const { return last_first_beat_cycle_ == cycles; }
  std::function<void(const Pending&)> on_frame_done;

  // Encoder streams
  std::deque<EncBeat>  enc_in;
  std::vector<EncBeat> enc_out;

  // Raw pin view for directed checks
  const PinsIn&  pins_in() const { return in_; }
  const PinsOut& pins_out() const { return out_; }
  std::function<void(PinsIn&)>        drive_hook;
  std::function<void(const PinsOut&)> sample_hook;

  [[noreturn]] void fail(const std::string& message);
  void report_rate(const std::string& name) const;

 private:
  bool                 trace_ = false;
  std::unique_ptr<Dut> dut_;
  tkm::Model           model_;
  PinsIn               in_;
  PinsOut              out_;
  PinsOut              prev_out_;
  PinsIn               prev_in_;
  int                  edges_since_release_ = 0;
  uint64_t             last_progress_ = 0;
  std::chrono::steady_clock::time_point start_;

  // dec_in driver
  std::deque<Frame> in_frames_;
  size_t            in_beat_ = 0;
  bool              in_presenting_ = false;
  int               in_gap_left_ = 0;
  bool              in_frame_open_ = false;
  uint64_t          last_first_beat_cycle_ = ~0ull;

  // Scoreboard
  std::deque<std::shared_ptr<Pending>> pending_;
  std::deque<std::shared_ptr<Pending>> status_order_;
  std::deque<std::shared_ptr<Pending>> data_order_;
  uint16_t tb_seq_ = 0;
  bool     sts_ever_low_ = false;
  uint64_t corrected_frames_ = 0;
  bool     committed_[16] = {};

  // APB driver
  struct ApbOp {
    bool     write;
    uint32_t addr;
    uint32_t data;
  };
  std::deque<ApbOp> apb_ops_;
  int               apb_phase_ = 0;
  int               apb_wait_ = 0;
  uint32_t          apb_last_read_ = 0;
  uint64_t          apb_done_count_ = 0;
  bool              commit_may_wait_ = false;
  bool              hdr_cfg_due_ = false;
  uint32_t          hdr_cfg_next_ = 0;
  bool              hdr_trial_due_ = false;
  uint32_t          hdr_trial_[2] = {0, 0};
  uint32_t          staged_trial_[2] = {0, 0};
  bool              trial_staged_ = false;

  void drive_inputs();
  void observe();
  void check_quiet();
  void check_holds();
  void check_locate();
  void check_trial(const Pending& pending, const tkm::Status& st, const std::string& where);
  void frame_started(Frame& frame);
  void status_seen(uint64_t record);
  void data_seen(const tkm::OutBeat& beat);
  void try_complete();
  void complete(Pending& pending);
  void flush();
};

std::string status_text(uint64_t record);

}  // namespace tb

#endif  // TB_ENV_H
