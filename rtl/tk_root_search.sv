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

  output logic      eval_valid_o,
  input  logic      eval_ready_i,
  output eval_job_t eval_o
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
  localparam int unsigned FOUND_MAX = (1 << LEN_W) - 1;

  typedef sym_t [SPAN-1:0][TAPS-1:0] power_table_t;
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
  localparam power_table_t OFFSET = build_offset();

  // Group g, offset j covers column 255 - 32 g - j
  function automatic col_t column_of(input logic [GROUP_W-1:0] group,
                                     input logic [SPAN_W-1:0] offset);
    return {~group, ~offset};
  endfunction

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SEARCH,
    ST_DRAIN,
    ST_OUT
  } state_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                                   state_d;
  state_e                                   state_q;
  locate_job_t                              job_q;
  poly_t                                    chien_d;
  poly_t                                    chien_q;
  logic        [   GROUP_W-1:0]             group_d;
  logic        [   GROUP_W-1:0]             group_q;

  logic                                     flag_valid_d;
  logic                                     flag_valid_q;
  logic                                     flag_last_d;
  logic                                     flag_last_q;
  logic        [   GROUP_W-1:0]             flag_group_q;
  logic        [      SPAN-1:0]             zero_d;
  logic        [      SPAN-1:0]             zero_q;

  logic                                     rank_valid_d;
  logic                                     rank_valid_q;
  logic                                     rank_last_d;
  logic                                     rank_last_q;
  logic        [   GROUP_W-1:0]             rank_group_q;
  logic        [      SPAN-1:0]             hit_d;
  logic        [      SPAN-1:0]             hit_q;
  logic        [      SPAN-1:0][RANK_W-1:0] rank_d;
  logic        [      SPAN-1:0][RANK_W-1:0] rank_q;
  logic        [   COUNT_W-1:0]             base_q;

  logic        [   COUNT_W-1:0]             count_d;
  logic        [   COUNT_W-1:0]             count_q;
  logic                                     beyond_d;
  logic                                     beyond_q;
  col_t        [MAX_PARITY-1:0]             cols_d;
  col_t        [MAX_PARITY-1:0]             cols_q;
  cause_e                                   cause_d;
  cause_e                                   cause_q;
  logic        [     LEN_W-1:0]             found_d;
  logic        [     LEN_W-1:0]             found_q;

  slack_t      [  MAX_ROWS-1:0]             slack_q;
  excess_t     [  MAX_ROWS-1:0]             excess_d;
  excess_t     [  MAX_ROWS-1:0]             excess_q;
  logic                                     capacity_fail_q;
  logic                                     radius_fail_q;
  logic                                     ambiguous_fail_q;
  logic                                     equation_fail_d;
  logic                                     equation_fail_q;
  logic                                     degree_fail_d;
  logic                                     degree_fail_q;

  logic                                     accept;
  logic                                     offer_done;

  assign locate_ready_o = (state_q == ST_IDLE);
  assign accept         = locate_valid_i && locate_ready_o;
  assign offer_done     = eval_valid_o && eval_ready_i;

  // ---------------------------------------------------------------------------
  // Checks that need no roots
  // ---------------------------------------------------------------------------
  // These stages follow job_q on every clock and settle three clocks after a
  // job is taken, well before the last search group is counted.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      slack_q[r] <= slack_t'(job_q.sd.desc.prof.length)
                  - slack_t'(job_q.sd.desc.prof.dim[r])
                  - slack_t'(job_q.sd.erased[r]);
    end
  end

  // Excess of each row over L, 0 for a row past the frame
  always_comb begin
    slack_t margin;
    for (int r = 0; r < MAX_ROWS; r++) begin
      margin = slack_q[r] - slack_t'(job_q.len);
      excess_d[r] = ((margin > 0) && (ROWS_W'(r) < job_q.sd.desc.prof.rows)) ? excess_t'(margin)
                                                                             : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    excess_q <= excess_d;
  end

  always_comb begin
    logic [SUM_W-1:0] excess_sum;
    excess_sum = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      excess_sum = excess_sum + SUM_W'(excess_q[r]);
    end
    equation_fail_d = (excess_sum < SUM_W'(job_q.len));

    degree_fail_d   = 1'b1;
    for (int i = 0; i < TAPS; i++) begin
      if ((job_q.len == LEN_W'(i)) && (job_q.lambda[i] != '0)) begin
        degree_fail_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    capacity_fail_q  <= job_q.capacity;
    radius_fail_q    <= (job_q.len > job_q.sd.desc.prof.cap);
    ambiguous_fail_q <= job_q.ambiguous;
    equation_fail_q  <= equation_fail_d;
    degree_fail_q    <= degree_fail_d;
  end

  // ---------------------------------------------------------------------------
  // Chien registers and column evaluation
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      chien_d[i] = gf_mul(chien_q[i], STEP[i]);
    end
    if (accept) begin
      chien_d = locate_i.lambda;
    end
  end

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

  assign flag_valid_d = (state_q == ST_SEARCH);
  assign flag_last_d  = (group_q == GROUP_W'(GROUPS - 1));

  // ---------------------------------------------------------------------------
  // Root ranks and counts
  // ---------------------------------------------------------------------------
  logic [  SPAN-1:0]             beyond_hits;
  logic [  SPAN-1:0][RANK_W-1:0] prefix;
  logic [RANK_W-1:0]             group_count;

  always_comb begin
    col_t column;
    for (int j = 0; j < SPAN; j++) begin
      column = column_of(flag_group_q, SPAN_W'(j));
      hit_d[j] = zero_q[j] && (column < job_q.sd.desc.prof.length);
      beyond_hits[j] = zero_q[j] && (column >= job_q.sd.desc.prof.length)
                    && (column != col_t'(MAX_LENGTH));
    end
  end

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

  assign rank_valid_d = flag_valid_q;
  assign rank_last_d  = flag_last_q;

  always_comb begin
    count_d  = count_q;
    beyond_d = beyond_q;
    if (accept) begin
      count_d  = '0;
      beyond_d = 1'b0;
    end else if (flag_valid_q) begin
      count_d  = count_q + COUNT_W'(group_count);
      beyond_d = beyond_q || (|beyond_hits);
    end
  end

  // ---------------------------------------------------------------------------
  // Column list
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [COUNT_W-1:0] target;
    logic               take;
    col_t               value;
    cols_d = cols_q;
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
        cols_d[s] = value;
      end
    end
    if (accept) begin
      cols_d = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cause
  // ---------------------------------------------------------------------------
  // The errata check needs the erased columns, so the evaluator applies it
  always_comb begin
    cause_d = cause_q;
    found_d = found_q;
    if (accept) begin
      cause_d = CAUSE_NONE;
      found_d = '0;
    end else if (rank_valid_q && rank_last_q) begin
      found_d = (count_q > COUNT_W'(FOUND_MAX)) ? LEN_W'(FOUND_MAX) : LEN_W'(count_q);
      if (capacity_fail_q) begin
        cause_d = CAUSE_CAPACITY;
      end else if (radius_fail_q) begin
        cause_d = CAUSE_RADIUS;
      end else if (equation_fail_q) begin
        cause_d = CAUSE_EQUATION;
      end else if (ambiguous_fail_q) begin
        cause_d = CAUSE_AMBIGUOUS;
      end else if (degree_fail_q) begin
        cause_d = CAUSE_DEGREE;
      end else if (beyond_q) begin
        cause_d = CAUSE_BEYOND;
      end else if (count_q != COUNT_W'(job_q.len)) begin
        cause_d = CAUSE_ROOTS;
      end else begin
        cause_d = CAUSE_NONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    group_d = group_q;
    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          group_d = '0;
          state_d = locate_i.decode ? ST_SEARCH : ST_OUT;
        end
      end
      ST_SEARCH: begin
        group_d = group_q + GROUP_W'(1);
        if (group_q == GROUP_W'(GROUPS - 1)) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (rank_valid_q && rank_last_q) begin
          state_d = ST_OUT;
        end
      end
      ST_OUT: begin
        if (offer_done) begin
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
      state_q      <= ST_IDLE;
      group_q      <= '0;
      flag_valid_q <= 1'b0;
      flag_last_q  <= 1'b0;
      rank_valid_q <= 1'b0;
      rank_last_q  <= 1'b0;
      count_q      <= '0;
      beyond_q     <= 1'b0;
      cause_q      <= CAUSE_NONE;
      found_q      <= '0;
      cols_q       <= '0;
    end else begin
      state_q      <= state_d;
      group_q      <= group_d;
      flag_valid_q <= flag_valid_d;
      flag_last_q  <= flag_last_d;
      rank_valid_q <= rank_valid_d;
      rank_last_q  <= rank_last_d;
      count_q      <= count_d;
      beyond_q     <= beyond_d;
      cause_q      <= cause_d;
      found_q      <= found_d;
      cols_q       <= cols_d;
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q <= locate_i;
    end
    chien_q      <= chien_d;
    flag_group_q <= group_q;
    zero_q       <= zero_d;
    rank_group_q <= flag_group_q;
    hit_q        <= hit_d;
    rank_q       <= rank_d;
    base_q       <= count_q;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign eval_valid_o  = (state_q == ST_OUT);
  assign eval_o.cols   = cols_q;
  assign eval_o.found  = found_q;
  assign eval_o.cause  = cause_q;
  assign eval_o.decode = job_q.decode;
  assign eval_o.len    = job_q.len;
  assign eval_o.lambda = job_q.lambda;
  assign eval_o.sd     = job_q.sd;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(LocateReadyKnown_A, locate_ready_o)
  `TK_ASSERT_KNOWN(EvalValidKnown_A, eval_valid_o)
  `TK_ASSERT_HANDSHAKE(EvalOffer_A, eval_valid_o, eval_ready_i, eval_o)
  `TK_ASSERT_HANDSHAKE(LocateOffer_A, locate_valid_i, locate_ready_o, locate_i)
  `TK_ASSERT(SearchOnlyWhenBusy_A, (flag_valid_q || rank_valid_q) |-> !locate_ready_o)
  `TK_ASSERT(BypassClean_A, (eval_valid_o && !eval_o.decode) |-> (eval_o.cause == CAUSE_NONE))
  `TK_ASSERT(
      AmbiguousFails_A,
      (eval_valid_o && eval_o.decode && job_q.ambiguous && !job_q.capacity) |-> (eval_o.cause != CAUSE_NONE))
  `TK_ASSERT(
      LocatedMatchesLength_A,
      (eval_valid_o && eval_o.decode && (eval_o.cause == CAUSE_NONE)) |-> (eval_o.found == eval_o.len))
  `TK_ASSERT(
      RootsWithinDegree_A,
      (eval_valid_o && eval_o.decode && ((eval_o.cause == CAUSE_BEYOND) || (eval_o.cause == CAUSE_ROOTS))) |-> (eval_o.found <= eval_o.len))

endmodule
