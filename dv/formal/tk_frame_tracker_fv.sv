// =============================================================================
// tk_frame_tracker_fv.sv : frame order and passes through the tracker
// =============================================================================
`include "tk_fv.svh"

module tk_frame_tracker_fv
  import tk_pkg::*;
#(
  parameter int unsigned NUM_ENGINES = 1,
  parameter bit          ERASURE_EN  = 1
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  desc_valid_i,
  input logic                                  desc_ready_o,
  input syn_desc_t                             desc_i,
  input logic                                  order_valid_o,
  input logic                                  order_ready_i,
  input syn_desc_t                             order_o,
  input logic                                  ctx_req_valid_o,
  input logic                                  ctx_req_ready_i,
  input logic           [SLOT_W-1:0]           ctx_req_slot_o,
  input ctx_kind_e                             ctx_req_kind_o,
  input logic                                  ctx_rsp_valid_i,
  input logic           [NUM_ENGINES-1:0]      load_valid_o,
  input logic           [NUM_ENGINES-1:0]      load_ready_i,
  input engine_job_t                           load_job_o,
  input logic           [NUM_ENGINES-1:0]      syn_valid_o,
  input logic           [ ROW_W-1:0]           syn_row_o,
  input logic           [NUM_ENGINES-1:0]      result_valid_i,
  input logic           [NUM_ENGINES-1:0]      result_ready_o,
  input engine_result_t [NUM_ENGINES-1:0]      result_i,
  input logic                                  locate_valid_o,
  input logic                                  locate_ready_i,
  input locate_job_t                           locate_o,
  input logic                                  outcome_valid_i,
  input logic                                  outcome_ready_o,
  input search_outcome_t                       outcome_i,
  input logic                                  trial_row_valid_o,
  input logic                                  trial_row_ready_i,
  input trial_row_t                            trial_row_o,
  input logic                                  trial_done_valid_i,
  input logic           [SLOT_W-1:0]           trial_done_slot_i,
  input logic                                  eval_valid_o,
  input logic                                  eval_ready_i,
  input eval_job_t                             eval_o
);

  // The shadow queues are a power of two deep, so their pointers wrap freely
  localparam int unsigned PTR_W = $clog2(SLOTS);
  localparam int unsigned DEPTH = 1 << PTR_W;
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned REQ_W = 4;

  // Stage of a decoded frame's current pass
  typedef enum logic [2:0] {
    STAGE_IDLE     = 3'd0,
    STAGE_DISPATCH = 3'd1,
    STAGE_ENGINE   = 3'd2,
    STAGE_SEARCH   = 3'd3,
    STAGE_ROOT     = 3'd4,
    STAGE_DECIDE   = 3'd5,
    STAGE_ROWS     = 3'd6,
    STAGE_SENT     = 3'd7
  } stage_e;

  logic desc_fire;
  logic order_fire;
  logic locate_fire;
  logic outcome_fire;
  logic row_fire;
  logic eval_fire;
  logic desc_decode;

  assign desc_fire    = desc_valid_i && desc_ready_o;
  assign order_fire   = order_valid_o && order_ready_i;
  assign locate_fire  = locate_valid_o && locate_ready_i;
  assign outcome_fire = outcome_valid_i && outcome_ready_o;
  assign row_fire     = trial_row_valid_o && trial_row_ready_i;
  assign eval_fire    = eval_valid_o && eval_ready_i;
  assign desc_decode  = (desc_i.desc.verdict == ING_OK) && !desc_i.fast && !desc_i.overflow;

  // ---------------------------------------------------------------------------
  // Arrival order
  // ---------------------------------------------------------------------------
  // Two copies of the arrival order, one drained by the order port and one
  // by the evaluator port
  logic [DEPTH-1:0][SLOT_W-1:0] order_tags_q;
  logic [PTR_W-1:0]             order_head_q;
  logic [CNT_W-1:0]             order_count_q;
  logic [DEPTH-1:0][SLOT_W-1:0] eval_tags_q;
  logic [PTR_W-1:0]             eval_head_q;
  logic [CNT_W-1:0]             eval_count_q;
  logic [SLOTS-1:0]             tracked_q;
  logic [SLOTS-1:0]             decode_q;
  logic [1:0]                   turns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_tags_q  <= '0;
      order_head_q  <= '0;
      order_count_q <= '0;
      eval_tags_q   <= '0;
      eval_head_q   <= '0;
      eval_count_q  <= '0;
      tracked_q     <= '0;
      decode_q      <= '0;
      turns_q       <= '0;
    end else begin
      if (eval_fire && (eval_head_q == PTR_W'(SLOTS - 1)) && (turns_q != '1)) begin
        turns_q <= turns_q + 1'b1;
      end
      if (desc_fire) begin
        order_tags_q[order_head_q + PTR_W'(order_count_q)] <= desc_i.desc.slot;
        eval_tags_q[eval_head_q + PTR_W'(eval_count_q)]    <= desc_i.desc.slot;
      end
      if (order_fire) begin
        order_head_q <= order_head_q + 1'b1;
      end
      if (eval_fire) begin
        eval_head_q                   <= eval_head_q + 1'b1;
        tracked_q[eval_o.sd.desc.slot] <= 1'b0;
      end
      if (desc_fire) begin
        tracked_q[desc_i.desc.slot] <= 1'b1;
        decode_q[desc_i.desc.slot]  <= desc_decode;
      end
      order_count_q <= order_count_q + CNT_W'(desc_fire) - CNT_W'(order_fire);
      eval_count_q  <= eval_count_q + CNT_W'(desc_fire) - CNT_W'(eval_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Fit test
  // ---------------------------------------------------------------------------
  // Trial k + 1 may follow pass k when the frame uses it, has e_(k+1)
  // candidates and every row keeps f_r + e_(k+1) <= N - K_r. Taken from the
  // descriptor at its acceptance. A build without erasures runs no trial.
  logic [MAX_TRIALS-1:0] desc_fit;
  logic                  desc_sane;

  always_comb begin
    for (int k = 0; k < MAX_TRIALS; k++) begin
      desc_fit[k] = ERASURE_EN && (TRIAL_W'(k) < desc_i.desc.trial.count)
                    && (desc_i.taken[k] == desc_i.desc.trial.erase[k]);
      for (int r = 0; r < MAX_ROWS; r++) begin
        if (ROWS_W'(r) < desc_i.desc.prof.rows) begin
          desc_fit[k] = desc_fit[k]
                        && ((COL_W + 1)'(desc_i.erased[r]) + (COL_W + 1)'(desc_i.desc.trial.erase[k])
                            <= (COL_W + 1)'(desc_i.desc.prof.length - desc_i.desc.prof.dim[r]));
        end
      end
    end
  end

  // A decoded frame's profile passed the commit checks, and its flags fit
  // every row, or the frame would have overflowed
  always_comb begin
    desc_sane = (desc_i.desc.prof.rows != '0) && (desc_i.desc.prof.rows <= ROWS_W'(MAX_ROWS));
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < desc_i.desc.prof.rows) begin
        desc_sane = desc_sane && (desc_i.desc.prof.dim[r] < desc_i.desc.prof.length)
                    && (COL_W'(desc_i.erased[r])
                        <= desc_i.desc.prof.length - desc_i.desc.prof.dim[r]);
      end
    end
  end

  function automatic logic retry_cause(cause_e cause);
    return (cause == CAUSE_CAPACITY) || (cause == CAUSE_RADIUS) || (cause == CAUSE_EQUATION)
           || (cause == CAUSE_AMBIGUOUS) || (cause == CAUSE_DEGREE) || (cause == CAUSE_BEYOND)
           || (cause == CAUSE_ROOTS);
  endfunction

  function automatic logic search_cause(cause_e cause);
    return (cause == CAUSE_NONE) || retry_cause(cause);
  endfunction

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  // Every decoded frame runs its passes one at a time: dispatch, engine,
  // search queue, root search, then the outcome decides between the release
  // and the rows of the next trial.
  logic   [NUM_ENGINES-1:0][SLOTS-1:0] loaded_q;
  logic   [NUM_ENGINES-1:0][SLOTS-1:0] fed_q;
  logic   [NUM_ENGINES-1:0][SLOT_W-1:0] feeding_q;
  stage_e [SLOTS-1:0]                  stage_q;
  logic   [SLOTS-1:0][TRIAL_W-1:0]     pass_q;
  logic   [SLOTS-1:0][MAX_TRIALS-1:0]  fit_q;
  logic   [SLOTS-1:0]                  retry_q;
  logic   [SLOTS-1:0][ROWS_W-1:0]      rows_q;
  logic   [SLOTS-1:0][ROWS_W-1:0]      row_q;
  logic   [REQ_W-1:0]                  requests_q;
  logic   [SLOTS-1:0]                  in_engine;
  logic                                load_rows_quiet;
  logic                                rows_open;
  logic   [SLOT_W-1:0]                 rows_slot;

  always_comb begin
    load_rows_quiet = 1'b1;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if ((ROWS_W'(r) >= load_job_o.rows) && (load_job_o.seq_len[r] != '0)) begin
        load_rows_quiet = 1'b0;
      end
    end
  end

  always_comb begin
    in_engine = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      in_engine = in_engine | loaded_q[e];
    end
  end

  // The trial job in progress, from its first row to its last
  always_comb begin
    rows_open = 1'b0;
    rows_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (stage_q[s] == STAGE_ROWS) begin
        rows_open = 1'b1;
        rows_slot = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q   <= '0;
      fed_q      <= '0;
      feeding_q  <= '0;
      stage_q    <= {SLOTS{STAGE_IDLE}};
      pass_q     <= '0;
      fit_q      <= '0;
      retry_q    <= '0;
      rows_q     <= '0;
      row_q      <= '0;
      requests_q <= '0;
    end else begin
      if (desc_fire) begin
        stage_q[desc_i.desc.slot] <= desc_decode ? STAGE_DISPATCH : STAGE_IDLE;
        pass_q[desc_i.desc.slot]  <= '0;
        fit_q[desc_i.desc.slot]   <= desc_fit;
        retry_q[desc_i.desc.slot] <= 1'b0;
        rows_q[desc_i.desc.slot]  <= desc_i.desc.prof.rows;
        row_q[desc_i.desc.slot]   <= '0;
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (syn_valid_o[e] && (ROWS_W'(syn_row_o) + 1'b1 == rows_q[feeding_q[e]])) begin
          fed_q[e][feeding_q[e]] <= 1'b1;
        end
        if (result_valid_i[e] && result_ready_o[e]) begin
          loaded_q[e][result_i[e].slot] <= 1'b0;
          fed_q[e][result_i[e].slot]    <= 1'b0;
          stage_q[result_i[e].slot]     <= STAGE_SEARCH;
        end
        if (load_valid_o[e] && load_ready_i[e]) begin
          loaded_q[e][load_job_o.slot] <= 1'b1;
          feeding_q[e]                 <= load_job_o.slot;
          stage_q[load_job_o.slot]     <= STAGE_ENGINE;
        end
      end
      if (locate_fire) begin
        stage_q[locate_o.sd.desc.slot] <= STAGE_ROOT;
      end
      if (outcome_fire) begin
        stage_q[outcome_i.slot] <= STAGE_DECIDE;
        retry_q[outcome_i.slot] <= retry_cause(outcome_i.cause)
                                   && (outcome_i.pass != TRIAL_W'(MAX_TRIALS))
                                   && fit_q[outcome_i.slot][outcome_i.pass];
      end
      if (row_fire) begin
        stage_q[trial_row_o.slot] <= trial_row_o.last ? STAGE_SENT : STAGE_ROWS;
        row_q[trial_row_o.slot]   <= row_q[trial_row_o.slot] + 1'b1;
        if (row_q[trial_row_o.slot] == '0) begin
          pass_q[trial_row_o.slot] <= pass_q[trial_row_o.slot] + 1'b1;
        end
      end
      if (trial_done_valid_i) begin
        stage_q[trial_done_slot_i] <= STAGE_DISPATCH;
        row_q[trial_done_slot_i]   <= '0;
      end
      if (eval_fire) begin
        stage_q[eval_o.sd.desc.slot] <= STAGE_IDLE;
      end
      requests_q <= requests_q + REQ_W'(ctx_req_valid_o && ctx_req_ready_i)
                    - REQ_W'(ctx_rsp_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbours
  // ---------------------------------------------------------------------------
  `TK_FV_ASSUME(DescSlotRange_M, desc_valid_i, (SLOT_W + 1)'(desc_i.desc.slot) < (SLOT_W + 1)'(SLOTS))
  `TK_FV_ASSUME(DescSlotFree_M, desc_valid_i, !tracked_q[desc_i.desc.slot])
  `TK_FV_ASSUME(DescSane_M, desc_valid_i && desc_decode, desc_sane)
  `TK_FV_ASSUME(ResponseRequested_M, ctx_rsp_valid_i, requests_q != '0)
  // The root search answers each job it took, with its slot and pass
  `TK_FV_ASSUME(OutcomeSearched_M, outcome_valid_i, (stage_q[outcome_i.slot] == STAGE_ROOT)
                && (outcome_i.pass == pass_q[outcome_i.slot]))
  `TK_FV_ASSUME(OutcomeCause_M, outcome_valid_i, search_cause(outcome_i.cause))
  // The erasure unit reports a trial once its last row is written
  `TK_FV_ASSUME(DoneAfterRows_M, trial_done_valid_i, stage_q[trial_done_slot_i] == STAGE_SENT)

  // One frame in the tracker at a time, for the unbounded run of the pass
  // properties (TK_FV_ONE_FRAME)
