// =============================================================================
// tk_stats.sv : saturating statistics counters and their read port
// =============================================================================
`include "tk_assert.svh"

module tk_stats
  import tk_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           event_valid_i,
  input  status_t        event_i,
  input  logic           enc_frame_i,
  input  logic           enc_len_err_i,
  input  logic           clear_i,
  input  logic           read_i,
  input  logic    [11:0] read_addr_i,
  output logic    [31:0] read_data_o,
  output logic           saturated_o
);

  // ---------------------------------------------------------------------------
  // Counter map
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_W    = 32;
  localparam int unsigned CAUSES     = NUM_CAUSES;
  localparam int unsigned T_BINS     = MAX_PARITY + 1;

  localparam int unsigned CNT_CLEAN     = 0;
  localparam int unsigned CNT_CORRECTED = 1;
  localparam int unsigned CNT_FAILED    = 2;
  localparam int unsigned CNT_SHORT     = 3;
  localparam int unsigned CNT_LONG      = 4;
  localparam int unsigned CNT_PROFILE   = 5;
  localparam int unsigned CNT_SYMBOLS   = 6;
  localparam int unsigned CNT_ERASURES  = 7;
  localparam int unsigned CNT_ENC_FRAME = 8;
  localparam int unsigned CNT_ENC_LEN   = 9;
  localparam int unsigned CNT_HEADER    = 10;
  localparam int unsigned CNT_TRIAL     = 11;
  localparam int unsigned CNT_TRIALS    = 12;
  localparam int unsigned CNT_CAUSE     = 13;
  localparam int unsigned CNT_HIST      = CNT_CAUSE + CAUSES;
  localparam int unsigned NUM_COUNTS    = CNT_HIST + T_BINS;

  // Word offsets inside the statistics page (0x200 to 0x3FC)
  localparam int unsigned WORD_W     = 7;
  localparam int unsigned PAGE_WORDS = 1 << WORD_W;
  localparam int unsigned WORD_CAUSE = 'h40 >> 2;
  localparam int unsigned WORD_HIST  = 'h80 >> 2;
  localparam logic [ 2:0] STATS_PAGE = 3'b001;
  localparam logic [31:0] COUNT_MAX  = 32'hFFFF_FFFF;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CNT9_W-1:0] addend_t;

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------
  logic    [NUM_COUNTS-1:0] bump;
  logic    [NUM_COUNTS-1:0] bump_q;
  addend_t                  corrected_q;
  addend_t                  erasures_q;
  logic    [   TRIAL_W-1:0] trial_q;

  always_comb begin
    bump = '0;
    if (event_valid_i) begin
      bump[CNT_CLEAN]     = event_i.outcome == OUT_CLEAN;
      bump[CNT_CORRECTED] = event_i.outcome == OUT_CORRECTED;
      bump[CNT_FAILED]    = event_i.outcome == OUT_FAILED;
      bump[CNT_SHORT]     = event_i.outcome == OUT_SHORT;
      bump[CNT_LONG]      = event_i.outcome == OUT_LONG;
      bump[CNT_PROFILE]   = event_i.outcome == OUT_PROFILE;
      bump[CNT_HEADER]    = event_i.outcome == OUT_HEADER;
      bump[CNT_SYMBOLS]   = 1'b1;
      bump[CNT_ERASURES]  = 1'b1;
      bump[CNT_TRIAL]     = (event_i.outcome == OUT_CORRECTED) && (event_i.trial != '0);
      bump[CNT_TRIALS]    = event_i.trial != '0;
      for (int c = 1; c <= CAUSES; c++) begin
        bump[CNT_CAUSE+c-1] = (event_i.outcome == OUT_FAILED) && (event_i.cause == cause_e'(c));
      end
      for (int t = 0; t < T_BINS; t++) begin
        bump[CNT_HIST+t] = (event_i.outcome == OUT_CORRECTED) && (event_i.t == LEN_W'(t));
      end
    end
    bump[CNT_ENC_FRAME] = enc_frame_i;
    bump[CNT_ENC_LEN]   = enc_len_err_i;
  end

  // Events taken in a clearing clock are dropped, as is the one already
  // staged, so a clear behaves as if it came after both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_q <= '0;
    end else begin
      bump_q <= clear_i ? '0 : bump;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_valid_i) begin
      corrected_q <= event_i.corrected;
      erasures_q  <= event_i.erasures;
      trial_q     <= event_i.trial;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  count_t [NUM_COUNTS-1:0] count_q;
  logic   [NUM_COUNTS-1:0] reach_q;

  for (genvar i = 0; i < NUM_COUNTS; i++) begin : gen_count
    addend_t             addend;
    logic    [COUNT_W:0] sum;
    logic                full;
    count_t              count_d;
    logic                reach_d;

    if (i == CNT_SYMBOLS) begin : gen_symbols
      assign addend = corrected_q;
    end else if (i == CNT_ERASURES) begin : gen_erasures
      assign addend = erasures_q;
    end else if (i == CNT_TRIALS) begin : gen_trials
      assign addend = addend_t'(trial_q);
    end else begin : gen_one
      assign addend = addend_t'(1);
    end

    assign sum  = {1'b0, count_q[i]} + (COUNT_W + 1)'(addend);
    assign full = sum[COUNT_W] || (sum[COUNT_W-1:0] == COUNT_MAX);

    always_comb begin
      count_d = count_q[i];
      reach_d = 1'b0;
      if (clear_i) begin
        count_d = '0;
      end else if (bump_q[i]) begin
        count_d = full ? COUNT_MAX : sum[COUNT_W-1:0];
        reach_d = full && (count_q[i] != COUNT_MAX);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
        reach_q[i] <= 1'b0;
      end else begin
        count_q[i] <= count_d;
        reach_q[i] <= reach_d;
      end
    end
  end

  assign saturated_o = |reach_q;

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // The word is captured in the APB setup phase, and the register unit ORs
  // it into its own read data, so it must be 0 outside the page.
  count_t [PAGE_WORDS-1:0] page;
  logic   [    WORD_W-1:0] word;
  logic                    page_hit;
  count_t                  read_q;

  always_comb begin
    page = '0;
    for (int i = 0; i < CNT_CAUSE; i++) begin
      page[i] = count_q[i];
    end
    for (int c = 1; c <= CAUSES; c++) begin
      page[WORD_CAUSE+c] = count_q[CNT_CAUSE+c-1];
    end
    for (int t = 0; t < T_BINS; t++) begin
      page[WORD_HIST+t] = count_q[CNT_HIST+t];
    end
  end

  assign word     = read_addr_i[2+:WORD_W];
  assign page_hit = read_addr_i[11:9] == STATS_PAGE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (read_i) begin
      read_q <= page_hit ? page[word] : '0;
    end
  end

  assign read_data_o = read_q;

  // ---------------------------------------------------------------------------
  // Unused
  // ---------------------------------------------------------------------------
  logic unused_event;
  assign unused_event = ^{read_addr_i[1:0], event_i.seq, event_i.profile, event_i.header,
                          event_i.hdr_fixed, event_i.reserved1, event_i.reserved2,
                          event_i.reserved3};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(EventValidKnown_A, {event_valid_i, enc_frame_i, enc_len_err_i, clear_i})
  `TK_ASSERT_KNOWN(SaturatedKnown_A, saturated_o)
  `TK_ASSERT(EventKnown_A, event_valid_i |-> !$isunknown(event_i))
  `TK_ASSERT(EventOutcome_A, event_valid_i |-> event_i.outcome <= OUT_HEADER)
  `TK_ASSERT(EventCause_A,
             event_valid_i |-> (((event_i.outcome == OUT_FAILED) || (event_i.outcome == OUT_HEADER))
                               == (event_i.cause != CAUSE_NONE)))
  `TK_ASSERT(EventCauseRange_A,
             event_valid_i && (event_i.outcome != OUT_HEADER) |-> event_i.cause <= CAUSE_CONSISTENCY)
  `TK_ASSERT(EventTrial_A, event_valid_i && (event_i.trial != '0) |->
                          (event_i.outcome == OUT_CORRECTED) || (event_i.outcome == OUT_FAILED))
  `TK_ASSERT(
      EventCorrectedT_A,
      event_valid_i && (event_i.outcome == OUT_CORRECTED) |-> event_i.t <= LEN_W'(MAX_PARITY))
  `TK_ASSERT(ClearEmpties_A, clear_i |=> (count_q == '0) && (reach_q == '0))
  `TK_ASSERT(OneFrameCount_A, $onehot0({bump_q[CNT_HEADER], bump_q[CNT_PROFILE:CNT_CLEAN]}))
  `TK_ASSERT(OneCauseCount_A, $onehot0(bump_q[CNT_HIST-1:CNT_CAUSE]))
  `TK_ASSERT(OneHistCount_A, $onehot0(bump_q[CNT_HIST+T_BINS-1:CNT_HIST]))
  `TK_ASSERT(CauseWhenFailed_A, |bump_q[CNT_HIST-1:CNT_CAUSE] |-> bump_q[CNT_FAILED])
  `TK_ASSERT(HistWhenCorrected_A, |bump_q[CNT_HIST+T_BINS-1:CNT_HIST] |-> bump_q[CNT_CORRECTED])
  `TK_ASSERT(TrialWhenCorrected_A, bump_q[CNT_TRIAL] |-> bump_q[CNT_CORRECTED] && bump_q[CNT_TRIALS])

  for (genvar i = 0; i < NUM_COUNTS; i++) begin : gen_count_checks
    `TK_ASSERT(NoWrap_A, !clear_i |=> count_q[i] >= $past(count_q[i]))
    `TK_ASSERT(HoldAtMax_A, (count_q[i] == COUNT_MAX) && !clear_i |=> count_q[i] == COUNT_MAX)
    `TK_ASSERT(ReachAtMax_A, reach_q[i] |-> count_q[i] == COUNT_MAX)
  end

endmodule
