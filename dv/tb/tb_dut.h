// =============================================================================
// tb_dut.h : simulator-neutral pins of tk_irs_top
// =============================================================================
#ifndef TB_DUT_H
#define TB_DUT_H

#include <array>
#include <cstdint>
#include <memory>

namespace tb {

using Lanes = std::array<uint8_t, 16>;

// -----------------------------------------------------------------------------
// Inputs
// -----------------------------------------------------------------------------
struct PinsIn {
  bool rst_n = false;

  bool     dec_in_tvalid = false;
  Lanes    dec_in_tdata{};
  uint32_t dec_in_tuser  = 0;                   // bits 20:0
  uint64_t dec_in_rel    = 0xFFFFFFFFFFFFull;    // REL, bits 68:21, lane k at 3k+2:3k
  bool     dec_in_tlast  = false;
  bool     dec_out_tready = false;
  bool     sts_tready     = false;

  bool     apb_psel    = false;
  bool     apb_penable = false;
  bool     apb_pwrite  = false;
  uint32_t apb_paddr   = 0;
  uint32_t apb_pwdata  = 0;
  uint32_t apb_pstrb   = 0;
  uint32_t apb_pprot   = 0;

  bool     enc_in_tvalid = false;
  Lanes    enc_in_tdata{};
  uint32_t enc_in_tuser  = 0;
  bool     enc_in_tlast  = false;
  bool     enc_out_tready = false;
};

// -----------------------------------------------------------------------------
// Outputs
// -----------------------------------------------------------------------------
struct PinsOut {
  bool     dec_in_tready = false;
  bool     dec_out_tvalid = false;
  Lanes    dec_out_tdata{};
  uint32_t dec_out_tuser = 0;
  bool     dec_out_tlast = false;
  bool     sts_tvalid    = false;
  uint64_t sts_tdata     = 0;

  bool     apb_pready  = false;
  uint32_t apb_prdata  = 0;
  bool     apb_pslverr = false;
  bool     irq         = false;

  bool     enc_in_tready  = false;
  bool     enc_out_tvalid = false;
  Lanes    enc_out_tdata{};
  uint32_t enc_out_tuser  = 0;                  // bits 20:0
  uint64_t enc_out_rel    = 0;                  // REL, bits 68:21
  bool     enc_out_tlast  = false;
};

// -----------------------------------------------------------------------------
// Internal probes
// -----------------------------------------------------------------------------
constexpr int kProbeTaps = 33;
constexpr int kProbeRows = 8;

// Tracker to root search handshake, fields of locate_job_t
struct LocateProbe {
  bool     valid    = false;
  bool     ready    = false;
  bool     decode    = false;
  bool     ambiguous = false;
  bool     capacity  = false;
  int      len      = 0;
  uint16_t seq      = 0;
  int      pass     = 0;                        // 0, or trial k
  int      erase    = 0;                        // e_k of the pass
  std::array<uint8_t, kProbeTaps> lambda{};
  std::array<uint8_t, kProbeRows> erased{};
};

// -----------------------------------------------------------------------------
// Simulator binding
// -----------------------------------------------------------------------------
// One cycle is drive(), settle() with the clock low, sample(), then rise().
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void drive(const PinsIn& in) = 0;
  virtual void settle() = 0;
  virtual PinsOut sample() = 0;
  virtual void rise() = 0;
  virtual bool assertion_failed() = 0;
  virtual void clear_assertions() = 0;
  virtual void finish() = 0;

  // True when the binding is built with its internal probes
  virtual bool has_probes() const { return false; }

  // False when the binding cannot see inside the block
  virtual bool probe_locate(LocateProbe* probe) {
    (void)probe;
    return false;
  }
};

std::unique_ptr<Dut> make_dut(int argc, char** argv);

}  // namespace tb

#endif  // TB_DUT_H
