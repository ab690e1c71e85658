// =============================================================================
// tb_dut_verilator.cpp : tk_irs_top bound to a Verilator model
// =============================================================================
#include "tb_dut.h"

#include <memory>

#include "Vtk_irs_top.h"
#include "Vtk_irs_top___024root.h"
#include "verilated.h"

namespace tb {

namespace {

template <typename Wide>
void pack_lanes(Wide& bus, const Lanes& lanes) {
  for (int word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) {
      value |= uint32_t(lanes[4 * word + byte]) << (8 * byte);
    }
    bus[word] = value;
  }
}

template <typename Wide>
Lanes unpack_lanes(const Wide& bus) {
  Lanes lanes{};
  for (int word = 0; word < 4; ++word) {
    for (int byte = 0; byte < 4; ++byte) {
      lanes[4 * word + byte] = uint8_t(bus[word] >> (8 * byte));
    }
  }
  return lanes;
}

// -----------------------------------------------------------------------------
// locate_job_t layout
// -----------------------------------------------------------------------------
// Widths follow tk_pkg. A packed struct places its last field at bit 0, so
// every offset below is the sum of the fields declared after it.
constexpr int kSymW     = 8;
constexpr int kMaxRows  = kProbeRows;
constexpr int kTaps     = kProbeTaps;
constexpr int kRowsW    = 4;
constexpr int kColW     = 8;
constexpr int kLenW     = 6;
constexpr int kSlotW    = 3;
constexpr int kProfW    = 4;
constexpr int kSeqW     = 16;
constexpr int kCnt9W    = 9;
constexpr int kVerdictW = 2;
constexpr int kPolicyW  = 2;
constexpr int kProfileW = kMaxRows * kColW + kPolicyW + 1 + kLenW + kColW + kRowsW;

// frame_desc_t
constexpr int kDescSeq = kSlotW + kVerdictW;
constexpr int kDescW   = kDescSeq + kSeqW + kProfW + kProfileW;

// syn_desc_t, fast and overflow sit between desc and erased
constexpr int kSdErased = kDescW + 2;
constexpr int kSdW      = kSdErased + kMaxRows * kLenW + kCnt9W;

// locate_job_t
constexpr int kLocLambda   = kSdW;
constexpr int kLocLen      = kLocLambda + kTaps * kSymW;
constexpr int kLocCapacity = kLocLen + kLenW;
constexpr int kLocAmbig    = kLocCapacity + 1;
constexpr int kLocDecode   = kLocAmbig + 1;
constexpr int kLocW        = kLocDecode + 1;
constexpr int kLocWords    = (kLocW + 31) / 32;

template <typename Wide>
uint32_t field(const Wide& bus, int lsb, int width) {
  const int word = lsb / 32;
  uint64_t pair = bus[word];
  if (word + 1 < kLocWords) pair |= uint64_t(bus[word + 1]) << 32;
  return uint32_t(pair >> (lsb % 32)) & ((1u << width) - 1u);
}

// -----------------------------------------------------------------------------
// Binding
// -----------------------------------------------------------------------------
class VerilatorDut : public Dut {
 public:
  VerilatorDut(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_.reset(new Vtk_irs_top(context_.get(), "top"));
    // Start released, so the first drive gives the asynchronous reset an edge
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
  }

  void drive(const PinsIn& in) override {
    top_->rst_ni = in.rst_n;

    top_->dec_in_tvalid_i = in.dec_in_tvalid;
    pack_lanes(top_->dec_in_tdata_i, in.dec_in_tdata);
    top_->dec_in_tuser_i  = in.dec_in_tuser;
    top_->dec_in_tlast_i  = in.dec_in_tlast;
    top_->dec_out_tready_i = in.dec_out_tready;
    top_->sts_tready_i     = in.sts_tready;

    top_->apb_psel_i    = in.apb_psel;
    top_->apb_penable_i = in.apb_penable;
    top_->apb_pwrite_i  = in.apb_pwrite;
    top_->apb_paddr_i   = in.apb_paddr;
    top_->apb_pwdata_i  = in.apb_pwdata;
    top_->apb_pstrb_i   = in.apb_pstrb;
    top_->apb_pprot_i   = in.apb_pprot;

    top_->enc_in_tvalid_i = in.enc_in_tvalid;
    pack_lanes(top_->enc_in_tdata_i, in.enc_in_tdata);
    top_->enc_in_tuser_i  = in.enc_in_tuser;
    top_->enc_in_tlast_i  = in.enc_in_tlast;
    top_->enc_out_tready_i = in.enc_out_tready;
  }

  void settle() override {
    top_->clk_i = 0;
    top_->eval();
  }

  PinsOut sample() override {
    PinsOut out;
    out.dec_in_tready  = top_->dec_in_tready_o;
    out.dec_out_tvalid = top_->dec_out_tvalid_o;
    out.dec_out_tdata  = unpack_lanes(top_->dec_out_tdata_o);
    out.dec_out_tuser  = top_->dec_out_tuser_o;
    out.dec_out_tlast  = top_->dec_out_tlast_o;
    out.sts_tvalid     = top_->sts_tvalid_o;
    out.sts_tdata      = top_->sts_tdata_o;

    out.apb_pready  = top_->apb_pready_o;
    out.apb_prdata  = top_->apb_prdata_o;
    out.apb_pslverr = top_->apb_pslverr_o;
    out.irq         = top_->irq_o;

    out.enc_in_tready  = top_->enc_in_tready_o;
    out.enc_out_tvalid = top_->enc_out_tvalid_o;
    out.enc_out_tdata  = unpack_lanes(top_->enc_out_tdata_o);
    out.enc_out_tuser  = top_->enc_out_tuser_o;
    out.enc_out_tlast  = top_->enc_out_tlast_o;
    return out;
  }

  void rise() override {
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
  }

  bool assertion_failed() override {
    return context_->gotError();
  }

  void clear_assertions() override {
    context_->gotError(false);
  }

  void finish() override {
    top_->final();
  }

  // Signals made readable by tb_probe.vlt
  bool probe_locate(LocateProbe* probe) override {
    const Vtk_irs_top___024root& root = *top_->rootp;
    const auto& bus = root.tk_irs_top__DOT__locate;
    static_assert(sizeof(bus) == kLocWords * sizeof(bus[0]), "locate_job_t width");

    probe->valid = root.tk_irs_top__DOT__locate_valid;
    probe->ready = root.tk_irs_top__DOT__locate_ready;
    probe->decode = field(bus, kLocDecode, 1) != 0;
    probe->capacity = field(bus, kLocCapacity, 1) != 0;
    probe->len = int(field(bus, kLocLen, kLenW));
    probe->seq = uint16_t(field(bus, kDescSeq, kSeqW));
    for (int i = 0; i < kTaps; ++i) {
      probe->lambda[i] = uint8_t(field(bus, kLocLambda + i * kSymW, kSymW));
    }
    for (int r = 0; r < kMaxRows; ++r) {
      probe->erased[r] = uint8_t(field(bus, kSdErased + r * kLenW, kLenW));
    }
    return true;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtk_irs_top>      top_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(int argc, char** argv) {
  return std::unique_ptr<Dut>(new VerilatorDut(argc, argv));
}

}  // namespace tb
