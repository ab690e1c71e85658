// =============================================================================
// tk_synth_engine.sv : two-context multi-sequence shift-register synthesis
// =============================================================================
`include "tk_assert.svh"

module tk_synth_engine
  import tk_pkg::*;
  import tk_gf_pkg::gf_mul;
  import tk_gf_pkg::gf_inv;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       load_valid_i,
  output logic                       load_ready_o,
  input  engine_job_t                load_job_i,
  input  logic                       syn_valid_i,
  input  logic           [ROW_W-1:0] syn_row_i,
  input  syn_word_t                  syn_word_i,
  output logic                       result_valid_o,
  input  logic                       result_ready_i,
  output engine_result_t             result_o
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------
  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned WINDOW   = MAX_PARITY;
  localparam int unsigned WIDE_W   = LEN_W + 1;

  localparam logic [LEN_W-1:0] CAPACITY_LEN = LEN_W'(MAX_PARITY + 1);

  // Coefficient 0 is not stored. It is 1 in Lambda and 0 in an auxiliary,
  // which always carries at least one factor of x.
  typedef sym_t [MAX_PARITY:1] upper_poly_t;

  // Tap j holds s[(n - j) mod 32] while element n of the row is processed.
  // Taps above n hold later elements, which only meet zero coefficients of
  // Lambda because deg Lambda <= L <= n.
  typedef sym_t [WINDOW-1:0] window_t;

  typedef logic [MAX_ROWS-1:0]            row_mask_t;
  typedef logic [MAX_ROWS-1:0][LEN_W-1:0] row_len_t;

  typedef enum logic [2:0] {
    CTX_FREE = 3'd0,
    CTX_LOAD = 3'd1,
    CTX_RUN  = 3'd2,
    CTX_TAIL = 3'd3,
    CTX_DONE = 3'd4
  } ctx_state_e;

  typedef struct packed {
    logic             ctx;
    logic [ROW_W-1:0] row;
    logic             last;
    logic             skip;
    logic [LEN_W-1:0] elem;
    logic [LEN_W-1:0] excess;
    logic [LEN_W-1:0] length;
  } step_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Rows whose sequence has started when rem values of tau remain
  function automatic row_mask_t active_rows(input row_len_t len, input logic [LEN_W-1:0] rem);
    row_mask_t mask;
    for (int r = 0; r < MAX_ROWS; r++) begin
      mask[r] = (len[r] >= rem);
    end
    return mask;
  endfunction

  function automatic row_mask_t rows_above(input logic [ROW_W-1:0] row);
    row_mask_t mask;
    for (int r = 0; r < MAX_ROWS; r++) begin
      mask[r] = (ROW_W'(r) > row);
    end
    return mask;
  endfunction

  function automatic logic [ROW_W-1:0] first_row(input row_mask_t mask);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int r = MAX_ROWS - 1; r >= 0; r--) begin
      if (mask[r]) begin
        row = ROW_W'(r);
      end
    end
    return row;
  endfunction

  // One-hot mask of the first row of greatest length, by pairwise compares
  function automatic row_mask_t first_longest(input row_len_t len);
    row_mask_t mask;
    for (int r = 0; r < MAX_ROWS; r++) begin
      mask[r] = 1'b1;
      for (int s = 0; s < MAX_ROWS; s++) begin
        if ((s < r) && (len[r] <= len[s])) begin
          mask[r] = 1'b0;
        end
        if ((s > r) && (len[r] < len[s])) begin
          mask[r] = 1'b0;
        end
      end
    end
    return mask;
  endfunction

  // s[0] on tap 0 and s[32 - j] on tap j, the window of element 0
  function automatic window_t initial_window(input syn_word_t word);
    window_t window;
    window[0] = word[0];
    for (int j = 1; j < WINDOW; j++) begin
      window[j] = word[WINDOW-j];
    end
    return window;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  ctx_state_e               state_q      [CONTEXTS];
  ctx_state_e               state_d      [CONTEXTS];
  logic                     phase_q;
  logic                     out_pick_q;
  logic                     out_pick_d;
  logic        [ROWS_W-1:0] load_rows_q;
  logic        [ROWS_W-1:0] load_count_q;
  logic        [ROWS_W-1:0] load_count_d;
  logic                     tap_valid_q;
  logic                     step_valid_q;

  row_len_t                 len_q        [CONTEXTS];
  logic        [ LEN_W-1:0] rem_q        [CONTEXTS];
  logic        [ LEN_W-1:0] rem_d        [CONTEXTS];
  logic        [ ROW_W-1:0] row_q        [CONTEXTS];
  logic        [ ROW_W-1:0] row_d        [CONTEXTS];
  logic        [ LEN_W-1:0] length_q     [CONTEXTS];
  logic        [ LEN_W-1:0] length_d     [CONTEXTS];
  logic                     capacity_q   [CONTEXTS];
  logic                     capacity_d   [CONTEXTS];
  row_len_t                 excess_q     [CONTEXTS];
  row_len_t                 excess_d     [CONTEXTS];
  logic        [ LEN_W-1:0] longest_q    [CONTEXTS];
  logic        [ LEN_W-1:0] spread_q     [CONTEXTS];
  logic        [ LEN_W-1:0] spread_d     [CONTEXTS];

  logic        [SLOT_W-1:0] slot_q       [CONTEXTS];
  upper_poly_t              lambda_q     [CONTEXTS];
  upper_poly_t              aux_q        [CONTEXTS] [MAX_ROWS];
  window_t                  window_q     [CONTEXTS] [MAX_ROWS];
  window_t                  tap_q;
  step_t                    step_q;
  sym_t                     disc_q;
  upper_poly_t              aux_op_q;

  // ---------------------------------------------------------------------------
  // Job load
  // ---------------------------------------------------------------------------
  // The job is registered before the first row and the longest length are
  // selected, so that selection starts from a local flop. It lands on the
  // clock after the load, which is no later than the first syndrome word.
  logic                     load_busy;
  logic                     load_ctx;
  logic                     free_ctx;
  logic                     load_fire;
  logic                     word_fire;
  logic                     load_last;
  logic                     load_empty;
  logic                     job_pending_q;
  logic        [ROWS_W-1:0] job_rows_q;
  row_len_t                 job_seq_len_q;
  row_len_t                 job_len;
  row_mask_t                job_longest;
  logic        [ LEN_W-1:0] job_max;
  logic        [ ROW_W-1:0] job_first;

  assign load_busy    = (state_q[0] == CTX_LOAD) || (state_q[1] == CTX_LOAD);
  assign load_ctx     = (state_q[1] == CTX_LOAD);
  assign free_ctx     = (state_q[0] != CTX_FREE);
  assign load_ready_o = !load_busy && ((state_q[0] == CTX_FREE) || (state_q[1] == CTX_FREE));
  assign load_fire    = load_valid_i && load_ready_o;
  assign word_fire    = syn_valid_i && load_busy;
  assign load_last    = word_fire && (load_count_q + 1'b1 == load_rows_q);

  // Lengths of rows past l are forced to 0 so they never become active
  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      job_len[r] = (ROWS_W'(r) < job_rows_q) ? job_seq_len_q[r] : '0;
    end
    job_longest = first_longest(job_len);
    job_max     = '0;
    job_first   = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (job_longest[r]) begin
        job_max   = job_max | job_len[r];
        job_first = job_first | ROW_W'(r);
      end
    end
  end

  // A one-row job can see its last word while the selection is still pending
  assign load_empty = job_pending_q ? (job_max == '0) : (rem_q[load_ctx] == '0);

  always_comb begin
    load_count_d = load_count_q;
    if (load_fire) begin
      load_count_d = '0;
    end else if (word_fire) begin
      load_count_d = load_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: step sequencing and discrepancy
  // ---------------------------------------------------------------------------
  logic                     issue;
  row_len_t                 issue_len;
  logic        [ LEN_W-1:0] issue_rem;
  logic        [ ROW_W-1:0] issue_row;
  logic        [ LEN_W-1:0] issue_length;
  logic        [ LEN_W-1:0] issue_excess;
  logic        [ LEN_W-1:0] elem;
  row_mask_t                later_rows;
  logic        [ LEN_W-1:0] next_rem;
  logic        [ ROW_W-1:0] next_row;
  logic                     seq_last;
  upper_poly_t              issue_lambda;
  sym_t                     disc;
  step_t                    step_d;

  assign issue        = tap_valid_q && (state_q[phase_q] == CTX_RUN);
  assign issue_len    = len_q[phase_q];
  assign issue_rem    = rem_q[phase_q];
  assign issue_row    = row_q[phase_q];
  assign issue_length = length_q[phase_q];
  assign issue_excess = excess_q[phase_q][issue_row];
  assign issue_lambda = lambda_q[phase_q];

  // Next (tau, row) pair, skipping rows whose sequence has not started
  assign later_rows   = active_rows(issue_len, issue_rem) & rows_above(issue_row);

  always_comb begin
    if (|later_rows) begin
      next_rem = issue_rem;
      next_row = first_row(later_rows);
      seq_last = 1'b0;
    end else begin
      next_rem = issue_rem - 1'b1;
      next_row = first_row(active_rows(issue_len, issue_rem - 1'b1));
      seq_last = (issue_rem == LEN_W'(1));
    end
  end

  // Element n = tau - (M - len_r) = len_r - rem. The excess is stored as x_r + 1,
  // which keeps it unsigned, so n - x_r = n + 1 - excess.
  assign elem     = issue_len[issue_row] - issue_rem;

  always_comb begin
    step_d             = '0;
    step_d.ctx         = phase_q;
    step_d.row         = issue_row;
    step_d.last        = seq_last;
    step_d.skip        = (elem < issue_length);
    step_d.elem        = elem;
    step_d.excess      = issue_excess;
    step_d.length      = issue_length;
  end

  // Largest T - L_T over the times T. A later row of the same time can see
  // L = T + 1, which is negative here and is left out.
  logic [WIDE_W-1:0] spread_wide;
  logic [ LEN_W-1:0] spread_step;
  logic              spread_grow;

  assign spread_wide = {1'b0, longest_q[phase_q] - issue_rem} - {1'b0, issue_length};
  assign spread_step = spread_wide[LEN_W-1:0];
  assign spread_grow = !spread_wide[WIDE_W-1] && (spread_step > spread_q[phase_q]);

  // Tap 32 is left out because it would need s[n - 32], and n stays below 32
  always_comb begin
    disc = tap_q[0];
    for (int j = 1; j < WINDOW; j++) begin
      disc = disc ^ gf_mul(issue_lambda[j], tap_q[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: Lambda and auxiliary update
  // ---------------------------------------------------------------------------
  logic        update;
  logic        record;
  logic        capacity_hit;
  logic        finish        [CONTEXTS];
  sym_t        disc_inv;
  upper_poly_t update_lambda;
  upper_poly_t lambda_next;
  upper_poly_t aux_next;

  assign update        = step_valid_q && !step_q.skip && (disc_q != '0);
  // The length rule is taken here from the registered element, because in
  // stage 1 it sat behind the two-level context and row selection.
  logic [WIDE_W-1:0] grow_wide;
  logic              grow;
  logic [ LEN_W-1:0] grow_len;
  logic [ LEN_W-1:0] grow_excess;

  assign grow_wide   = WIDE_W'(step_q.elem) + 1'b1 - WIDE_W'(step_q.excess);
  assign grow        = (grow_wide > WIDE_W'(step_q.length));
  assign grow_len    = LEN_W'(grow_wide);
  assign grow_excess = step_q.elem + 1'b1 - step_q.length;

  assign record        = update && grow;
  assign capacity_hit  = record && (grow_len > LEN_W'(MAX_PARITY));
  assign disc_inv      = gf_inv(disc_q);
  assign update_lambda = lambda_q[step_q.ctx];

  // Lambda + d * A_r
  always_comb begin
    for (int j = 1; j <= MAX_PARITY; j++) begin
      lambda_next[j] = update_lambda[j] ^ gf_mul(disc_q, aux_op_q[j]);
    end
  end

  // New auxiliary x * Lambda / d, or the old one shifted by x. The inverse
  // table and the multiply are in series, which fits the two-multiply stage.
  always_comb begin
    if (record) begin
      aux_next[1] = disc_inv;
      for (int j = 2; j <= MAX_PARITY; j++) begin
        aux_next[j] = gf_mul(disc_inv, update_lambda[j-1]);
      end
    end else begin
      aux_next[1] = '0;
      for (int j = 2; j <= MAX_PARITY; j++) begin
        aux_next[j] = aux_op_q[j-1];
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_finish
    assign finish[c] = step_valid_q && (step_q.ctx == 1'(c)) && (step_q.last || capacity_hit);
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic out_ctx;
  logic result_fire;

  assign out_ctx        = (state_q[out_pick_q] == CTX_DONE) ? out_pick_q : !out_pick_q;
  assign result_valid_o = (state_q[0] == CTX_DONE) || (state_q[1] == CTX_DONE);
  assign result_fire    = result_valid_o && result_ready_i;

  always_comb begin
    result_o                      = '0;
    result_o.lambda[0]            = sym_t'(1);
    result_o.lambda[MAX_PARITY:1] = lambda_q[out_ctx];
    result_o.len                  = capacity_q[out_ctx] ? CAPACITY_LEN : length_q[out_ctx];
    result_o.capacity             = capacity_q[out_ctx];
    result_o.ambiguous            = !capacity_q[out_ctx] && (longest_q[out_ctx] != '0)
                                    && ({1'b0, spread_q[out_ctx]} + {1'b0, length_q[out_ctx]}
                                        >= {1'b0, longest_q[out_ctx]});
    result_o.slot                 = slot_q[out_ctx];
  end

  // Hold the presented context while it waits, then turn to the other one
  always_comb begin
    out_pick_d = out_pick_q;
    if (result_valid_o) begin
      out_pick_d = result_ready_i ? !out_ctx : out_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Context control
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      state_d[c]    = state_q[c];
      rem_d[c]      = rem_q[c];
      row_d[c]      = row_q[c];
      length_d[c]   = length_q[c];
      capacity_d[c] = capacity_q[c];
      excess_d[c]   = excess_q[c];
      spread_d[c]   = spread_q[c];

      unique case (state_q[c])
        CTX_FREE: begin
          if (load_fire && (free_ctx == 1'(c))) begin
            state_d[c] = (load_job_i.rows == '0) ? CTX_DONE : CTX_LOAD;
          end
        end
        CTX_LOAD: begin
          if (load_last) begin
            state_d[c] = load_empty ? CTX_DONE : CTX_RUN;
          end
        end
        CTX_RUN: begin
          if (issue && (phase_q == 1'(c)) && seq_last) begin
            state_d[c] = CTX_TAIL;
          end
          if (finish[c]) begin
            state_d[c] = CTX_DONE;
          end
        end
        CTX_TAIL: begin
          if (finish[c]) begin
            state_d[c] = CTX_DONE;
          end
        end
        CTX_DONE: begin
          if (result_fire && (out_ctx == 1'(c))) begin
            state_d[c] = CTX_FREE;
          end
        end
        default: begin
          state_d[c] = CTX_FREE;
        end
      endcase

      // Fresh job
      if (load_fire && (free_ctx == 1'(c))) begin
        rem_d[c]      = '0;
        row_d[c]      = '0;
        length_d[c]   = '0;
        capacity_d[c] = 1'b0;
        excess_d[c]   = '0;
        spread_d[c]   = '0;
      end

      // Registered job
      if (job_pending_q && (load_ctx == 1'(c))) begin
        rem_d[c] = job_max;
        row_d[c] = job_first;
      end

      // Step issued
      if (issue && (phase_q == 1'(c))) begin
        rem_d[c] = next_rem;
        row_d[c] = next_row;
        if (spread_grow) begin
          spread_d[c] = spread_step;
        end
      end

      // Length change
      if (record && (step_q.ctx == 1'(c))) begin
        length_d[c]             = grow_len;
        excess_d[c][step_q.row] = grow_excess;
        capacity_d[c]           = capacity_hit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= 1'b0;
      out_pick_q    <= 1'b0;
      load_rows_q   <= '0;
      load_count_q  <= '0;
      job_pending_q <= 1'b0;
      tap_valid_q   <= 1'b0;
      step_valid_q  <= 1'b0;
      for (int c = 0; c < CONTEXTS; c++) begin
        state_q[c]    <= CTX_FREE;
        len_q[c]      <= '0;
        rem_q[c]      <= '0;
        row_q[c]      <= '0;
        length_q[c]   <= '0;
        capacity_q[c] <= 1'b0;
        excess_q[c]   <= '0;
        longest_q[c]  <= '0;
        spread_q[c]   <= '0;
      end
    end else begin
      phase_q       <= !phase_q;
      out_pick_q    <= out_pick_d;
      load_count_q  <= load_count_d;
      tap_valid_q   <= (state_q[!phase_q] == CTX_RUN);
      step_valid_q  <= issue;
      job_pending_q <= load_fire && (load_job_i.rows != '0);
      if (load_fire) begin
        load_rows_q <= load_job_i.rows;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        state_q[c]    <= state_d[c];
        rem_q[c]      <= rem_d[c];
        row_q[c]      <= row_d[c];
        length_q[c]   <= length_d[c];
        capacity_q[c] <= capacity_d[c];
        excess_q[c]   <= excess_d[c];
        spread_q[c]   <= spread_d[c];
        if (load_fire && (free_ctx == 1'(c))) begin
          longest_q[c] <= '0;
        end
        if (job_pending_q && (load_ctx == 1'(c))) begin
          len_q[c]     <= job_len;
          longest_q[c] <= job_max;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------
  // The window of the next step of a context is fetched while that context is
  // in stage 2, so the row select stays out of the multiply path.
  always_ff @(posedge clk_i) begin
    tap_q <= window_q[!phase_q][row_q[!phase_q]];

    if (load_fire) begin
      job_rows_q    <= load_job_i.rows;
      job_seq_len_q <= load_job_i.seq_len;
    end

    if (issue) begin
      step_q   <= step_d;
      disc_q   <= disc;
      aux_op_q <= aux_q[phase_q][issue_row];
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      if (load_fire && (free_ctx == 1'(c))) begin
        slot_q[c]   <= load_job_i.slot;
        lambda_q[c] <= '0;
        for (int r = 0; r < MAX_ROWS; r++) begin
          aux_q[c][r] <= '0;
        end
      end

      if (word_fire && (load_ctx == 1'(c))) begin
        window_q[c][syn_row_i] <= initial_window(syn_word_i);
      end

      if (issue && (phase_q == 1'(c))) begin
        window_q[c][issue_row] <= {
          window_q[c][issue_row][WINDOW-2:0], window_q[c][issue_row][WINDOW-1]
        };
      end

      if (update && (step_q.ctx == 1'(c))) begin
        lambda_q[c] <= lambda_next;
      end

      if (step_valid_q && (step_q.ctx == 1'(c))) begin
        aux_q[c][step_q.row] <= aux_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(LoadHold_A, load_valid_i, load_ready_o, load_job_i)
  `TK_ASSERT_HANDSHAKE(ResultHold_A, result_valid_o, result_ready_i, result_o)
  `TK_ASSERT_KNOWN(LoadReadyKnown_A, load_ready_o)
  `TK_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `TK_ASSERT(ResultKnown_A, (result_valid_o |-> !$isunknown(result_o)))

  `TK_ASSERT(JobRowsRange_A, (load_fire |-> (load_job_i.rows <= ROWS_W'(MAX_ROWS))))
  `TK_ASSERT(JobLengthRange_A, (job_pending_q |-> (job_max <= LEN_W'(MAX_PARITY))))
  `TK_ASSERT(WordInLoad_A, (syn_valid_i |-> load_busy))
  `TK_ASSERT(WordInOrder_A, (word_fire |-> (ROWS_W'(syn_row_i) == load_count_q)))
  `TK_ASSERT(OneLoading_A, (!((state_q[0] == CTX_LOAD) && (state_q[1] == CTX_LOAD))))

  // A context has at most one step in flight
  `TK_ASSERT(StepAlternates_A, (step_valid_q |-> (step_q.ctx != phase_q)))
  `TK_ASSERT(StepInRun_A, (issue |-> (state_q[phase_q] == CTX_RUN)))

  `TK_COVER(BothRunning_C, ((state_q[0] == CTX_RUN) && (state_q[1] == CTX_RUN)))
  `TK_COVER(ResultHeld_C, (result_valid_o && !result_ready_i))
  `TK_COVER(BothDone_C, ((state_q[0] == CTX_DONE) && (state_q[1] == CTX_DONE)))
  `TK_COVER(Ambiguous_C, (result_valid_o && result_o.ambiguous))

  // The registered job is taken by the context being loaded
  `TK_ASSERT(JobPendingLoad_A, (job_pending_q |-> load_busy))
  `TK_ASSERT(JobLongestOneHot_A, (job_pending_q |-> $onehot(job_longest)))

`ifdef TK_SVA_ON
  localparam int unsigned ELAPSED_W = 10;

  logic [   CNT9_W-1:0] job_steps;
  logic [   CNT9_W-1:0] steps_q   [CONTEXTS];
  logic [ELAPSED_W-1:0] elapsed_q [CONTEXTS];

  always_comb begin
    job_steps = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      job_steps = job_steps + CNT9_W'(job_len[r]);
    end
  end

  // Clocks since the last syndrome word of each context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        steps_q[c]   <= '0;
        elapsed_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_pending_q && (load_ctx == 1'(c))) begin
          steps_q[c] <= job_steps;
        end
        if (load_last && (load_ctx == 1'(c))) begin
          elapsed_q[c] <= ELAPSED_W'(1);
        end else if ((state_q[c] == CTX_RUN) || (state_q[c] == CTX_TAIL)) begin
          elapsed_q[c] <= elapsed_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx_sva
    logic busy;
    logic running;
    logic above_length_zero;

    assign busy    = (state_q[c] != CTX_FREE) && (state_q[c] != CTX_LOAD);
    assign running = (state_q[c] == CTX_RUN) || (state_q[c] == CTX_TAIL);

    always_comb begin
      above_length_zero = 1'b1;
      for (int j = 1; j <= MAX_PARITY; j++) begin
        if ((j > int'(length_q[c])) && (lambda_q[c][j] != '0)) begin
          above_length_zero = 1'b0;
        end
      end
    end

    // Finish within 2 * steps + 8 clocks of the last syndrome word
    `TK_ASSERT(CycleBudget_A, (running |-> (elapsed_q[c] < ELAPSED_W'(2 * steps_q[c] + 8))))

    // deg Lambda <= L lets the window carry later elements on its upper taps
    `TK_ASSERT(DegreeBound_A, ((busy && !capacity_q[c]) |-> above_length_zero))
    `TK_ASSERT(SpreadRange_A, ((busy && (longest_q[c] != '0)) |-> (spread_q[c] < longest_q[c])))
    `TK_ASSERT(LengthRange_A, ((busy && !capacity_q[c]) |-> (length_q[c] <= LEN_W'(MAX_PARITY))))
  end
`endif

endmodule
