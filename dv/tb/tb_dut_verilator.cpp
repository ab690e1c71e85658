// =============================================================================
// tb_dut_verilator.cpp : tk_irs_top bound to a Verilator model
// =============================================================================
#include "tb_dut.h"

#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtk_irs_top.h"
#include "verilated.h"

// A netlist has neither the probed nets nor tb_layout_pkg
#ifndef TB_NO_PROBE
#include "Vtk_irs_top___024root.h"
#include "Vtk_irs_top_tb_layout_pkg.h"
#endif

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

// Tuser of 69 bits: the 21 low bits, then REL at bits 68:21
template <typename Wide>
void pack_tuser(Wide& bus, uint32_t low, uint64_t rel) {
  const uint64_t rel48 = rel & 0xFFFFFFFFFFFFull;
  bus[0] = (low & 0x1FFFFFu) | uint32_t(rel48 << 21);
  bus[1] = uint32_t(rel48 >> 11);
  bus[2] = uint32_t(rel48 >> 43) & 0x1Fu;
}

template <typename Wide>
void unpack_tuser(const Wide& bus, uint32_t& low, uint64_t& rel) {
  low = bus[0] & 0x1FFFFFu;
  rel = (uint64_t(bus[0]) >> 21) | (uint64_t(bus[1]) << 11) | (uint64_t(bus[2] & 0x1Fu) << 43);
}

#ifndef TB_NO_PROBE
// -----------------------------------------------------------------------------
// locate_job_t layout
// -----------------------------------------------------------------------------
// Positions come from tb_layout_pkg, which finds them in tk_pkg at
// elaboration. The widths below are what the probe structure can hold, and a
// build whose package disagrees stops before the first clock.
struct Field {
  const char* name;
  int         lsb;
  int         width;
  int         want_width;
};

struct LocateLayout {
  int   words = 0;
  Field decode{"decode", 0, 0, 1};
  Field ambiguous{"ambiguous", 0, 0, 1};
  Field capacity{"capacity", 0, 0, 1};
  Field len{"len", 0, 0, 6};
  Field lambda{"lambda[0]", 0, 0, 8};
  Field seq{"sd.desc.seq", 0, 0, 16};
  Field erased{"sd.erased[0]", 0, 0, 6};
  Field pass{"pass", 0, 0, 2};
  Field erase{"erase", 0, 0, 6};
  int   lambda_stride = 0;
  int   erased_stride = 0;
};

using Layout = Vtk_irs_top_tb_layout_pkg;

LocateLayout read_layout(int bus_words) {
  LocateLayout layout;
  const int width = int(Layout::LocateW);
  layout.words = (width + 31) / 32;
  layout.decode.lsb = int(Layout::LocateDecodeLsb);
  layout.decode.width = int(Layout::LocateDecodeW);
  layout.ambiguous.lsb = int(Layout::LocateAmbiguousLsb);
  layout.ambiguous.width = int(Layout::LocateAmbiguousW);
  layout.capacity.lsb = int(Layout::LocateCapacityLsb);
  layout.capacity.width = int(Layout::LocateCapacityW);
  layout.len.lsb = int(Layout::LocateLenLsb);
  layout.len.width = int(Layout::LocateLenW);
  layout.lambda.lsb = int(Layout::LocateLambdaLsb);
  layout.lambda.width = int(Layout::LocateLambdaSymW);
  layout.seq.lsb = int(Layout::LocateSeqLsb);
  layout.seq.width = int(Layout::LocateSeqW);
  layout.erased.lsb = int(Layout::LocateErasedLsb);
  layout.erased.width = int(Layout::LocateErasedW);
  layout.pass.lsb = int(Layout::LocatePassLsb);
  layout.pass.width = int(Layout::LocatePassW);
  layout.erase.lsb = int(Layout::LocateEraseLsb);
  layout.erase.width = int(Layout::LocateEraseW);
  layout.lambda_stride = int(Layout::LocateLambdaStride);
  layout.erased_stride = int(Layout::LocateErasedStride);

  std::vector<std::string> wrong;
  auto expect = [&wrong](const std::string& what, long seen, long want) {
    if (seen != want) {
      wrong.push_back(what + " is " + std::to_string(seen) + ", the harness expects " +
                      std::to_string(want));
    }
  };
  expect("locate_job_t words", layout.words, bus_words);
  expect("lambda taps", long(Layout::LocateLambdaTaps), kProbeTaps);
  expect("erased rows", long(Layout::LocateErasedRows), kProbeRows);
  expect("lambda stride", layout.lambda_stride, layout.lambda.want_width);
  expect("erased stride", layout.erased_stride, layout.erased.want_width);
  const Field* fields[] = {&layout.decode, &layout.ambiguous, &layout.capacity, &layout.len,
                           &layout.lambda, &layout.seq, &layout.erased, &layout.pass,
                           &layout.erase};
  for (const Field* field : fields) {
    expect(std::string(field->name) + " width", field->width, field->want_width);
    if (field->lsb + field->width > width) {
      wrong.push_back(std::string(field->name) + " lies outside locate_job_t");
    }
  }
  const int lambda_top = layout.lambda.lsb + (kProbeTaps - 1) * layout.lambda_stride;
  const int erased_top = layout.erased.lsb + (kProbeRows - 1) * layout.erased_stride;
  if (lambda_top + layout.lambda.width > width) wrong.push_back("lambda lies outside locate_job_t");
  if (erased_top + layout.erased.width > width) wrong.push_back("erased lies outside locate_job_t");

  if (!wrong.empty()) {
    std::string text = "locate_job_t layout mismatch:";
    for (const auto& item : wrong) text += " " + item + ";";
    throw std::runtime_error(text);
  }
  return layout;
}

