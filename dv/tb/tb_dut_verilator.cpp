// =============================================================================
// tb_dut_verilator.cpp : tk_irs_top bound to a Verilator model
// =============================================================================
#include "tb_dut.h"

#include <memory>

#include "Vtk_irs_top.h"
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

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtk_irs_top>      top_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(int argc, char** argv) {
  return std::unique_ptr<Dut>(new VerilatorDut(argc, argv));
}

}  // namespace tb
