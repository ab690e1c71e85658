// =============================================================================
// tk_irs_top.sv : Tackle-IRS codec top level
// =============================================================================
`include "tk_assert.svh"

`ifndef TK_ENCODER_EN
`define TK_ENCODER_EN 1
`endif

`ifndef TK_ERASURE_EN
`define TK_ERASURE_EN 1
`endif

module tk_irs_top
  import tk_pkg::*;
#(
  parameter bit          ENCODER_EN  = `TK_ENCODER_EN,
  parameter bit          ERASURE_EN  = `TK_ERASURE_EN,
  parameter int unsigned NUM_ENGINES = 3
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         dec_in_tvalid_i,
  output logic         dec_in_tready_o,
  input  logic [127:0] dec_in_tdata_i,
  input  logic [ 68:0] dec_in_tuser_i,
  input  logic         dec_in_tlast_i,
  output logic         dec_out_tvalid_o,
  input  logic         dec_out_tready_i,
  output logic [127:0] dec_out_tdata_o,
  output logic [ 17:0] dec_out_tuser_o,
  output logic         dec_out_tlast_o,
  output logic         sts_tvalid_o,
  input  logic         sts_tready_i,
  output logic [ 63:0] sts_tdata_o,
  input  logic         apb_psel_i,
  input  logic         apb_penable_i,
  input  logic         apb_pwrite_i,
  input  logic [ 11:0] apb_paddr_i,
  input  logic [ 31:0] apb_pwdata_i,
  input  logic [  3:0] apb_pstrb_i,
  input  logic [  2:0] apb_pprot_i,
  output logic         apb_pready_o,
  output logic [ 31:0] apb_prdata_o,
  output logic         apb_pslverr_o,
  output logic         irq_o,
  input  logic         enc_in_tvalid_i,
  output logic         enc_in_tready_o,
  input  logic [127:0] enc_in_tdata_i,
  input  logic [  4:0] enc_in_tuser_i,
  input  logic         enc_in_tlast_i,
  output logic         enc_out_tvalid_o,
  input  logic         enc_out_tready_i,
  output logic [127:0] enc_out_tdata_o,
  output logic [ 68:0] enc_out_tuser_o,
  output logic         enc_out_tlast_o
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n;

  tk_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // Registers to ingress
  profile_t    [NUM_PROFILES-1:0] profiles;
  logic        [NUM_PROFILES-1:0] profile_valid;
  hdr_cfg_t                       hdr_cfg;

  // Slot and store space allocation, slot and store release
  logic                           alloc_valid;
  logic        [      SLOT_W-1:0] alloc_slot;
  logic        [     STORE_W-1:0] alloc_base;
  logic                           alloc_take;
  logic        [     BEATS_W-1:0] alloc_beats;
  logic                           slot_release_valid;
  logic        [      SLOT_W-1:0] slot_release;
  logic                           release_valid;
  logic                           store_close;

  // Frame store write
  logic                           store_wr_valid;
  logic        [     STORE_W-1:0] store_wr_pos;
  logic        [      DATA_W-1:0] store_wr_data;
  logic        [       LANES-1:0] store_wr_flags;

  // Frame store read
  logic                           store_rd_valid;
  logic                           store_rd_ready;
  logic        [     STORE_W-1:0] store_rd_pos;
  logic                           store_rsp_valid;
  logic        [      DATA_W-1:0] store_rsp_data;
  logic        [       LANES-1:0] store_rsp_flags;

  // Ingress to syndrome unit
  logic                           start_ready;
  logic                           start_pair_ready;
  logic                           beat_valid;
  logic                           beat_first;
  frame_desc_t                    beat_desc;
  logic        [      DATA_W-1:0] beat_data;
  logic        [       LANES-1:0] beat_flags;
  lane_t       [       LANES-1:0] beat_lane;
  logic                           close_valid;
  frame_desc_t                    close_desc;
  logic                           frame_event;

  // Syndrome writes
  logic                           ctx_wr_valid;
  logic                           ctx_wr_ready;
  logic        [      SLOT_W-1:0] ctx_wr_slot;
  logic        [       ROW_W-1:0] ctx_wr_row;
  ctx_kind_e                      ctx_wr_kind;
  syn_word_t                      ctx_wr_word;

  // Syndrome unit to tracker
  logic                           desc_valid;
  logic                           desc_ready;
  syn_desc_t                      desc;

  // Tracker to egress
  logic                           order_valid;
  logic                           order_ready;
  syn_desc_t                      order;

  // Engine loads
  logic                           load_req_valid;
  logic                           load_req_ready;
  logic        [      SLOT_W-1:0] load_req_slot;
  logic        [       ROW_W-1:0] load_req_row;
  ctx_kind_e                      load_req_kind;
  logic                           load_rsp_valid;
  syn_word_t                      load_rsp_word;

  // Evaluator reads
  logic                           eval_req_valid;
  logic                           eval_req_ready;
  logic        [      SLOT_W-1:0] eval_req_slot;
  logic        [       ROW_W-1:0] eval_req_row;
  ctx_kind_e                      eval_req_kind;
  logic                           eval_rsp_valid;
  syn_word_t                      eval_rsp_word;

  // Engines
  logic        [ NUM_ENGINES-1:0] engine_load_valid;
  logic        [ NUM_ENGINES-1:0] engine_load_ready;
  engine_job_t                    engine_job;
  logic        [ NUM_ENGINES-1:0] engine_syn_valid;
  logic        [       ROW_W-1:0] engine_syn_row;
  syn_word_t                      engine_syn_word;
  logic        [ NUM_ENGINES-1:0] engine_result_valid;
  logic        [ NUM_ENGINES-1:0] engine_result_ready;
  engine_result_t [NUM_ENGINES-1:0] engine_result;

  // Decode loop: root search outcomes and trial rows
  logic                           locate_valid;
  logic                           locate_ready;
  locate_job_t                    locate;
  logic                           outcome_valid;
  logic                           outcome_ready;
  search_outcome_t                outcome;
  logic                           trial_row_valid;
  logic                           trial_row_ready;
  trial_row_t                     trial_row;
  logic                           trial_done_valid;
  logic        [      SLOT_W-1:0] trial_done_slot;

  // Evaluator
  logic                           eval_valid;
  logic                           eval_ready;
  eval_job_t                      eval;
  logic                           verdict_valid;
  logic                           verdict_ready;
  verdict_t                       verdict;

  // Status events
  logic                           event_valid;
  status_t                        event_status;

  // Statistics
  logic                           stats_clear;
  logic                           stats_read;
  logic        [            11:0] stats_addr;
  logic        [            31:0] stats_rdata;
  logic                           stats_saturated;

  // Encoder and generator table
  logic                           enc_frame_done;
  logic                           enc_len_err;
  logic        [NUM_PROFILES-1:0] gen_bank;
  logic   [NUM_PROFILES-1:0][1:0] gen_busy;
  logic                           gen_wr_valid;
  logic                           gen_wr_ready;
  logic                           gen_wr_bank;
  logic        [  GEN_ADDR_W-1:0] gen_wr_addr;
  logic        [       GEN_W-1:0] gen_wr_data;
  logic                           gen_rd_valid;
  logic                           gen_rd_ready;
  logic                           gen_rd_bank;
  logic        [  GEN_ADDR_W-2:0] gen_rd_addr;
  logic                           gen_rsp_valid;
  logic        [     2*GEN_W-1:0] gen_rsp_data;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  tk_regs #(
    .ENCODER_EN (ENCODER_EN),
    .ERASURE_EN (ERASURE_EN),
    .NUM_ENGINES(NUM_ENGINES)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_pprot_i      (apb_pprot_i),
    .apb_pready_o     (apb_pready_o),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .profiles_o       (profiles),
    .profile_valid_o  (profile_valid),
    .hdr_cfg_o        (hdr_cfg),
    .event_valid_i    (event_valid),
    .event_i          (event_status),
    .enc_len_err_i    (enc_len_err),
    .gen_bank_o       (gen_bank),
    .gen_busy_i       (gen_busy),
    .gen_wr_valid_o   (gen_wr_valid),
    .gen_wr_ready_i   (gen_wr_ready),
    .gen_wr_bank_o    (gen_wr_bank),
    .gen_wr_addr_o    (gen_wr_addr),
    .gen_wr_data_o    (gen_wr_data),
    .stats_clear_o    (stats_clear),
    .stats_read_o     (stats_read),
    .stats_addr_o     (stats_addr),
    .stats_rdata_i    (stats_rdata),
    .stats_saturated_i(stats_saturated),
    .irq_o            (irq_o)
  );

  tk_stats u_stats (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .event_valid_i(event_valid),
    .event_i      (event_status),
    .enc_frame_i  (enc_frame_done),
    .enc_len_err_i(enc_len_err),
    .clear_i      (stats_clear),
    .read_i       (stats_read),
    .read_addr_i  (stats_addr),
    .read_data_o  (stats_rdata),
    .saturated_o  (stats_saturated)
  );

  // ---------------------------------------------------------------------------
  // Ingress and frame store
  // ---------------------------------------------------------------------------
  tk_ingress #(
    .ERASURE_EN(ERASURE_EN)
  ) u_ingress (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .dec_in_tvalid_i(dec_in_tvalid_i),
    .dec_in_tready_o(dec_in_tready_o),
    .dec_in_tdata_i (dec_in_tdata_i),
    .dec_in_tuser_i (dec_in_tuser_i[20:0]),
    .dec_in_tlast_i (dec_in_tlast_i),
    .profiles_i     (profiles),
    .profile_valid_i(profile_valid),
    .alloc_valid_i  (alloc_valid),
    .alloc_slot_i   (alloc_slot),
    .alloc_base_i   (alloc_base),
    .alloc_take_o   (alloc_take),
    .alloc_beats_o  (alloc_beats),
    .wr_valid_o     (store_wr_valid),
    .wr_pos_o       (store_wr_pos),
    .wr_data_o      (store_wr_data),
    .wr_flags_o     (store_wr_flags),
    .store_close_o  (store_close),
    .hdr_cfg_i      (hdr_cfg),
    .start_ready_i  (start_ready),
    .start_pair_ready_i(start_pair_ready),
    .beat_valid_o   (beat_valid),
    .beat_first_o   (beat_first),
    .beat_desc_o    (beat_desc),
    .beat_data_o    (beat_data),
    .beat_flags_o   (beat_flags),
    .beat_lane_o    (beat_lane),
    .close_valid_o  (close_valid),
    .close_desc_o   (close_desc),
    .frame_event_o  (frame_event)
  );

  tk_frame_store #(
    .ERASURE_EN(ERASURE_EN)
  ) u_frame_store (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .alloc_valid_o       (alloc_valid),
    .alloc_slot_o        (alloc_slot),
    .alloc_base_o        (alloc_base),
    .alloc_take_i        (alloc_take),
    .alloc_beats_i       (alloc_beats),
    .close_valid_i       (store_close),
    .slot_release_valid_i(slot_release_valid),
    .slot_release_i      (slot_release),
    .release_valid_i     (release_valid),
    .wr_valid_i          (store_wr_valid),
    .wr_pos_i            (store_wr_pos),
    .wr_data_i           (store_wr_data),
    .wr_flags_i          (store_wr_flags),
    .rd_valid_i          (store_rd_valid),
    .rd_ready_o          (store_rd_ready),
    .rd_pos_i            (store_rd_pos),
    .rsp_valid_o    (store_rsp_valid),
    .rsp_data_o     (store_rsp_data),
    .rsp_flags_o    (store_rsp_flags)
  );

  // ---------------------------------------------------------------------------
  // Syndromes
  // ---------------------------------------------------------------------------
  tk_syndrome #(
    .ERASURE_EN(ERASURE_EN)
  ) u_syndrome (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .start_ready_o (start_ready),
    .start_pair_ready_o(start_pair_ready),
    .beat_valid_i  (beat_valid),
    .beat_first_i  (beat_first),
    .beat_desc_i   (beat_desc),
    .beat_data_i   (beat_data),
    .beat_flags_i  (beat_flags),
    .beat_lane_i   (beat_lane),
    .close_valid_i (close_valid),
    .close_desc_i  (close_desc),
    .ctx_wr_valid_o(ctx_wr_valid),
    .ctx_wr_ready_i(ctx_wr_ready),
    .ctx_wr_slot_o (ctx_wr_slot),
    .ctx_wr_row_o  (ctx_wr_row),
    .ctx_wr_kind_o (ctx_wr_kind),
    .ctx_wr_word_o (ctx_wr_word),
    .desc_valid_o  (desc_valid),
    .desc_ready_i  (desc_ready),
    .desc_o        (desc)
  );

  tk_ctx_store #(
    .ERASURE_EN(ERASURE_EN)
  ) u_ctx_store (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .wr_valid_i      (ctx_wr_valid),
    .wr_ready_o      (ctx_wr_ready),
    .wr_slot_i       (ctx_wr_slot),
    .wr_row_i        (ctx_wr_row),
    .wr_kind_i       (ctx_wr_kind),
    .wr_word_i       (ctx_wr_word),
    .load_req_valid_i(load_req_valid),
    .load_req_ready_o(load_req_ready),
    .load_req_slot_i (load_req_slot),
    .load_req_row_i  (load_req_row),
    .load_rsp_valid_o(load_rsp_valid),
    .load_rsp_word_o (load_rsp_word),
    .eval_req_valid_i(eval_req_valid),
    .eval_req_ready_o(eval_req_ready),
    .eval_req_slot_i (eval_req_slot),
    .eval_req_row_i  (eval_req_row),
    .eval_req_kind_i (eval_req_kind),
    .eval_rsp_valid_o(eval_rsp_valid),
    .eval_rsp_word_o (eval_rsp_word)
  );

  // ---------------------------------------------------------------------------
  // Tracker and synthesis engines
  // ---------------------------------------------------------------------------
  tk_frame_tracker #(
    .NUM_ENGINES(NUM_ENGINES),
    .ERASURE_EN (ERASURE_EN)
  ) u_frame_tracker (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .desc_valid_i   (desc_valid),
    .desc_ready_o   (desc_ready),
    .desc_i         (desc),
    .order_valid_o  (order_valid),
    .order_ready_i  (order_ready),
    .order_o        (order),
    .ctx_req_valid_o(load_req_valid),
    .ctx_req_ready_i(load_req_ready),
    .ctx_req_slot_o (load_req_slot),
    .ctx_req_row_o  (load_req_row),
    .ctx_req_kind_o (load_req_kind),
    .ctx_rsp_valid_i(load_rsp_valid),
    .ctx_rsp_word_i (load_rsp_word),
    .load_valid_o   (engine_load_valid),
    .load_ready_i   (engine_load_ready),
    .load_job_o     (engine_job),
    .syn_valid_o    (engine_syn_valid),
    .syn_row_o      (engine_syn_row),
    .syn_word_o     (engine_syn_word),
    .result_valid_i (engine_result_valid),
    .result_ready_o (engine_result_ready),
    .result_i       (engine_result),
    .locate_valid_o (locate_valid),
    .locate_ready_i (locate_ready),
    .locate_o       (locate),
    .outcome_valid_i(outcome_valid),
    .outcome_ready_o(outcome_ready),
    .outcome_i      (outcome),
    .trial_row_valid_o(trial_row_valid),
    .trial_row_ready_i(trial_row_ready),
    .trial_row_o    (trial_row),
    .trial_done_valid_i(trial_done_valid),
    .trial_done_slot_i(trial_done_slot),
    .eval_valid_o   (eval_valid),
    .eval_ready_i   (eval_ready),
    .eval_o         (eval)
  );

  // The erasure unit takes no trial rows yet and the store serves engine
  // loads only, which holds while no profile runs a trial.
  assign trial_row_ready  = 1'b0;
  assign trial_done_valid = 1'b0;
  assign trial_done_slot  = '0;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine
    tk_synth_engine u_synth_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .load_valid_i  (engine_load_valid[e]),
      .load_ready_o  (engine_load_ready[e]),
      .load_job_i    (engine_job),
      .syn_valid_i   (engine_syn_valid[e]),
      .syn_row_i     (engine_syn_row),
      .syn_word_i    (engine_syn_word),
      .result_valid_o(engine_result_valid[e]),
      .result_ready_i(engine_result_ready[e]),
      .result_o      (engine_result[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Root search and error evaluation
  // ---------------------------------------------------------------------------
  tk_root_search u_root_search (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .locate_valid_i(locate_valid),
    .locate_ready_o(locate_ready),
    .locate_i      (locate),
    .outcome_valid_o(outcome_valid),
    .outcome_ready_i(outcome_ready),
    .outcome_o     (outcome)
  );

  tk_error_eval u_error_eval (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .eval_valid_i   (eval_valid),
    .eval_ready_o   (eval_ready),
    .eval_i         (eval),
    .ctx_req_valid_o(eval_req_valid),
    .ctx_req_ready_i(eval_req_ready),
    .ctx_req_slot_o (eval_req_slot),
    .ctx_req_row_o  (eval_req_row),
    .ctx_req_kind_o (eval_req_kind),
    .ctx_rsp_valid_i(eval_rsp_valid),
    .ctx_rsp_word_i (eval_rsp_word),
    .verdict_valid_o(verdict_valid),
    .verdict_ready_i(verdict_ready),
    .verdict_o      (verdict)
  );

  // ---------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------
  tk_egress #(
    .ERASURE_EN(ERASURE_EN)
  ) u_egress (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .order_valid_i   (order_valid),
    .order_ready_o   (order_ready),
    .order_i         (order),
    .verdict_valid_i (verdict_valid),
    .verdict_ready_o (verdict_ready),
    .verdict_i       (verdict),
    .rd_valid_o      (store_rd_valid),
    .rd_ready_i      (store_rd_ready),
    .rd_pos_o        (store_rd_pos),
    .rsp_valid_i     (store_rsp_valid),
    .rsp_data_i      (store_rsp_data),
    .rsp_flags_i     (store_rsp_flags),
    .release_valid_o (release_valid),
    .slot_release_valid_o(slot_release_valid),
    .slot_release_o  (slot_release),
    .dec_out_tvalid_o(dec_out_tvalid_o),
    .dec_out_tready_i(dec_out_tready_i),
    .dec_out_tdata_o (dec_out_tdata_o),
    .dec_out_tuser_o (dec_out_tuser_o),
    .dec_out_tlast_o (dec_out_tlast_o),
    .sts_tvalid_o    (sts_tvalid_o),
    .sts_tready_i    (sts_tready_i),
    .sts_tdata_o     (sts_tdata_o),
    .event_valid_o   (event_valid),
    .event_o         (event_status)
  );

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  // Encoder output REL: every lane at 7
  logic [20:0] enc_out_tuser;

  if (ENCODER_EN) begin : g_encoder

    assign enc_out_tuser_o = {{(LANES * REL_W){1'b1}}, enc_out_tuser};

    tk_gen_table u_gen_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .wr_valid_i(gen_wr_valid),
      .wr_ready_o(gen_wr_ready),
      .wr_bank_i (gen_wr_bank),
      .wr_addr_i (gen_wr_addr),
      .wr_data_i (gen_wr_data),
      .rd_valid_i(gen_rd_valid),
      .rd_ready_o(gen_rd_ready),
      .rd_bank_i (gen_rd_bank),
      .rd_addr_i (gen_rd_addr),
      .rsp_valid_o(gen_rsp_valid),
      .rsp_data_o(gen_rsp_data)
    );

    tk_encoder u_encoder (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .profiles_i      (profiles),
      .profile_valid_i (profile_valid),
      .gen_bank_i      (gen_bank),
      .gen_busy_o      (gen_busy),
      .gen_rd_valid_o  (gen_rd_valid),
      .gen_rd_ready_i  (gen_rd_ready),
      .gen_rd_bank_o   (gen_rd_bank),
      .gen_rd_addr_o   (gen_rd_addr),
      .gen_rsp_valid_i (gen_rsp_valid),
      .gen_rsp_data_i  (gen_rsp_data),
      .enc_in_tvalid_i (enc_in_tvalid_i),
      .enc_in_tready_o (enc_in_tready_o),
      .enc_in_tdata_i  (enc_in_tdata_i),
      .enc_in_tuser_i  (enc_in_tuser_i),
      .enc_in_tlast_i  (enc_in_tlast_i),
      .enc_out_tvalid_o(enc_out_tvalid_o),
      .enc_out_tready_i(enc_out_tready_i),
      .enc_out_tdata_o (enc_out_tdata_o),
      .enc_out_tuser_o (enc_out_tuser),
      .enc_out_tlast_o (enc_out_tlast_o),
      .frame_done_o    (enc_frame_done),
      .len_err_o       (enc_len_err)
    );

  end else begin : g_no_encoder

    // Ports held inactive, generator table left out
    assign enc_in_tready_o  = 1'b0;
    assign enc_out_tvalid_o = 1'b0;
    assign enc_out_tdata_o  = '0;
    assign enc_out_tuser_o  = '0;
    assign enc_out_tuser    = '0;
    assign enc_out_tlast_o  = 1'b0;
    assign enc_frame_done   = 1'b0;
    assign enc_len_err      = 1'b0;
    assign gen_busy         = '0;
    assign gen_wr_ready     = 1'b1;
    assign gen_rd_valid     = 1'b0;
    assign gen_rd_ready     = 1'b0;
    assign gen_rd_bank      = 1'b0;
    assign gen_rd_addr      = '0;
    assign gen_rsp_valid    = 1'b0;
    assign gen_rsp_data     = '0;

    logic unused_encoder;
    assign unused_encoder = ^{enc_in_tvalid_i, enc_in_tdata_i, enc_in_tuser_i, enc_in_tlast_i,
                              enc_out_tready_i, gen_bank, gen_wr_valid, gen_wr_bank, gen_wr_addr,
                              gen_wr_data, gen_rd_valid, gen_rd_bank, gen_rd_addr, gen_rd_ready,
                              gen_rsp_valid, gen_rsp_data};

  end

  logic unused_frame_event;
  assign unused_frame_event = frame_event ^ (^dec_in_tuser_i[68:21]) ^ (^enc_out_tuser)
                            ^ (^load_req_kind) ^ (^trial_row) ^ trial_row_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef TK_SVA_ON
  // Decode slot ownership: a slot's syndromes and engine result are in use
  // from its descriptor's hand-over to the tracker until its verdict is taken,
  // so neither the ingress nor the syndrome unit may touch that slot meanwhile,
  // and the egress returns the slot to the store with the verdict.
  logic [SLOTS-1:0] slot_live_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else begin
      if (verdict_valid && verdict_ready) begin
        slot_live_q[verdict.sd.desc.slot] <= 1'b0;
      end
      if (desc_valid && desc_ready) begin
        slot_live_q[desc.desc.slot] <= 1'b1;
      end
    end
  end

  `TK_ASSERT(LiveSlotNotAllocated_A, alloc_take |-> !slot_live_q[alloc_slot], clk_i, rst_n)

  // The ingress admits a start only when the syndrome unit has an accumulator
  // set for it and for every start still on its way
  `TK_ASSERT(StartFindsSet_A, beat_valid && beat_first |-> start_ready, clk_i, rst_n)
  `TK_ASSERT(LiveSlotNotWritten_A, ctx_wr_valid |-> !slot_live_q[ctx_wr_slot], clk_i, rst_n)
  `TK_ASSERT(LiveSlotHandedOnce_A, desc_valid && desc_ready |-> !slot_live_q[desc.desc.slot],
             clk_i, rst_n)
  `TK_ASSERT(VerdictSlotLive_A, verdict_valid |-> slot_live_q[verdict.sd.desc.slot], clk_i, rst_n)
  `TK_ASSERT(SlotReleasedWithVerdict_A,
             verdict_valid && verdict_ready |=> slot_release_valid
                                                && (slot_release == $past(verdict.sd.desc.slot)),
             clk_i, rst_n)
  `TK_ASSERT(SlotReleasedOnlyWithVerdict_A,
             slot_release_valid |-> $past(verdict_valid && verdict_ready), clk_i, rst_n)
