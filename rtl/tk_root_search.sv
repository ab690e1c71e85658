// =============================================================================
// tk_root_search.sv : Chien search and locator validity checks
// =============================================================================
`include "tk_assert.svh"

module tk_root_search
  import tk_pkg::*;
  import tk_gf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic        locate_valid_i,
  output logic        locate_ready_o,
  input  locate_job_t locate_i,

  output logic            outcome_valid_o,
  input  logic            outcome_ready_i,
  output search_outcome_t outcome_o
);

  // ---------------------------------------------------------------------------
  // Sizes and constant tables
  // ---------------------------------------------------------------------------
  localparam int unsigned SPAN = 32;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned SPAN_W = 5;
  localparam int unsigned RANK_W = 6;
  localparam int unsigned COUNT_W = CNT9_W;
  localparam int unsigned SLACK_W = 10;
  localparam int unsigned EXCESS_W = 6;
  localparam int unsigned SUM_W = 9;
  localparam int unsigned BOUND_W = 10;
  localparam int unsigned FOUND_MAX = (1 << LEN_W) - 1;
  localparam int unsigned JOBS = 2;
  localparam int unsigned JOB_W = 1;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [JOB_W-1:0] job_idx_t;
  typedef sym_t [SPAN-1:0][TAPS-1:0] power_table_t;
  typedef poly_t [GROUPS-1:0] start_table_t;
  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [EXCESS_W-1:0] excess_t;

  // Coefficient i advances by alpha^(32 i) per clock
  function automatic poly_t build_step();
    poly_t table_out;
    for (int i = 0; i < TAPS; i++) begin
      table_out[i] = ANTILOG[(SPAN*i)%255];
    end
    return table_out;
  endfunction

  // A pass that starts at group g loads coefficient i times alpha^(32 i g)
  function automatic start_table_t build_start();
    start_table_t table_out;
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < TAPS; i++) begin
        table_out[g][i] = ANTILOG[(SPAN*i*g)%255];
      end
    end
    return table_out;
  endfunction

  // Column offset j weighs coefficient i by alpha^(i j)
  function automatic power_table_t build_offset();
    power_table_t table_out;
    for (int j = 0; j < SPAN; j++) begin
      for (int i = 0; i < TAPS; i++) begin
        table_out[j][i] = ANTILOG[(i*j)%255];
      end
    end
    return table_out;
  endfunction

  localparam poly_t STEP = build_step();
  localparam start_table_t START = build_start();
  localparam power_table_t OFFSET = build_offset();

  // Group g, offset j covers column 255 - 32 g - j
  function automatic col_t column_of(input group_t group, input logic [SPAN_W-1:0] offset);
    return {~group, ~offset};
  endfunction

  function automatic group_t group_of(input col_t column);
    return ~group_t'(column >> SPAN_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // Job entries, taken in acceptance order and offered in the same order
  locate_job_t                              job_q             [JOBS];
  col_t        [MAX_PARITY-1:0]             cols_d            [JOBS];
  col_t        [MAX_PARITY-1:0]             cols_q            [JOBS];
  logic        [     LEN_W-1:0]             found_q           [JOBS];
  cause_e                                   cause_q           [JOBS];
  cause_e                                   early_q           [JOBS];
  logic        [      JOBS-1:0]             held_d;
  logic        [      JOBS-1:0]             held_q;
  logic        [      JOBS-1:0]             done_d;
  logic        [      JOBS-1:0]             done_q;
  logic        [      JOBS-1:0]             outer_wait_d;
  logic        [      JOBS-1:0]             outer_wait_q;
  logic        [      JOBS-1:0]             exact_q;
  logic        [      JOBS-1:0]             roots_fail_q;
  job_idx_t                                 head_q;
  job_idx_t                                 tail_q;

  // Checks that need no roots
  logic                                     slack_valid_q;
  job_idx_t                                 slack_job_q;
  slack_t      [  MAX_ROWS-1:0]             slack_q;
  logic        [      TAPS-1:0]             nonzero_q;
  logic        [     LEN_W-1:0]             slack_len_q;
  logic        [    ROWS_W-1:0]             slack_rows_q;
  logic                                     excess_valid_q;
  job_idx_t                                 excess_job_q;
  excess_t     [  MAX_ROWS-1:0]             excess_d;
  excess_t     [  MAX_ROWS-1:0]             excess_q;
  logic        [     LEN_W-1:0]             excess_len_q;
  logic                                     exact_d;
  logic                                     excess_exact_q;
  logic                                     capacity_fail_q;
  logic                                     radius_fail_q;
  logic                                     ambiguous_fail_q;
  logic                                     equation_fail_d;
  logic                                     degree_fail_d;
  logic                                     degree_fail_q;
  logic                                     slack_capacity_q;
  logic                                     slack_ambiguous_q;
  logic        [     LEN_W-1:0]             slack_cap_q;
  logic                                     slack_trial_q;
  logic        [   BOUND_W-1:0]             slack_weight_q;
  logic        [     SUM_W-1:0]             left_sum_d;
  logic        [     SUM_W-1:0]             left_sum_q;
  logic        [  MAX_ROWS-1:0]             left_short_d;
  logic        [  MAX_ROWS-1:0]             left_short_q;
  logic        [   BOUND_W-1:0]             left_weight_q;
  logic                                     left_trial_q;
  logic                                     radius_fail_d;
  cause_e                                   early_d;

  // Search stage
  logic                                     busy_d;
  logic                                     busy_q;
  logic                                     final_d;
  logic                                     final_q;
  logic                                     first_d;
  logic                                     first_q;
  logic                                     outer_d;
  logic                                     outer_q;
  logic                                     whole_d;
  logic                                     whole_q;
  group_t                                   group_d;
  group_t                                   group_q;
  group_t                                   last_d;
  group_t                                   last_q;
  job_idx_t                                 search_job_d;
  job_idx_t                                 search_job_q;
  col_t                                     search_length_d;
  col_t                                     search_length_q;
  poly_t                                    chien_d;
  poly_t                                    chien_q;

  // Flag stage
  logic                                     flag_valid_q;
  logic                                     flag_first_q;
  logic                                     flag_last_q;
  logic                                     flag_outer_q;
  logic                                     flag_whole_q;
  group_t                                   flag_group_q;
  job_idx_t                                 flag_job_q;
  logic        [      SPAN-1:0]             inside_d;
  logic        [      SPAN-1:0]             inside_q;
  logic        [      SPAN-1:0]             outside_d;
  logic        [      SPAN-1:0]             outside_q;
  logic        [      SPAN-1:0]             zero_d;
  logic        [      SPAN-1:0]             zero_q;

  // Rank stage
  logic                                     rank_valid_q;
  logic                                     rank_last_q;
  logic                                     rank_outer_q;
  logic                                     rank_whole_q;
  group_t                                   rank_group_q;
  job_idx_t                                 rank_job_q;
  logic        [      SPAN-1:0]             hit_d;
  logic        [      SPAN-1:0]             hit_q;
  logic        [      SPAN-1:0][RANK_W-1:0] rank_d;
  logic        [      SPAN-1:0][RANK_W-1:0] rank_q;
  logic        [   COUNT_W-1:0]             base_d;
  logic        [   COUNT_W-1:0]             base_q;
  logic        [   COUNT_W-1:0]             count_d;
  logic        [   COUNT_W-1:0]             count_q;
  logic                                     beyond_d;
  logic                                     beyond_q;

  logic                                     accept;
  logic                                     offer_done;
  logic                                     search_free;
  logic                                     frame_start;
  logic                                     outer_start;
  job_idx_t                                 outer_job;

  assign locate_ready_o = !held_q[tail_q] && search_free && !(|outer_wait_q);
  assign accept         = locate_valid_i && locate_ready_o;
  assign offer_done     = outcome_valid_o && outcome_ready_i;

  // ---------------------------------------------------------------------------
  // Checks that need no roots
  // ---------------------------------------------------------------------------
  // Three stages from acceptance. The first failed check reaches the entry one
  // clock before a frame pass of one group can finish. A trial erases erase
  // columns in every row on top of the row's flags.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      slack_q[r] <= slack_t'(locate_i.sd.desc.prof.length)
                  - slack_t'(locate_i.sd.desc.prof.dim[r])
                  - slack_t'(locate_i.sd.erased[r])
                  - slack_t'(locate_i.erase);
    end
    for (int i = 0; i < TAPS; i++) begin
      nonzero_q[i] <= (locate_i.lambda[i] != '0);
    end
    slack_job_q       <= tail_q;
    slack_len_q       <= locate_i.len;
    slack_rows_q      <= locate_i.sd.desc.prof.rows;
    slack_capacity_q  <= locate_i.capacity;
    slack_cap_q       <= locate_i.cap;
    slack_trial_q     <= (locate_i.pass != '0);
    slack_weight_q    <= BOUND_W'(locate_i.len) * (BOUND_W'(locate_i.sd.desc.prof.rows) + BOUND_W'(1));
    slack_ambiguous_q <= locate_i.ambiguous;
  end

  // Excess of each row over L, 0 for a row past the frame
  always_comb begin
    slack_t margin;
    for (int r = 0; r < MAX_ROWS; r++) begin
      margin = slack_q[r] - slack_t'(slack_len_q);
      excess_d[r] = ((margin > 0) && (ROWS_W'(r) < slack_rows_q)) ? excess_t'(margin) : '0;
    end
  end

  // Radius of the pass. A trial is bounded by t_f as well as by its cap,
  // min(floor(sum of left / (l + 1)), smallest left), with left the syndromes
  // each row keeps. The floor is taken as L * (l + 1) > sum, without a
  // divide, and the smallest row as any row with fewer than L left. The sum
  // and the row flags are registered with the excess, and the compare joins
  // the other checks in the third stage.
  // The rows' terms are added as a tree of three levels, because a chain of
  // eight adds left the sum with no margin.
  always_comb begin
    logic [MAX_ROWS-1:0][SUM_W-1:0] left_term;

    left_term    = '0;
    left_short_d = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < slack_rows_q) begin
        if (slack_q[r] > 0) begin
          left_term[r]    = SUM_W'(slack_q[r]);
          left_short_d[r] = (slack_q[r] < slack_t'(slack_len_q));
        end else begin
          left_short_d[r] = (slack_len_q != '0);
        end
      end
    end

    for (int width = MAX_ROWS / 2; width >= 1; width = width / 2) begin
      for (int r = 0; r < width; r++) begin
        left_term[r] = left_term[2*r] + left_term[2*r+1];
      end
    end
    left_sum_d = left_term[0];
  end

  if ((MAX_ROWS & (MAX_ROWS - 1)) != 0) begin : g_rows_check
    $fatal(1, "tk_root_search: the left sum tree needs a power of two rows, not %0d", MAX_ROWS);
  end

  always_comb begin
    radius_fail_d = radius_fail_q;
    if (left_trial_q && ((left_weight_q > BOUND_W'(left_sum_q)) || (left_short_q != '0))) begin
      radius_fail_d = 1'b1;
    end
  end

  // Degree check, and whether Lambda has no coefficient above L
  always_comb begin
    degree_fail_d = 1'b1;
    exact_d       = 1'b1;
    for (int i = 0; i < TAPS; i++) begin
      if ((slack_len_q == LEN_W'(i)) && nonzero_q[i]) begin
        degree_fail_d = 1'b0;
      end
      if ((LEN_W'(i) > slack_len_q) && nonzero_q[i]) begin
        exact_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    excess_q         <= excess_d;
    excess_job_q     <= slack_job_q;
    excess_len_q     <= slack_len_q;
    excess_exact_q   <= exact_d;
    capacity_fail_q  <= slack_capacity_q;
    radius_fail_q    <= (slack_len_q > slack_cap_q);
    left_sum_q       <= left_sum_d;
    left_short_q     <= left_short_d;
    left_weight_q    <= slack_weight_q;
    left_trial_q     <= slack_trial_q;
    ambiguous_fail_q <= slack_ambiguous_q;
    degree_fail_q    <= degree_fail_d;
  end

  always_comb begin
    logic [SUM_W-1:0] excess_sum;
    excess_sum = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      excess_sum = excess_sum + SUM_W'(excess_q[r]);
    end
    equation_fail_d = (excess_sum < SUM_W'(excess_len_q));
  end

  // First failed check in interface order, from capacity to degree
  always_comb begin
    if (capacity_fail_q) begin
      early_d = CAUSE_CAPACITY;
    end else if (radius_fail_d) begin
      early_d = CAUSE_RADIUS;
    end else if (equation_fail_d) begin
      early_d = CAUSE_EQUATION;
    end else if (ambiguous_fail_q) begin
      early_d = CAUSE_AMBIGUOUS;
    end else if (degree_fail_q) begin
      early_d = CAUSE_DEGREE;
    end else begin
      early_d = CAUSE_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Search sequencing
  // ---------------------------------------------------------------------------
  // A frame pass covers the groups from the one holding column N-1 down to
  // column 0. The groups above hold only columns from N up, and an outer pass
  // searches them later for a job whose cause still depends on a root there.
  assign search_free = !busy_q || final_q;
  assign frame_start = accept && locate_i.decode;
  assign outer_start = (|outer_wait_q) && search_free;

  // Oldest job waiting for its outer pass
  always_comb begin
    outer_job = head_q;
    for (int k = JOBS - 1; k >= 0; k--) begin
      if (outer_wait_q[job_idx_t'(head_q+job_idx_t'(k))]) begin
        outer_job = job_idx_t'(head_q + job_idx_t'(k));
      end
    end
  end

  always_comb begin
    poly_t  load_lambda;
    group_t load_group;
    group_t outer_last;

    load_lambda     = locate_i.lambda;
    load_group      = group_of(locate_i.sd.desc.prof.length - col_t'(1));
    outer_last      = group_of(job_q[outer_job].sd.desc.prof.length - col_t'(1)) - group_t'(1);

    busy_d          = busy_q && !final_q;
    first_d         = 1'b0;
    group_d         = group_q;
    final_d         = final_q;
    last_d          = last_q;
    outer_d         = outer_q;
    whole_d         = whole_q;
    search_job_d    = search_job_q;
    search_length_d = search_length_q;
    if (busy_q) begin
      group_d = group_q + group_t'(1);
      final_d = (group_q + group_t'(1) == last_q);
    end

    if (frame_start) begin
      busy_d          = 1'b1;
      first_d         = 1'b1;
      group_d         = load_group;
      last_d          = group_t'(GROUPS - 1);
      final_d         = (load_group == group_t'(GROUPS - 1));
      outer_d         = 1'b0;
      whole_d         = (load_group == '0);
      search_job_d    = tail_q;
      search_length_d = locate_i.sd.desc.prof.length;
    end
    if (outer_start) begin
      load_lambda     = job_q[outer_job].lambda;
      load_group      = '0;
      busy_d          = 1'b1;
      first_d         = 1'b1;
      group_d         = '0;
      last_d          = outer_last;
      final_d         = (outer_last == '0);
      outer_d         = 1'b1;
      whole_d         = 1'b1;
      search_job_d    = outer_job;
      search_length_d = job_q[outer_job].sd.desc.prof.length;
    end

    for (int i = 0; i < TAPS; i++) begin
      chien_d[i] = gf_mul(chien_q[i], STEP[i]);
    end
    if (frame_start || outer_start) begin
      for (int i = 0; i < TAPS; i++) begin
        chien_d[i] = gf_mul(load_lambda[i], START[load_group][i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column evaluation
  // ---------------------------------------------------------------------------
  always_comb begin
    sym_t sum;
    for (int j = 0; j < SPAN; j++) begin
      sum = '0;
      for (int i = 0; i < TAPS; i++) begin
        sum = sum ^ gf_mul(chien_q[i], OFFSET[j][i]);
      end
      zero_d[j] = (sum == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Root ranks and counts
  // ---------------------------------------------------------------------------
  logic [  SPAN-1:0]             beyond_hits;
  logic [  SPAN-1:0][RANK_W-1:0] prefix;
  logic [RANK_W-1:0]             group_count;

  // Columns of the group inside and past the frame, compared a stage ahead
  // so that the compare stays off the count
  always_comb begin
    col_t column;
    for (int j = 0; j < SPAN; j++) begin
      column       = column_of(group_q, SPAN_W'(j));
      inside_d[j]  = (column < search_length_q);
      outside_d[j] = (column >= search_length_q) && (column != col_t'(MAX_LENGTH));
    end
  end

  assign hit_d       = zero_q & inside_q;
  assign beyond_hits = zero_q & outside_q;

  // Inclusive prefix count in five doubling levels
  always_comb begin
    logic [SPAN-1:0][RANK_W-1:0] level;
    for (int j = 0; j < SPAN; j++) begin
      prefix[j] = RANK_W'(hit_d[j]);
    end
    for (int step = 1; step < SPAN; step = step * 2) begin
      level = prefix;
      for (int j = step; j < SPAN; j++) begin
        prefix[j] = level[j] + level[j-step];
      end
    end
    group_count = prefix[SPAN-1];
    for (int j = 0; j < SPAN; j++) begin
      rank_d[j] = prefix[j] - RANK_W'(hit_d[j]);
    end
  end

  // The first group of a pass starts the counts of its job afresh
  always_comb begin
    base_d   = flag_first_q ? '0 : count_q;
    count_d  = count_q;
    beyond_d = beyond_q;
    if (flag_valid_q) begin
      count_d  = base_d + COUNT_W'(group_count);
      beyond_d = (beyond_q && !flag_first_q) || (|beyond_hits);
    end
  end

  // ---------------------------------------------------------------------------
  // Column list
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [COUNT_W-1:0] target;
    logic               take;
    col_t               value;
    for (int e = 0; e < JOBS; e++) begin
      cols_d[e] = cols_q[e];
    end
    for (int s = 0; s < MAX_PARITY; s++) begin
      take  = 1'b0;
      value = '0;
      for (int j = 0; j < SPAN; j++) begin
        target = base_q + COUNT_W'(rank_q[j]);
        if (hit_q[j] && (target == COUNT_W'(s))) begin
          take  = 1'b1;
          value = value | column_of(rank_group_q, SPAN_W'(j));
        end
      end
      if (rank_valid_q && take) begin
        cols_d[rank_job_q][s] = value;
      end
    end
    if (accept) begin
      cols_d[tail_q] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cause
  // ---------------------------------------------------------------------------
  // The errata check needs the erased columns, so the evaluator applies it.
  // A frame pass settles the cause when an earlier check failed, when a root
  // beyond N was met, or when the frame holds L roots and Lambda has no
  // coefficient above L. Otherwise only the outer pass can tell a root beyond
  // N from too few roots.
  logic               finish;
  logic               roots_fail_d;
  logic               settled;
  logic               finish_wait;
  logic   [LEN_W-1:0] found_d;
  cause_e             finish_cause;

  assign finish = rank_valid_q && rank_last_q;

  always_comb begin
    found_d      = (count_q > COUNT_W'(FOUND_MAX)) ? LEN_W'(FOUND_MAX) : LEN_W'(count_q);
    roots_fail_d = (count_q != COUNT_W'(job_q[rank_job_q].len));
    if (rank_outer_q) begin
      roots_fail_d = roots_fail_q[rank_job_q];
    end
    settled     = rank_whole_q || (!roots_fail_d && exact_q[rank_job_q]);

    finish_wait = 1'b0;
    if (early_q[rank_job_q] != CAUSE_NONE) begin
      finish_cause = early_q[rank_job_q];
    end else if (beyond_q) begin
      finish_cause = CAUSE_BEYOND;
    end else if (!settled) begin
      finish_cause = CAUSE_NONE;
      finish_wait  = 1'b1;
    end else if (roots_fail_d) begin
      finish_cause = CAUSE_ROOTS;
    end else begin
      finish_cause = CAUSE_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  always_comb begin
    held_d       = held_q;
    done_d       = done_q;
    outer_wait_d = outer_wait_q;
    if (accept) begin
      held_d[tail_q]       = 1'b1;
      done_d[tail_q]       = !locate_i.decode;
      outer_wait_d[tail_q] = 1'b0;
    end
    if (finish) begin
      done_d[rank_job_q]       = !finish_wait;
      outer_wait_d[rank_job_q] = finish_wait;
    end
    if (outer_start) begin
      outer_wait_d[outer_job] = 1'b0;
    end
    if (offer_done) begin
      held_d[head_q] = 1'b0;
      done_d[head_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      done_q       <= '0;
      outer_wait_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      for (int e = 0; e < JOBS; e++) begin
        cols_q[e]  <= '0;
        found_q[e] <= '0;
        cause_q[e] <= CAUSE_NONE;
        early_q[e] <= CAUSE_NONE;
      end
      exact_q      <= '0;
      roots_fail_q <= '0;
    end else begin
      held_q       <= held_d;
      done_q       <= done_d;
      outer_wait_q <= outer_wait_d;
      cols_q       <= cols_d;
      if (accept) begin
        tail_q          <= tail_q + job_idx_t'(1);
        found_q[tail_q] <= '0;
        cause_q[tail_q] <= CAUSE_NONE;
      end
      if (offer_done) begin
        head_q <= head_q + job_idx_t'(1);
      end
      if (excess_valid_q) begin
        early_q[excess_job_q] <= early_d;
        exact_q[excess_job_q] <= excess_exact_q;
      end
      if (finish) begin
        cause_q[rank_job_q] <= finish_cause;
        if (!rank_outer_q) begin
          found_q[rank_job_q]      <= found_d;
          roots_fail_q[rank_job_q] <= roots_fail_d;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q[tail_q] <= locate_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_valid_q  <= 1'b0;
      excess_valid_q <= 1'b0;
      busy_q         <= 1'b0;
      final_q        <= 1'b0;
      first_q        <= 1'b0;
      outer_q        <= 1'b0;
      whole_q        <= 1'b0;
      group_q        <= '0;
      last_q         <= '0;
      search_job_q   <= '0;
      flag_valid_q   <= 1'b0;
      flag_first_q   <= 1'b0;
      flag_last_q    <= 1'b0;
      flag_outer_q   <= 1'b0;
      flag_whole_q   <= 1'b0;
      flag_job_q     <= '0;
      rank_valid_q   <= 1'b0;
      rank_last_q    <= 1'b0;
      rank_outer_q   <= 1'b0;
      rank_whole_q   <= 1'b0;
      rank_job_q     <= '0;
      count_q        <= '0;
      beyond_q       <= 1'b0;
    end else begin
      slack_valid_q  <= frame_start;
      excess_valid_q <= slack_valid_q;
      busy_q         <= busy_d;
      final_q        <= final_d;
      first_q        <= first_d;
      outer_q        <= outer_d;
      whole_q        <= whole_d;
      group_q        <= group_d;
      last_q         <= last_d;
      search_job_q   <= search_job_d;
      flag_valid_q   <= busy_q;
      flag_first_q   <= first_q;
      flag_last_q    <= final_q;
      flag_outer_q   <= outer_q;
      flag_whole_q   <= whole_q;
      flag_job_q     <= search_job_q;
      rank_valid_q   <= flag_valid_q;
      rank_last_q    <= flag_last_q;
      rank_outer_q   <= flag_outer_q;
      rank_whole_q   <= flag_whole_q;
      rank_job_q     <= flag_job_q;
      count_q        <= count_d;
      beyond_q       <= beyond_d;
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    chien_q         <= chien_d;
    search_length_q <= search_length_d;
    flag_group_q    <= group_q;
    inside_q        <= inside_d;
    outside_q       <= outside_d;
    zero_q          <= zero_d;
    rank_group_q    <= flag_group_q;
    hit_q           <= hit_d;
    rank_q          <= rank_d;
    base_q          <= base_d;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign outcome_valid_o = done_q[head_q];
  assign outcome_o.cols  = cols_q[head_q];
  assign outcome_o.found = found_q[head_q];
  assign outcome_o.cause = cause_q[head_q];
  assign outcome_o.pass  = job_q[head_q].pass;
  assign outcome_o.slot  = job_q[head_q].sd.desc.slot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(LocateReadyKnown_A, locate_ready_o)
  `TK_ASSERT_KNOWN(OutcomeValidKnown_A, outcome_valid_o)
  `TK_ASSERT_HANDSHAKE(OutcomeOffer_A, outcome_valid_o, outcome_ready_i, outcome_o)
  `TK_ASSERT_HANDSHAKE(LocateOffer_A, locate_valid_i, locate_ready_o, locate_i)
  `TK_ASSERT(SearchOnlyWhenBusy_A, flag_valid_q |-> held_q[flag_job_q] && !done_q[flag_job_q])
  `TK_ASSERT(RankOnlyWhenBusy_A, rank_valid_q |-> held_q[rank_job_q] && !done_q[rank_job_q])
  `TK_ASSERT(BypassClean_A, (outcome_valid_o && !job_q[head_q].decode) |-> (outcome_o.cause == CAUSE_NONE))
  `TK_ASSERT(
      AmbiguousFails_A,
      (outcome_valid_o && job_q[head_q].decode && job_q[head_q].ambiguous && !job_q[head_q].capacity) |-> (outcome_o.cause != CAUSE_NONE))
  `TK_ASSERT(
      LocatedMatchesLength_A,
      (outcome_valid_o && job_q[head_q].decode && (outcome_o.cause == CAUSE_NONE)) |-> (outcome_o.found == job_q[head_q].len))
  // A locator with a coefficient above L may have more than L roots
  `TK_ASSERT(
      RootsWithinDegree_A,
      (outcome_valid_o && job_q[head_q].decode && exact_q[head_q]
       && ((outcome_o.cause == CAUSE_BEYOND) || (outcome_o.cause == CAUSE_ROOTS))) |-> (outcome_o.found <= job_q[head_q].len))
  `TK_ASSERT(FirstPassPlain_A, locate_valid_i && (locate_i.pass == '0) |-> (locate_i.erase == '0))
  `TK_ASSERT(TrialWithinCap_A, outcome_valid_o && (outcome_o.pass != '0) && (outcome_o.cause == CAUSE_NONE)
                               |-> (job_q[head_q].len <= job_q[head_q].cap))

  // Entries
  `TK_ASSERT(DoneOnlyHeld_A, (done_q & ~held_q) == '0)
  `TK_ASSERT(OuterWaitUnfinished_A, (outer_wait_q & (done_q | ~held_q)) == '0)
  `TK_ASSERT(AcceptIntoFreeEntry_A, locate_ready_o |-> !held_q[tail_q])

  // Last-group rule
  `TK_ASSERT(FinalFromLastGroup_A, busy_q |-> (final_q == (group_q == last_q)))
  `TK_ASSERT(GroupsInOrder_A, (busy_q && !final_q) |=> busy_q && (group_q == $past(group_q)
                              + group_t'(1)))
  `TK_ASSERT(FramePassEndsAtColumnZero_A, (busy_q && !outer_q) |-> (last_q == group_t'(GROUPS - 1)))
  `TK_ASSERT(FramePassStartsAtLength_A, (busy_q && first_q && !outer_q) |-> (column_of(group_q, '0
                                        ) >= search_length_q - col_t'(1)) && (column_of(group_q, '1
                                        ) <= search_length_q - col_t'(1)))
  `TK_ASSERT(OuterPassMeetsFramePass_A, (busy_q && outer_q) |-> (last_q + group_t'(1) == group_of(
                                        search_length_q - col_t'(1))))
  `TK_ASSERT(OuterPassNoHits_A, (flag_valid_q && flag_outer_q) |-> (hit_d == '0))
  `TK_ASSERT(OuterPassUndecided_A, outer_start |-> (early_q[outer_job] == CAUSE_NONE))
  `TK_ASSERT(WholeFrameNoOuterPass_A, (finish && rank_whole_q) |-> !finish_wait)

  `TK_COVER(OuterPass_C, outer_start)
  `TK_COVER(BackToBackPasses_C, frame_start && busy_q && final_q)

endmodule
