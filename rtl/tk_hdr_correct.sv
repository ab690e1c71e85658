// =============================================================================
// tk_hdr_correct.sv : header root search and information correction
// =============================================================================
`include "tk_assert.svh"

module tk_hdr_correct
  import tk_pkg::*;
  import tk_gf_pkg::ANTILOG;
  import tk_gf_pkg::FIELD_POLY;
  import tk_gf_pkg::gf_inv;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                       locate_valid_i,
  input sym_t     [        HDR_T:0] locate_lambda_i,
  input sym_t     [      HDR_T-1:0] locate_omega_i,
  input logic     [HDR_FIXED_W-1:0] locate_len_i,
  input logic                       locate_long_i,
  input sym_t     [   HDR_INFO-1:0] locate_info_i,
  input hdr_cfg_t                   locate_cfg_i,
  input trial_cfg_t                 locate_trial_i,

  output logic                       fixed_valid_o,
  output sym_t     [   HDR_INFO-1:0] fixed_info_o,
  output logic                       fixed_ok_o,
  output logic     [HDR_FIXED_W-1:0] fixed_count_o,
  output hdr_cfg_t                   fixed_cfg_o,
  output trial_cfg_t                 fixed_trial_o
);

  // ---------------------------------------------------------------------------
  // Sizes and constant tables
  // ---------------------------------------------------------------------------
  // Column c is the coefficient of x^c, so u_i sits in column 31 - i and the
  // information columns are 24 to 31. Information column m is column 24 + m.
  localparam int unsigned TAPS_H    = HDR_T + 1;
  localparam int unsigned SLOPES    = (HDR_T + 1) / 2;
  localparam int unsigned FIRST_COL = HDR_PARITY;
  localparam int unsigned FOUND_W   = 6;

  typedef sym_t [HDR_LENGTH-1:0][TAPS_H-1:0] root_table_t;
  typedef sym_t [HDR_INFO-1:0][SLOPES-1:0] slope_table_t;
  typedef sym_t [HDR_INFO-1:0][HDR_T-1:0] value_table_t;

  // Every entry is a power alpha^(-e), read from ANTILOG at 255 - (e mod 255)

  // Lambda(alpha^-c): coefficient j weighs alpha^(-c j)
  function automatic root_table_t build_roots();
    root_table_t table_out;
    for (int unsigned c = 0; c < HDR_LENGTH; c++) begin
      for (int unsigned j = 0; j < TAPS_H; j++) begin
        table_out[c][j] = ANTILOG[(255-((c*j)%255))%255];
      end
    end
    return table_out;
  endfunction

  // Lambda'(alpha^-c) from the odd coefficients 2q + 1, weighed alpha^(-2 c q)
  function automatic slope_table_t build_slopes();
    slope_table_t table_out;
    for (int unsigned m = 0; m < HDR_INFO; m++) begin
      for (int unsigned q = 0; q < SLOPES; q++) begin
        table_out[m][q] = ANTILOG[(255-(((FIRST_COL+m)*2*q)%255))%255];
      end
    end
    return table_out;
  endfunction

  // Forney numerator X^(-(2t + 7)) Omega_h(X^-1) with the high half of
  // Lambda * S, for syndromes that start at alpha^8
  function automatic value_table_t build_values();
    value_table_t table_out;
    for (int unsigned m = 0; m < HDR_INFO; m++) begin
      for (int unsigned i = 0; i < HDR_T; i++) begin
        table_out[m][i] = ANTILOG[(255-(((FIRST_COL+m)*(i+HDR_PARITY+HDR_INFO-1))%255))%255];
      end
    end
    return table_out;
  endfunction

  localparam root_table_t ROOT_POWER = build_roots();
  localparam slope_table_t SLOPE_POWER = build_slopes();
  localparam value_table_t VALUE_POWER = build_values();

  // Partial products and reduction terms are selected by masks, not by if
  // statements. Line coverage instruments an if at every inlined copy in
  // these unrolled loops, which slowed the coverage build by tens of minutes.
  localparam int unsigned WIDE_W = 2 * SYM_W - 1;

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

  // ---------------------------------------------------------------------------
  // Search and evaluation
  // ---------------------------------------------------------------------------
  logic [HDR_LENGTH-1:0] root;
  sym_t [  HDR_INFO-1:0] slope;
  sym_t [  HDR_INFO-1:0] numerator;
  logic                  degree_ok;

  always_comb begin
    sym_t sum;
    for (int c = 0; c < HDR_LENGTH; c++) begin
      sum = '0;
      for (int j = 0; j < TAPS_H; j++) begin
        sum = sum ^ multiply(locate_lambda_i[j], ROOT_POWER[c][j]);
      end
      root[c] = (sum == '0);
    end
    for (int m = 0; m < HDR_INFO; m++) begin
      slope[m] = '0;
      for (int q = 0; q < SLOPES; q++) begin
        slope[m] = slope[m] ^ multiply(locate_lambda_i[2*q+1], SLOPE_POWER[m][q]);
      end
      numerator[m] = '0;
      for (int i = 0; i < HDR_T; i++) begin
        numerator[m] = numerator[m] ^ multiply(locate_omega_i[i], VALUE_POWER[m][i]);
      end
    end
    degree_ok = 1'b0;
    for (int j = 0; j < TAPS_H; j++) begin
      degree_ok = degree_ok || ((locate_len_i == HDR_FIXED_W'(j)) && (locate_lambda_i[j] != '0));
    end
  end

  logic                       search_valid_q;
  logic     [ HDR_LENGTH-1:0] root_q;
  sym_t     [   HDR_INFO-1:0] slope_q;
  sym_t     [   HDR_INFO-1:0] numerator_q;
  logic                       degree_ok_q;
  logic     [HDR_FIXED_W-1:0] search_len_q;
  logic                       search_long_q;
  sym_t     [   HDR_INFO-1:0] search_info_q;
  hdr_cfg_t                   search_cfg_q;
  trial_cfg_t                 search_trial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= locate_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (locate_valid_i) begin
      root_q         <= root;
      slope_q        <= slope;
      numerator_q    <= numerator;
      degree_ok_q    <= degree_ok;
      search_len_q   <= locate_len_i;
      search_long_q  <= locate_long_i;
      search_info_q  <= locate_info_i;
      search_cfg_q   <= locate_cfg_i;
      search_trial_q <= locate_trial_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Root count and inverse slopes
  // ---------------------------------------------------------------------------
  // A correctable header has L at most t, degree L and L roots among the 32
  // columns. Roots at distinct columns are distinct, so the count suffices.
  logic [ FOUND_W-1:0] found;
  logic                correctable;
  sym_t [HDR_INFO-1:0] slope_inverse;

  always_comb begin
    found = '0;
    for (int c = 0; c < HDR_LENGTH; c++) begin
      found = found + FOUND_W'(root_q[c]);
    end
    correctable = !search_long_q && degree_ok_q && (found == FOUND_W'(search_len_q));
    for (int m = 0; m < HDR_INFO; m++) begin
      slope_inverse[m] = gf_inv(slope_q[m]);
    end
  end

  logic                       value_valid_q;
  sym_t     [   HDR_INFO-1:0] slope_inverse_q;
  sym_t     [   HDR_INFO-1:0] value_numerator_q;
  logic     [   HDR_INFO-1:0] located_q;
  logic                       correctable_q;
  logic     [HDR_FIXED_W-1:0] value_len_q;
  sym_t     [   HDR_INFO-1:0] value_info_q;
  hdr_cfg_t                   value_cfg_q;
  trial_cfg_t                 value_trial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_valid_q <= 1'b0;
    end else begin
      value_valid_q <= search_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_valid_q) begin
      slope_inverse_q   <= slope_inverse;
      value_numerator_q <= numerator_q;
      located_q         <= root_q[HDR_LENGTH-1:FIRST_COL];
      correctable_q     <= correctable;
      value_len_q       <= search_len_q;
      value_info_q      <= search_info_q;
      value_cfg_q       <= search_cfg_q;
      value_trial_q     <= search_trial_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Error values and correction
  // ---------------------------------------------------------------------------
  sym_t [HDR_INFO-1:0] error_value;
  sym_t [HDR_INFO-1:0] info_fixed;

  always_comb begin
    for (int m = 0; m < HDR_INFO; m++) begin
      error_value[m] = multiply(value_numerator_q[m], slope_inverse_q[m]);
    end
    for (int i = 0; i < HDR_INFO; i++) begin
      info_fixed[i] = value_info_q[i] ^ (error_value[HDR_INFO-1-i] & {SYM_W{located_q[HDR_INFO-1-i]}});
    end
  end

  logic                       fixed_valid_q;
  sym_t     [   HDR_INFO-1:0] fixed_info_q;
  logic                       fixed_ok_q;
  logic     [HDR_FIXED_W-1:0] fixed_count_q;
  hdr_cfg_t                   fixed_cfg_q;
  trial_cfg_t                 fixed_trial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_valid_q <= 1'b0;
    end else begin
      fixed_valid_q <= value_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (value_valid_q) begin
      fixed_info_q  <= info_fixed;
      fixed_ok_q    <= correctable_q;
      fixed_count_q <= correctable_q ? value_len_q : '0;
      fixed_cfg_q   <= value_cfg_q;
      fixed_trial_q <= value_trial_q;
    end
  end

  assign fixed_valid_o = fixed_valid_q;
  assign fixed_info_o  = fixed_info_q;
  assign fixed_ok_o    = fixed_ok_q;
  assign fixed_count_o = fixed_count_q;
  assign fixed_cfg_o   = fixed_cfg_q;
  assign fixed_trial_o = fixed_trial_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A correctable locator has simple roots and no error value of zero
  for (genvar m = 0; m < HDR_INFO; m++) begin : g_column_checks
    `TK_ASSERT(SlopeAtRoot_A, value_valid_q && correctable_q && located_q[m] |->
                              slope_inverse_q[m] != '0)
    `TK_ASSERT(ValueAtRoot_A, value_valid_q && correctable_q && located_q[m] |->
                              error_value[m] != '0)
  end

  `TK_ASSERT(FixedWithinRadius_A, fixed_valid_o && fixed_ok_o |-> fixed_count_o <= HDR_FIXED_W'(HDR_T))
  `TK_ASSERT_KNOWN(FixedValidKnown_A, fixed_valid_o)
  `TK_COVER(Corrected_C, fixed_valid_o && fixed_ok_o && (fixed_count_o == HDR_FIXED_W'(HDR_T)))
  `TK_COVER(Uncorrectable_C, fixed_valid_o && !fixed_ok_o)

endmodule
