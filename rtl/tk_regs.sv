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
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              apb_psel_i,
  input  logic                              apb_penable_i,
  input  logic                              apb_pwrite_i,
  input  logic     [                  11:0] apb_paddr_i,
  input  logic     [                  31:0] apb_pwdata_i,
  input  logic     [                   3:0] apb_pstrb_i,
  input  logic     [                   2:0] apb_pprot_i,
  output logic                              apb_pready_o,
  output logic     [                  31:0] apb_prdata_o,
  output logic                              apb_pslverr_o,
  output profile_t [      NUM_PROFILES-1:0] profiles_o,
  output logic     [      NUM_PROFILES-1:0] profile_valid_o,
  input  logic                              event_valid_i,
  input  status_t                           event_i,
  input  logic                              enc_len_err_i,
  output logic     [      NUM_PROFILES-1:0] gen_bank_o,
  input  logic     [NUM_PROFILES-1:0][1:0]  gen_busy_i,
  output logic                              gen_wr_valid_o,
  input  logic                              gen_wr_ready_i,
  output logic                              gen_wr_bank_o,
  output logic     [        GEN_ADDR_W-1:0] gen_wr_addr_o,
  output logic     [             GEN_W-1:0] gen_wr_data_o,
  output logic                              stats_clear_o,
  output logic                              stats_read_o,
  output logic     [                  11:0] stats_addr_o,
  input  logic     [                  31:0] stats_rdata_i,
  input  logic                              stats_saturated_i,
  output logic                              irq_o
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ADDR_ID         = 12'h000;
  localparam logic [11:0] ADDR_BUILD      = 12'h004;
  localparam logic [11:0] ADDR_CTRL       = 12'h008;
  localparam logic [11:0] ADDR_STATUS     = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_STAGE_CFG  = 12'h020;
  localparam logic [11:0] ADDR_STAGE_DIM0 = 12'h024;
  localparam logic [11:0] ADDR_STAGE_DIM1 = 12'h028;
  localparam logic [11:0] ADDR_COMMIT     = 12'h02C;
  localparam logic [ 3:0] PROF_PAGE       = 4'h1;

  localparam logic [31:0] BLOCK_ID = 32'h5449_5253;
  localparam logic [15:0] VERSION  = 16'h0100;

  localparam int unsigned IRQ_W        = 6;
  localparam int unsigned IRQ_DEC_FAIL = 0;
  localparam int unsigned IRQ_LEN_ERR  = 1;
  localparam int unsigned IRQ_PROF_ERR = 2;
  localparam int unsigned IRQ_REFUSED  = 3;
  localparam int unsigned IRQ_ENC_LEN  = 4;
  localparam int unsigned IRQ_SATURATE = 5;

  localparam int unsigned CTRL_STATS_CLEAR = 0;

  localparam int unsigned REASON_W = 4;
  localparam int unsigned SUM_W    = 11;

  typedef enum logic [REASON_W-1:0] {
    REASON_NONE     = 4'd0,
    REASON_ROWS     = 4'd1,
    REASON_LENGTH   = 4'd2,
    REASON_DIM      = 4'd3,
    REASON_PARITY   = 4'd4,
    REASON_RATE     = 4'd5,
    REASON_HEADROOM = 4'd6,
    REASON_POLICY   = 4'd7,
    REASON_BUSY     = 4'd8
  } reason_e;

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
  // Commit pipeline
  // ---------------------------------------------------------------------------
  localparam int unsigned PAIRS  = MAX_ROWS / 2;
  localparam int unsigned QUADS  = MAX_ROWS / 4;
  localparam int unsigned PAIR_W = COL_W + 1;
  localparam int unsigned QUAD_W = COL_W + 2;

  function automatic logic [COL_W-1:0] max_col(input logic [COL_W-1:0] a,
                                               input logic [COL_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  logic commit_busy_q;
  logic commit_start;
  logic commit_collide;
  logic check_valid_q;
  logic row_valid_q;
  logic pair_valid_q;
  logic total_valid_q;
  logic decide_valid_q;

  // A COMMIT write during a commit is refused and leaves that commit running
  assign commit_start   = commit_write && !commit_busy_q;
  assign commit_collide = commit_write && commit_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q  <= 1'b0;
      row_valid_q    <= 1'b0;
      pair_valid_q   <= 1'b0;
      total_valid_q  <= 1'b0;
      decide_valid_q <= 1'b0;
    end else begin
      check_valid_q  <= commit_start;
      row_valid_q    <= check_valid_q;
      pair_valid_q   <= row_valid_q;
      total_valid_q  <= pair_valid_q;
      decide_valid_q <= total_valid_q;
    end
  end

  // Capture
  profile_t          check_prof_q;
  logic [PROF_W-1:0] check_id_q;

  always_ff @(posedge clk_i) begin
    if (commit_start) begin
      check_prof_q <= stage_q;
      check_id_q   <= apb_pwdata_i[PROF_W-1:0];
    end
  end

  // Row checks
  logic                           rows_bad;
  logic                           length_bad;
  logic                           dim_bad;
  logic [MAX_ROWS-1:0][COL_W-1:0] parity;
  logic [MAX_ROWS-1:0][COL_W-1:0] active_dim;

  logic                           rows_bad_q;
  logic                           length_bad_q;
  logic                           dim_bad_q;
  logic [MAX_ROWS-1:0][COL_W-1:0] parity_q;
  logic [MAX_ROWS-1:0][COL_W-1:0] active_dim_q;
  logic [SUM_W-1:0]               cap_product_q;

  always_comb begin
    logic row_active;
    rows_bad   = (check_prof_q.rows == '0) || (check_prof_q.rows > ROWS_W'(MAX_ROWS));
    length_bad = check_prof_q.length < COL_W'(MIN_LENGTH);
    dim_bad    = 1'b0;
    parity     = '0;
    active_dim = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      row_active = ROWS_W'(r) < check_prof_q.rows;
      if (row_active) begin
        parity[r]     = check_prof_q.length - check_prof_q.dim[r];
        active_dim[r] = check_prof_q.dim[r];
        dim_bad       = dim_bad || (check_prof_q.dim[r] == '0) ||
                        (check_prof_q.dim[r] >= check_prof_q.length);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      rows_bad_q    <= rows_bad;
      length_bad_q  <= length_bad;
      dim_bad_q     <= dim_bad;
      parity_q      <= parity;
      active_dim_q  <= active_dim;
      cap_product_q <= SUM_W'(check_prof_q.cap) * SUM_W'({1'b0, check_prof_q.rows} + 5'd1);
    end
  end

  // Pair sums and maxima
  logic                         parity_bad;
  logic [PAIRS-1:0][PAIR_W-1:0] parity_pair;
  logic [QUADS-1:0][COL_W-1:0]  max_quad;

  logic                         parity_bad_q;
  logic [PAIRS-1:0][PAIR_W-1:0] parity_pair_q;
  logic [QUADS-1:0][COL_W-1:0]  max_quad_q;

  always_comb begin
    parity_bad = 1'b0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      parity_bad = parity_bad || (parity_q[r] > COL_W'(MAX_PARITY));
    end
    for (int p = 0; p < PAIRS; p++) begin
      parity_pair[p] = PAIR_W'(parity_q[2*p]) + PAIR_W'(parity_q[2*p+1]);
    end
    for (int q = 0; q < QUADS; q++) begin
      max_quad[q] = max_col(max_col(active_dim_q[4*q], active_dim_q[4*q+1]),
                            max_col(active_dim_q[4*q+2], active_dim_q[4*q+3]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      parity_bad_q  <= parity_bad;
      parity_pair_q <= parity_pair;
      max_quad_q    <= max_quad;
    end
  end

  // Totals
  logic [QUADS-1:0][QUAD_W-1:0] parity_quad;
  logic [SUM_W-1:0]             parity_sum;
  logic [COL_W-1:0]             max_dim;

  logic [SUM_W-1:0]             parity_sum_q;
  logic [COL_W-1:0]             max_dim_q;

  always_comb begin
    parity_sum = '0;
    for (int q = 0; q < QUADS; q++) begin
      parity_quad[q] = QUAD_W'(parity_pair_q[2*q]) + QUAD_W'(parity_pair_q[2*q+1]);
      parity_sum     = parity_sum + SUM_W'(parity_quad[q]);
    end
    max_dim = '0;
    for (int q = 0; q < QUADS; q++) begin
      max_dim = max_col(max_dim, max_quad_q[q]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      parity_sum_q <= parity_sum;
      max_dim_q    <= max_dim;
    end
  end

  // Rate and headroom
  logic [COL_W-1:0] headroom;
  logic             rate_bad_q;
  logic             headroom_bad_q;
  logic             policy_bad_q;

  assign headroom = check_prof_q.length - max_dim_q;

  always_ff @(posedge clk_i) begin
    if (total_valid_q) begin
      rate_bad_q     <= cap_product_q > parity_sum_q;
      headroom_bad_q <= COL_W'(check_prof_q.cap) > headroom;
      policy_bad_q   <= check_prof_q.policy == POLICY_BAD;
    end
  end

  // Decide
  reason_e reason;
  logic    refuse;
  logic    accept;

  always_comb begin
    if (rows_bad_q) begin
      reason = REASON_ROWS;
    end else if (length_bad_q) begin
      reason = REASON_LENGTH;
    end else if (dim_bad_q) begin
      reason = REASON_DIM;
    end else if (parity_bad_q) begin
      reason = REASON_PARITY;
    end else if (rate_bad_q) begin
      reason = REASON_RATE;
    end else if (headroom_bad_q) begin
      reason = REASON_HEADROOM;
    end else if (policy_bad_q) begin
      reason = REASON_POLICY;
    end else begin
      reason = REASON_NONE;
    end
  end

  assign refuse = decide_valid_q && (reason != REASON_NONE);
  assign accept = decide_valid_q && (reason == REASON_NONE);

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
  profile_t [NUM_PROFILES-1:0] profiles_q;
  logic     [NUM_PROFILES-1:0] profile_valid_q;
  logic                        refused_q;
  logic     [    REASON_W-1:0] reason_q;

  // STATUS follows the last COMMIT write. Once a write has been refused as a
  // collision, the end of the running commit no longer changes REFUSED and
  // REASON, although its own refusal still raises the interrupt.
  logic collided_q;
  logic own_status;

  assign own_status = !collided_q && !commit_collide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      profiles_q      <= '0;
      profile_valid_q <= '0;
      gen_bank_q      <= '0;
      refused_q       <= 1'b0;
      reason_q        <= '0;
      collided_q      <= 1'b0;
    end else begin
      if (switch_entry) begin
        profiles_q[check_id_q]      <= check_prof_q;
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
    end else begin
      case (word_addr)
        ADDR_ID:         rdata_d = BLOCK_ID;
        ADDR_BUILD:      rdata_d = BUILD_WORD;
        ADDR_CTRL:       rdata_d = '0;
        ADDR_STATUS:     rdata_d = {24'd0, reason_q, 2'b00, refused_q, commit_busy_q};
        ADDR_IRQ_STATUS: rdata_d = 32'(irq_status_q);
        ADDR_IRQ_ENABLE: rdata_d = 32'(irq_enable_q);
        ADDR_STAGE_CFG, ADDR_STAGE_DIM0, ADDR_STAGE_DIM1: begin
          rdata_d = profile_word(stage_q, 1'b0, word_addr[3:2]);
        end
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
  `TK_ASSERT(CommitStages_A, $onehot0({check_valid_q, row_valid_q, pair_valid_q, total_valid_q,
                                       decide_valid_q}))
  `TK_ASSERT(StagesInCommit_A, |{check_valid_q, row_valid_q, pair_valid_q, total_valid_q,
                                 decide_valid_q} |-> commit_busy_q)
  `TK_ASSERT(CommitHeld_A, commit_busy_q && !commit_start |=> $stable({check_prof_q, check_id_q}))
  `TK_ASSERT(CommitEnds_A, switch_entry || refuse |-> commit_busy_q && !commit_start)
  `TK_ASSERT(OneEnding_A, !(switch_entry && refuse))
  `TK_ASSERT(BankSwitch_A,
             switch_entry |=> (gen_bank_q ^ $past(gen_bank_q)) ==
                              (ENCODER_EN ? NUM_PROFILES'(1) << $past(check_id_q) : '0))
  `TK_ASSERT(BankHeld_A, !switch_entry |=> $stable(gen_bank_q))
  `TK_COVER(CommitCollide_C, commit_collide)
  `TK_COVER(CollideAtEnd_C, commit_collide && (switch_entry || refuse))
  `TK_ASSERT(ReadyInReset_A, !rst_ni |-> !apb_pready_o, clk_i, 1'b1)
  `TK_ASSERT_KNOWN(ReadyKnown_A, apb_pready_o)
  `TK_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `TK_ASSERT(StatsPageZero_A, access && (word_addr[11:9] == 3'b001) |-> rdata_q == '0)

  if (!ERASURE_EN) begin : gen_no_erasure
    `TK_ASSERT(ErasureOff_A, !stage_q.erasure_en)
  end

endmodule