`ifdef TK_FV_ONE_FRAME
  `TK_FV_RESTRICT(OneFrame_R, desc_valid_i, tracked_q == '0)
`endif

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    // A result follows the last syndrome word of its job
    `TK_FV_ASSUME(ResultLoaded_M, result_valid_i[e], loaded_q[e][result_i[e].slot]
                  && fed_q[e][result_i[e].slot])
    `TK_FV_ASSERT(LoadTracked_A, load_valid_o[e],
                  tracked_q[load_job_o.slot] && decode_q[load_job_o.slot])
    `TK_FV_ASSERT(LoadOnce_A, load_valid_o[e], !in_engine[load_job_o.slot]
                  && (stage_q[load_job_o.slot] == STAGE_DISPATCH))
  end

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(OrderInArrival_A, order_valid_o,
                (order_count_q != '0) && (order_o.desc.slot == order_tags_q[order_head_q]))
  `TK_FV_ASSERT(EvalInArrival_A, eval_valid_o,
                (eval_count_q != '0) && (eval_o.sd.desc.slot == eval_tags_q[eval_head_q]))
  `TK_FV_ASSERT(EvalDecodeFlag_A, eval_valid_o, eval_o.decode == decode_q[eval_o.sd.desc.slot])
  `TK_FV_ASSERT(OrderBounded_A, 1'b1, order_count_q <= CNT_W'(SLOTS))
  `TK_FV_ASSERT(EvalBounded_A, 1'b1, eval_count_q <= CNT_W'(SLOTS))

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(LoadOneEngine_A, 1'b1, ((load_valid_o & load_ready_i)
                                        & ((load_valid_o & load_ready_i) - 1'b1)) == '0)
  `TK_FV_ASSERT(LocateAfterResult_A, locate_valid_o,
                tracked_q[locate_o.sd.desc.slot] && decode_q[locate_o.sd.desc.slot]
                && (stage_q[locate_o.sd.desc.slot] == STAGE_SEARCH))
  `TK_FV_ASSERT(LocatePass_A, locate_valid_o, locate_o.pass == pass_q[locate_o.sd.desc.slot])
  `TK_FV_ASSERT(RowInTrial_A, trial_row_valid_o,
                tracked_q[trial_row_o.slot] && decode_q[trial_row_o.slot]
                && (((stage_q[trial_row_o.slot] == STAGE_DECIDE) && retry_q[trial_row_o.slot])
                    || (stage_q[trial_row_o.slot] == STAGE_ROWS)))
  `TK_FV_ASSERT(RowInOrder_A, trial_row_valid_o,
                (ROWS_W'(trial_row_o.row) == row_q[trial_row_o.slot])
                && (trial_row_o.last == (row_q[trial_row_o.slot] + 1'b1 == rows_q[trial_row_o.slot])))
  `TK_FV_ASSERT(RowsOneJob_A, trial_row_valid_o && rows_open, trial_row_o.slot == rows_slot)
  `TK_FV_ASSERT(TrialReadInTrial_A, ctx_req_valid_o && (ctx_req_kind_o != CTX_MOD),
                tracked_q[ctx_req_slot_o]
                && (((stage_q[ctx_req_slot_o] == STAGE_DECIDE) && retry_q[ctx_req_slot_o])
                    || (stage_q[ctx_req_slot_o] == STAGE_ROWS)))
  `TK_FV_ASSERT(LoadReadInPass_A, ctx_req_valid_o && (ctx_req_kind_o == CTX_MOD),
                tracked_q[ctx_req_slot_o] && ((stage_q[ctx_req_slot_o] == STAGE_DISPATCH)
                                              || (stage_q[ctx_req_slot_o] == STAGE_ENGINE)))
  `TK_FV_ASSERT(EvalFinal_A, eval_valid_o,
                !decode_q[eval_o.sd.desc.slot]
                || ((stage_q[eval_o.sd.desc.slot] == STAGE_DECIDE) && !retry_q[eval_o.sd.desc.slot]))
  `TK_FV_ASSERT(EvalPass_A, eval_valid_o, eval_o.pass == pass_q[eval_o.sd.desc.slot])
  `TK_FV_ASSERT(ResultAlwaysTaken_A, 1'b1, &result_ready_o)
  `TK_FV_ASSERT(LoadRowsQuiet_A, |load_valid_o, load_rows_quiet)

  `TK_FV_COVER(AllSlotsTracked_C, &tracked_q)
  `TK_FV_COVER(TagWrap_C, eval_fire && (eval_head_q == PTR_W'(SLOTS - 1)))
  `TK_FV_COVER(SecondTurn_C, eval_fire && (turns_q == 2'd1)
                            && (eval_head_q == PTR_W'(SLOTS - 1)))
  `TK_FV_COVER(TrialRead_C, ctx_req_valid_o && ctx_req_ready_i && (ctx_req_kind_o == CTX_TRIAL))
  `TK_FV_COVER(TrialRowsSent_C, row_fire && trial_row_o.last)
  `TK_FV_COVER(TrialLoaded_C, |(load_valid_o & load_ready_i) && (pass_q[load_job_o.slot] != '0))
  `TK_FV_COVER(TrialRowHeld_C, trial_row_valid_o && !trial_row_ready_i)
  `TK_FV_COVER(FailedFinal_C, eval_fire && eval_o.decode && retry_cause(eval_o.cause))

`ifndef FORMAL
  int unsigned frames_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_seen <= 0;
    end else begin
      frames_seen <= frames_seen + 32'(eval_fire);
    end
  end

  final begin
    $display("%m: checked the order of %0d frames", frames_seen);
  end
`endif

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end
`endif

endmodule

bind tk_frame_tracker tk_frame_tracker_fv #(.NUM_ENGINES(NUM_ENGINES), .ERASURE_EN(ERASURE_EN))
  u_frame_tracker_fv (.*);
