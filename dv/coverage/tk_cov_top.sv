// =============================================================================
// tk_cov_top.sv : profile and outcome covergroups of the decoder
// =============================================================================
module tk_cov_top
  import tk_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           dec_in_tvalid_i,
  input logic                           dec_in_tready_o,
  input logic [                   68:0] dec_in_tuser_i,
  input logic                           dec_in_tlast_i,
  input profile_t    [NUM_PROFILES-1:0] profiles,
  input logic        [NUM_PROFILES-1:0] profile_valid,
  input logic                           sts_tvalid_o,
  input logic                           sts_tready_i,
  input logic [                   63:0] sts_tdata_o
);

  typedef enum logic [1:0] {
    LENGTH_32       = 2'd0,
    LENGTH_MULTIPLE = 2'd1,
    LENGTH_OTHER    = 2'd2,
    LENGTH_255      = 2'd3
  } length_class_e;

  typedef enum logic [1:0] {
    PARITY_1     = 2'd0,
    PARITY_2_16  = 2'd1,
    PARITY_17_31 = 2'd2,
    PARITY_32    = 2'd3
  } parity_class_e;

  // ---------------------------------------------------------------------------
  // Profile at the first beat of a frame
  // ---------------------------------------------------------------------------
  logic                    first_q;
  logic                    ingress_fire;
  logic [      PROF_W-1:0] profile_id;
  profile_t                profile;
  logic [       ROWS_W-1:0] depth;
  length_class_e           length_class;
  parity_class_e           parity_low;
  parity_class_e           parity_high;
  logic                    mixed;
  logic                    erasure_en;
  policy_e                 policy;

  assign ingress_fire = dec_in_tvalid_i && dec_in_tready_o;
  assign profile_id   = dec_in_tuser_i[19:16];
  assign profile      = profiles[profile_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (ingress_fire) begin
      first_q <= dec_in_tlast_i;
    end
  end

  function automatic parity_class_e parity_class(int unsigned parity);
    if (parity <= 1) return PARITY_1;
    if (parity <= 16) return PARITY_2_16;
    if (parity <= 31) return PARITY_17_31;
    return PARITY_32;
  endfunction

  always_comb begin
    int unsigned low;
    int unsigned high;
    int unsigned parity;

    depth      = profile.rows;
    erasure_en = profile.erasure_en;
    policy     = profile.policy;

    if (profile.length == COL_W'(32)) length_class = LENGTH_32;
    else if (profile.length == COL_W'(255)) length_class = LENGTH_255;
    else if (profile.length[3:0] == 4'd0) length_class = LENGTH_MULTIPLE;
    else length_class = LENGTH_OTHER;

    low  = 255;
    high = 0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (r < int'(profile.rows)) begin
        parity = int'(profile.length) - int'(profile.dim[r]);
        if (parity < low) low = parity;
        if (parity > high) high = parity;
      end
    end
    parity_low  = parity_class(low);
    parity_high = parity_class(high);
    mixed       = (low != high);
  end

  covergroup profile_cg;
    depth_cp: coverpoint depth {bins l[] = {[1 : MAX_ROWS]};}
    length_cp: coverpoint length_class {
      bins n32 = {LENGTH_32};
      bins multiple_of_16 = {LENGTH_MULTIPLE};
      bins other = {LENGTH_OTHER};
      bins n255 = {LENGTH_255};
    }
    parity_low_cp: coverpoint parity_low {
      bins one = {PARITY_1};
      bins from_2_to_16 = {PARITY_2_16};
      bins from_17_to_31 = {PARITY_17_31};
      bins full = {PARITY_32};
    }
    parity_high_cp: coverpoint parity_high {
      bins one = {PARITY_1};
      bins from_2_to_16 = {PARITY_2_16};
      bins from_17_to_31 = {PARITY_17_31};
      bins full = {PARITY_32};
    }
    mixed_cp: coverpoint mixed {
      bins same = {1'b0};
      bins mixed = {1'b1};
    }
    erasure_cp: coverpoint erasure_en {
      bins off = {1'b0};
      bins on = {1'b1};
    }
    policy_cp: coverpoint policy {bins policy[] = {POLICY_RAW, POLICY_MARKED, POLICY_DROP};}
    depth_length_cx: cross depth_cp, length_cp;
    erasure_policy_cx: cross erasure_cp, policy_cp;
  endgroup

  profile_cg profile_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && ingress_fire && first_q && profile_valid[profile_id]) begin
      profile_cov.sample();
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome and cause of every status record
  // ---------------------------------------------------------------------------
  logic [2:0] outcome;
  logic [3:0] cause;

  assign outcome = sts_tdata_o[22:20];
  assign cause   = sts_tdata_o[27:24];

  covergroup outcome_cg;
    outcome_cp: coverpoint outcome {
      bins clean = {OUT_CLEAN};
      bins corrected = {OUT_CORRECTED};
      bins failed = {OUT_FAILED};
      bins short_frame = {OUT_SHORT};
      bins long_frame = {OUT_LONG};
      bins profile_error = {OUT_PROFILE};
    }
  endgroup

  // Causes 1 and 8 have no bin. The shortest common register is never longer
  // than the longest sequence, at most 32, and a located column that is zero
  // in every row would give a shorter one, so neither check can fail here.
  covergroup cause_cg;
    cause_cp: coverpoint cause {
      bins radius = {CAUSE_RADIUS};
      bins equation = {CAUSE_EQUATION};
      bins degree = {CAUSE_DEGREE};
      bins beyond = {CAUSE_BEYOND};
      bins roots = {CAUSE_ROOTS};
      bins errata = {CAUSE_ERRATA};
      bins overflow = {CAUSE_OVERFLOW};
      bins ambiguous = {CAUSE_AMBIGUOUS};
      bins consistency = {CAUSE_CONSISTENCY};
    }
  endgroup

  outcome_cg outcome_cov = new;
  cause_cg   cause_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && sts_tvalid_o && sts_tready_i) begin
      outcome_cov.sample();
      if (outcome == OUT_FAILED) cause_cov.sample();
    end
  end

endmodule

bind tk_irs_top tk_cov_top u_tk_cov_top (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .dec_in_tvalid_i(dec_in_tvalid_i),
  .dec_in_tready_o(dec_in_tready_o),
  .dec_in_tuser_i (dec_in_tuser_i),
  .dec_in_tlast_i (dec_in_tlast_i),
  .profiles       (profiles),
  .profile_valid  (profile_valid),
  .sts_tvalid_o   (sts_tvalid_o),
  .sts_tready_i   (sts_tready_i),
  .sts_tdata_o    (sts_tdata_o)
);
