// =============================================================================
// tk_pkg.sv : widths, descriptors and outcome codes
// =============================================================================
package tk_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned SYM_W        = 8;
  localparam int unsigned LANES        = 16;
  localparam int unsigned DATA_W       = LANES * SYM_W;
  localparam int unsigned MAX_ROWS     = 8;
  localparam int unsigned MAX_PARITY   = 32;
  localparam int unsigned TAPS         = MAX_PARITY + 1;
  // Decode slots: a frame holds one from its first beat until the egress
  // takes its verdict. The frame store is a ring of STORE_BEATS beats.
  localparam int unsigned SLOTS        = 16;
  localparam int unsigned NUM_PROFILES = 16;
  localparam int unsigned MIN_LENGTH   = 32;
  localparam int unsigned MAX_LENGTH   = 255;
  localparam int unsigned MAX_BEATS    = 128;
  localparam int unsigned STORE_BEATS  = 1024;
  localparam int unsigned MAX_STEPS    = MAX_ROWS * MAX_PARITY;
  localparam int unsigned STATUS_DEPTH = 16;

  localparam int unsigned ROW_W   = 3;
  localparam int unsigned ROWS_W  = 4;
  localparam int unsigned COL_W   = 8;
  localparam int unsigned LEN_W   = 6;
  localparam int unsigned BEAT_W  = 7;
  localparam int unsigned BEATS_W = 8;
  localparam int unsigned SLOT_W  = 4;
  localparam int unsigned STORE_W = 10;
  localparam int unsigned PROF_W  = 4;
  localparam int unsigned SEQ_W   = 16;
  localparam int unsigned CNT9_W  = 9;

  localparam int unsigned GEN_ADDR_W = 8;
  localparam int unsigned GEN_W      = 128;

  // ---------------------------------------------------------------------------
  // Symbols and polynomials
  // ---------------------------------------------------------------------------
  typedef logic [SYM_W-1:0] sym_t;
  typedef sym_t [MAX_PARITY-1:0] syn_word_t;
  typedef sym_t [TAPS-1:0] poly_t;
  typedef logic [COL_W-1:0] col_t;

  // ---------------------------------------------------------------------------
  // Profiles
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    POLICY_RAW    = 2'd0,
    POLICY_MARKED = 2'd1,
    POLICY_DROP   = 2'd2,
    POLICY_BAD    = 2'd3
  } policy_e;

  typedef struct packed {
    logic [MAX_ROWS-1:0][COL_W-1:0] dim;
    policy_e                        policy;
    logic                           erasure_en;
    logic [LEN_W-1:0]               cap;
    logic [COL_W-1:0]               length;
    logic [ROWS_W-1:0]              rows;
  } profile_t;

  // ---------------------------------------------------------------------------
  // Commit checks
  // ---------------------------------------------------------------------------
  // The profile check gives reasons 1 to 7 and 9. REASON_BUSY is the register
  // unit's own, for a COMMIT write while a commit runs.
  localparam int unsigned REASON_W              = 4;
  localparam int unsigned PROFILE_CHECK_LATENCY = 2;

  typedef enum logic [REASON_W-1:0] {
    REASON_NONE     = 4'd0,
    REASON_ROWS     = 4'd1,
    REASON_LENGTH   = 4'd2,
    REASON_DIM      = 4'd3,
    REASON_PARITY   = 4'd4,
    REASON_RATE     = 4'd5,
    REASON_HEADROOM = 4'd6,
    REASON_POLICY   = 4'd7,
    REASON_BUSY     = 4'd8,
    REASON_TRIAL    = 4'd9
  } reason_e;

  // ---------------------------------------------------------------------------
  // Header frames
  // ---------------------------------------------------------------------------
  // The header is one row of length 32 and dimension 8, corrected up to 12
  // symbol errors. Results leave the header decoder HDR_LATENCY clocks after
  // the second header beat.
  localparam int unsigned HDR_LENGTH  = 32;
  localparam int unsigned HDR_INFO    = 8;
  localparam int unsigned HDR_PARITY  = HDR_LENGTH - HDR_INFO;
  localparam int unsigned HDR_T       = HDR_PARITY / 2;
  localparam int unsigned HDR_BEATS   = HDR_LENGTH / LANES;
  localparam int unsigned HDR_LATENCY = 19;
  localparam int unsigned HDR_GAP     = 4;
  localparam int unsigned HDR_FIXED_W = 4;

  typedef enum logic [3:0] {
    HDR_CAUSE_NONE   = 4'd0,
    HDR_CAUSE_LENGTH = 4'd2,
    HDR_CAUSE_DIM    = 4'd3,
    HDR_CAUSE_POLICY = 4'd7,
    HDR_CAUSE_HEADER = 4'd12,
    HDR_CAUSE_SPARE  = 4'd13
  } hdr_cause_e;

  typedef struct packed {
    policy_e          policy;
    logic             erasure_en;
    logic [LEN_W-1:0] cap;
    logic             enable;
  } hdr_cfg_t;

  // ---------------------------------------------------------------------------
  // Trial erasures
  // ---------------------------------------------------------------------------
  // Trial k (1 to MAX_TRIALS) sits at index k-1. A column's score is the sum
  // of REL over its rows.
  localparam int unsigned REL_W      = 3;
  localparam int unsigned MAX_TRIALS = 3;
  localparam int unsigned TRIAL_W    = 2;
  localparam int unsigned SCORE_W    = 6;

  typedef struct packed {
    logic [MAX_TRIALS-1:0][LEN_W-1:0] cap;
    logic [MAX_TRIALS-1:0][LEN_W-1:0] erase;
    logic [TRIAL_W-1:0]               count;
  } trial_cfg_t;

  // Candidates in stream order (descending column), packed from entry 0.
  // level is the first trial that erases the column, 0 for an unused entry.
  // taken[k-1] counts the columns trial k erases, min(e_k, candidates).
  typedef struct packed {
    logic [MAX_TRIALS-1:0][LEN_W-1:0]   taken;
    logic [MAX_PARITY-1:0][TRIAL_W-1:0] level;
    col_t [MAX_PARITY-1:0]              col;
  } trial_list_t;

  // ---------------------------------------------------------------------------
  // Frame descriptors
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ING_OK      = 3'd0,
    ING_SHORT   = 3'd1,
    ING_LONG    = 3'd2,
    ING_PROFILE = 3'd3,
    ING_HEADER  = 3'd4
  } ingress_e;

  // A header frame carries its header decoder's cause and correction count
  // to the status record. Both are 0 for a committed-profile frame.
  // trial is the frame's trial word, captured with its profile. TRIALS is 0
  // in a build without erasures and for a header frame whose HDR_TRIAL fails
  // the rules of its code.
  typedef struct packed {
    trial_cfg_t             trial;
    hdr_cause_e             hdr_cause;
    logic [HDR_FIXED_W-1:0] hdr_fixed;
    logic                   header;
    profile_t               prof;
    logic [PROF_W-1:0]      profile_id;
    logic [SEQ_W-1:0]       seq;
    ingress_e               verdict;
    logic [STORE_W-1:0]     base;
    logic [SLOT_W-1:0]      slot;
  } frame_desc_t;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    col_t             col;
  } lane_t;

  // Context store regions, one word of 32 symbols per slot and row
  typedef enum logic [1:0] {
    CTX_SYN    = 2'd0,
    CTX_MOD    = 2'd1,
    CTX_ERASED = 2'd2,
    CTX_TRIAL  = 2'd3
  } ctx_kind_e;

  // taken[k-1] is min(e_k, candidates) from the frame's trial list, 0 for a
  // frame without a list.
  typedef struct packed {
    logic [MAX_TRIALS-1:0][LEN_W-1:0] taken;
    logic [CNT9_W-1:0]              erasures;
    logic [MAX_ROWS-1:0][LEN_W-1:0] erased;
    logic                           overflow;
    logic                           fast;
    frame_desc_t                    desc;
  } syn_desc_t;

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MAX_ROWS-1:0][LEN_W-1:0] seq_len;
    logic [ROWS_W-1:0]              rows;
    logic [SLOT_W-1:0]              slot;
  } engine_job_t;

  typedef struct packed {
    poly_t             lambda;
    logic [LEN_W-1:0]  len;
    logic              ambiguous;
    logic              capacity;
    logic [SLOT_W-1:0] slot;
  } engine_result_t;

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OUT_CLEAN     = 3'd0,
    OUT_CORRECTED = 3'd1,
    OUT_FAILED    = 3'd2,
    OUT_SHORT     = 3'd3,
    OUT_LONG      = 3'd4,
    OUT_PROFILE   = 3'd5,
    OUT_HEADER    = 3'd6
  } outcome_e;

  typedef enum logic [3:0] {
    CAUSE_NONE        = 4'd0,
    CAUSE_CAPACITY    = 4'd1,
    CAUSE_RADIUS      = 4'd2,
    CAUSE_EQUATION    = 4'd3,
    CAUSE_DEGREE      = 4'd4,
    CAUSE_BEYOND      = 4'd5,
    CAUSE_ROOTS       = 4'd6,
    CAUSE_ERRATA      = 4'd7,
    CAUSE_ZERO        = 4'd8,
    CAUSE_OVERFLOW    = 4'd9,
    CAUSE_AMBIGUOUS   = 4'd10,
    CAUSE_CONSISTENCY = 4'd11
  } cause_e;

  localparam int unsigned NUM_CAUSES = 11;

  // ---------------------------------------------------------------------------
  // Root search and evaluation
  // ---------------------------------------------------------------------------
  // One engine result of one pass, in completion order. Pass 0 takes the
  // profile's cap and no trial columns; trial k takes c_k and e_k.
  typedef struct packed {
    logic [LEN_W-1:0]   cap;
    logic [LEN_W-1:0]   erase;
    logic [TRIAL_W-1:0] pass;
    logic              decode;
    logic              ambiguous;
    logic              capacity;
    logic [LEN_W-1:0]  len;
    poly_t             lambda;
    syn_desc_t         sd;
  } locate_job_t;

  // Root search outcome of one pass, back to the tracker's outcome table.
  // cols holds the located columns, in descending order, when cause is none.
  typedef struct packed {
    col_t [MAX_PARITY-1:0] cols;
    logic [LEN_W-1:0]      found;
    cause_e                cause;
    logic [TRIAL_W-1:0]    pass;
    logic [SLOT_W-1:0]     slot;
  } search_outcome_t;

  // One row of a trial job, tracker to erasure unit. columns holds the row's
  // flagged columns followed by the trial's columns, count of them in all.
  typedef struct packed {
    col_t [MAX_PARITY-1:0] columns;
    syn_word_t             syndromes;
    logic [LEN_W-1:0]      parity;
    logic [LEN_W-1:0]      count;
    logic                  last;
    logic [ROW_W-1:0]      row;
    logic [SLOT_W-1:0]     slot;
  } trial_row_t;

  // A frame released to the evaluator in arrival order. pass is the frame's
  // last pass, whose trial columns the evaluator reads from CTX_TRIAL.
  typedef struct packed {
    logic [TRIAL_W-1:0]    pass;
    col_t [MAX_PARITY-1:0] cols;
    logic [LEN_W-1:0]      found;
    cause_e                cause;
    logic                  decode;
    logic [LEN_W-1:0]      len;
    poly_t                 lambda;
    syn_desc_t             sd;
  } eval_job_t;

  // One row of a decoded frame, errata locator to value unit
  typedef struct packed {
    col_t [MAX_PARITY-1:0]   erased;
    logic [MAX_PARITY-1:0]   located_erased;
    sym_t [MAX_PARITY/2-1:0] gamma_odd;
    syn_word_t               omega;
    logic [LEN_W:0]          degree;
    logic [LEN_W-1:0]        parity;
    logic [LEN_W-1:0]        count;
    logic                    errata;
    logic [ROW_W-1:0]        row;
    logic                    skip;
    logic                    last;
    logic                    first;
    logic                    frame;
  } errata_row_t;

  typedef struct packed {
    sym_t [MAX_ROWS-1:0] value;
    col_t                col;
  } fix_t;

  // Erasure values of row r in the order of its erased symbols in the stream
  typedef sym_t [MAX_ROWS-1:0][MAX_PARITY-1:0] erasure_values_t;

  typedef struct packed {
    logic [TRIAL_W-1:0]    pass;
    erasure_values_t       erasure_values;
    fix_t [MAX_PARITY-1:0] fixes;
    logic [LEN_W-1:0]      count;
    logic [CNT9_W-1:0]     corrected;
    logic [LEN_W-1:0]      t;
    cause_e                cause;
    outcome_e              outcome;
    syn_desc_t             sd;
  } verdict_t;

  // ---------------------------------------------------------------------------
  // Status record
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   reserved3;
    logic [TRIAL_W-1:0]     trial;
    logic [HDR_FIXED_W-1:0] hdr_fixed;
    logic [CNT9_W-1:0]      corrected;
    logic [2:0]             reserved2;
    logic [CNT9_W-1:0]      erasures;
    logic [1:0]             reserved1;
    logic [LEN_W-1:0]       t;
    cause_e                 cause;
    logic                   header;
    outcome_e               outcome;
    logic [PROF_W-1:0]      profile;
    logic [SEQ_W-1:0]       seq;
  } status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Beats of a frame: ceil(rows * length / 16)
  function automatic logic [BEATS_W-1:0] frame_beats(input logic [ROWS_W-1:0] rows,
                                                     input logic [COL_W-1:0] length);
    logic [11:0] symbols;
    symbols = 12'(rows) * 12'(length);
    return BEATS_W'((symbols + 12'd15) >> 4);
  endfunction

  // Trial rules a to e of a trial word against the rows of a profile, for
  // trials 1 to TRIALS. Rules d and e are c_k <= t_max_k without a divide.
  // A row with K_r above N counts as failing, so the result never depends
  // on the order of the commit checks.
  localparam int unsigned TRIAL_LEFT_W = COL_W + 3;
  localparam int unsigned TRIAL_SUM_W  = COL_W + 4;

  function automatic logic trial_rules_ok(input trial_cfg_t trial, input profile_t prof);
    logic                    ok;
    logic [LEN_W-1:0]        below;
    logic [TRIAL_LEFT_W-1:0] left;
    logic [TRIAL_SUM_W-1:0]  sum;
    logic [TRIAL_SUM_W-1:0]  product;
    logic                    unused_fields;
    unused_fields = ^{prof.policy, prof.erasure_en, prof.cap};
    ok    = 1'b1;
    below = '0;
    for (int k = 0; k < MAX_TRIALS; k++) begin
      if (TRIAL_W'(k) < trial.count) begin
        if ((trial.erase[k] <= below) || (trial.erase[k] > LEN_W'(MAX_PARITY))) begin
          ok = 1'b0;
        end
        sum = '0;
        for (int r = 0; r < MAX_ROWS; r++) begin
          if (ROWS_W'(r) < prof.rows) begin
            left = TRIAL_LEFT_W'(prof.length) - TRIAL_LEFT_W'(prof.dim[r])
                   - TRIAL_LEFT_W'(trial.erase[k]);
            if (left[TRIAL_LEFT_W-1] || (TRIAL_LEFT_W'(trial.cap[k]) > left)) begin
              ok = 1'b0;
            end
            sum = sum + TRIAL_SUM_W'(left[TRIAL_LEFT_W-2:0]);
          end
        end
        product = TRIAL_SUM_W'(trial.cap[k]) * TRIAL_SUM_W'({1'b0, prof.rows} + 5'd1);
        if (product > sum) begin
          ok = 1'b0;
        end
      end
      below = trial.erase[k];
    end
    return ok;
  endfunction

endpackage
