// =============================================================================
// tk_profile_check.sv : commit rules of a profile
// =============================================================================
`include "tk_assert.svh"

module tk_profile_check
  import tk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic       check_valid_i,
  input profile_t   check_prof_i,
  input trial_cfg_t check_trial_i,

  output logic    result_valid_o,
  output reason_e result_reason_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PAIRS     = MAX_ROWS / 2;
  localparam int unsigned PAIR_W    = COL_W + 1;
  localparam int unsigned SUM_W     = COL_W + 3;
  localparam int unsigned PRODUCT_W = SUM_W;
  localparam int unsigned DEMAND_W  = SUM_W + 1;
  localparam int unsigned SPAN_W    = LEN_W + 1;

  function automatic logic [COL_W-1:0] min_col(input logic [COL_W-1:0] a,
                                               input logic [COL_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Row rules
  // ---------------------------------------------------------------------------
  // Headroom N - max K is taken as the smallest N - K_r over the rows in use,
  // which is the same number whenever the dimension rule passes.
  logic                             rows_bad;
  logic                             length_bad;
  logic                             dim_bad;
  logic                             parity_bad;
  logic                             policy_bad;
  logic [    PAIRS-1:0][PAIR_W-1:0] parity_pair;
  logic [    PAIRS-1:0][ COL_W-1:0] headroom_pair;
  logic [PRODUCT_W-1:0]             cap_product;

  always_comb begin
    logic [MAX_ROWS-1:0][COL_W-1:0] parity;
    logic [MAX_ROWS-1:0][COL_W-1:0] headroom;
    logic                           active;
    rows_bad   = (check_prof_i.rows == '0) || (check_prof_i.rows > ROWS_W'(MAX_ROWS));
    length_bad = check_prof_i.length < COL_W'(MIN_LENGTH);
    policy_bad = check_prof_i.policy == POLICY_BAD;
    dim_bad    = 1'b0;
    parity_bad = 1'b0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      active      = ROWS_W'(r) < check_prof_i.rows;
      parity[r]   = '0;
      headroom[r] = '1;
      if (active) begin
        parity[r]   = check_prof_i.length - check_prof_i.dim[r];
        headroom[r] = parity[r];
        dim_bad     = dim_bad || (check_prof_i.dim[r] == '0) ||
                      (check_prof_i.dim[r] >= check_prof_i.length);
        parity_bad  = parity_bad || (parity[r] > COL_W'(MAX_PARITY));
      end
    end
    for (int p = 0; p < PAIRS; p++) begin
      parity_pair[p]   = PAIR_W'(parity[2*p]) + PAIR_W'(parity[2*p+1]);
      headroom_pair[p] = min_col(headroom[2*p], headroom[2*p+1]);
    end
    cap_product = PRODUCT_W'(check_prof_i.cap) * PRODUCT_W'({1'b0, check_prof_i.rows} + 5'd1);
  end

  // ---------------------------------------------------------------------------
  // Trial rules, first stage
  // ---------------------------------------------------------------------------
  // Rule d, c_k (l + 1) <= sum over rows of (N - K_r - e_k), is taken as
  // c_k (l + 1) + l e_k <= sum over rows of (N - K_r), so no row term can
  // go negative. Rules c and e compare against the least row redundancy in
  // the second stage.
  logic [MAX_TRIALS-1:0]               used;
  logic [MAX_TRIALS-1:0]               order_bad;
  logic [MAX_TRIALS-1:0]               width_bad;
  logic [MAX_TRIALS-1:0][DEMAND_W-1:0] demand;
  logic [MAX_TRIALS-1:0][  SPAN_W-1:0] span;

  always_comb begin
    logic [LEN_W-1:0]    below;
    logic [DEMAND_W-1:0] rows;
    rows = DEMAND_W'(check_prof_i.rows);
    for (int k = 0; k < MAX_TRIALS; k++) begin
      below        = (k == 0) ? '0 : check_trial_i.erase[k-1];
      used[k]      = TRIAL_W'(k) < check_trial_i.count;
      order_bad[k] = check_trial_i.erase[k] <= below;
      width_bad[k] = check_trial_i.erase[k] > LEN_W'(MAX_PARITY);
      demand[k]    = DEMAND_W'(check_trial_i.cap[k]) * (rows + DEMAND_W'(1)) +
                     DEMAND_W'(check_trial_i.erase[k]) * rows;
      span[k]      = SPAN_W'(check_trial_i.cap[k]) + SPAN_W'(check_trial_i.erase[k]);
    end
  end

  logic                             rows_valid_q;
  logic                             rows_bad_q;
  logic                             length_bad_q;
  logic                             dim_bad_q;
  logic                             parity_bad_q;
  logic                             policy_bad_q;
  logic [    PAIRS-1:0][PAIR_W-1:0] parity_pair_q;
  logic [    PAIRS-1:0][ COL_W-1:0] headroom_pair_q;
  logic [PRODUCT_W-1:0]             cap_product_q;
  logic [    LEN_W-1:0]             cap_q;

  logic [MAX_TRIALS-1:0]               used_q;
  logic [MAX_TRIALS-1:0]               early_bad_q;
  logic [MAX_TRIALS-1:0][DEMAND_W-1:0] demand_q;
  logic [MAX_TRIALS-1:0][  SPAN_W-1:0] span_q;
  logic [MAX_TRIALS-1:0][   LEN_W-1:0] erase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_valid_q <= 1'b0;
    end else begin
      rows_valid_q <= check_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_i) begin
      rows_bad_q      <= rows_bad;
      length_bad_q    <= length_bad;
      dim_bad_q       <= dim_bad;
      parity_bad_q    <= parity_bad;
      policy_bad_q    <= policy_bad;
      parity_pair_q   <= parity_pair;
      headroom_pair_q <= headroom_pair;
      cap_product_q   <= cap_product;
      cap_q           <= check_prof_i.cap;
      used_q          <= used;
      early_bad_q     <= used & (order_bad | width_bad);
      demand_q        <= demand;
      span_q          <= span;
      erase_q         <= check_trial_i.erase;
    end
  end

  // ---------------------------------------------------------------------------
  // Totals and decision
  // ---------------------------------------------------------------------------
  logic    [SUM_W-1:0] parity_sum;
  logic    [COL_W-1:0] headroom;
  logic                rate_bad;
  logic                headroom_bad;
  logic                trial_bad;
  reason_e             reason;

  always_comb begin
    logic [PAIRS-1:0][SUM_W-1:0] sum_level;
    logic [PAIRS-1:0][COL_W-1:0] headroom_level;
    for (int p = 0; p < PAIRS; p++) begin
      sum_level[p]      = SUM_W'(parity_pair_q[p]);
      headroom_level[p] = headroom_pair_q[p];
    end
    for (int width = PAIRS >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        sum_level[i]      = sum_level[2*i] + sum_level[2*i+1];
        headroom_level[i] = min_col(headroom_level[2*i], headroom_level[2*i+1]);
      end
    end
    parity_sum   = sum_level[0];
    headroom     = headroom_level[0];
    rate_bad     = cap_product_q > parity_sum;
    headroom_bad = COL_W'(cap_q) > headroom;
  end

  // Trial rules, second stage
  always_comb begin
    logic [MAX_TRIALS-1:0] late_bad;
    for (int k = 0; k < MAX_TRIALS; k++) begin
      late_bad[k] = (COL_W'(erase_q[k]) > headroom) ||
                    (demand_q[k] > DEMAND_W'(parity_sum)) ||
                    (COL_W'(span_q[k]) > headroom);
    end
    trial_bad = |early_bad_q || |(used_q & late_bad);
  end

  always_comb begin
    if (rows_bad_q) begin
      reason = REASON_ROWS;
    end else if (length_bad_q) begin
      reason = REASON_LENGTH;
    end else if (dim_bad_q) begin
      reason = REASON_DIM;
    end else if (parity_bad_q) begin
      reason = REASON_PARITY;
    end else if (rate_bad) begin
      reason = REASON_RATE;
    end else if (headroom_bad) begin
      reason = REASON_HEADROOM;
    end else if (policy_bad_q) begin
      reason = REASON_POLICY;
    end else if (trial_bad) begin
      reason = REASON_TRIAL;
    end else begin
      reason = REASON_NONE;
    end
  end

  logic    result_valid_q;
  reason_e result_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= rows_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rows_valid_q) begin
      result_reason_q <= reason;
    end
  end

  assign result_valid_o  = result_valid_q;
  assign result_reason_o = result_reason_q;

  // ---------------------------------------------------------------------------
  // Unused
  // ---------------------------------------------------------------------------
  logic unused_erasure;
  assign unused_erasure = check_prof_i.erasure_en;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT(Latency_A, $past(rst_ni) && $past(rst_ni, 2) |->
                        result_valid_o == $past(check_valid_i, PROFILE_CHECK_LATENCY))
  `TK_ASSERT(ReasonInRange_A, result_valid_o |-> (result_reason_o <= REASON_POLICY) ||
                                                 (result_reason_o == REASON_TRIAL))
  `TK_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `TK_ASSERT(ReasonKnown_A, result_valid_o |-> !$isunknown(result_reason_o))
  `TK_COVER(Accepted_C, result_valid_o && (result_reason_o == REASON_NONE))
  `TK_COVER(RateRefused_C, result_valid_o && (result_reason_o == REASON_RATE))
  `TK_COVER(HeadroomRefused_C, result_valid_o && (result_reason_o == REASON_HEADROOM))
  `TK_COVER(TrialRefused_C, result_valid_o && (result_reason_o == REASON_TRIAL))
  `TK_COVER(ThirdTrialRefused_C, rows_valid_q && (&used_q) && !early_bad_q[2] &&
                                 (demand_q[2] > DEMAND_W'(parity_sum)))

endmodule
