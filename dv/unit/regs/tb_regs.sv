// =============================================================================
// tb_regs.sv : register unit and generator table under test
// =============================================================================
module tb_regs
  import tk_pkg::*;
#(
  parameter bit ENCODER_EN = 1,
  parameter bit ERASURE_EN = 1
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       apb_psel_i,
  input  logic                                       apb_penable_i,
  input  logic                                       apb_pwrite_i,
  input  logic [                               11:0] apb_paddr_i,
  input  logic [                               31:0] apb_pwdata_i,
  output logic                                       apb_pready_o,
  output logic [                               31:0] apb_prdata_o,
  output logic                                       apb_pslverr_o,
  output logic [  NUM_PROFILES*$bits(profile_t)-1:0] profiles_o,
  output logic [               $bits(hdr_cfg_t)-1:0] hdr_cfg_o,
  output logic [NUM_PROFILES*$bits(trial_cfg_t)-1:0] trials_o,
  output logic [             $bits(trial_cfg_t)-1:0] hdr_trial_o,
  output logic [                   NUM_PROFILES-1:0] profile_valid_o,
  output logic [                   NUM_PROFILES-1:0] gen_bank_o,
  input  logic [                 2*NUM_PROFILES-1:0] gen_busy_i,
  input  logic                                       event_valid_i,
  input  logic [                               63:0] event_i,
  input  logic                                       enc_len_err_i,
  input  logic                                       stats_saturated_i,
  output logic                                       stats_clear_o,
  output logic                                       irq_o,
  output logic                                       gen_wr_valid_o,
  output logic                                       gen_wr_ready_o,
  output logic                                       gen_wr_bank_o,
  output logic [                     GEN_ADDR_W-1:0] gen_wr_addr_o,
  output logic [                          GEN_W-1:0] gen_wr_data_o,
  input  logic                                       gen_rd_valid_i,
  input  logic                                       gen_rd_bank_i,
  input  logic [                     GEN_ADDR_W-1:0] gen_rd_addr_i,
  output logic                                       gen_rsp_valid_o,
  output logic [                          GEN_W-1:0] gen_rsp_data_o
);

  profile_t   [NUM_PROFILES-1:0] profiles;
  trial_cfg_t [NUM_PROFILES-1:0] trials;
  trial_cfg_t                    hdr_trial;
  logic                          stats_read;
  logic       [            11:0] stats_addr;
  logic                          gen_rd_ready;
  logic       [   2*GEN_W-1:0]   gen_row;
  logic                          gen_half_q;

  tk_regs #(
    .ENCODER_EN (ENCODER_EN),
    .ERASURE_EN (ERASURE_EN),
    .NUM_ENGINES(3)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (4'hF),
    .apb_pprot_i      (3'd0),
    .apb_pready_o     (apb_pready_o),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .profiles_o       (profiles),
    .profile_valid_o  (profile_valid_o),
    .hdr_cfg_o        (hdr_cfg_o),
    .trials_o         (trials),
    .hdr_trial_o      (hdr_trial),
    .event_valid_i    (event_valid_i),
    .event_i          (status_t'(event_i)),
    .enc_len_err_i    (enc_len_err_i),
    .gen_bank_o       (gen_bank_o),
    .gen_busy_i       (gen_busy_i),
    .gen_wr_valid_o   (gen_wr_valid_o),
    .gen_wr_ready_i   (gen_wr_ready_o),
    .gen_wr_bank_o    (gen_wr_bank_o),
    .gen_wr_addr_o    (gen_wr_addr_o),
    .gen_wr_data_o    (gen_wr_data_o),
    .stats_clear_o    (stats_clear_o),
    .stats_read_o     (stats_read),
    .stats_addr_o     (stats_addr),
    .stats_rdata_i    (32'd0),
    .stats_saturated_i(stats_saturated_i),
    .irq_o            (irq_o)
  );

  tk_gen_table u_gen_table (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_valid_i (gen_wr_valid_o),
    .wr_ready_o (gen_wr_ready_o),
    .wr_bank_i  (gen_wr_bank_o),
    .wr_addr_i  (gen_wr_addr_o),
    .wr_data_i  (gen_wr_data_o),
    .rd_valid_i (gen_rd_valid_i),
    .rd_ready_o (gen_rd_ready),
    .rd_bank_i  (gen_rd_bank_i),
    .rd_addr_i  (gen_rd_addr_i[GEN_ADDR_W-1:1]),
    .rsp_valid_o(gen_rsp_valid_o),
    .rsp_data_o (gen_row)
  );

  // The table returns both words of a row, the bench reads one of them
  always_ff @(posedge clk_i) begin
    if (gen_rd_valid_i) begin
      gen_half_q <= gen_rd_addr_i[0];
    end
  end

  assign gen_rsp_data_o = gen_half_q ? gen_row[GEN_W+:GEN_W] : gen_row[GEN_W-1:0];

  assign profiles_o  = profiles;
  assign trials_o    = trials;
  assign hdr_trial_o = hdr_trial;

  logic unused_bench;
  assign unused_bench = ^{stats_read, stats_addr, gen_rd_ready};

endmodule
