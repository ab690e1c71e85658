// =============================================================================
// tk_encoder.sv : systematic encoder, lookahead LFSR per row
// =============================================================================
`include "tk_assert.svh"

module tk_encoder
  import tk_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  profile_t  [NUM_PROFILES-1:0]          profiles_i,
  input  logic      [NUM_PROFILES-1:0]          profile_valid_i,
  input  logic      [NUM_PROFILES-1:0]          gen_bank_i,
  output logic      [NUM_PROFILES-1:0][1:0]     gen_busy_o,
  output logic                                  gen_rd_valid_o,
  input  logic                                  gen_rd_ready_i,
  output logic                                  gen_rd_bank_o,
  output logic      [  GEN_ADDR_W-1:0]          gen_rd_addr_o,
  input  logic                                  gen_rsp_valid_i,
  input  logic      [       GEN_W-1:0]          gen_rsp_data_i,
  input  logic                                  enc_in_tvalid_i,
  output logic                                  enc_in_tready_o,
  input  logic      [      DATA_W-1:0]          enc_in_tdata_i,
  input  logic      [      PROF_W-1:0]          enc_in_tuser_i,
  input  logic                                  enc_in_tlast_i,
  output logic                                  enc_out_tvalid_o,
  input  logic                                  enc_out_tready_i,
  output logic      [      DATA_W-1:0]          enc_out_tdata_o,
  output logic      [LANES+PROF_W-1:0]          enc_out_tuser_o,
  output logic                                  enc_out_tlast_o,
  output logic                                  frame_done_o,
  output logic                                  len_err_o
);

  // Placeholder until the encoder datapath lands: both streams idle
  assign gen_busy_o       = '0;
  assign gen_rd_valid_o   = 1'b0;
  assign gen_rd_bank_o    = 1'b0;
  assign gen_rd_addr_o    = '0;
  assign enc_in_tready_o  = 1'b0;
  assign enc_out_tvalid_o = 1'b0;
  assign enc_out_tdata_o  = '0;
  assign enc_out_tuser_o  = '0;
  assign enc_out_tlast_o  = 1'b0;
  assign frame_done_o     = 1'b0;
  assign len_err_o        = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{profiles_i, profile_valid_i, gen_bank_i, gen_rd_ready_i,
                           gen_rsp_valid_i, gen_rsp_data_i, enc_in_tvalid_i, enc_in_tdata_i,
                           enc_in_tuser_i, enc_in_tlast_i, enc_out_tready_i};

  `TK_ASSERT_KNOWN(EncOutValidKnown_A, enc_out_tvalid_o)

endmodule
