// =============================================================================
// tk_hdr_profile.sv : header checks and the applied profile
// =============================================================================
`include "tk_assert.svh"

module tk_hdr_profile
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                       fixed_valid_i,
  input sym_t     [   HDR_INFO-1:0] fixed_info_i,
  input logic                       fixed_ok_i,
  input logic     [HDR_FIXED_W-1:0] fixed_count_i,
  input hdr_cfg_t                   fixed_cfg_i,
  input trial_cfg_t                 fixed_trial_i,

  output logic                         result_valid_o,
  output hdr_cause_e                   result_cause_o,
  output profile_t                     result_prof_o,
  output logic       [HDR_FIXED_W-1:0] result_fixed_o,
  output logic                         result_trial_ok_o
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  // floor(S / (l + 1)) stays below 32 because S is at most 32 l, so the cap
  // is the number of c from 1 to 31 with c (l + 1) <= S.
  localparam int unsigned FIELD_W    = 5;
  localparam int unsigned PARITY_W   = 6;
  localparam int unsigned SUM_W      = 9;
  localparam int unsigned CANDIDATES = MAX_PARITY - 1;
  localparam int unsigned QUOTIENT_W = 5;

  typedef struct packed {
    profile_t               prof;
    logic                   spare_bad;
    logic                   ok;
    logic [HDR_FIXED_W-1:0] count;
  } carry_t;

  function automatic logic [PARITY_W-1:0] min_parity(input logic [PARITY_W-1:0] a,
                                                     input logic [PARITY_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Header fields
  // ---------------------------------------------------------------------------
  // u_0 holds l - 1 and spare bits, u_1 holds N, u_2 to u_6 hold the 40-bit
  // word of N - K_r - 1 per row, and u_7 is spare.
  logic   [HDR_INFO-2:2][   SYM_W-1:0] field_bytes;
  logic   [MAX_ROWS-1:0][ FIELD_W-1:0] field;
  logic   [MAX_ROWS-1:0][PARITY_W-1:0] parity;
  logic   [MAX_ROWS-1:0]               active;
  logic                                spare_bad;
  carry_t                              carry;

  always_comb begin
    field_bytes = fixed_info_i[HDR_INFO-2:2];
    field       = field_bytes;
    spare_bad   = (fixed_info_i[0][SYM_W-1:ROW_W] != '0) || (fixed_info_i[HDR_INFO-1] != '0);

    carry.prof.rows       = ROWS_W'(fixed_info_i[0][ROW_W-1:0]) + ROWS_W'(1);
    carry.prof.length     = fixed_info_i[1];
    carry.prof.cap        = '0;
    carry.prof.erasure_en = fixed_cfg_i.erasure_en && ERASURE_EN;
    carry.prof.policy     = fixed_cfg_i.policy;
    for (int r = 0; r < MAX_ROWS; r++) begin
      active[r]         = ROW_W'(r) <= fixed_info_i[0][ROW_W-1:0];
      parity[r]         = PARITY_W'(field[r]) + PARITY_W'(1);
      carry.prof.dim[r] = (fixed_info_i[1] - COL_W'(parity[r])) & {COL_W{active[r]}};
    end
    carry.spare_bad = spare_bad;
    carry.ok        = fixed_ok_i;
    carry.count     = fixed_count_i;
  end

  // ---------------------------------------------------------------------------
  // Commit rules
  // ---------------------------------------------------------------------------
  // The rules see a cap of 0, so only the length, dimension, policy and trial
  // rules can fail. The applied cap is built beside them and passes the rate
  // and headroom rules by construction. HDR_CFG.CAP does not bound the trial
  // caps.
  logic    rule_valid;
  reason_e rule_reason;

  tk_profile_check u_profile_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .check_valid_i  (fixed_valid_i),
    .check_prof_i   (carry.prof),
    .check_trial_i  (fixed_trial_i),
    .result_valid_o (rule_valid),
    .result_reason_o(rule_reason)
  );

  // ---------------------------------------------------------------------------
  // Redundancy sum and least row redundancy
  // ---------------------------------------------------------------------------
  // Sums and minima are taken as trees over the rows, pairs first
  logic [   SUM_W-1:0] parity_sum;
  logic [PARITY_W-1:0] least;

  always_comb begin
    logic [MAX_ROWS-1:0][   SUM_W-1:0] sum_level;
    logic [MAX_ROWS-1:0][PARITY_W-1:0] least_level;
    for (int r = 0; r < MAX_ROWS; r++) begin
      sum_level[r]   = active[r] ? SUM_W'(parity[r]) : '0;
      least_level[r] = active[r] ? parity[r] : '1;
    end
    for (int width = MAX_ROWS >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        sum_level[i]   = sum_level[2*i] + sum_level[2*i+1];
        least_level[i] = min_parity(least_level[2*i], least_level[2*i+1]);
      end
    end
    parity_sum = sum_level[0];
    least      = least_level[0];
  end

  logic                  sum_valid_q;
  carry_t                sum_carry_q;
  logic   [   LEN_W-1:0] sum_cap_q;
  logic   [   SUM_W-1:0] parity_sum_q;
  logic   [PARITY_W-1:0] sum_least_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= fixed_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fixed_valid_i) begin
      sum_carry_q  <= carry;
      sum_cap_q    <= fixed_cfg_i.cap;
      parity_sum_q <= parity_sum;
      sum_least_q  <= least;
    end
  end

  // ---------------------------------------------------------------------------
  // Quotient
  // ---------------------------------------------------------------------------
  // The fits are a thermometer code, so the quotient is the position of its
  // top bit.
  logic [  CANDIDATES:1] fits;
  logic [  CANDIDATES:1] top;
  logic [QUOTIENT_W-1:0] quotient;

  always_comb begin
    for (int c = 1; c <= CANDIDATES; c++) begin
      fits[c] = (SUM_W'(c) * SUM_W'(sum_carry_q.prof.rows + ROWS_W'(1))) <= parity_sum_q;
    end
    top = fits & ~(fits >> 1);
    quotient = '0;
    for (int c = 1; c <= CANDIDATES; c++) begin
      quotient = quotient | (QUOTIENT_W'(c) & {QUOTIENT_W{top[c]}});
    end
  end

  logic                    quotient_valid_q;
  carry_t                  quotient_carry_q;
  logic   [     LEN_W-1:0] quotient_cap_q;
  logic   [QUOTIENT_W-1:0] quotient_q;
  logic   [  PARITY_W-1:0] quotient_least_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quotient_valid_q <= 1'b0;
    end else begin
      quotient_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      quotient_carry_q    <= sum_carry_q;
      quotient_cap_q      <= sum_cap_q;
      quotient_q          <= quotient;
      quotient_least_q    <= sum_least_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Applied cap
  // ---------------------------------------------------------------------------
  profile_t prof;

  always_comb begin
    prof = quotient_carry_q.prof;
    prof.cap = quotient_cap_q;
    if (LEN_W'(quotient_q) < prof.cap) begin
      prof.cap = LEN_W'(quotient_q);
    end
    if (LEN_W'(quotient_least_q) < prof.cap) begin
      prof.cap = LEN_W'(quotient_least_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Cause
  // ---------------------------------------------------------------------------
  hdr_cause_e cause;

  always_comb begin
    if (!quotient_carry_q.ok) begin
      cause = HDR_CAUSE_HEADER;
    end else if (quotient_carry_q.spare_bad) begin
      cause = HDR_CAUSE_SPARE;
    end else begin
      case (rule_reason)
        REASON_LENGTH: cause = HDR_CAUSE_LENGTH;
        REASON_DIM:    cause = HDR_CAUSE_DIM;
        REASON_POLICY: cause = HDR_CAUSE_POLICY;
        default:       cause = HDR_CAUSE_NONE;
      endcase
    end
  end

  logic                         result_valid_q;
  hdr_cause_e                   result_cause_q;
  profile_t                     result_prof_q;
  logic       [HDR_FIXED_W-1:0] result_fixed_q;
  logic                         result_trial_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= quotient_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (quotient_valid_q) begin
      result_cause_q    <= cause;
      result_prof_q     <= (cause == HDR_CAUSE_NONE) ? prof : '0;
      result_fixed_q    <= quotient_carry_q.count;
      result_trial_ok_q <= (rule_reason == REASON_NONE);
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_cause_o    = result_cause_q;
  assign result_prof_o     = result_prof_q;
  assign result_fixed_o    = result_fixed_q;
  assign result_trial_ok_o = result_trial_ok_q;

  // ---------------------------------------------------------------------------
  // Unused
  // ---------------------------------------------------------------------------
  // HDR_CFG.ENABLE is applied by the ingress before the header is sent
  logic unused_enable;
  assign unused_enable = fixed_cfg_i.enable;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Rate and headroom rules of a profile, for the applied cap
  function automatic logic cap_fits(input logic [ROWS_W-1:0] rows,
                                    input logic [COL_W-1:0] length,
                                    input logic [MAX_ROWS-1:0][COL_W-1:0] dim,
                                    input logic [LEN_W-1:0] radius);
    logic [SUM_W-1:0] sum;
    logic [COL_W-1:0] headroom;
    sum      = '0;
    headroom = '1;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < rows) begin
        sum = sum + SUM_W'(length - dim[r]);
        if (length - dim[r] < headroom) begin
          headroom = length - dim[r];
        end
      end
    end
    return (SUM_W'(radius) * SUM_W'(rows + ROWS_W'(1)) <= sum) && (COL_W'(radius) <= headroom);
  endfunction

  `TK_ASSERT(RulesAligned_A, rule_valid == quotient_valid_q)
  `TK_ASSERT(HeaderReasons_A, rule_valid |-> (rule_reason == REASON_NONE) ||
                                             (rule_reason == REASON_LENGTH) ||
                                             (rule_reason == REASON_DIM) ||
                                             (rule_reason == REASON_POLICY) ||
                                             (rule_reason == REASON_TRIAL))
  `TK_ASSERT(FitsOrdered_A, sum_valid_q |-> ((fits >> 1) & ~fits) == '0)
  `TK_ASSERT(AppliedCapPasses_A, result_valid_o && (result_cause_o == HDR_CAUSE_NONE) |->
                                 cap_fits(result_prof_o.rows, result_prof_o.length,
                                          result_prof_o.dim, result_prof_o.cap))
  `TK_ASSERT(FixedOnlyCorrected_A, result_valid_o && (result_cause_o == HDR_CAUSE_HEADER) |->
                                   result_fixed_o == '0)
  `TK_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `TK_COVER(Good_C, result_valid_o && (result_cause_o == HDR_CAUSE_NONE))
  `TK_COVER(Spare_C, result_valid_o && (result_cause_o == HDR_CAUSE_SPARE))
  `TK_COVER(Length_C, result_valid_o && (result_cause_o == HDR_CAUSE_LENGTH))
  `TK_COVER(Dim_C, result_valid_o && (result_cause_o == HDR_CAUSE_DIM))
  `TK_COVER(TrialRefused_C, result_valid_o && (result_cause_o == HDR_CAUSE_NONE)
                            && !result_trial_ok_o)
  `TK_COVER(Policy_C, result_valid_o && (result_cause_o == HDR_CAUSE_POLICY))
  `TK_COVER(CapFromRate_C, result_valid_o && (result_cause_o == HDR_CAUSE_NONE) &&
                           (COL_W'(result_prof_o.cap) < result_prof_o.length - result_prof_o.dim[0]))

endmodule
