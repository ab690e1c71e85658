// =============================================================================
// tk_regs.sv : APB registers and profile table
// =============================================================================
`include "tk_assert.svh"

module tk_regs
  import tk_pkg::*;
#(
  parameter bit          ENCODER_EN  = 1,
  parameter bit          ERASURE_EN  = 1,
  parameter int unsigned NUM_ENGINES = 1
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               apb_psel_i,
  input  logic                               apb_penable_i,
  input  logic                               apb_pwrite_i,
  input  logic                        [11:0] apb_paddr_i,
  input  logic                        [31:0] apb_pwdata_i,
  input  logic                         [3:0] apb_pstrb_i,
  input  logic                         [2:0] apb_pprot_i,
  output logic                               apb_pready_o,
  output logic                        [31:0] apb_prdata_o,
  output logic                               apb_pslverr_o,
  output profile_t        [NUM_PROFILES-1:0] profiles_o,
  output logic            [NUM_PROFILES-1:0] profile_valid_o,
  output hdr_cfg_t                           hdr_cfg_o,
  output trial_cfg_t      [NUM_PROFILES-1:0] trials_o,
  output trial_cfg_t                         hdr_trial_o,
  input  logic                               event_valid_i,
  input  status_t                            event_i,
  input  logic                               enc_len_err_i,
  output logic            [NUM_PROFILES-1:0] gen_bank_o,
  input  logic       [NUM_PROFILES-1:0][1:0] gen_busy_i,
  output logic                               gen_wr_valid_o,
  input  logic                               gen_wr_ready_i,
  output logic                               gen_wr_bank_o,
  output logic              [GEN_ADDR_W-1:0] gen_wr_addr_o,
  output logic                   [GEN_W-1:0] gen_wr_data_o,
  output logic                               stats_clear_o,
  output logic                               stats_read_o,
  output logic                        [11:0] stats_addr_o,
  input  logic                        [31:0] stats_rdata_i,
  input  logic                               stats_saturated_i,
  output logic                               irq_o
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ADDR_ID           = 12'h000;
  localparam logic [11:0] ADDR_BUILD        = 12'h004;
  localparam logic [11:0] ADDR_CTRL         = 12'h008;
  localparam logic [11:0] ADDR_STATUS       = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS   = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE   = 12'h014;
  localparam logic [11:0] ADDR_STAGE_TRIAL0 = 12'h018;
  localparam logic [11:0] ADDR_STAGE_TRIAL1 = 12'h01C;
  localparam logic [11:0] ADDR_STAGE_CFG    = 12'h020;
  localparam logic [11:0] ADDR_STAGE_DIM0   = 12'h024;
  localparam logic [11:0] ADDR_STAGE_DIM1   = 12'h028;
  localparam logic [11:0] ADDR_COMMIT       = 12'h02C;
  localparam logic [11:0] ADDR_HDR_CFG      = 12'h030;
  localparam logic [11:0] ADDR_HDR_TRIAL0   = 12'h034;
  localparam logic [11:0] ADDR_HDR_TRIAL1   = 12'h038;
  localparam logic [ 3:0] PROF_PAGE         = 4'h1;
  localparam logic [ 3:0] TRIAL_PAGE        = 4'h4;

  localparam logic [31:0] BLOCK_ID = 32'h5449_5253;
  localparam logic [15:0] VERSION  = 16'h0101;

  localparam int unsigned IRQ_W        = 7;
  localparam int unsigned IRQ_DEC_FAIL = 0;
  localparam int unsigned IRQ_LEN_ERR  = 1;
  localparam int unsigned IRQ_PROF_ERR = 2;
  localparam int unsigned IRQ_REFUSED  = 3;
  localparam int unsigned IRQ_ENC_LEN  = 4;
  localparam int unsigned IRQ_SATURATE = 5;
  localparam int unsigned IRQ_HDR_ERR  = 6;

  localparam int unsigned CTRL_STATS_CLEAR = 0;

  // A commit is decided this many clocks after its COMMIT write
  localparam int unsigned COMMIT_CLOCKS = 5;

  localparam logic [31:0] BUILD_WORD = {
    VERSION,
    tk_gf_pkg::FIELD_POLY[7:0],
    4'(NUM_ENGINES),
    2'b00,
    ERASURE_EN,
    ENCODER_EN
  };

  // Read word of a profile, in the order CFG, DIM0, DIM1
  function automatic logic [31:0] profile_word(input profile_t prof, input logic valid,
                                               input logic [1:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      2'd0: begin
        word[3:0]   = prof.rows;
        word[15:8]  = prof.length;
        word[21:16] = prof.cap;
        word[24]    = prof.erasure_en;
        word[26:25] = prof.policy;
        word[31]    = valid;
      end
      2'd1:    word = prof.dim[3:0];
      2'd2:    word = prof.dim[7:4];
      default: word = '0;
    endcase
    return word;
  endfunction

  // Trial words, TRIAL0 (TRIALS and e_k) and TRIAL1 (c_k)
  function automatic logic [31:0] trial_word(input trial_cfg_t trial, input logic index);
    logic [31:0] word;
    word = '0;
    if (!index) begin
      word[TRIAL_W-1:0] = trial.count;
      for (int k = 0; k < MAX_TRIALS; k++) begin
        word[8*(k+1)+:LEN_W] = trial.erase[k];
      end
    end else begin
      for (int k = 0; k < MAX_TRIALS; k++) begin
        word[8*k+:LEN_W] = trial.cap[k];
      end
    end
    return word;
  endfunction

  function automatic trial_cfg_t trial_write(input trial_cfg_t trial, input logic index,
                                             input logic [31:0] word);
    trial_cfg_t next;
    next = trial;
    if (!index) begin
      next.count = word[TRIAL_W-1:0];
      for (int k = 0; k < MAX_TRIALS; k++) begin
        next.erase[k] = word[8*(k+1)+:LEN_W];
      end
    end else begin
      for (int k = 0; k < MAX_TRIALS; k++) begin
        next.cap[k] = word[8*k+:LEN_W];
      end
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  logic        active_q;
  logic        setup;
  logic        access;
  logic        write_fire;
  logic        commit_write;
  logic [11:0] word_addr;

  assign word_addr     = {apb_paddr_i[11:2], 2'b00};
  assign setup         = apb_psel_i && !apb_penable_i;
  assign access        = apb_psel_i && apb_penable_i;
  assign apb_pready_o  = active_q;
  assign write_fire    = access && apb_pwrite_i && apb_pready_o;
  assign commit_write  = write_fire && (word_addr == ADDR_COMMIT);
  assign apb_pslverr_o = 1'b0;

  // Ready stays low until the first clock after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Staging registers
  // ---------------------------------------------------------------------------
  profile_t stage_d;
  profile_t stage_q;

  always_comb begin
    stage_d = stage_q;
    if (write_fire) begin
      case (word_addr)
        ADDR_STAGE_CFG: begin
          stage_d.rows       = apb_pwdata_i[3:0];
          stage_d.length     = apb_pwdata_i[15:8];
          stage_d.cap        = apb_pwdata_i[21:16];
          stage_d.erasure_en = ERASURE_EN && apb_pwdata_i[24];
          stage_d.policy     = policy_e'(apb_pwdata_i[26:25]);
        end
        ADDR_STAGE_DIM0: begin
          for (int i = 0; i < 4; i++) begin
            stage_d.dim[i] = apb_pwdata_i[8*i+:8];
          end
        end
        ADDR_STAGE_DIM1: begin
          for (int i = 0; i < 4; i++) begin
            stage_d.dim[4+i] = apb_pwdata_i[8*i+:8];
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Header configuration
  // ---------------------------------------------------------------------------
  hdr_cfg_t hdr_cfg_d;
  hdr_cfg_t hdr_cfg_q;

  always_comb begin
    hdr_cfg_d = hdr_cfg_q;
    if (write_fire && (word_addr == ADDR_HDR_CFG)) begin
      hdr_cfg_d.enable     = apb_pwdata_i[0];
      hdr_cfg_d.cap        = apb_pwdata_i[21:16];
      hdr_cfg_d.erasure_en = ERASURE_EN && apb_pwdata_i[24];
      hdr_cfg_d.policy     = policy_e'(apb_pwdata_i[26:25]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_cfg_q <= '0;
    end else begin
      hdr_cfg_q <= hdr_cfg_d;
    end
  end

  assign hdr_cfg_o = hdr_cfg_q;

  // ---------------------------------------------------------------------------
  // Trial words
  // ---------------------------------------------------------------------------
  // Without erasures the staged and header words stay 0 and ignore writes,
  // so every commit takes TRIALS as 0.
  trial_cfg_t stage_trial_d;
  trial_cfg_t stage_trial_q;
  trial_cfg_t hdr_trial_d;
  trial_cfg_t hdr_trial_q;

  always_comb begin
    stage_trial_d = stage_trial_q;
    hdr_trial_d   = hdr_trial_q;
    if (ERASURE_EN && write_fire) begin
      case (word_addr)
        ADDR_STAGE_TRIAL0: stage_trial_d = trial_write(stage_trial_q, 1'b0, apb_pwdata_i);
        ADDR_STAGE_TRIAL1: stage_trial_d = trial_write(stage_trial_q, 1'b1, apb_pwdata_i);
        ADDR_HDR_TRIAL0:   hdr_trial_d   = trial_write(hdr_trial_q, 1'b0, apb_pwdata_i);
        ADDR_HDR_TRIAL1:   hdr_trial_d   = trial_write(hdr_trial_q, 1'b1, apb_pwdata_i);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_trial_q <= '0;
      hdr_trial_q   <= '0;
    end else begin
      stage_trial_q <= stage_trial_d;
      hdr_trial_q   <= hdr_trial_d;
    end
  end

  assign hdr_trial_o = hdr_trial_q;

  // ---------------------------------------------------------------------------
  // Commit pipeline
  // ---------------------------------------------------------------------------
  // The verdict of the profile check is held for HOLD clocks, so a commit is
  // still decided COMMIT_CLOCKS clocks after its write and COMMIT_BUSY keeps
  // its timing.
  localparam int unsigned HOLD = COMMIT_CLOCKS - 1 - PROFILE_CHECK_LATENCY;

  logic commit_busy_q;
  logic commit_start;
  logic commit_collide;
  logic check_valid_q;

  // A COMMIT write during a commit is refused and leaves that commit running
  assign commit_start   = commit_write && !commit_busy_q;
  assign commit_collide = commit_write && commit_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= commit_start;
    end
  end

  // Capture
  profile_t          check_prof_q;
  trial_cfg_t        check_trial_q;
  logic [PROF_W-1:0] check_id_q;

  always_ff @(posedge clk_i) begin
    if (commit_start) begin
      check_prof_q  <= stage_q;
      check_trial_q <= stage_trial_q;
      check_id_q    <= apb_pwdata_i[PROF_W-1:0];
    end
  end

  // Rules
  logic    rule_valid;
  reason_e rule_reason;

  tk_profile_check u_profile_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .check_valid_i  (check_valid_q),
    .check_prof_i   (check_prof_q),
    .check_trial_i  (check_trial_q),
    .result_valid_o (rule_valid),
    .result_reason_o(rule_reason)
  );

  // Hold
  logic    [HOLD-1:0] hold_valid_q;
  reason_e [HOLD-1:0] hold_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q[0] <= rule_valid;
      for (int i = 1; i < HOLD; i++) begin
        hold_valid_q[i] <= hold_valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rule_valid) begin
      hold_reason_q[0] <= rule_reason;
    end
    for (int i = 1; i < HOLD; i++) begin
      if (hold_valid_q[i-1]) begin
        hold_reason_q[i] <= hold_reason_q[i-1];
      end
    end
  end

  // Decide
  logic    decide_valid;
  reason_e reason;
  logic    refuse;
  logic    accept;

  assign decide_valid = hold_valid_q[HOLD-1];
  assign reason       = hold_reason_q[HOLD-1];

  assign refuse = decide_valid && (reason != REASON_NONE);
  assign accept = decide_valid && (reason == REASON_NONE);

  // ---------------------------------------------------------------------------
  // Generator expansion
  // ---------------------------------------------------------------------------
  logic [NUM_PROFILES-1:0] gen_bank_q;
  logic                    switch_entry;

  if (ENCODER_EN) begin : g_expand

    logic expand_done;
    logic expand_busy;

    tk_gen_expand u_gen_expand (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept),
      .prof_i        (check_prof_q),
      .id_i          (check_id_q),
      .bank_i        (!gen_bank_q[check_id_q]),
      .gen_busy_i    (gen_busy_i),
      .gen_wr_valid_o(gen_wr_valid_o),
      .gen_wr_ready_i(gen_wr_ready_i),
      .gen_wr_bank_o (gen_wr_bank_o),
      .gen_wr_addr_o (gen_wr_addr_o),
      .gen_wr_data_o (gen_wr_data_o),
      .busy_o        (expand_busy),
      .done_o        (expand_done)
    );

    assign switch_entry = expand_done;

    `TK_ASSERT(ExpandInCommit_A, expand_busy |-> commit_busy_q)
    `TK_ASSERT(WriteIdleBank_A, gen_wr_valid_o |-> gen_wr_bank_o != gen_bank_q[check_id_q])

  end else begin : g_no_expand

    assign switch_entry   = accept;
    assign gen_wr_valid_o = 1'b0;
    assign gen_wr_bank_o  = 1'b0;
    assign gen_wr_addr_o  = '0;
    assign gen_wr_data_o  = '0;

    logic unused_gen;
    assign unused_gen = ^{gen_busy_i, gen_wr_ready_i};

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_busy_q <= 1'b0;
    end else if (commit_start) begin
      commit_busy_q <= 1'b1;
    end else if (switch_entry || refuse) begin
      commit_busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Committed profiles and status
  // ---------------------------------------------------------------------------
  profile_t   [NUM_PROFILES-1:0] profiles_q;
  trial_cfg_t [NUM_PROFILES-1:0] trials_q;
  logic       [NUM_PROFILES-1:0] profile_valid_q;
  logic                          refused_q;
  logic       [    REASON_W-1:0] reason_q;

  // STATUS follows the last COMMIT write. Once a write has been refused as a
  // collision, the end of the running commit no longer changes REFUSED and
  // REASON, although its own refusal still raises the interrupt.
  logic collided_q;
  logic own_status;

  assign own_status = !collided_q && !commit_collide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      profiles_q      <= '0;
      trials_q        <= '0;
      profile_valid_q <= '0;
      gen_bank_q      <= '0;
      refused_q       <= 1'b0;
      reason_q        <= '0;
      collided_q      <= 1'b0;
    end else begin
      if (switch_entry) begin
        profiles_q[check_id_q]      <= check_prof_q;
        trials_q[check_id_q]        <= check_trial_q;
        profile_valid_q[check_id_q] <= 1'b1;
        if (ENCODER_EN) begin
          gen_bank_q[check_id_q] <= !gen_bank_q[check_id_q];
        end
      end
      if (switch_entry && own_status) begin
        refused_q <= 1'b0;
      end
      if (refuse && own_status) begin
        refused_q <= 1'b1;
        reason_q  <= reason;
      end
      if (commit_collide) begin
        refused_q  <= 1'b1;
        reason_q   <= REASON_BUSY;
        collided_q <= 1'b1;
      end else if (commit_start) begin
        collided_q <= 1'b0;
      end
    end
  end

  assign profiles_o      = profiles_q;
  assign trials_o        = trials_q;
  assign profile_valid_o = profile_valid_q;
  assign gen_bank_o      = gen_bank_q;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    if (event_valid_i) begin
      irq_set[IRQ_DEC_FAIL] = event_i.outcome == OUT_FAILED;
      irq_set[IRQ_LEN_ERR]  = (event_i.outcome == OUT_SHORT) || (event_i.outcome == OUT_LONG);
      irq_set[IRQ_PROF_ERR] = event_i.outcome == OUT_PROFILE;
      irq_set[IRQ_HDR_ERR]  = event_i.outcome == OUT_HEADER;
    end
    irq_set[IRQ_REFUSED]  = refuse || commit_collide;
    irq_set[IRQ_ENC_LEN]  = enc_len_err_i;
    irq_set[IRQ_SATURATE] = stats_saturated_i;
  end

  // A set in the same clock as a clear wins
  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (write_fire && (word_addr == ADDR_IRQ_STATUS)) begin
      irq_status_d = irq_status_q & ~apb_pwdata_i[IRQ_W-1:0];
    end
    if (write_fire && (word_addr == ADDR_IRQ_ENABLE)) begin
      irq_enable_d = apb_pwdata_i[IRQ_W-1:0];
    end
    irq_status_d = irq_status_d | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // The read mux is sampled in the setup phase to keep it off the access
  // phase path. The address is stable from setup to access.
  logic [31:0] rdata_d;
  logic [31:0] rdata_q;
  logic [PROF_W-1:0] read_profile;

  assign read_profile = word_addr[4+:PROF_W];

  always_comb begin
    rdata_d = '0;
    if (word_addr[11:8] == PROF_PAGE) begin
      rdata_d = profile_word(profiles_q[read_profile], profile_valid_q[read_profile],
                             word_addr[3:2]);
    end else if (word_addr[11:8] == TRIAL_PAGE) begin
      if (!word_addr[3]) begin
        rdata_d = trial_word(trials_q[read_profile], word_addr[2]);
      end
    end else begin
      case (word_addr)
        ADDR_ID:         rdata_d = BLOCK_ID;
        ADDR_BUILD:      rdata_d = BUILD_WORD;
        ADDR_CTRL:       rdata_d = '0;
        ADDR_STATUS:     rdata_d = {24'd0, reason_q, 2'b00, refused_q, commit_busy_q};
        ADDR_IRQ_STATUS: rdata_d = 32'(irq_status_q);
        ADDR_IRQ_ENABLE: rdata_d = 32'(irq_enable_q);
        ADDR_HDR_CFG: begin
          rdata_d[0]     = hdr_cfg_q.enable;
          rdata_d[21:16] = hdr_cfg_q.cap;
          rdata_d[24]    = hdr_cfg_q.erasure_en;
          rdata_d[26:25] = hdr_cfg_q.policy;
        end
        ADDR_STAGE_CFG, ADDR_STAGE_DIM0, ADDR_STAGE_DIM1: begin
          rdata_d = profile_word(stage_q, 1'b0, word_addr[3:2]);
        end
        ADDR_STAGE_TRIAL0: rdata_d = trial_word(stage_trial_q, 1'b0);
        ADDR_STAGE_TRIAL1: rdata_d = trial_word(stage_trial_q, 1'b1);
        ADDR_HDR_TRIAL0:   rdata_d = trial_word(hdr_trial_q, 1'b0);
        ADDR_HDR_TRIAL1:   rdata_d = trial_word(hdr_trial_q, 1'b1);
        default:         rdata_d = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (setup) begin
      rdata_q <= rdata_d;
    end
  end

  // Counter words come from their own setup-phase register and are 0 here
  assign apb_prdata_o = rdata_q | stats_rdata_i;

  // ---------------------------------------------------------------------------
  // Statistics access
  // ---------------------------------------------------------------------------
  assign stats_clear_o = write_fire && (word_addr == ADDR_CTRL) && apb_pwdata_i[CTRL_STATS_CLEAR];
  assign stats_read_o  = setup;
  assign stats_addr_o  = word_addr;

  // ---------------------------------------------------------------------------
  // Unused
  // ---------------------------------------------------------------------------
  logic unused_inputs;
  assign unused_inputs = ^{apb_pstrb_i, apb_pprot_i, apb_paddr_i[1:0], event_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(ApbHold_A, access, apb_pready_o, {apb_paddr_i, apb_pwrite_i, apb_pwdata_i})
  `TK_ASSERT(ApbEnable_A, apb_penable_i |-> apb_psel_i)
  `TK_ASSERT(NoWaitState_A, access |-> apb_pready_o)
  `TK_ASSERT(CommitStages_A, $onehot0({check_valid_q, rule_valid, hold_valid_q}))
  `TK_ASSERT(StagesInCommit_A, |{check_valid_q, rule_valid, hold_valid_q} |-> commit_busy_q)
  `TK_ASSERT(DecideAfterWrite_A, $past(rst_ni) && $past(rst_ni, 2) && $past(rst_ni, 3) &&
                                 $past(rst_ni, 4) && $past(rst_ni, 5) |->
                                 decide_valid == $past(commit_start, COMMIT_CLOCKS))
  `TK_ASSERT(NoBusyRule_A, decide_valid |-> reason != REASON_BUSY)
  `TK_ASSERT(CommitHeld_A, commit_busy_q && !commit_start |=>
                          $stable({check_prof_q, check_trial_q, check_id_q}))
  `TK_ASSERT(CommitEnds_A, switch_entry || refuse |-> commit_busy_q && !commit_start)
  `TK_ASSERT(OneEnding_A, !(switch_entry && refuse))
  `TK_ASSERT(BankSwitch_A,
             switch_entry |=> (gen_bank_q ^ $past(gen_bank_q)) ==
                              (ENCODER_EN ? NUM_PROFILES'(1) << $past(check_id_q) : '0))
  `TK_ASSERT(BankHeld_A, !switch_entry |=> $stable(gen_bank_q))
  `TK_ASSERT(TrialsHeld_A, !switch_entry |=> $stable(trials_q))
  `TK_ASSERT(TrialWithEntry_A, switch_entry |=> trials_q[$past(check_id_q)] == $past(check_trial_q))
  `TK_COVER(TrialRefused_C, refuse && (reason == REASON_TRIAL))
  `TK_COVER(CommitCollide_C, commit_collide)
  `TK_COVER(CollideAtEnd_C, commit_collide && (switch_entry || refuse))
  `TK_ASSERT(ReadyInReset_A, !rst_ni |-> !apb_pready_o, clk_i, 1'b1)
  `TK_ASSERT_KNOWN(ReadyKnown_A, apb_pready_o)
  `TK_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `TK_ASSERT(StatsPageZero_A, access && (word_addr[11:9] == 3'b001) |-> rdata_q == '0)

  if (!ERASURE_EN) begin : gen_no_erasure
    `TK_ASSERT(ErasureOff_A, !stage_q.erasure_en)
    `TK_ASSERT(HeaderErasureOff_A, !hdr_cfg_q.erasure_en)
    `TK_ASSERT(TrialsOff_A, (stage_trial_q == '0) && (hdr_trial_q == '0) && (trials_q == '0))
  end

endmodule
