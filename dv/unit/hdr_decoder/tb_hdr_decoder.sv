// =============================================================================
// tb_hdr_decoder.sv : header decoder under test
// =============================================================================
`include "tk_assert.svh"

module tb_hdr_decoder
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1'b1
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  output logic                        start_ready_o,
  input  logic                        stage_valid_i,
  input  logic                        stage_header_i,
  input  logic                        beat_valid_i,
  input  logic                        beat_second_i,
  input  logic [          DATA_W-1:0] beat_data_i,
  input  logic [$bits(hdr_cfg_t)-1:0] cfg_i,
  input  logic [$bits(trial_cfg_t)-1:0] trial_i,
  output logic                        result_valid_o,
  output logic [                 3:0] result_cause_o,
  output logic [$bits(profile_t)-1:0] result_prof_o,
  output logic [                 3:0] result_fixed_o,
  output logic                        result_trial_ok_o,
  output logic [                31:0] latency_o,
  output logic [                31:0] gap_o,
  output logic [                31:0] erasure_build_o
);

  hdr_cause_e result_cause;
  profile_t   result_prof;
  logic       result_good;

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  tk_hdr_decoder #(
    .ERASURE_EN(ERASURE_EN)
  ) u_decoder (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_ready_o (start_ready_o),
    .stage_valid_i (stage_valid_i),
    .stage_header_i(stage_header_i),
    .beat_valid_i  (beat_valid_i),
    .beat_second_i (beat_second_i),
    .beat_data_i   (beat_data_i),
    .cfg_i         (hdr_cfg_t'(cfg_i)),
    .trial_i       (trial_cfg_t'(trial_i)),
    .result_valid_o(result_valid_o),
    .result_cause_o(result_cause),
    .result_prof_o (result_prof),
    .result_fixed_o(result_fixed_o),
    .result_trial_ok_o(result_trial_ok_o)
  );

  assign result_cause_o  = result_cause;
  assign result_prof_o   = result_prof;
  assign latency_o       = HDR_LATENCY;
  assign gap_o           = HDR_GAP;
  assign erasure_build_o = 32'(ERASURE_EN);
  assign result_good     = result_valid_o && result_cause == HDR_CAUSE_NONE;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(a_ready_known, start_ready_o)
  `TK_ASSERT_KNOWN(a_result_valid_known, result_valid_o)
  `TK_ASSERT(a_result_known, result_valid_o |-> !$isunknown({result_cause, result_fixed_o}))
  `TK_ASSERT(a_fixed_range, result_valid_o |-> result_fixed_o <= 4'(HDR_T))
  `TK_ASSERT(a_profile_known, result_good |-> !$isunknown(result_prof))

endmodule
