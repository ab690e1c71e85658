// =============================================================================
// tk_error_eval.sv : Forney error values and frame verdict
// =============================================================================
`include "tk_assert.svh"

module tk_error_eval
  import tk_pkg::*;
  import tk_gf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic      eval_valid_i,
  output logic      eval_ready_o,
  input  eval_job_t eval_i,

  output logic                   ctx_req_valid_o,
  input  logic                   ctx_req_ready_i,
  output logic      [SLOT_W-1:0] ctx_req_slot_o,
  output logic      [ ROW_W-1:0] ctx_req_row_o,
  output ctx_kind_e              ctx_req_kind_o,
  input  logic                   ctx_rsp_valid_i,
  input  syn_word_t              ctx_rsp_word_i,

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
  localparam int unsigned GROUPS_W = 4;
  localparam int unsigned PAIRS = MAX_PARITY / 4;
  localparam int unsigned CREDITS = 2;
  localparam int unsigned CREDIT_W = 2;
  localparam int unsigned SLACK_W = 10;
  localparam int unsigned COLS_W = 5;
  localparam int unsigned PRODUCT_W = 2 * COL_W;

  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_FINISH,
    ST_DONE
  } state_e;

  // Coefficients of one Omega phase, low and high index of each pair
  typedef struct packed {
    sym_t [PAIRS-1:0] high;
    sym_t [PAIRS-1:0] low;
  } omega_half_t;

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

  // len_r = N - K_r - e_r
  function automatic slack_t row_length(input logic [COL_W-1:0] length, input logic [COL_W-1:0] dim,
                                        input logic [LEN_W-1:0] erased);
    return slack_t'(length) - slack_t'(dim) - slack_t'(erased);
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

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_e                                  state_d;
  state_e                                  state_q;
  col_t        [MAX_PARITY-1:0]            cols_q;
  logic        [     LEN_W-1:0]            found_q;
  poly_t                                   lambda_q;
  syn_desc_t                               sd_q;
  logic                                    accept;
  logic                                    run_job;
  logic        [  GROUPS_W-1:0]            groups_q;

  // Column pre-pass
  logic        [  GROUPS_W-1:0]            pre_group_q;
  logic                                    pre_y_valid_q;
  logic        [   GROUP_W-1:0]            pre_y_group_q;
  sym_t        [      SPAN-1:0]            pre_y_q;
  sym_t        [      SPAN-1:0]            pre_square_q;
  sym_t        [      SPAN-1:0]            pre_fourth_q;
  logic                                    pre_part_valid_q;
  logic        [   GROUP_W-1:0]            pre_part_group_q;
  sym_t        [      SPAN-1:0]            pre_part_y_q;
  sym_t        [      SPAN-1:0][      3:0] pre_part_q;
  logic                                    pre_derivative_valid_q;
  logic        [   GROUP_W-1:0]            pre_derivative_group_q;
  sym_t        [      SPAN-1:0]            pre_derivative_q;
  logic        [  GROUPS_W-1:0]            col_ready_q;
  sym_t        [MAX_PARITY-1:0]            point_q;
  sym_t        [MAX_PARITY-1:0]            point_fourth_q;
  sym_t        [MAX_PARITY-1:0]            point_eighth_q;
  sym_t        [MAX_PARITY-1:0]            inverse_q;

  // Row fetch
  logic        [    ROWS_W-1:0]            req_row_q;
  logic        [  CREDIT_W-1:0]            inflight_q;
  logic                                    req_fire;
  syn_word_t   [   CREDITS-1:0]            fifo_q;
  logic                                    fifo_wr_q;
  logic                                    fifo_rd_q;
  logic        [  CREDIT_W-1:0]            fifo_count_q;
  logic                                    fifo_pop;
  syn_word_t                               fifo_head;

  // Omega
  logic                                    omega_phase_q;
  logic        [    ROWS_W-1:0]            omega_row_q;
  omega_half_t                             omega_half_d;
  omega_half_t                             omega_half_q;
  syn_word_t                               omega_d;
  syn_word_t                               omega_q;
  logic                                    omega_valid_q;
  logic        [     ROW_W-1:0]            active_row_q;
  logic        [     COL_W-1:0]            active_exponent_q;
  logic                                    omega_build;
  logic                                    omega_load;

  // Issue
  logic        [  GROUPS_W-1:0]            issue_group_q;
  logic        [    ROWS_W-1:0]            rows_issued_q;
  logic                                    issue;
  logic                                    issue_last;

  // Value lanes
  logic        [      SPAN-1:0]            a_valid_q;
  logic        [   GROUP_W-1:0]            a_group_q;
  logic        [     ROW_W-1:0]            a_row_q;
  sym_t        [      SPAN-1:0]            a_y_q;
  sym_t        [      SPAN-1:0]            a_fourth_q;
  sym_t        [      SPAN-1:0]            a_eighth_q;
  sym_t        [      SPAN-1:0][      7:0] a_part_q;
  product_t    [      SPAN-1:0]            a_product_q;
  logic        [      SPAN-1:0]            b_valid_q;
  logic        [   GROUP_W-1:0]            b_group_q;
  logic        [     ROW_W-1:0]            b_row_q;
  sym_t        [      SPAN-1:0]            b_y_q;
  sym_t        [      SPAN-1:0][      1:0] b_part_q;
  sym_t        [      SPAN-1:0]            b_scale_q;
  logic        [      SPAN-1:0]            c_valid_q;
  logic        [   GROUP_W-1:0]            c_group_q;
  logic        [     ROW_W-1:0]            c_row_q;
  sym_t        [      SPAN-1:0]            c_numerator_q;

  // Verdict
  fix_t        [MAX_PARITY-1:0]            fixes_q;
  logic        [MAX_PARITY-1:0]            nonzero_q;
  logic        [    CNT9_W-1:0]            corrected_q;
  logic        [     LEN_W-1:0]            count_q;
  logic        [     LEN_W-1:0]            t_q;
  cause_e                                  cause_q;
  outcome_e                                outcome_q;
  logic                                    drained;
  logic                                    zero_fail;

  assign eval_ready_o = (state_q == ST_IDLE);
  assign accept       = eval_valid_i && eval_ready_o;
  assign run_job      = eval_i.decode && (eval_i.cause == CAUSE_NONE);

  // ---------------------------------------------------------------------------
  // Column pre-pass: X^-1 and 1 / Lambda'(X^-1)
  // ---------------------------------------------------------------------------
  logic pre_fire;
  assign pre_fire = (state_q == ST_RUN) && (pre_group_q < groups_q);

  // X^-1 = alpha^(255 - c), with its square and fourth power registered
  // here because the next stage is two multiplies deep.
  sym_t [SPAN-1:0] pre_y_d;
  sym_t [SPAN-1:0] pre_square_d;
  sym_t [SPAN-1:0] pre_fourth_d;
  always_comb begin
    for (int p = 0; p < SPAN; p++) begin
      pre_y_d[p]      = ANTILOG[COL_W'(MAX_LENGTH)-cols_q[{pre_group_q[GROUP_W-1:0], SPAN_W'(p)}]];
      pre_square_d[p] = gf_square(pre_y_d[p]);
      pre_fourth_d[p] = gf_square(pre_square_d[p]);
    end
  end

  // Lambda'(y) = sum of Lambda_(2m+1) z^m with z = y^2, Estrin order
  sym_t [SPAN-1:0][3:0] pre_part_d;
  always_comb begin
    sym_t       z;
    sym_t       z2;
    sym_t [7:0] pairs;
    for (int p = 0; p < SPAN; p++) begin
      z  = pre_square_q[p];
      z2 = pre_fourth_q[p];
      for (int i = 0; i < 8; i++) begin
        pairs[i] = lambda_q[4*i+1] ^ gf_mul(lambda_q[4*i+3], z);
      end
      for (int i = 0; i < 4; i++) begin
        pre_part_d[p][i] = pairs[2*i] ^ gf_mul(pairs[2*i+1], z2);
      end
    end
  end

  sym_t [SPAN-1:0] pre_derivative_d;
  always_comb begin
    sym_t       z4;
    sym_t       z8;
    sym_t [1:0] quads;
    for (int p = 0; p < SPAN; p++) begin
      z4 = gf_square(gf_square(gf_square(pre_part_y_q[p])));
      z8 = gf_square(z4);
      for (int i = 0; i < 2; i++) begin
        quads[i] = pre_part_q[p][2*i] ^ gf_mul(pre_part_q[p][2*i+1], z4);
      end
      pre_derivative_d[p] = quads[0] ^ gf_mul(quads[1], z8);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_group_q            <= '0;
      pre_y_valid_q          <= 1'b0;
      pre_part_valid_q       <= 1'b0;
      pre_derivative_valid_q <= 1'b0;
      col_ready_q            <= '0;
    end else begin
      if (accept) begin
        pre_group_q <= '0;
        col_ready_q <= '0;
      end else begin
        if (pre_fire) begin
          pre_group_q <= pre_group_q + GROUPS_W'(1);
        end
        if (pre_derivative_valid_q) begin
          col_ready_q <= col_ready_q + GROUPS_W'(1);
        end
      end
      pre_y_valid_q          <= pre_fire;
      pre_part_valid_q       <= pre_y_valid_q;
      pre_derivative_valid_q <= pre_part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pre_y_group_q          <= pre_group_q[GROUP_W-1:0];
    pre_y_q                <= pre_y_d;
    pre_square_q           <= pre_square_d;
    pre_fourth_q           <= pre_fourth_d;
    pre_part_group_q       <= pre_y_group_q;
    pre_part_y_q           <= pre_y_q;
    pre_part_q             <= pre_part_d;
    pre_derivative_group_q <= pre_part_group_q;
    pre_derivative_q       <= pre_derivative_d;
    for (int p = 0; p < SPAN; p++) begin
      if (pre_y_valid_q) begin
        point_q[{pre_y_group_q, SPAN_W'(p)}]        <= pre_y_q[p];
        point_fourth_q[{pre_y_group_q, SPAN_W'(p)}] <= pre_fourth_q[p];
        point_eighth_q[{pre_y_group_q, SPAN_W'(p)}] <= gf_square(pre_fourth_q[p]);
      end
      if (pre_derivative_valid_q) begin
        inverse_q[{pre_derivative_group_q, SPAN_W'(p)}] <= INVERSE[pre_derivative_q[p]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row fetch
  // ---------------------------------------------------------------------------
  // A request is sent only when its response has a FIFO entry, because the
  // store returns words without backpressure.
  assign ctx_req_valid_o = (state_q == ST_RUN)
                        && (req_row_q < sd_q.desc.prof.rows)
                        && (inflight_q < CREDIT_W'(CREDITS));
  assign ctx_req_slot_o = sd_q.desc.slot;
  assign ctx_req_row_o = req_row_q[ROW_W-1:0];
  assign ctx_req_kind_o = CTX_SYN;
  assign req_fire = ctx_req_valid_o && ctx_req_ready_i;
  assign fifo_head = fifo_q[fifo_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_row_q    <= '0;
      inflight_q   <= '0;
      fifo_wr_q    <= 1'b0;
      fifo_rd_q    <= 1'b0;
      fifo_count_q <= '0;
    end else begin
      if (accept) begin
        req_row_q <= '0;
      end else if (req_fire) begin
        req_row_q <= req_row_q + ROWS_W'(1);
      end
      inflight_q   <= inflight_q + CREDIT_W'(req_fire) - CREDIT_W'(fifo_pop);
      fifo_count_q <= fifo_count_q + CREDIT_W'(ctx_rsp_valid_i) - CREDIT_W'(fifo_pop);
      if (ctx_rsp_valid_i) begin
        fifo_wr_q <= !fifo_wr_q;
      end
      if (fifo_pop) begin
        fifo_rd_q <= !fifo_rd_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_rsp_valid_i) begin
      fifo_q[fifo_wr_q] <= ctx_rsp_word_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Omega = S * Lambda mod x^len, two clocks per row
  // ---------------------------------------------------------------------------
  // Phase h pairs coefficient k = 2p + h with 31 - k, so each pair takes
  // exactly 33 products and one array of 8 x 33 multipliers serves both
  // phases.
  assign omega_build = (fifo_count_q != '0) && (omega_phase_q == 1'b0);
  assign omega_load  = (fifo_count_q != '0) && (omega_phase_q == 1'b1)
                    && (!omega_valid_q || issue_last);
  assign fifo_pop = omega_load;

  always_comb begin
    logic odd;
    sym_t middle;
    odd = omega_phase_q;
    for (int p = 0; p < PAIRS; p++) begin
      omega_half_d.low[p]  = '0;
      omega_half_d.high[p] = '0;

      // Terms of coefficient k
      for (int m = 0; m <= 2 * p; m++) begin
        omega_half_d.low[p] = omega_half_d.low[p] ^
            gf_mul(fifo_head[m], odd ? lambda_q[2*p+1-m] : lambda_q[2*p-m]);
      end

      // Middle tap, low in the odd phase and high in the even one
      middle = gf_mul(odd ? fifo_head[2*p+1] : fifo_head[0], odd ? lambda_q[0] : lambda_q[TAPS-2-2*p]);
      if (odd) begin
        omega_half_d.low[p] = omega_half_d.low[p] ^ middle;
      end else begin
        omega_half_d.high[p] = omega_half_d.high[p] ^ middle;
      end

      // Terms of coefficient 31 - k
      for (int m = 2 * p + 2; m < TAPS; m++) begin
        omega_half_d.high[p] = omega_half_d.high[p] ^
            gf_mul(odd ? fifo_head[m-2*p-2] : fifo_head[m-2*p-1], lambda_q[TAPS-1-m]);
      end
    end
  end

  always_comb begin
    slack_t length;
    length = row_length(
      sd_q.desc.prof.length,
      sd_q.desc.prof.dim[omega_row_q[ROW_W-1:0]],
      sd_q.erased[omega_row_q[ROW_W-1:0]]
    );
    for (int p = 0; p < PAIRS; p++) begin
      omega_d[2*p]              = omega_half_q.low[p];
      omega_d[MAX_PARITY-1-2*p] = omega_half_q.high[p];
      omega_d[2*p+1]            = omega_half_d.low[p];
      omega_d[MAX_PARITY-2-2*p] = omega_half_d.high[p];
    end
    for (int k = 0; k < MAX_PARITY; k++) begin
      if (slack_t'(k) >= length) begin
        omega_d[k] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      omega_phase_q <= 1'b0;
      omega_row_q   <= '0;
      omega_valid_q <= 1'b0;
    end else begin
      if (accept) begin
        omega_phase_q <= 1'b0;
        omega_row_q   <= '0;
        omega_valid_q <= 1'b0;
      end else begin
        if (omega_build) begin
          omega_phase_q <= 1'b1;
        end else if (omega_load) begin
          omega_phase_q <= 1'b0;
          omega_row_q   <= omega_row_q + ROWS_W'(1);
        end
        if (omega_load) begin
          omega_valid_q <= 1'b1;
        end else if (issue_last) begin
          omega_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (omega_build) begin
      omega_half_q <= omega_half_d;
    end
    if (omega_load) begin
      omega_q           <= omega_d;
      active_row_q      <= omega_row_q[ROW_W-1:0];
      active_exponent_q <= scale_exponent(sd_q.desc.prof.dim[omega_row_q[ROW_W-1:0]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue, four columns of one row per clock
  // ---------------------------------------------------------------------------
  assign issue      = omega_valid_q && (issue_group_q < col_ready_q);
  assign issue_last = issue && (issue_group_q == groups_q - GROUPS_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_group_q <= '0;
      rows_issued_q <= '0;
    end else begin
      if (accept) begin
        issue_group_q <= '0;
        rows_issued_q <= '0;
      end else if (issue_last) begin
        issue_group_q <= '0;
        rows_issued_q <= rows_issued_q + ROWS_W'(1);
      end else if (issue) begin
        issue_group_q <= issue_group_q + GROUPS_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Value lanes: Omega(X^-1), scale, divide by Lambda'(X^-1)
  // ---------------------------------------------------------------------------
  logic     [SPAN-1:0]            a_valid_d;
  sym_t     [SPAN-1:0]            a_y_d;
  sym_t     [SPAN-1:0]            a_fourth_d;
  sym_t     [SPAN-1:0]            a_eighth_d;
  sym_t     [SPAN-1:0][      7:0] a_part_d;
  product_t [SPAN-1:0]            a_product_d;

  always_comb begin
    logic [COLS_W-1:0] index;
    sym_t              y;
    sym_t              y2;
    sym_t [      15:0] pairs;
    for (int p = 0; p < SPAN; p++) begin
      index          = {issue_group_q[GROUP_W-1:0], SPAN_W'(p)};
      y              = point_q[index];
      y2             = gf_square(y);
      a_valid_d[p]   = issue && (LEN_W'(index) < found_q);
      a_y_d[p]       = y;
      a_fourth_d[p]  = point_fourth_q[index];
      a_eighth_d[p]  = point_eighth_q[index];
      a_product_d[p] = PRODUCT_W'(cols_q[index]) * PRODUCT_W'(active_exponent_q);
      for (int i = 0; i < 16; i++) begin
        pairs[i] = omega_q[2*i] ^ gf_mul(omega_q[2*i+1], y);
      end
      for (int i = 0; i < 8; i++) begin
        a_part_d[p][i] = pairs[2*i] ^ gf_mul(pairs[2*i+1], y2);
      end
    end
  end

  sym_t [SPAN-1:0][1:0] b_part_d;
  sym_t [SPAN-1:0]      b_scale_d;

  always_comb begin
    sym_t       y4;
    sym_t       y8;
    sym_t [3:0] quads;
    for (int p = 0; p < SPAN; p++) begin
      y4 = a_fourth_q[p];
      y8 = a_eighth_q[p];
      for (int i = 0; i < 4; i++) begin
        quads[i] = a_part_q[p][2*i] ^ gf_mul(a_part_q[p][2*i+1], y4);
      end
      for (int i = 0; i < 2; i++) begin
        b_part_d[p][i] = quads[2*i] ^ gf_mul(quads[2*i+1], y8);
      end
      b_scale_d[p] = ANTILOG[exponent_fold(a_product_q[p])];
    end
  end

  sym_t [SPAN-1:0] c_numerator_d;

  always_comb begin
    sym_t y16;
    sym_t omega_value;
    for (int p = 0; p < SPAN; p++) begin
      y16              = gf_square(gf_square(gf_square(gf_square(b_y_q[p]))));
      omega_value      = b_part_q[p][0] ^ gf_mul(b_part_q[p][1], y16);
      c_numerator_d[p] = gf_mul(omega_value, b_scale_q[p]);
    end
  end

  sym_t [SPAN-1:0] value;
  logic [SPAN-1:0] value_nonzero;

  always_comb begin
    for (int p = 0; p < SPAN; p++) begin
      value[p]         = gf_mul(c_numerator_q[p], inverse_q[{c_group_q, SPAN_W'(p)}]);
      value_nonzero[p] = c_valid_q[p] && (value[p] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
      b_valid_q <= '0;
      c_valid_q <= '0;
    end else begin
      a_valid_q <= a_valid_d;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_group_q     <= issue_group_q[GROUP_W-1:0];
    a_row_q       <= active_row_q;
    a_y_q         <= a_y_d;
    a_fourth_q    <= a_fourth_d;
    a_eighth_q    <= a_eighth_d;
    a_part_q      <= a_part_d;
    a_product_q   <= a_product_d;
    b_group_q     <= a_group_q;
    b_row_q       <= a_row_q;
    b_y_q         <= a_y_q;
    b_part_q      <= b_part_d;
    b_scale_q     <= b_scale_d;
    c_group_q     <= b_group_q;
    c_row_q       <= b_row_q;
    c_numerator_q <= c_numerator_d;
  end

  // ---------------------------------------------------------------------------
  // Fix table
  // ---------------------------------------------------------------------------
  assign drained = (rows_issued_q == sd_q.desc.prof.rows)
                && (a_valid_q == '0) && (b_valid_q == '0) && (c_valid_q == '0);

  always_comb begin
    zero_fail = 1'b0;
    for (int j = 0; j < MAX_PARITY; j++) begin
      if ((LEN_W'(j) < found_q) && !nonzero_q[j]) begin
        zero_fail = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      fixes_q   <= '0;
      nonzero_q <= '0;
      if (run_job) begin
        for (int j = 0; j < MAX_PARITY; j++) begin
          if (LEN_W'(j) < eval_i.found) begin
            fixes_q[j].col <= eval_i.cols[j];
          end
        end
      end
    end else if ((state_q == ST_FINISH) && zero_fail) begin
      fixes_q <= '0;
    end else begin
      for (int p = 0; p < SPAN; p++) begin
        if (c_valid_q[p]) begin
          fixes_q[{c_group_q, SPAN_W'(p)}].value[c_row_q] <= value[p];
          if (value_nonzero[p]) begin
            nonzero_q[{c_group_q, SPAN_W'(p)}] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
      count_q     <= '0;
      t_q         <= '0;
      cause_q     <= CAUSE_NONE;
      outcome_q   <= OUT_CLEAN;
      groups_q    <= '0;
    end else if (accept) begin
      corrected_q <= '0;
      count_q     <= '0;
      t_q         <= '0;
      cause_q     <= CAUSE_NONE;
      groups_q    <= GROUPS_W'((eval_i.found + LEN_W'(SPAN - 1)) >> SPAN_W);
      if (eval_i.sd.desc.verdict == ING_SHORT) begin
        outcome_q <= OUT_SHORT;
      end else if (eval_i.sd.desc.verdict == ING_LONG) begin
        outcome_q <= OUT_LONG;
      end else if (eval_i.sd.desc.verdict == ING_PROFILE) begin
        outcome_q <= OUT_PROFILE;
      end else if (eval_i.sd.overflow) begin
        outcome_q <= OUT_FAILED;
        cause_q   <= CAUSE_OVERFLOW;
      end else if (!eval_i.decode) begin
        outcome_q <= OUT_CLEAN;
      end else if (eval_i.cause != CAUSE_NONE) begin
        outcome_q <= OUT_FAILED;
        cause_q   <= eval_i.cause;
        t_q       <= eval_i.len;
      end else begin
        outcome_q <= OUT_CORRECTED;
        t_q       <= eval_i.len;
      end
    end else if (state_q == ST_RUN) begin
      corrected_q <= corrected_q + CNT9_W'($countones(value_nonzero));
    end else if (state_q == ST_FINISH) begin
      if (zero_fail) begin
        outcome_q   <= OUT_FAILED;
        cause_q     <= CAUSE_ZERO;
        corrected_q <= '0;
      end else begin
        count_q <= found_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          if (!run_job) begin
            state_d = ST_DONE;
          end else if (eval_i.found == '0) begin
            state_d = ST_FINISH;
          end else begin
            state_d = ST_RUN;
          end
        end
      end
      ST_RUN: begin
        if (drained) begin
          state_d = ST_FINISH;
        end
      end
      ST_FINISH: begin
        state_d = ST_DONE;
      end
      ST_DONE: begin
        if (verdict_ready_i) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cols_q   <= eval_i.cols;
      found_q  <= eval_i.found;
      lambda_q <= eval_i.lambda;
      sd_q     <= eval_i.sd;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign verdict_valid_o     = (state_q == ST_DONE);
  assign verdict_o.erasure_values = '0;
  assign verdict_o.fixes     = fixes_q;
  assign verdict_o.count     = count_q;
  assign verdict_o.corrected = corrected_q;
  assign verdict_o.t         = t_q;
  assign verdict_o.cause     = cause_q;
  assign verdict_o.outcome   = outcome_q;
  assign verdict_o.sd        = sd_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(EvalReadyKnown, eval_ready_o)
  `TK_ASSERT_KNOWN(ReqValidKnown, ctx_req_valid_o)
  `TK_ASSERT_KNOWN(VerdictValidKnown, verdict_valid_o)
  `TK_ASSERT_KNOWN(RspValidKnown, ctx_rsp_valid_i)
  `TK_ASSERT_HANDSHAKE(EvalOffer, eval_valid_i, eval_ready_o, eval_i)
  `TK_ASSERT_HANDSHAKE(ReqOffer, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_slot_o, ctx_req_row_o})
  `TK_ASSERT_HANDSHAKE(VerdictOffer, verdict_valid_o, verdict_ready_i, verdict_o)
  `TK_ASSERT(RspExpected, ctx_rsp_valid_i |-> (inflight_q > fifo_count_q))
  `TK_ASSERT(FifoNoOverflow, ctx_rsp_valid_i |-> (fifo_count_q < CREDIT_W'(CREDITS)))
  `TK_ASSERT(FifoNoUnderflow, fifo_pop |-> (fifo_count_q != '0))
  `TK_ASSERT(RowsWithinProfile, (state_q == ST_RUN) |-> (rows_issued_q <= sd_q.desc.prof.rows))
  `TK_ASSERT(FoundFitsList, (state_q == ST_RUN) |-> (found_q <= LEN_W'(MAX_PARITY)))
  `TK_ASSERT(
    DecodeNeedsSyndromes,
    (accept && eval_i.decode) |-> ((eval_i.sd.desc.verdict == ING_OK) && !eval_i.sd.fast && !eval_i.sd.overflow))
  `TK_ASSERT(IdleBetweenFrames, eval_ready_o |-> ((a_valid_q == '0) && (fifo_count_q == '0)))
  `TK_ASSERT(
    CorrectedCount,
    (verdict_valid_o && (verdict_o.outcome == OUT_CORRECTED)) |-> (verdict_o.count == verdict_o.t))

endmodule
