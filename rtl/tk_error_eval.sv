// =============================================================================
// tk_error_eval.sv : errata values and frame verdict
// =============================================================================
`include "tk_assert.svh"

module tk_error_eval
  import tk_pkg::*;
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

  localparam int unsigned PLACE_W = $clog2(MAX_PARITY);

  logic                               row_valid;
  logic                               row_ready;
  errata_row_t                        row;
  eval_job_t                          frame;
  logic [MAX_PARITY-1:0][PLACE_W-1:0] located_place;
  logic [MAX_PARITY-1:0][PLACE_W-1:0] trial_place;

  // ---------------------------------------------------------------------------
  // Errata locator and Omega per row
  // ---------------------------------------------------------------------------
  tk_errata_locator #(
      .PLACE_W(PLACE_W)
  ) u_locator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .eval_valid_i   (eval_valid_i),
      .eval_ready_o   (eval_ready_o),
      .eval_i         (eval_i),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_slot_o (ctx_req_slot_o),
      .ctx_req_row_o  (ctx_req_row_o),
      .ctx_req_kind_o (ctx_req_kind_o),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_rsp_word_i (ctx_rsp_word_i),
      .row_valid_o    (row_valid),
      .row_ready_i    (row_ready),
      .row_o          (row),
      .frame_o        (frame),
      .located_place_o(located_place),
      .trial_place_o  (trial_place)
  );

  // ---------------------------------------------------------------------------
  // Values and verdict
  // ---------------------------------------------------------------------------
  tk_errata_values #(
      .PLACE_W(PLACE_W)
  ) u_values (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_valid_i    (row_valid),
      .row_ready_o    (row_ready),
      .row_i          (row),
      .frame_i        (frame),
      .located_place_i(located_place),
      .trial_place_i  (trial_place),
      .verdict_valid_o(verdict_valid_o),
      .verdict_ready_i(verdict_ready_i),
      .verdict_o      (verdict_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(RowOffer_A, row_valid, row_ready, {row, frame, located_place, trial_place})
  `TK_ASSERT(SkipRowsAlone_A, (row_valid && row.skip) |-> (row.first && row.last))
  `TK_ASSERT(
      CorrectedHasNoCause_A,
      (verdict_valid_o && (verdict_o.outcome == OUT_CORRECTED)) |-> (verdict_o.cause == CAUSE_NONE))
  `TK_ASSERT(ColumnListFits_A,
             (verdict_valid_o && (verdict_o.outcome == OUT_CORRECTED))
             |-> (verdict_o.count <= LEN_W'(MAX_PARITY)))

endmodule
