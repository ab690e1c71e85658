// =============================================================================
// tk_syndrome_tb.sv : syndrome, selection unit and context store harness
// =============================================================================
module tk_syndrome_tb
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Frame descriptor shared by beats and close
  input logic [        SLOT_W-1:0] frame_slot_i,
  input logic [         SEQ_W-1:0] frame_seq_i,
  input logic [        PROF_W-1:0] frame_profile_i,
  input logic [        ROWS_W-1:0] frame_rows_i,
  input logic [         COL_W-1:0] frame_length_i,
  input logic [         LEN_W-1:0] frame_cap_i,
  input logic [MAX_ROWS*COL_W-1:0] frame_dims_i,
  input logic                      frame_erasure_i,
  input logic [$bits(trial_cfg_t)-1:0] frame_trial_i,
  input logic [               2:0] beat_verdict_i,
  input logic [               2:0] close_verdict_i,

  output logic                   start_ready_o,
  output logic                   start_pair_ready_o,
  input  logic                   beat_valid_i,
  input  logic                   beat_first_i,
  input  logic [     DATA_W-1:0] beat_data_i,
  input  logic [      LANES-1:0] beat_flags_i,
  input  logic [LANES*REL_W-1:0] beat_rel_i,
  input  logic [      LANES-1:0] lane_valid_i,
  input  logic [LANES*ROW_W-1:0] lane_row_i,
  input  logic [LANES*COL_W-1:0] lane_col_i,
  input  logic                   close_valid_i,

  output logic                        wr_valid_o,
  output logic [          SLOT_W-1:0] wr_slot_o,
  output logic [           ROW_W-1:0] wr_row_o,
  output logic [               1:0] wr_kind_o,
  output logic [MAX_PARITY*SYM_W-1:0] wr_word_o,

  output logic                      desc_valid_o,
  input  logic                      desc_ready_i,
  output logic [        SLOT_W-1:0] desc_slot_o,
  output logic [         SEQ_W-1:0] desc_seq_o,
  output logic [               2:0] desc_verdict_o,
  output logic [        PROF_W-1:0] desc_profile_o,
  output logic [        ROWS_W-1:0] desc_rows_o,
  output logic [         COL_W-1:0] desc_length_o,
  output logic [         LEN_W-1:0] desc_cap_o,
  output logic [MAX_ROWS*COL_W-1:0] desc_dims_o,
  output logic [MAX_ROWS*LEN_W-1:0] desc_erased_o,
  output logic                      desc_fast_o,
  output logic                      desc_overflow_o,
  output logic [        CNT9_W-1:0] desc_erasures_o,
  output logic [MAX_TRIALS*LEN_W-1:0] desc_taken_o,
  output logic                      list_taken_o,
  output logic [        SLOT_W-1:0] list_slot_o,

  input  logic                        load_req_valid_i,
  output logic                        load_req_ready_o,
  input  logic [          SLOT_W-1:0] load_req_slot_i,
  input  logic [           ROW_W-1:0] load_req_row_i,
  output logic                        load_rsp_valid_o,
  output logic [MAX_PARITY*SYM_W-1:0] load_rsp_word_o,

  input  logic                        eval_req_valid_i,
  output logic                        eval_req_ready_o,
  input  logic [          SLOT_W-1:0] eval_req_slot_i,
  input  logic [           ROW_W-1:0] eval_req_row_i,
  input  logic [               1:0] eval_req_kind_i,
  output logic                        eval_rsp_valid_o,
  output logic [MAX_PARITY*SYM_W-1:0] eval_rsp_word_o,

  // Trial rows, fields of trial_row_t
  input  logic                        trial_valid_i,
  output logic                        trial_ready_o,
  input  logic [          SLOT_W-1:0] trial_slot_i,
  input  logic [           ROW_W-1:0] trial_row_i,
  input  logic                        trial_last_i,
  input  logic [           LEN_W-1:0] trial_count_i,
  input  logic [           LEN_W-1:0] trial_parity_i,
  input  logic [MAX_PARITY*SYM_W-1:0] trial_syndromes_i,
  input  logic [MAX_PARITY*COL_W-1:0] trial_columns_i,
  output logic                        trial_done_valid_o,
  output logic [          SLOT_W-1:0] trial_done_slot_o
);

  frame_desc_t             beat_desc;
  frame_desc_t             close_desc;
  lane_t       [LANES-1:0] beat_lane;
  logic                    wr_valid;
  logic                    wr_ready;
  ctx_kind_e               wr_kind;
  syn_word_t               wr_word;
  syn_desc_t               desc;
  syn_word_t               load_rsp_word;
  syn_word_t               eval_rsp_word;
  logic                    syn_start_ready;
  logic                    syn_start_pair_ready;
  logic                    select_start_ready;
  logic                    select_start_pair_ready;
  logic                    list_valid;
  logic                    list_ready;
  logic       [SLOT_W-1:0] list_slot;
  trial_list_t             list;
  trial_row_t              trial_row;

  // ---------------------------------------------------------------------------
  // Descriptor and lane packing
  // ---------------------------------------------------------------------------
  always_comb begin
    trial_row.slot      = trial_slot_i;
    trial_row.row       = trial_row_i;
    trial_row.last      = trial_last_i;
    trial_row.count     = trial_count_i;
    trial_row.parity    = trial_parity_i;
    trial_row.syndromes = trial_syndromes_i;
    trial_row.columns   = trial_columns_i;
  end

  always_comb begin
    beat_desc                 = '0;
    beat_desc.slot            = frame_slot_i;
    beat_desc.seq             = frame_seq_i;
    beat_desc.profile_id      = frame_profile_i;
    beat_desc.prof.rows       = frame_rows_i;
    beat_desc.prof.length     = frame_length_i;
    beat_desc.prof.cap        = frame_cap_i;
    beat_desc.prof.dim        = frame_dims_i;
    beat_desc.prof.policy     = POLICY_MARKED;
    beat_desc.prof.erasure_en = frame_erasure_i;
    beat_desc.trial           = trial_cfg_t'(frame_trial_i);
    beat_desc.verdict         = ingress_e'(beat_verdict_i);
    close_desc                = beat_desc;
    close_desc.verdict        = ingress_e'(close_verdict_i);
    for (int k = 0; k < LANES; k++) begin
      beat_lane[k].valid = lane_valid_i[k];
      beat_lane[k].row   = lane_row_i[k*ROW_W+:ROW_W];
      beat_lane[k].col   = lane_col_i[k*COL_W+:COL_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  // The selection unit takes the beats of the syndrome unit, as in the top
  assign start_ready_o      = syn_start_ready && select_start_ready;
  assign start_pair_ready_o = syn_start_pair_ready && select_start_pair_ready;

  if (ERASURE_EN) begin : g_select
    tk_trial_select #(
      .ERASURE_EN(ERASURE_EN)
    ) u_trial_select (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_ready_o     (select_start_ready),
      .start_pair_ready_o(select_start_pair_ready),
      .beat_valid_i      (beat_valid_i),
      .beat_first_i      (beat_first_i),
      .beat_desc_i       (beat_desc),
      .beat_flags_i      (beat_flags_i),
      .beat_lane_i       (beat_lane),
      .beat_rel_i        (beat_rel_i),
      .beat_trial_i      (beat_desc.trial),
      .close_valid_i     (close_valid_i),
      .close_desc_i      (close_desc),
      .list_valid_o      (list_valid),
      .list_ready_i      (list_ready),
      .list_slot_o       (list_slot),
      .list_o            (list)
    );
  end else begin : g_no_select
    assign select_start_ready      = 1'b1;
    assign select_start_pair_ready = 1'b1;
    assign list_valid              = 1'b0;
    assign list_slot               = '0;
    assign list                    = '0;

    logic unused_select;
    assign unused_select = ^{beat_rel_i, list_ready};
  end

  tk_syndrome #(
    .ERASURE_EN(ERASURE_EN)
  ) u_syndrome (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_ready_o (syn_start_ready),
    .start_pair_ready_o(syn_start_pair_ready),
    .beat_valid_i  (beat_valid_i),
    .beat_first_i  (beat_first_i),
    .beat_desc_i   (beat_desc),
    .beat_data_i   (beat_data_i),
    .beat_flags_i  (beat_flags_i),
    .beat_lane_i   (beat_lane),
    .close_valid_i (close_valid_i),
    .close_desc_i  (close_desc),
    .list_valid_i  (list_valid),
    .list_ready_o  (list_ready),
    .list_slot_i   (list_slot),
    .list_i        (list),
    .ctx_wr_valid_o(wr_valid),
    .ctx_wr_ready_i(wr_ready),
    .ctx_wr_slot_o (wr_slot_o),
    .ctx_wr_row_o  (wr_row_o),
    .ctx_wr_kind_o (wr_kind),
    .ctx_wr_word_o (wr_word),
    .desc_valid_o  (desc_valid_o),
    .desc_ready_i  (desc_ready_i),
    .desc_o        (desc),
    .trial_row_valid_i (trial_valid_i),
    .trial_row_ready_o (trial_ready_o),
    .trial_row_i       (trial_row),
    .trial_done_valid_o(trial_done_valid_o),
    .trial_done_slot_o (trial_done_slot_o)
  );

  tk_ctx_store #(
    .ERASURE_EN(ERASURE_EN)
  ) u_ctx_store (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_valid_i      (wr_valid),
    .wr_ready_o      (wr_ready),
    .wr_slot_i       (wr_slot_o),
    .wr_row_i        (wr_row_o),
    .wr_kind_i       (wr_kind),
    .wr_word_i       (wr_word),
    .load_req_valid_i(load_req_valid_i),
    .load_req_ready_o(load_req_ready_o),
    .load_req_slot_i (load_req_slot_i),
    .load_req_row_i  (load_req_row_i),
    .load_req_kind_i (CTX_MOD),
    .load_rsp_valid_o(load_rsp_valid_o),
    .load_rsp_word_o (load_rsp_word),
    .eval_req_valid_i(eval_req_valid_i),
    .eval_req_ready_o(eval_req_ready_o),
    .eval_req_slot_i (eval_req_slot_i),
    .eval_req_row_i  (eval_req_row_i),
    .eval_req_kind_i (ctx_kind_e'(eval_req_kind_i)),
    .eval_rsp_valid_o(eval_rsp_valid_o),
    .eval_rsp_word_o (eval_rsp_word)
  );

  // ---------------------------------------------------------------------------
  // Observation
  // ---------------------------------------------------------------------------
  assign wr_valid_o      = wr_valid && wr_ready;
  assign wr_word_o       = wr_word;
  assign wr_kind_o       = wr_kind;
  assign load_rsp_word_o = load_rsp_word;
  assign eval_rsp_word_o = eval_rsp_word;
  assign desc_slot_o     = desc.desc.slot;
  assign desc_seq_o      = desc.desc.seq;
  assign desc_verdict_o  = desc.desc.verdict;
  assign desc_profile_o  = desc.desc.profile_id;
  assign desc_rows_o     = desc.desc.prof.rows;
  assign desc_length_o   = desc.desc.prof.length;
  assign desc_cap_o      = desc.desc.prof.cap;
  assign desc_dims_o     = desc.desc.prof.dim;
  assign desc_erased_o   = desc.erased;
  assign desc_fast_o     = desc.fast;
  assign desc_overflow_o = desc.overflow;
  assign desc_erasures_o = desc.erasures;
  assign desc_taken_o    = desc.taken;
  assign list_taken_o    = list_valid && list_ready;
  assign list_slot_o     = list_slot;

endmodule
