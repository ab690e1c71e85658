// =============================================================================
// tk_encoder.sv : systematic encoder, lookahead LFSR per row
// =============================================================================
`include "tk_assert.svh"

module tk_encoder
  import tk_pkg::*;
  import tk_enc_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  profile_t [NUM_PROFILES-1:0]      profiles_i,
  input  logic     [NUM_PROFILES-1:0]      profile_valid_i,
  input  logic     [NUM_PROFILES-1:0]      gen_bank_i,
  output logic     [NUM_PROFILES-1:0][1:0] gen_busy_o,
  output logic                             gen_rd_valid_o,
  input  logic                             gen_rd_ready_i,
  output logic                             gen_rd_bank_o,
  output logic     [  GEN_ADDR_W-2:0]      gen_rd_addr_o,
  input  logic                             gen_rsp_valid_i,
  input  logic     [     2*GEN_W-1:0]      gen_rsp_data_i,
  input  logic                             enc_in_tvalid_i,
  output logic                             enc_in_tready_o,
  input  logic     [      DATA_W-1:0]      enc_in_tdata_i,
  input  logic     [        PROF_W:0]      enc_in_tuser_i,
  input  logic                             enc_in_tlast_i,
  output logic                             enc_out_tvalid_o,
  input  logic                             enc_out_tready_i,
  output logic     [      DATA_W-1:0]      enc_out_tdata_o,
  output logic     [  LANES+PROF_W:0]      enc_out_tuser_o,
  output logic                             enc_out_tlast_o,
  output logic                             frame_done_o,
  output logic                             len_err_o
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_W = DATA_W + PROF_W + 2;
  localparam int unsigned CREDIT_W = 4;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic                              derive_idle;
  logic                              derive_valid;
  profile_t                          derive_prof;
  logic      [      PROF_W-1:0]      derive_profile_id;
  logic                              derive_bank;
  logic                              derive_buffer;
  logic      [NUM_PROFILES-1:0][1:0] intake_busy;
  logic      [NUM_PROFILES-1:0][1:0] lookahead_busy;
  logic                              release_valid;
  logic                              release_buffer;
  logic                              desc_valid;
  logic                              desc_ready;
  enc_desc_t                         desc;
  logic                              queue_valid;
  logic                              queue_ready;
  enc_desc_t                         queue_desc;
  logic                              beat_valid;
  logic                              beat_ready;
  logic      [      DATA_W-1:0]      beat_data;
  logic                              beat_end;

  tk_enc_intake u_intake (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .profiles_i         (profiles_i),
    .profile_valid_i    (profile_valid_i),
    .gen_bank_i         (gen_bank_i),
    .in_valid_i         (enc_in_tvalid_i),
    .in_ready_o         (enc_in_tready_o),
    .in_data_i          (enc_in_tdata_i),
    .in_user_i          (enc_in_tuser_i),
    .in_last_i          (enc_in_tlast_i),
    .derive_idle_i      (derive_idle),
    .derive_valid_o     (derive_valid),
    .derive_prof_o      (derive_prof),
    .derive_profile_id_o(derive_profile_id),
    .derive_bank_o      (derive_bank),
    .derive_buffer_o    (derive_buffer),
    .busy_o             (intake_busy),
    .release_valid_i    (release_valid),
    .release_buffer_i   (release_buffer),
    .desc_valid_o       (desc_valid),
    .desc_ready_i       (desc_ready),
    .desc_o             (desc),
    .beat_valid_o       (beat_valid),
    .beat_ready_i       (beat_ready),
    .beat_data_o        (beat_data),
    .beat_end_o         (beat_end),
    .len_err_o          (len_err_o)
  );

  logic [1:0] desc_count;

  tk_fifo #(
    .WIDTH($bits(enc_desc_t)),
    .DEPTH(2)
  ) u_desc_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (desc_valid),
    .in_ready_o (desc_ready),
    .in_data_i  (desc),
    .out_valid_o(queue_valid),
    .out_ready_i(queue_ready),
    .out_data_o (queue_desc),
    .count_o    (desc_count)
  );

  // ---------------------------------------------------------------------------
  // Lookahead vectors
  // ---------------------------------------------------------------------------
  logic         [VEC_BUFFERS-1:0] vectors_ready;
  vec_buffers_t                   vectors;

  tk_enc_lookahead u_lookahead (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (derive_valid),
    .start_prof_i      (derive_prof),
    .start_profile_id_i(derive_profile_id),
    .start_bank_i      (derive_bank),
    .start_buffer_i    (derive_buffer),
    .idle_o            (derive_idle),
    .gen_busy_o        (lookahead_busy),
    .gen_rd_valid_o    (gen_rd_valid_o),
    .gen_rd_ready_i    (gen_rd_ready_i),
    .gen_rd_bank_o     (gen_rd_bank_o),
    .gen_rd_addr_o     (gen_rd_addr_o),
    .gen_rsp_valid_i   (gen_rsp_valid_i),
    .gen_rsp_data_i    (gen_rsp_data_i),
    .ready_o           (vectors_ready),
    .vectors_o         (vectors)
  );

  assign gen_busy_o = intake_busy | lookahead_busy;

  // ---------------------------------------------------------------------------
  // Planner and datapath
  // ---------------------------------------------------------------------------
  logic                   plan_valid;
  logic                   plan_ready;
  enc_plan_t              plan;
  logic                   credit;
  logic                   issue;
  logic                   out_valid;
  logic      [DATA_W-1:0] out_data;
  logic      [PROF_W-1:0] out_profile_id;
  logic                   out_header;
  logic                   out_last;

  tk_enc_plan u_plan (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .desc_valid_i(queue_valid),
    .desc_ready_o(queue_ready),
    .desc_i      (queue_desc),
    .plan_valid_o(plan_valid),
    .plan_ready_i(plan_ready),
    .plan_o      (plan)
  );

  tk_enc_lfsr u_lfsr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .plan_valid_i    (plan_valid),
    .plan_ready_o    (plan_ready),
    .plan_i          (plan),
    .beat_valid_i    (beat_valid),
    .beat_ready_o    (beat_ready),
    .beat_data_i     (beat_data),
    .beat_end_i      (beat_end),
    .vectors_i       (vectors),
    .vectors_ready_i (vectors_ready),
    .credit_i        (credit),
    .issue_o         (issue),
    .release_valid_o (release_valid),
    .release_buffer_o(release_buffer),
    .out_valid_o     (out_valid),
    .out_data_o      (out_data),
    .out_profile_id_o(out_profile_id),
    .out_header_o    (out_header),
    .out_last_o      (out_last)
  );

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // A beat is issued only when the queue has room for it and for every beat
  // still in the pipeline, so the pipeline never stalls after issue.
  logic [CREDIT_W-1:0] outstanding_q;
  logic                out_fire;
  logic                queue_in_ready;
  logic [   OUT_W-1:0] queue_out;
  logic                frame_done_q;
  logic [         3:0] out_count;
  logic                unused_counts;

  assign unused_counts = ^{desc_count, out_count};

  assign out_fire = enc_out_tvalid_o && enc_out_tready_i;
  assign credit = (outstanding_q != CREDIT_W'(OUT_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      frame_done_q  <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + CREDIT_W'(issue) - CREDIT_W'(out_fire);
      frame_done_q  <= out_fire && enc_out_tlast_o;
    end
  end

  tk_fifo #(
    .WIDTH(OUT_W),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_valid),
    .in_ready_o (queue_in_ready),
    .in_data_i  ({out_last, out_header, out_profile_id, out_data}),
    .out_valid_o(enc_out_tvalid_o),
    .out_ready_i(enc_out_tready_i),
    .out_data_o (queue_out),
    .count_o    (out_count)
  );

  assign enc_out_tdata_o = queue_out[DATA_W-1:0];
  assign enc_out_tuser_o = {queue_out[DATA_W+PROF_W], queue_out[DATA_W+:PROF_W], LANES'(0)};
  // Qualified by valid, because the output FIFO storage has no reset
  assign enc_out_tlast_o = enc_out_tvalid_o && queue_out[OUT_W-1];
  assign frame_done_o    = frame_done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(EncOutValidKnown_A, enc_out_tvalid_o)
  `TK_ASSERT_KNOWN(EncOutLastKnown_A, enc_out_tlast_o)
  `TK_ASSERT_KNOWN(EncInReadyKnown_A, enc_in_tready_o)
  `TK_ASSERT_HANDSHAKE(EncInHold_A, enc_in_tvalid_i, enc_in_tready_o, {
                       enc_in_tdata_i, enc_in_tuser_i, enc_in_tlast_i})
  `TK_ASSERT_HANDSHAKE(EncOutHold_A, enc_out_tvalid_o, enc_out_tready_i, {
                       enc_out_tdata_o, enc_out_tuser_o, enc_out_tlast_o})
  `TK_ASSERT(OutstandingInRange_A, outstanding_q <= CREDIT_W'(OUT_DEPTH))
  `TK_ASSERT(OutQueueRoom_A, out_valid |-> queue_in_ready)
  `TK_ASSERT(GenReadKnown_A, gen_rd_valid_o |-> !$isunknown({gen_rd_bank_o, gen_rd_addr_o}))
  `TK_ASSERT(NoBeatWithoutFrame_A, out_valid |-> (outstanding_q != '0))
  `TK_ASSERT(HeaderNotLast_A,
             enc_out_tvalid_o && enc_out_tuser_o[LANES+PROF_W] |-> !enc_out_tlast_o)

endmodule
