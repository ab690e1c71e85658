// =============================================================================
// tk_hdr_bm.sv : header error locator, two iterations per clock
// =============================================================================
`include "tk_assert.svh"

module tk_hdr_bm
  import tk_pkg::*;
  import tk_gf_pkg::FIELD_POLY;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                  load_i,
  input sym_t [HDR_PARITY-1:0] load_syn_i,

  output logic                   result_valid_o,
  output sym_t [        HDR_T:0] result_lambda_o,
  output sym_t [      HDR_T-1:0] result_omega_o,
  output logic [HDR_FIXED_W-1:0] result_len_o,
  output logic                   result_long_o
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  // Reformulated inversionless Berlekamp-Massey over 3t + 1 cells. After the
  // last iteration cells t to 2t hold Lambda and cells 0 to t-1 hold the high
  // half of Lambda * S, both scaled by the same nonzero constant.
  localparam int unsigned CELLS     = 3 * HDR_T + 1;
  localparam int unsigned PER_CLOCK = 2;
  localparam int unsigned CLOCKS    = HDR_PARITY / PER_CLOCK;
  localparam int unsigned CLOCK_W   = 4;
  localparam int unsigned BALANCE_W = 6;

  typedef sym_t [CELLS-1:0] cells_t;

  // Iterations so far less 2L. A length change is allowed while it is not
  // negative, and it ends below zero when L passes t.
  typedef logic signed [BALANCE_W-1:0] balance_t;

  typedef struct packed {
    cells_t   delta;
    cells_t   theta;
    sym_t     gamma;
    balance_t balance;
  } bm_state_t;

  function automatic bm_state_t initial_state(input sym_t [HDR_PARITY-1:0] syn);
    bm_state_t state;
    state.delta = '0;
    for (int i = 0; i < HDR_PARITY; i++) begin
      state.delta[i] = syn[i];
    end
    state.delta[CELLS-1] = 8'h01;
    state.theta          = state.delta;
    state.gamma          = 8'h01;
    state.balance        = '0;
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Field arithmetic
  // ---------------------------------------------------------------------------
  // Partial products and reduction terms are selected by masks, not by if
  // statements. Line coverage instruments an if at every inlined copy in
  // these unrolled loops, which slowed the coverage build by tens of minutes.
  localparam int unsigned WIDE_W = 2 * SYM_W - 1;

  function automatic sym_t times_alpha(input sym_t a);
    return {a[SYM_W-2:0], 1'b0} ^ (FIELD_POLY[SYM_W-1:0] & {SYM_W{a[SYM_W-1]}});
  endfunction

  function automatic sym_t multiply(input sym_t a, input sym_t b);
    logic [WIDE_W-1:0] wide;
    wide = '0;
    for (int k = 0; k < SYM_W; k++) begin
      wide = wide ^ ((WIDE_W'(a) << k) & {WIDE_W{b[k]}});
    end
    for (int k = WIDE_W - 1; k >= SYM_W; k--) begin
      wide = wide ^ ((WIDE_W'(FIELD_POLY) << (k - SYM_W)) & {WIDE_W{wide[k]}});
    end
    return wide[SYM_W-1:0];
  endfunction

  // In the second iteration of a clock one factor of every product comes from
  // the first iteration and the other from registers. The late factor only
  // selects multiples of the early one, which keeps the reduction off its path.
  function automatic sym_t mul_late(input sym_t late, input sym_t early);
    sym_t product;
    sym_t multiple;
    product  = '0;
    multiple = early;
    for (int k = 0; k < SYM_W; k++) begin
      product  = product ^ (multiple & {SYM_W{late[k]}});
      multiple = times_alpha(multiple);
    end
    return product;
  endfunction

  // ---------------------------------------------------------------------------
  // Iteration
  // ---------------------------------------------------------------------------
  function automatic bm_state_t iterate(input bm_state_t state, input logic second);
    bm_state_t next;
    cells_t    upper;
    cells_t    early_form;
    cells_t    late_form;
    sym_t      discrepancy;
    logic      change;
    discrepancy = state.delta[0];
    upper       = {8'h00, state.delta[CELLS-1:1]};
    change      = (discrepancy != '0) && (state.balance >= 0);

    for (int i = 0; i < CELLS; i++) begin
      early_form[i] = multiply(state.gamma, upper[i]) ^ multiply(discrepancy, state.theta[i]);
      late_form[i]  = mul_late(upper[i], state.gamma) ^ mul_late(discrepancy, state.theta[i]);
    end
    next.delta = second ? late_form : early_form;

    next.theta   = change ? upper : state.theta;
    next.gamma   = change ? discrepancy : state.gamma;
    next.balance = change ? -state.balance - balance_t'(1) : state.balance + balance_t'(1);
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // State and clock count
  // ---------------------------------------------------------------------------
  bm_state_t               state_d;
  bm_state_t               state_q;
  logic      [CLOCK_W-1:0] clocks_q;
  logic                    active_q;
  logic                    done_q;

  always_comb begin
    state_d = state_q;
    if (load_i) begin
      state_d = initial_state(load_syn_i);
    end else if (clocks_q != '0) begin
      state_d = iterate(iterate(state_q, 1'b0), 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    state_q <= state_d;
  end

  // The result flag is a register of its own, because it selects the unit's
  // result for the root search in the next stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clocks_q <= '0;
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= active_q && (clocks_q == CLOCK_W'(1));
      if (load_i) begin
        clocks_q <= CLOCK_W'(CLOCKS);
        active_q <= 1'b1;
      end else if (clocks_q != '0) begin
        clocks_q <= clocks_q - CLOCK_W'(1);
      end else begin
        active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // The balance ends at 2t - 2L, so L is t less half the balance.
  assign result_valid_o  = done_q;
  assign result_lambda_o = state_q.delta[HDR_T+:HDR_T+1];
  assign result_omega_o  = state_q.delta[HDR_T-1:0];
  assign result_long_o   = state_q.balance < 0;
  assign result_len_o    = HDR_FIXED_W'(HDR_T) - HDR_FIXED_W'(state_q.balance[BALANCE_W-1:1]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT(LoadWhenFree_A, load_i |-> !active_q || result_valid_o)
  `TK_ASSERT(DoneAtEnd_A, result_valid_o == (active_q && (clocks_q == '0)))
  `TK_ASSERT(BalanceEven_A, result_valid_o |-> !state_q.balance[0])
  `TK_ASSERT(GammaNonzero_A, active_q |-> state_q.gamma != '0)
  `TK_ASSERT(LambdaScaled_A, result_valid_o && !result_long_o |-> result_lambda_o[0] != '0)
  `TK_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `TK_COVER(LoadAfterResult_C, result_valid_o ##1 load_i)
  `TK_COVER(Long_C, result_valid_o && result_long_o)

endmodule