`endif

  // Output streams
  `TK_ASSERT_HANDSHAKE(DecOutHold_A, dec_out_tvalid_o, dec_out_tready_i,
                       {dec_out_tdata_o, dec_out_tuser_o, dec_out_tlast_o}, clk_i, rst_n)
  `TK_ASSERT_HANDSHAKE(StsHold_A, sts_tvalid_o, sts_tready_i, sts_tdata_o, clk_i, rst_n)
  `TK_ASSERT_HANDSHAKE(EncOutHold_A, enc_out_tvalid_o, enc_out_tready_i,
                       {enc_out_tdata_o, enc_out_tuser_o, enc_out_tlast_o}, clk_i, rst_n)

  // Quiet in reset, checked with reset itself as the enable
  `TK_ASSERT(QuietInReset_A,
             !rst_n |-> !dec_in_tready_o && !enc_in_tready_o && !apb_pready_o && !irq_o &&
                        !dec_out_tvalid_o && !sts_tvalid_o && !enc_out_tvalid_o,
             clk_i, 1'b1)

  // Known outputs
  `TK_ASSERT_KNOWN(ControlKnown_A,
                   {dec_in_tready_o, dec_out_tvalid_o, sts_tvalid_o, apb_pready_o,
                    apb_pslverr_o, irq_o, enc_in_tready_o, enc_out_tvalid_o},
                   clk_i, rst_n)
  `TK_ASSERT(DecOutKnown_A,
             dec_out_tvalid_o |-> !$isunknown({dec_out_tdata_o, dec_out_tuser_o, dec_out_tlast_o}),
             clk_i, rst_n)
  `TK_ASSERT(StsKnown_A, sts_tvalid_o |-> !$isunknown(sts_tdata_o), clk_i, rst_n)
  `TK_ASSERT(EncOutKnown_A,
             enc_out_tvalid_o |-> !$isunknown({enc_out_tdata_o, enc_out_tuser_o, enc_out_tlast_o}),
             clk_i, rst_n)
  `TK_ASSERT(PrdataKnown_A,
             apb_psel_i && apb_penable_i && apb_pready_o |-> !$isunknown(apb_prdata_o), clk_i,
             rst_n)

endmodule
