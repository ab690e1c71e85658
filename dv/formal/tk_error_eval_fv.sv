// =============================================================================
// tk_error_eval_fv.sv : frame order through the error evaluator
// =============================================================================
`include "tk_fv.svh"

module tk_error_eval_fv
  import tk_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        eval_valid_i,
  input logic        eval_ready_o,
  input eval_job_t   eval_i,
  input logic        ctx_req_valid_o,
  input logic        ctx_req_ready_i,
  input logic        ctx_rsp_valid_i,
  input logic        row_valid,
  input logic        row_ready,
  input errata_row_t row,
  input eval_job_t   frame,
  input logic        verdict_valid_o,
  input logic        verdict_ready_i,
  input verdict_t    verdict_o
);

  // Two frames in the locator and one in the value unit. Each shadow is
  // deeper than its unit, so an extra frame shows up in the count.
  localparam int unsigned LOCATOR_FRAMES = 2;
  localparam int unsigned PTR_W          = 2;
  localparam int unsigned DEPTH          = 1 << PTR_W;
  localparam int unsigned CNT_W          = PTR_W + 1;
  localparam int unsigned REQ_W          = 4;
  localparam int unsigned GROUP_FACTORS  = 4;

  typedef logic [SLOT_W-1:0] slot_t;

  logic accept;
  logic row_take;
  logic frame_done;
  logic leave;
  logic accept_skip;

  assign accept      = eval_valid_i && eval_ready_o;
  assign row_take    = row_valid && row_ready;
  assign frame_done  = row_take && row.last;
  assign leave       = verdict_valid_o && verdict_ready_i;
  assign accept_skip = !eval_i.decode || (eval_i.cause != CAUSE_NONE);

  // ---------------------------------------------------------------------------
  // Frames in acceptance order
  // ---------------------------------------------------------------------------
  // One queue is drained by the last row of a frame, the other by its
  // verdict. The verdict queue is filled by the first row.
  slot_t [DEPTH-1:0] row_slots_q;
  logic  [PTR_W-1:0] row_head_q;
  logic  [CNT_W-1:0] row_count_q;
  logic              in_frame_q;
  slot_t [DEPTH-1:0] verdict_slots_q;
  logic  [DEPTH-1:0] verdict_skip_q;
  logic  [PTR_W-1:0] verdict_head_q;
  logic  [CNT_W-1:0] verdict_count_q;
  logic  [REQ_W-1:0] requests_q;
  logic  [      1:0] turns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_slots_q <= '0;
      row_head_q  <= '0;
      row_count_q <= '0;
      in_frame_q  <= 1'b0;
      requests_q  <= '0;
    end else begin
      if (accept) begin
        row_slots_q[row_head_q + PTR_W'(row_count_q)] <= eval_i.sd.desc.slot;
      end
      if (frame_done) begin
        row_head_q <= row_head_q + 1'b1;
      end
      if (row_take) begin
        in_frame_q <= !row.last;
      end
      row_count_q <= row_count_q + CNT_W'(accept) - CNT_W'(frame_done);
      requests_q  <= requests_q + REQ_W'(ctx_req_valid_o && ctx_req_ready_i)
                     - REQ_W'(ctx_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_slots_q <= '0;
      verdict_skip_q  <= '0;
      verdict_head_q  <= '0;
      verdict_count_q <= '0;
      turns_q         <= '0;
    end else begin
      if (row_take && row.first) begin
        verdict_slots_q[verdict_head_q + PTR_W'(verdict_count_q)] <= frame.sd.desc.slot;
        verdict_skip_q[verdict_head_q + PTR_W'(verdict_count_q)]  <= row.skip;
      end
      if (leave) begin
        verdict_head_q <= verdict_head_q + 1'b1;
      end
      if (leave && (verdict_head_q == '1) && (turns_q != '1)) begin
        turns_q <= turns_q + 1'b1;
      end
      verdict_count_q <= verdict_count_q + CNT_W'(row_take && row.first) - CNT_W'(leave);
    end
  end

  // ---------------------------------------------------------------------------
  // Rows of the locator
  // ---------------------------------------------------------------------------
  // The proof runs in two parts joined at the row handshake. The row part
  // (TK_FV_ROWS) leaves the value unit's ready free, and the verdict part
  // (TK_FV_VERDICT) leaves the locator's rows free under the row properties.
`ifndef TK_FV_VERDICT
  `TK_FV_ASSUME(ResponseRequested_M, ctx_rsp_valid_i, requests_q != '0)
  `TK_FV_ASSUME(DecodeRows_M, eval_valid_i && !accept_skip,
                (eval_i.sd.desc.prof.rows != '0) && (eval_i.sd.desc.prof.rows <= ROWS_W'(MAX_ROWS)))

  `TK_FV_ASSERT(RowInOrder_A, row_valid,
                (row_count_q != '0) && (frame.sd.desc.slot == row_slots_q[row_head_q]))
  `TK_FV_ASSERT(LocatorBounded_A, 1'b1, row_count_q <= CNT_W'(LOCATOR_FRAMES))
  `TK_FV_ASSERT(RowFirstOpens_A, row_valid, row.first == !in_frame_q)
  `TK_FV_ASSERT(RowSkipAlone_A, row_valid && row.skip, row.first && row.last)
`else
  `TK_FV_ASSUME(RowFirstOpens_M, row_valid, row.first == !in_frame_q)
  `TK_FV_ASSUME(RowSkipAlone_M, row_valid && row.skip, row.first && row.last)
`endif

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------
`ifndef TK_FV_ROWS
  `TK_FV_ASSERT(VerdictInOrder_A, verdict_valid_o,
                (verdict_count_q != '0) && (verdict_o.sd.desc.slot == verdict_slots_q[verdict_head_q]))
  `TK_FV_ASSERT(ValuesBounded_A, 1'b1, verdict_count_q <= CNT_W'(1))
`endif

  `TK_FV_COVER(LocatorFull_C, row_count_q == CNT_W'(LOCATOR_FRAMES))
  `TK_FV_COVER(FactorGroups_C, row_take && !row.skip && (row.count > LEN_W'(GROUP_FACTORS)))
  `TK_FV_COVER(DecodedLeaves_C, leave && !verdict_skip_q[verdict_head_q]
               && (verdict_o.sd.desc.prof.rows == ROWS_W'(MAX_ROWS)))
  `TK_FV_COVER(SkipLeaves_C, leave && verdict_skip_q[verdict_head_q])
  `TK_FV_COVER(HeldVerdict_C, verdict_valid_o && !verdict_ready_i)
  `TK_FV_COVER(SecondTurn_C, leave && (turns_q == 2'd1) && (verdict_head_q == '1))

`ifndef FORMAL
  int unsigned frames_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_seen <= 0;
    end else begin
      frames_seen <= frames_seen + 32'(leave);
    end
  end

  final begin
    $display("%m: checked the order of %0d frames", frames_seen);
  end
`endif

`ifdef FORMAL
  // Reset in the first clock, then none
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end
`endif

endmodule

bind tk_error_eval tk_error_eval_fv u_error_eval_fv (.*);
