// =============================================================================
// tk_hdr_decoder.sv : header correction, checks and applied profile
// =============================================================================
`include "tk_assert.svh"

module tk_hdr_decoder
  import tk_pkg::*;
  import tk_gf_pkg::ANTILOG;
  import tk_gf_pkg::FIELD_POLY;
#(
  parameter bit ERASURE_EN = 1
) (
  input logic clk_i,
  input logic rst_ni,

  output logic start_ready_o,

  input logic                  stage_valid_i,
  input logic                  stage_header_i,
  input logic                  beat_valid_i,
  input logic                  beat_second_i,
  input logic     [DATA_W-1:0] beat_data_i,
  input hdr_cfg_t              cfg_i,
  input trial_cfg_t            trial_i,

  output logic                         result_valid_o,
  output hdr_cause_e                   result_cause_o,
  output profile_t                     result_prof_o,
  output logic       [HDR_FIXED_W-1:0] result_fixed_o,
  output logic                         result_trial_ok_o
);

  // ---------------------------------------------------------------------------
  // Sizes and constant tables
  // ---------------------------------------------------------------------------
  // A locator unit is held from the clock of beat 1 until its result is read
  // 13 clocks later. Beat 1 of the fourth header after it comes at least 14
  // clocks later, because every beat 1 comes before the next beat 0 and the
  // beat-0 clocks are at least 4 apart.
  //
  // The wide loads of a header are selected by registers alone, never by the
  // ingress's frame checks of the staged beat, which decide beat_valid_i late
  // in the clock. Beat 0 is always the staged first beat of a decoded header
  // frame (stage_header_i), and the next beat staged after it is its beat 1,
  // because the ingress stages the beats of a frame in order.
  localparam int unsigned UNITS  = 4;
  localparam int unsigned UNIT_W = 2;
  localparam int unsigned GAP_W  = 2;

  typedef sym_t [HDR_PARITY-1:0] hdr_syn_t;
  typedef sym_t [HDR_PARITY-1:0][LANES-1:0] lane_table_t;

  typedef struct packed {
    sym_t [HDR_INFO-1:0] info;
    hdr_cfg_t            cfg;
    trial_cfg_t          trial;
  } context_t;

  localparam int unsigned LAMBDA_W  = (HDR_T + 1) * SYM_W;
  localparam int unsigned OMEGA_W   = HDR_T * SYM_W;
  localparam int unsigned CONTEXT_W = $bits(context_t);

  // Syndrome i is y(alpha^(8 + i)). Lane k of beat 1 holds the coefficient of
  // x^(15 - k), and beat 0 holds those 16 columns higher.
  function automatic lane_table_t build_lane_weights();
    lane_table_t table_out;
    for (int unsigned i = 0; i < HDR_PARITY; i++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        table_out[i][k] = ANTILOG[((HDR_INFO+i)*(LANES-1-k))%255];
      end
    end
    return table_out;
  endfunction

  function automatic hdr_syn_t build_beat_scale();
    hdr_syn_t table_out;
    for (int unsigned i = 0; i < HDR_PARITY; i++) begin
      table_out[i] = ANTILOG[((HDR_INFO+i)*LANES)%255];
    end
    return table_out;
  endfunction

  localparam lane_table_t LANE_WEIGHT = build_lane_weights();
  localparam hdr_syn_t BEAT_SCALE = build_beat_scale();

  // Partial products and reduction terms are selected by masks, not by if
  // statements. Line coverage instruments an if at every inlined copy in
  // these unrolled loops, which slowed the coverage build by tens of minutes.
  localparam int unsigned WIDE_W = 2 * SYM_W - 1;

  function automatic sym_t multiply(input sym_t a, input sym_t b);
    logic [WIDE_W-1:0] wide;
    wide = '0;
    for (int k = 0; k < SYM_W; k++) begin
      wide = wide ^ ((WIDE_W'(a) << k) & {WIDE_W{b[k]}});
    end
    for (int k = WIDE_W - 1; k >= SYM_W; k--) begin
      wide = wide ^ ((WIDE_W'(FIELD_POLY) << (k - SYM_W)) & {WIDE_W{wide[k]}});
    end
    return wide[SYM_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  logic             first_beat;
  logic             second_beat;
  logic [GAP_W-1:0] gap_q;
  logic             open_q;

  assign first_beat    = beat_valid_i && !beat_second_i;
  assign second_beat   = beat_valid_i && beat_second_i;
  assign start_ready_o = (gap_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q  <= '0;
      open_q <= 1'b0;
    end else begin
      if (first_beat) begin
        gap_q <= GAP_W'(HDR_GAP - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_W'(1);
      end
      if (first_beat) begin
        open_q <= 1'b1;
      end else if (second_beat) begin
        open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Syndromes
  // ---------------------------------------------------------------------------
  // Beat 0 keeps its sums with the weights of beat 1, and beat 1 scales them
  // by alpha^(16 (8 + i)) beside its own sums.
  hdr_syn_t beat_sum;
  hdr_syn_t syndrome;
  hdr_syn_t partial_q;
  context_t context_q;

  always_comb begin
    for (int i = 0; i < HDR_PARITY; i++) begin
      beat_sum[i] = '0;
      for (int k = 0; k < LANES; k++) begin
        beat_sum[i] = beat_sum[i] ^ multiply(beat_data_i[SYM_W*k+:SYM_W], LANE_WEIGHT[i][k]);
      end
      syndrome[i] = beat_sum[i] ^ multiply(partial_q[i], BEAT_SCALE[i]);
    end
  end

  // Loaded at the staged first beat of every decoded header frame, also one
  // that ends on beat 0 and never sends it, and read at the next beat 1 only
  always_ff @(posedge clk_i) begin
    if (stage_header_i) begin
      partial_q <= beat_sum;
      for (int i = 0; i < HDR_INFO; i++) begin
        context_q.info[i] <= beat_data_i[SYM_W*i+:SYM_W];
      end
      context_q.cfg   <= cfg_i;
      context_q.trial <= trial_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Locator units
  // ---------------------------------------------------------------------------
  logic [UNIT_W-1:0] next_unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_unit_q <= '0;
    end else if (second_beat) begin
      next_unit_q <= next_unit_q + UNIT_W'(1);
    end
  end

  // Beat 0 arms the next unit, one-hot, a clock or more ahead of its load.
  // The next staged beat is beat 1 and loads it, so the load select of each
  // unit's state is two registers deep.
  logic [UNITS-1:0] armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else if (first_beat) begin
      armed_q <= UNITS'(1) << next_unit_q;
    end else if (stage_valid_i) begin
      armed_q <= '0;
    end
  end

  logic     [UNITS-1:0]                  unit_load;
  logic     [UNITS-1:0]                  unit_valid;
  sym_t     [UNITS-1:0][        HDR_T:0] unit_lambda;
  sym_t     [UNITS-1:0][      HDR_T-1:0] unit_omega;
  logic     [UNITS-1:0][HDR_FIXED_W-1:0] unit_len;
  logic     [UNITS-1:0]                  unit_long;
  context_t [UNITS-1:0]                  unit_context_q;

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    assign unit_load[u] = armed_q[u] && stage_valid_i;

    tk_hdr_bm u_bm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (unit_load[u]),
      .load_syn_i     (syndrome),
      .result_valid_o (unit_valid[u]),
      .result_lambda_o(unit_lambda[u]),
      .result_omega_o (unit_omega[u]),
      .result_len_o   (unit_len[u]),
      .result_long_o  (unit_long[u])
    );

    always_ff @(posedge clk_i) begin
      if (unit_load[u]) begin
        unit_context_q[u] <= context_q;
      end
    end
  end

  // Results leave the units in load order, at most one per clock
  logic                       locate_valid;
  sym_t     [        HDR_T:0] locate_lambda;
  sym_t     [      HDR_T-1:0] locate_omega;
  logic     [HDR_FIXED_W-1:0] locate_len;
  logic                       locate_long;
  context_t                   locate_context;

  always_comb begin
    locate_valid   = |unit_valid;
    locate_lambda  = '0;
    locate_omega   = '0;
    locate_len     = '0;
    locate_long    = 1'b0;
    locate_context = '0;
    for (int u = 0; u < UNITS; u++) begin
      locate_lambda  = locate_lambda | (unit_lambda[u] & {LAMBDA_W{unit_valid[u]}});
      locate_omega   = locate_omega | (unit_omega[u] & {OMEGA_W{unit_valid[u]}});
      locate_len     = locate_len | (unit_len[u] & {HDR_FIXED_W{unit_valid[u]}});
      locate_long    = locate_long | (unit_long[u] && unit_valid[u]);
      locate_context = locate_context | (unit_context_q[u] & {CONTEXT_W{unit_valid[u]}});
    end
  end

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  logic                       fixed_valid;
  sym_t     [   HDR_INFO-1:0] fixed_info;
  logic                       fixed_ok;
  logic     [HDR_FIXED_W-1:0] fixed_count;
  hdr_cfg_t                   fixed_cfg;
  trial_cfg_t                 fixed_trial;

  tk_hdr_correct u_correct (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .locate_valid_i (locate_valid),
    .locate_lambda_i(locate_lambda),
    .locate_omega_i (locate_omega),
    .locate_len_i   (locate_len),
    .locate_long_i  (locate_long),
    .locate_info_i  (locate_context.info),
    .locate_cfg_i   (locate_context.cfg),
    .locate_trial_i (locate_context.trial),
    .fixed_valid_o  (fixed_valid),
    .fixed_info_o   (fixed_info),
    .fixed_ok_o     (fixed_ok),
    .fixed_count_o  (fixed_count),
    .fixed_cfg_o    (fixed_cfg),
    .fixed_trial_o  (fixed_trial)
  );

  // ---------------------------------------------------------------------------
  // Checks and profile
  // ---------------------------------------------------------------------------
  tk_hdr_profile #(
    .ERASURE_EN(ERASURE_EN)
  ) u_profile (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fixed_valid_i (fixed_valid),
    .fixed_info_i  (fixed_info),
    .fixed_ok_i    (fixed_ok),
    .fixed_count_i (fixed_count),
    .fixed_cfg_i   (fixed_cfg),
    .fixed_trial_i (fixed_trial),
    .result_valid_o(result_valid_o),
    .result_cause_o(result_cause_o),
    .result_prof_o (result_prof_o),
    .result_fixed_o(result_fixed_o),
    .result_trial_ok_o(result_trial_ok_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT(StartWhenReady_A, first_beat |-> start_ready_o)
  `TK_ASSERT(StartReadyHeld_A, start_ready_o && !first_beat |=> start_ready_o)
  `TK_ASSERT(FirstWhenClosed_A, first_beat |-> !open_q)
  `TK_ASSERT(SecondWhenOpen_A, second_beat |-> open_q)
  `TK_ASSERT(OneResult_A, $onehot0(unit_valid))
  `TK_ASSERT(BeatStaged_A, beat_valid_i |-> stage_valid_i)
  `TK_ASSERT(FirstIsHeaderStart_A, first_beat |-> stage_header_i)
  `TK_ASSERT(ArmedWhenOpen_A, armed_q == (open_q ? UNITS'(1) << next_unit_q : '0))
  `TK_ASSERT(LoadIsSecond_A, (|unit_load) == second_beat)
  `TK_ASSERT_KNOWN(StartReadyKnown_A, start_ready_o)
  `TK_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_i)
  `TK_ASSERT(BeatKindKnown_A, beat_valid_i |-> !$isunknown(beat_second_i))
  `TK_COVER(FullRate_C, first_beat ##1 second_beat ##3 first_beat)
  `TK_COVER(SecondBeatsClose_C, second_beat ##1 first_beat ##1 second_beat)
  `TK_COVER(UnitReusedAtOnce_C, unit_valid[0] ##1 unit_load[0])

`ifdef TK_SVA_ON
  // Beat-1 clocks of the last HDR_LATENCY clocks, cleared by reset
  logic [HDR_LATENCY-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[HDR_LATENCY-2:0], second_beat};
    end
  end

  `TK_ASSERT(FixedLatency_A, result_valid_o == sent_q[HDR_LATENCY-1])
`endif

endmodule
