// =============================================================================
// tk_frame_tracker_fv.sv : frame order through the tracker
// =============================================================================
`include "tk_fv.svh"

module tk_frame_tracker_fv
  import tk_pkg::*;
#(
  parameter int unsigned NUM_ENGINES = 1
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
  input logic                                  ctx_rsp_valid_i,
  input logic           [NUM_ENGINES-1:0]      load_valid_o,
  input logic           [NUM_ENGINES-1:0]      load_ready_i,
  input engine_job_t                           load_job_o,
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

  logic desc_fire;
  logic order_fire;
  logic locate_fire;
  logic eval_fire;
  logic desc_decode;

  assign desc_fire   = desc_valid_i && desc_ready_o;
  assign order_fire  = order_valid_o && order_ready_i;
  assign locate_fire = locate_valid_o && locate_ready_i;
  assign eval_fire   = eval_valid_o && eval_ready_i;
  assign desc_decode = (desc_i.desc.verdict == ING_OK) && !desc_i.fast && !desc_i.overflow;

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
      order_tags_q   <= '0;
      order_head_q   <= '0;
      order_count_q  <= '0;
      eval_tags_q  <= '0;
      eval_head_q  <= '0;
      eval_count_q <= '0;
      tracked_q      <= '0;
      decode_q       <= '0;
      turns_q        <= '0;
    end else begin
      if (eval_fire && (eval_head_q == PTR_W'(SLOTS - 1)) && (turns_q != '1)) begin
        turns_q <= turns_q + 1'b1;
      end
      if (desc_fire) begin
        order_tags_q[order_head_q + PTR_W'(order_count_q)]    <= desc_i.desc.slot;
        eval_tags_q[eval_head_q + PTR_W'(eval_count_q)] <= desc_i.desc.slot;
      end
      if (order_fire) begin
        order_head_q <= order_head_q + 1'b1;
      end
      if (eval_fire) begin
        eval_head_q <= eval_head_q + 1'b1;
        tracked_q[eval_o.sd.desc.slot] <= 1'b0;
      end
      if (desc_fire) begin
        tracked_q[desc_i.desc.slot] <= 1'b1;
        decode_q[desc_i.desc.slot]  <= desc_decode;
      end
      order_count_q  <= order_count_q + CNT_W'(desc_fire) - CNT_W'(order_fire);
      eval_count_q <= eval_count_q + CNT_W'(desc_fire) - CNT_W'(eval_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Engines and context store
  // ---------------------------------------------------------------------------
  logic [NUM_ENGINES-1:0][SLOTS-1:0] loaded_q;
  logic [REQ_W-1:0]                  requests_q;
  logic [SLOTS-1:0]                  in_engine;
  logic                              load_rows_quiet;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q   <= '0;
      requests_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (result_valid_i[e] && result_ready_o[e]) begin
          loaded_q[e][result_i[e].slot] <= 1'b0;
        end
        if (load_valid_o[e] && load_ready_i[e]) begin
          loaded_q[e][load_job_o.slot] <= 1'b1;
        end
      end
      requests_q <= requests_q + REQ_W'(ctx_req_valid_o && ctx_req_ready_i)
                    - REQ_W'(ctx_rsp_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Root search and erasure unit
  // ---------------------------------------------------------------------------
  // An outcome names a slot in the search with the pass it was given, and a
  // trial is reported done only after its last row was taken.
  logic [SLOTS-1:0]              searching_q;
  logic [SLOTS-1:0][TRIAL_W-1:0] search_pass_q;
  logic [SLOTS-1:0]              rows_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searching_q   <= '0;
      search_pass_q <= '0;
      rows_sent_q   <= '0;
    end else begin
      if (outcome_valid_i && outcome_ready_o) begin
        searching_q[outcome_i.slot] <= 1'b0;
      end
      if (locate_fire) begin
        searching_q[locate_o.sd.desc.slot]   <= 1'b1;
        search_pass_q[locate_o.sd.desc.slot] <= locate_o.pass;
      end
      if (trial_done_valid_i) begin
        rows_sent_q[trial_done_slot_i] <= 1'b0;
      end
      if (trial_row_valid_o && trial_row_ready_i && trial_row_o.last) begin
        rows_sent_q[trial_row_o.slot] <= 1'b1;
      end
    end
  end

  `TK_FV_ASSUME(OutcomeSearched_M, outcome_valid_i, searching_q[outcome_i.slot]
                && (outcome_i.pass == search_pass_q[outcome_i.slot]))
  `TK_FV_ASSUME(DoneAfterRows_M, trial_done_valid_i, rows_sent_q[trial_done_slot_i])

  `TK_FV_ASSUME(DescSlotRange_M, desc_valid_i, (SLOT_W + 1)'(desc_i.desc.slot) < (SLOT_W + 1)'(SLOTS))
  `TK_FV_ASSUME(DescSlotFree_M, desc_valid_i, !tracked_q[desc_i.desc.slot])
  `TK_FV_ASSUME(ResponseRequested_M, ctx_rsp_valid_i, requests_q != '0)

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    `TK_FV_ASSUME(ResultLoaded_M, result_valid_i[e], loaded_q[e][result_i[e].slot])
    `TK_FV_ASSERT(LoadTracked_A, load_valid_o[e],
                  tracked_q[load_job_o.slot] && decode_q[load_job_o.slot])
    `TK_FV_ASSERT(LoadOnce_A, load_valid_o[e], !in_engine[load_job_o.slot])
  end

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(OrderInArrival_A, order_valid_o,
                (order_count_q != '0) && (order_o.desc.slot == order_tags_q[order_head_q]))
  `TK_FV_ASSERT(EvalInArrival_A, eval_valid_o,
                (eval_count_q != '0) && (eval_o.sd.desc.slot == eval_tags_q[eval_head_q]))
  `TK_FV_ASSERT(EvalDecodeFlag_A, eval_valid_o, eval_o.decode == decode_q[eval_o.sd.desc.slot])
  `TK_FV_ASSERT(LocateTracked_A, locate_valid_o,
                tracked_q[locate_o.sd.desc.slot] && decode_q[locate_o.sd.desc.slot])
  `TK_FV_ASSERT(LocateOnce_A, locate_valid_o, !searching_q[locate_o.sd.desc.slot])
  `TK_FV_ASSERT(OrderBounded_A, 1'b1, order_count_q <= CNT_W'(SLOTS))
  `TK_FV_ASSERT(EvalBounded_A, 1'b1, eval_count_q <= CNT_W'(SLOTS))
  `TK_FV_ASSERT(ResultAlwaysTaken_A, 1'b1, &result_ready_o)
  `TK_FV_ASSERT(LoadRowsQuiet_A, |load_valid_o, load_rows_quiet)

  `TK_FV_COVER(AllSlotsTracked_C, &tracked_q)
  `TK_FV_COVER(TagWrap_C, eval_fire && (eval_head_q == PTR_W'(SLOTS - 1)))
  `TK_FV_COVER(SecondTurn_C, eval_fire && (turns_q == 2'd1)
                            && (eval_head_q == PTR_W'(SLOTS - 1)))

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

bind tk_frame_tracker tk_frame_tracker_fv #(.NUM_ENGINES(NUM_ENGINES)) u_frame_tracker_fv (.*);