template <typename Wide>
uint32_t field(const Wide& bus, int words, int lsb, int width) {
  const int word = lsb / 32;
  uint64_t pair = bus[word];
  if (word + 1 < words) pair |= uint64_t(bus[word + 1]) << 32;
  return uint32_t(pair >> (lsb % 32)) & uint32_t((uint64_t(1) << width) - 1u);
}

template <typename Wide>
uint32_t field(const Wide& bus, int words, const Field& what) {
  return field(bus, words, what.lsb, what.width);
}
#endif

// -----------------------------------------------------------------------------
// Binding
// -----------------------------------------------------------------------------
class VerilatorDut : public Dut {
 public:
  VerilatorDut(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_.reset(new Vtk_irs_top(context_.get(), "top"));
#ifndef TB_NO_PROBE
    const auto& bus = top_->rootp->tk_irs_top__DOT__locate;
    layout_ = read_layout(int(sizeof(bus) / sizeof(bus[0])));
#endif
    // Start released, so the first drive gives the asynchronous reset an edge
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
  }

  void drive(const PinsIn& in) override {
    top_->rst_ni = in.rst_n;

    top_->dec_in_tvalid_i = in.dec_in_tvalid;
    pack_lanes(top_->dec_in_tdata_i, in.dec_in_tdata);
    pack_tuser(top_->dec_in_tuser_i, in.dec_in_tuser, in.dec_in_rel);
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
    unpack_tuser(top_->enc_out_tuser_o, out.enc_out_tuser, out.enc_out_rel);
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

#ifndef TB_NO_PROBE
  bool has_probes() const override { return true; }

  // Signals made readable by tb_probe.vlt
  bool probe_locate(LocateProbe* probe) override {
    const Vtk_irs_top___024root& root = *top_->rootp;
    const auto& bus = root.tk_irs_top__DOT__locate;
    const int words = layout_.words;

    probe->valid = root.tk_irs_top__DOT__locate_valid;
    probe->ready = root.tk_irs_top__DOT__locate_ready;
    probe->decode = field(bus, words, layout_.decode) != 0;
    probe->ambiguous = field(bus, words, layout_.ambiguous) != 0;
    probe->capacity = field(bus, words, layout_.capacity) != 0;
    probe->len = int(field(bus, words, layout_.len));
    probe->seq = uint16_t(field(bus, words, layout_.seq));
    probe->pass = int(field(bus, words, layout_.pass));
    probe->erase = int(field(bus, words, layout_.erase));
    for (int i = 0; i < kProbeTaps; ++i) {
      probe->lambda[i] = uint8_t(field(bus, words, layout_.lambda.lsb + i * layout_.lambda_stride,
                                       layout_.lambda.width));
    }
    for (int r = 0; r < kProbeRows; ++r) {
      probe->erased[r] = uint8_t(field(bus, words, layout_.erased.lsb + r * layout_.erased_stride,
                                       layout_.erased.width));
    }
    return true;
  }
#endif

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtk_irs_top>      top_;
#ifndef TB_NO_PROBE
  LocateLayout                      layout_;
#endif
};

}  // namespace

std::unique_ptr<Dut> make_dut(int argc, char** argv) {
  return std::unique_ptr<Dut>(new VerilatorDut(argc, argv));
}

}  // namespace tb
