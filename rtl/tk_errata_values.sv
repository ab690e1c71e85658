// =============================================================================
// tk_errata_values.sv : Forney errata values and frame verdict
// =============================================================================
`include "tk_assert.svh"

module tk_errata_values
  import tk_pkg::*;
  import tk_gf_pkg::*;
#(
  parameter int unsigned PLACE_W = $clog2(MAX_PARITY)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                               row_valid_i,
  output logic                               row_ready_o,
  input  errata_row_t                        row_i,
  input  eval_job_t                          frame_i,
  input  logic [MAX_PARITY-1:0][PLACE_W-1:0] located_place_i,
  input  logic [MAX_PARITY-1:0][PLACE_W-1:0] trial_place_i,

  output logic     verdict_valid_o,
  input  logic     verdict_ready_i,
  output verdict_t verdict_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned SPAN = 4;
  localparam int unsigned SPAN_W = 2;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned ISSUE_W = 5;
  localparam int unsigned PRODUCT_W = 2 * COL_W;

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef sym_t [SYM_W-1:0] basis_t;
  typedef logic [PLACE_W-1:0] place_t;

  typedef enum logic [2:0] {
    ST_TAKE,
    ST_ISSUE,
    ST_DRAIN,
    ST_FINISH,
    ST_DONE
  } state_e;

  // ---------------------------------------------------------------------------
  // Field helpers
  // ---------------------------------------------------------------------------
  function automatic sym_t gf_square(input sym_t a);
    logic [2*SYM_W-2:0] spread;
    spread = '0;
    for (int i = 0; i < SYM_W; i++) begin
      spread[2*i] = a[i];
    end
    for (int i = 2 * SYM_W - 2; i >= SYM_W; i--) begin
      if (spread[i]) begin
        spread = spread ^ ((2 * SYM_W - 1)'(FIELD_POLY) << (i - SYM_W));
      end
    end
    return spread[SYM_W-1:0];
  endfunction

  // A product with b is an AND-XOR of the other operand's bits against the
  // basis b, b alpha, ..., b alpha^7. The lanes hold the basis of each power
  // of y in flops, so every multiplier that shares y shares its reduction.
  function automatic basis_t gf_basis(input sym_t b);
    basis_t basis;
    basis[0] = b;
    for (int j = 1; j < SYM_W; j++) begin
      basis[j] = gf_xtime(basis[j-1]);
    end
    return basis;
  endfunction

  function automatic sym_t gf_mul_basis(input sym_t a, input basis_t basis);
    sym_t product;
    product = '0;
    for (int j = 0; j < SYM_W; j++) begin
      if (a[j]) begin
        product = product ^ basis[j];
      end
    end
    return product;
  endfunction

  // Exponent of X^(1 - K_r), modulo 255
  function automatic logic [COL_W-1:0] scale_exponent(input logic [COL_W-1:0] dim);
    return (dim == COL_W'(1)) ? '0 : COL_W'(9'd256 - 9'(dim));
  endfunction

  // Product modulo 255, where 255 stands for 0 and ANTILOG[255] = 1 covers it
  function automatic col_t exponent_fold(input product_t product);
    logic [COL_W:0] sum;
    sum = (COL_W + 1)'(product[PRODUCT_W-1:COL_W]) + (COL_W + 1)'(product[COL_W-1:0]);
    return sum[COL_W-1:0] + COL_W'(sum[COL_W]);
  endfunction

  // e_k of the frame's last pass, 0 for pass 0. Pass 0 reads a zero entry
  // below the list, so the index never leaves the array.
  function automatic logic [LEN_W-1:0] trial_erase(
      input logic [TRIAL_W-1:0] pass, input logic [MAX_TRIALS-1:0][LEN_W-1:0] taken);
    logic [MAX_TRIALS:0][LEN_W-1:0] erase;
    erase = {taken, LEN_W'(0)};
    return erase[pass];
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_e                             state_d;
  state_e                             state_q;
  col_t            [  MAX_PARITY-1:0] frame_cols_q;
  logic            [       LEN_W-1:0] frame_found_q;
  logic            [       LEN_W-1:0] frame_len_q;
  cause_e                             frame_cause_q;
  logic                               frame_decode_q;
  syn_desc_t                          frame_sd_q;
  logic            [     TRIAL_W-1:0] frame_pass_q;
  logic            [       LEN_W-1:0] frame_trial_q;
  place_t          [  MAX_PARITY-1:0] located_place_q;
  place_t          [  MAX_PARITY-1:0] trial_place_q;
  logic                               take;
  logic                               row_inconsistent;
  logic                               row_silent;
  logic                               silent_all_q;

  // Active row
  syn_word_t                          omega_q;
  sym_t            [MAX_PARITY/2-1:0] gamma_odd_q;
  col_t            [  MAX_PARITY-1:0] erased_q;
  logic            [  MAX_PARITY-1:0] located_erased_q;
  logic            [       ROW_W-1:0] row_q;
  logic                               last_q;
  logic            [       COL_W-1:0] exponent_q;
  logic            [     ISSUE_W-1:0] issue_q;
  logic            [     ISSUE_W-1:0] located_groups_q;
  logic            [     ISSUE_W-1:0] total_groups_q;
  logic            [     ISSUE_W-1:0] take_located;
  logic            [     ISSUE_W-1:0] take_total;
  logic            [       LEN_W-1:0] count_q;
  logic            [       LEN_W-1:0] flags_q;
  logic                               issue;
  logic                               issue_last;

  // Accumulators
  fix_t            [  MAX_PARITY-1:0] fixes_q;
  erasure_values_t                    erasure_values_q;
  logic            [  MAX_PARITY-1:0] nonzero_q;
  logic            [      CNT9_W-1:0] corrected_q;
  logic                               errata_any_q;
  logic                               inconsistent_any_q;
  logic            [       LEN_W-1:0] count_out_q;
  logic            [       LEN_W-1:0] t_q;
  cause_e                             cause_q;
  outcome_e                           outcome_q;
  logic                               zero_fail;
  logic                               lanes_busy;

  // The frame register index and Lambda are used by the errata locator only
  logic                               unused_inputs;
  assign unused_inputs = row_i.frame ^ (^frame_i.lambda);

  assign row_ready_o   = (state_q == ST_TAKE);
  assign take          = row_valid_i && row_ready_o;

  // ---------------------------------------------------------------------------
  // Row take
  // ---------------------------------------------------------------------------
  // Coefficients deg Gamma_r to N - K_r - 1 of S_r * Gamma_r must be zero
  always_comb begin
    row_inconsistent = 1'b0;
    for (int k = 0; k < MAX_PARITY; k++) begin
      if ((LEN_W'(k) < row_i.parity) && ((LEN_W + 1)'(k) >= row_i.degree)
          && (row_i.omega[k] != '0)) begin
        row_inconsistent = 1'b1;
      end
    end
    if (row_i.skip) begin
      row_inconsistent = 1'b0;
    end

    // Gamma_0 is 1, so Omega is zero below N - K_r exactly when S_r is
    row_silent = 1'b1;
    for (int k = 0; k < MAX_PARITY; k++) begin
      if ((LEN_W'(k) < row_i.parity) && (row_i.omega[k] != '0)) begin
        row_silent = 1'b0;
      end
    end
    take_located = ISSUE_W'((frame_i.found + LEN_W'(SPAN - 1)) >> SPAN_W);
    take_total   = take_located + ISSUE_W'((row_i.count + LEN_W'(SPAN - 1)) >> SPAN_W);
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int k = 0; k < MAX_PARITY; k++) begin
        omega_q[k] <= (LEN_W'(k) < row_i.parity) ? row_i.omega[k] : '0;
      end
      gamma_odd_q      <= row_i.gamma_odd;
      erased_q         <= row_i.erased;
      located_erased_q <= row_i.located_erased;
      row_q            <= row_i.row;
      last_q           <= row_i.last;
      count_q          <= row_i.count;
      flags_q          <= frame_i.sd.erased[row_i.row];
      exponent_q       <= scale_exponent(frame_i.sd.desc.prof.dim[row_i.row]);
      located_groups_q <= take_located;
      total_groups_q   <= take_total;
      if (row_i.first) begin
        frame_cols_q   <= frame_i.cols;
        frame_found_q  <= frame_i.found;
        frame_len_q    <= frame_i.len;
        frame_cause_q  <= frame_i.cause;
        frame_decode_q <= frame_i.decode;
        frame_sd_q     <= frame_i.sd;
        frame_pass_q   <= frame_i.pass;
        frame_trial_q  <= trial_erase(frame_i.pass, frame_i.sd.taken);
        located_place_q <= located_place_i;
        trial_place_q   <= trial_place_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: located columns of the row, then its erased columns
  // ---------------------------------------------------------------------------
  assign issue      = (state_q == ST_ISSUE) && (issue_q < total_groups_q);
  assign issue_last = issue && (issue_q == total_groups_q - ISSUE_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else if (take) begin
      issue_q <= '0;
    end else if (issue) begin
      issue_q <= issue_q + ISSUE_W'(1);
    end
  end

  // Columns of the next group, selected a clock ahead of their issue
  logic               select_erased_q;
  logic [GROUP_W-1:0] select_group_q;
  col_t [   SPAN-1:0] select_col_q;
  logic               select_erased_d;
  logic [GROUP_W-1:0] select_group_d;
  col_t [   SPAN-1:0] select_col_d;

  always_comb begin
    logic [GROUP_W+SPAN_W-1:0] index;
    index = '0;
    if (take) begin
      select_erased_d = (take_located == '0);
      select_group_d  = '0;
      for (int p = 0; p < SPAN; p++) begin
        select_col_d[p] = select_erased_d ? row_i.erased[p] : frame_i.cols[p];
      end
    end else begin
      select_erased_d = select_erased_q
                     || ((ISSUE_W'(select_group_q) + ISSUE_W'(1)) == located_groups_q);
      select_group_d = (select_erased_d && !select_erased_q) ? '0 : select_group_q + GROUP_W'(1);
      for (int p = 0; p < SPAN; p++) begin
        index           = {select_group_d, SPAN_W'(p)};
        select_col_d[p] = select_erased_d ? erased_q[index] : frame_cols_q[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take || issue) begin
      select_erased_q <= select_erased_d;
      select_group_q  <= select_group_d;
      select_col_q    <= select_col_d;
    end
  end

  logic   [   SPAN-1:0] issue_valid_d;
  logic                 issue_erased_d;
  logic   [GROUP_W-1:0] issue_group_d;
  sym_t   [   SPAN-1:0] issue_y_d;
  sym_t   [   SPAN-1:0] issue_square_d;
  sym_t   [   SPAN-1:0] issue_fourth_d;
  basis_t [   SPAN-1:0] issue_y_basis_d;
  basis_t [   SPAN-1:0] issue_square_basis_d;
  basis_t [   SPAN-1:0] issue_fourth_basis_d;
  col_t   [   SPAN-1:0] issue_col_d;
  logic   [   SPAN-1:0] issue_fix_d;
  place_t [   SPAN-1:0] issue_place_d;

  // A located column and a trial column go to their place in the column
  // list, and a flagged symbol to its erasure value
  always_comb begin
    logic [LEN_W-1:0] index;
    place_t           trial_index;
    issue_erased_d = select_erased_q;
    issue_group_d  = select_group_q;
    for (int p = 0; p < SPAN; p++) begin
      index       = LEN_W'({issue_group_d, SPAN_W'(p)});
      trial_index = PLACE_W'(index - flags_q);
      if (issue_erased_d) begin
        issue_valid_d[p] = issue && (index < count_q);
        issue_fix_d[p]   = (index >= flags_q);
        issue_place_d[p] = issue_fix_d[p] ? trial_place_q[trial_index]
                                          : index[PLACE_W-1:0];
      end else begin
        issue_valid_d[p] = issue && (index < frame_found_q) && !located_erased_q[index[4:0]];
        issue_fix_d[p]   = 1'b1;
        issue_place_d[p] = located_place_q[index[PLACE_W-1:0]];
      end
      issue_col_d[p]          = select_col_q[p];
      issue_y_d[p]            = ANTILOG[COL_W'(MAX_LENGTH)-issue_col_d[p]];
      issue_square_d[p]       = gf_square(issue_y_d[p]);
      issue_fourth_d[p]       = gf_square(issue_square_d[p]);
      issue_y_basis_d[p]      = gf_basis(issue_y_d[p]);
      issue_square_basis_d[p] = gf_basis(issue_square_d[p]);
      issue_fourth_basis_d[p] = gf_basis(issue_fourth_d[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // Value lanes: Omega(X^-1), Gamma'(X^-1), scale, divide
  // ---------------------------------------------------------------------------
  logic     [   SPAN-1:0]      i_valid_q;
  logic                        i_erased_q;
  logic     [GROUP_W-1:0]      i_group_q;
  logic     [  ROW_W-1:0]      i_row_q;
  basis_t   [   SPAN-1:0]      i_y_basis_q;
  basis_t   [   SPAN-1:0]      i_square_basis_q;
  basis_t   [   SPAN-1:0]      i_fourth_basis_q;
  sym_t     [   SPAN-1:0]      i_fourth_q;
  col_t     [   SPAN-1:0]      i_col_q;
  logic     [   SPAN-1:0]      i_fix_q;
  place_t   [   SPAN-1:0]      i_place_q;

  logic     [   SPAN-1:0]      a_valid_q;
  logic                        a_erased_q;
  logic     [GROUP_W-1:0]      a_group_q;
  logic     [  ROW_W-1:0]      a_row_q;
  sym_t     [   SPAN-1:0]      a_fourth_q;
  sym_t     [   SPAN-1:0]      a_eighth_q;
  sym_t     [   SPAN-1:0]      a_sixteenth_q;
  sym_t     [   SPAN-1:0][7:0] a_part_q;
  sym_t     [   SPAN-1:0][3:0] a_slope_q;
  product_t [   SPAN-1:0]      a_product_q;
  col_t     [   SPAN-1:0]      a_col_q;
  logic     [   SPAN-1:0]      a_fix_q;
  place_t   [   SPAN-1:0]      a_place_q;

  logic     [   SPAN-1:0]      b_valid_q;
  logic                        b_erased_q;
  logic     [GROUP_W-1:0]      b_group_q;
  logic     [  ROW_W-1:0]      b_row_q;
  sym_t     [   SPAN-1:0]      b_sixteenth_q;
  sym_t     [   SPAN-1:0][1:0] b_part_q;
  sym_t     [   SPAN-1:0]      b_slope_q;
  sym_t     [   SPAN-1:0]      b_scale_q;
  col_t     [   SPAN-1:0]      b_col_q;
  logic     [   SPAN-1:0]      b_fix_q;
  place_t   [   SPAN-1:0]      b_place_q;

  logic     [   SPAN-1:0]      c_valid_q;
  logic                        c_erased_q;
  logic     [GROUP_W-1:0]      c_group_q;
  logic     [  ROW_W-1:0]      c_row_q;
  sym_t     [   SPAN-1:0]      c_numerator_q;
  sym_t     [   SPAN-1:0]      c_inverse_q;
  col_t     [   SPAN-1:0]      c_col_q;
  logic     [   SPAN-1:0]      c_fix_q;
  place_t   [   SPAN-1:0]      c_place_q;

  // Stage A: Omega to eight terms in y^4, Gamma' to four terms in y^8
  sym_t     [   SPAN-1:0][7:0] a_part_d;
  sym_t     [   SPAN-1:0][3:0] a_slope_d;
  always_comb begin
    basis_t        y;
    basis_t        y2;
    basis_t        y4;
    sym_t   [15:0] pairs;
    sym_t   [ 7:0] slope_pairs;
    for (int p = 0; p < SPAN; p++) begin
      y  = i_y_basis_q[p];
      y2 = i_square_basis_q[p];
      y4 = i_fourth_basis_q[p];
      for (int i = 0; i < 16; i++) begin
        pairs[i] = omega_q[2*i] ^ gf_mul_basis(omega_q[2*i+1], y);
      end
      for (int i = 0; i < 8; i++) begin
        a_part_d[p][i] = pairs[2*i] ^ gf_mul_basis(pairs[2*i+1], y2);
      end

      // Gamma'(y) is the sum of Gamma_(2m+1) y^(2m)
      for (int i = 0; i < 8; i++) begin
        slope_pairs[i] = gamma_odd_q[2*i] ^ gf_mul_basis(gamma_odd_q[2*i+1], y2);
      end
      for (int i = 0; i < 4; i++) begin
        a_slope_d[p][i] = slope_pairs[2*i] ^ gf_mul_basis(slope_pairs[2*i+1], y4);
      end
    end
  end

  // Stage B: Omega to two terms in y^16, Gamma' complete, scale
  sym_t [SPAN-1:0][1:0] b_part_d;
  sym_t [SPAN-1:0]      b_slope_d;
  sym_t [SPAN-1:0]      b_scale_d;
  always_comb begin
    sym_t       y4;
    sym_t       y8;
    sym_t       y16;
    sym_t [3:0] quads;
    sym_t [1:0] slope_halves;
    for (int p = 0; p < SPAN; p++) begin
      y4  = a_fourth_q[p];
      y8  = a_eighth_q[p];
      y16 = a_sixteenth_q[p];
      for (int i = 0; i < 4; i++) begin
        quads[i] = a_part_q[p][2*i] ^ gf_mul(a_part_q[p][2*i+1], y4);
      end
      for (int i = 0; i < 2; i++) begin
        b_part_d[p][i] = quads[2*i] ^ gf_mul(quads[2*i+1], y8);
      end
      for (int i = 0; i < 2; i++) begin
        slope_halves[i] = a_slope_q[p][2*i] ^ gf_mul(a_slope_q[p][2*i+1], y8);
      end
      b_slope_d[p] = slope_halves[0] ^ gf_mul(slope_halves[1], y16);
      b_scale_d[p] = ANTILOG[exponent_fold(a_product_q[p])];
    end
  end

  // Stage C: numerator and inverse of Gamma'
  sym_t [SPAN-1:0] c_numerator_d;
  always_comb begin
    sym_t omega_value;
    for (int p = 0; p < SPAN; p++) begin
      omega_value      = b_part_q[p][0] ^ gf_mul(b_part_q[p][1], b_sixteenth_q[p]);
      c_numerator_d[p] = gf_mul(omega_value, b_scale_q[p]);
    end
  end

  sym_t [SPAN-1:0] value;
  logic [SPAN-1:0] value_nonzero;
  always_comb begin
    for (int p = 0; p < SPAN; p++) begin
      value[p]         = gf_mul(c_numerator_q[p], c_inverse_q[p]);
      value_nonzero[p] = c_valid_q[p] && (value[p] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_valid_q <= '0;
      a_valid_q <= '0;
      b_valid_q <= '0;
      c_valid_q <= '0;
    end else begin
      i_valid_q <= issue_valid_d;
      a_valid_q <= i_valid_q;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    i_erased_q       <= issue_erased_d;
    i_group_q        <= issue_group_d;
    i_row_q          <= row_q;
    i_y_basis_q      <= issue_y_basis_d;
    i_square_basis_q <= issue_square_basis_d;
    i_fourth_basis_q <= issue_fourth_basis_d;
    i_fourth_q       <= issue_fourth_d;
    i_col_q          <= issue_col_d;
    i_fix_q          <= issue_fix_d;
    i_place_q        <= issue_place_d;

    a_erased_q       <= i_erased_q;
    a_group_q        <= i_group_q;
    a_row_q          <= i_row_q;
    a_fourth_q       <= i_fourth_q;
    a_part_q         <= a_part_d;
    a_slope_q        <= a_slope_d;
    a_col_q          <= i_col_q;
    a_fix_q          <= i_fix_q;
    a_place_q        <= i_place_q;
    for (int p = 0; p < SPAN; p++) begin
      a_eighth_q[p]    <= gf_square(i_fourth_q[p]);
      a_sixteenth_q[p] <= gf_square(gf_square(i_fourth_q[p]));
      a_product_q[p]   <= PRODUCT_W'(i_col_q[p]) * PRODUCT_W'(exponent_q);
    end

    b_erased_q    <= a_erased_q;
    b_group_q     <= a_group_q;
    b_row_q       <= a_row_q;
    b_sixteenth_q <= a_sixteenth_q;
    b_part_q      <= b_part_d;
    b_slope_q     <= b_slope_d;
    b_scale_q     <= b_scale_d;
    b_col_q       <= a_col_q;
    b_fix_q       <= a_fix_q;
    b_place_q     <= a_place_q;

    c_erased_q    <= b_erased_q;
    c_group_q     <= b_group_q;
    c_row_q       <= b_row_q;
    c_numerator_q <= c_numerator_d;
    c_col_q       <= b_col_q;
    c_fix_q       <= b_fix_q;
    c_place_q     <= b_place_q;
    for (int p = 0; p < SPAN; p++) begin
      c_inverse_q[p] <= INVERSE[b_slope_q[p]];
    end
  end

  assign lanes_busy = (i_valid_q != '0) || (a_valid_q != '0) || (b_valid_q != '0)
                   || (c_valid_q != '0);

  // ---------------------------------------------------------------------------
  // Fixes and erasure values
  // ---------------------------------------------------------------------------
  always_comb begin
    zero_fail = 1'b0;
    for (int j = 0; j < MAX_PARITY; j++) begin
      if ((LEN_W'(j) < frame_found_q) && !nonzero_q[j]) begin
        zero_fail = 1'b1;
      end
    end
  end

  // A frame whose raw syndromes are all zero is clean, whatever its erasures.
  // The engine gives such a frame L = 0, and a longer locator is left to the
  // validity checks.
  logic frame_clean;
  logic frame_failed;
  assign frame_clean  = silent_all_q && frame_decode_q && (frame_cause_q == CAUSE_NONE)
                     && (frame_len_q == '0);
  assign frame_failed = errata_any_q || inconsistent_any_q || zero_fail;

  always_ff @(posedge clk_i) begin
    if (take && row_i.first) begin
      erasure_values_q <= '0;
      nonzero_q        <= '0;
      fixes_q          <= '0;
    end else if ((state_q == ST_FINISH) && (frame_failed || frame_clean)) begin
      fixes_q          <= '0;
      erasure_values_q <= '0;
    end else begin
      // Every entry of a corrected frame's list is written in some row,
      // because a located column erased in every row fails the zero check
      for (int p = 0; p < SPAN; p++) begin
        if (c_valid_q[p] && !c_fix_q[p]) begin
          erasure_values_q[c_row_q][c_place_q[p]] <= value[p];
        end
        if (c_valid_q[p] && c_fix_q[p]) begin
          fixes_q[c_place_q[p]].col            <= c_col_q[p];
          fixes_q[c_place_q[p]].value[c_row_q] <= value[p];
        end
        if (c_valid_q[p] && !c_erased_q && value_nonzero[p]) begin
          nonzero_q[{c_group_q, SPAN_W'(p)}] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  // Lanes of the previous row still retire while the next row is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
    end else if (take && row_i.first) begin
      corrected_q <= '0;
    end else if ((state_q == ST_FINISH)
                 && (!frame_decode_q || (frame_cause_q != CAUSE_NONE) || frame_failed
                     || frame_clean)) begin
      corrected_q <= '0;
    end else begin
      corrected_q <= corrected_q + CNT9_W'($countones(value_nonzero));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_all_q       <= 1'b0;
      errata_any_q       <= 1'b0;
      inconsistent_any_q <= 1'b0;
      count_out_q        <= '0;
      t_q                <= '0;
      cause_q            <= CAUSE_NONE;
      outcome_q          <= OUT_CLEAN;
    end else if (take) begin
      if (row_i.first) begin
        silent_all_q       <= row_silent;
        errata_any_q       <= row_i.errata;
        inconsistent_any_q <= row_inconsistent;
      end else begin
        silent_all_q       <= silent_all_q && row_silent;
        errata_any_q       <= errata_any_q || row_i.errata;
        inconsistent_any_q <= inconsistent_any_q || row_inconsistent;
      end
    end else if (state_q == ST_FINISH) begin
      count_out_q <= '0;
      t_q         <= '0;
      cause_q     <= CAUSE_NONE;
      if (frame_sd_q.desc.verdict == ING_SHORT) begin
        outcome_q <= OUT_SHORT;
      end else if (frame_sd_q.desc.verdict == ING_LONG) begin
        outcome_q <= OUT_LONG;
      end else if (frame_sd_q.desc.verdict == ING_PROFILE) begin
        outcome_q <= OUT_PROFILE;
      end else if (frame_sd_q.desc.verdict == ING_HEADER) begin
        outcome_q <= OUT_HEADER;
        cause_q   <= cause_e'(frame_sd_q.desc.hdr_cause);
      end else if (frame_sd_q.overflow) begin
        outcome_q <= OUT_FAILED;
        cause_q   <= CAUSE_OVERFLOW;
      end else if (!frame_decode_q) begin
        outcome_q <= OUT_CLEAN;
      end else begin
        t_q <= frame_len_q;
        if (frame_cause_q != CAUSE_NONE) begin
          outcome_q <= OUT_FAILED;
          cause_q   <= frame_cause_q;
        end else if (frame_clean) begin
          outcome_q <= OUT_CLEAN;
          t_q       <= '0;
        end else if (errata_any_q) begin
          outcome_q <= OUT_FAILED;
          cause_q   <= CAUSE_ERRATA;
        end else if (inconsistent_any_q) begin
          outcome_q <= OUT_FAILED;
          cause_q   <= CAUSE_CONSISTENCY;
        end else if (zero_fail) begin
          outcome_q <= OUT_FAILED;
          cause_q   <= CAUSE_ZERO;
        end else begin
          outcome_q   <= OUT_CORRECTED;
          count_out_q <= frame_found_q + frame_trial_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_TAKE: begin
        if (take) begin
          if (row_i.skip) begin
            state_d = ST_FINISH;
          end else if (take_total != '0) begin
            state_d = ST_ISSUE;
          end else if (row_i.last) begin
            state_d = ST_DRAIN;
          end
        end
      end
      ST_ISSUE: begin
        if (issue_last) begin
          state_d = last_q ? ST_DRAIN : ST_TAKE;
        end
      end
      // The last stage writes on this clock, so the verdict may follow
      ST_DRAIN: begin
        if ((i_valid_q == '0) && (a_valid_q == '0) && (b_valid_q == '0)) begin
          state_d = ST_FINISH;
        end
      end
      ST_FINISH: begin
        state_d = ST_DONE;
      end
      ST_DONE: begin
        if (verdict_ready_i) begin
          state_d = ST_TAKE;
        end
      end
      default: begin
        state_d = ST_TAKE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_TAKE;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign verdict_valid_o          = (state_q == ST_DONE);
  assign verdict_o.erasure_values = erasure_values_q;
  assign verdict_o.fixes          = fixes_q;
  assign verdict_o.count          = count_out_q;
  assign verdict_o.corrected      = corrected_q;
  assign verdict_o.t              = t_q;
  assign verdict_o.cause          = cause_q;
  assign verdict_o.outcome        = outcome_q;
  assign verdict_o.sd             = frame_sd_q;
  assign verdict_o.pass           = frame_pass_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(RowReadyKnown_A, row_ready_o)
  `TK_ASSERT_KNOWN(VerdictValidKnown_A, verdict_valid_o)
  `TK_ASSERT_HANDSHAKE(VerdictOffer_A, verdict_valid_o, verdict_ready_i, verdict_o)
  `TK_ASSERT(RowsInOrder_A, (take && !row_i.first) |-> (row_i.row == row_q + ROW_W'(1)))
  `TK_ASSERT(IssueOnlyInRow_A, (i_valid_q != '0) |-> (state_q inside {ST_ISSUE, ST_TAKE, ST_DRAIN}))
  `TK_ASSERT(IdleLanesAtVerdict_A, verdict_valid_o |-> !lanes_busy)
  `TK_ASSERT(FoundFitsList_A, (state_q == ST_ISSUE) |-> (frame_found_q <= LEN_W'(MAX_PARITY)))
  `TK_ASSERT(ErasuresFitList_A, (state_q == ST_ISSUE) |-> (count_q <= LEN_W'(MAX_PARITY)))
  `TK_ASSERT(
      CorrectedCount_A,
      (verdict_valid_o && (verdict_o.outcome == OUT_CORRECTED))
      |-> (verdict_o.count == verdict_o.t + frame_trial_q))
  `TK_ASSERT(FailedCarriesNoFixes_A,
             (verdict_valid_o && (verdict_o.outcome != OUT_CORRECTED)) |-> (verdict_o.fixes == '0))
  `TK_COVER(ConsistencyFail_C, verdict_valid_o && (verdict_o.cause == CAUSE_CONSISTENCY))
  `TK_COVER(ErrataFail_C, verdict_valid_o && (verdict_o.cause == CAUSE_ERRATA))

endmodule
