// =============================================================================
// tk_erasure.sv : modified syndromes of rows with erasures
// =============================================================================
`include "tk_assert.svh"

module tk_erasure
  import tk_pkg::*;
  import tk_gf_pkg::*;
#(
  parameter  int unsigned TAGS  = 8,
  localparam int unsigned TAG_W = $clog2(TAGS)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                            job_valid_i,
  output logic                            job_ready_o,
  input  logic      [SLOT_W-1:0]          job_slot_i,
  input  logic      [ ROW_W-1:0]          job_row_i,
  input  logic      [ LEN_W-1:0]          job_count_i,
  input  logic      [ LEN_W-1:0]          job_parity_i,
  input  logic      [ TAG_W-1:0]          job_tag_i,
  input  logic                            job_last_i,
  input  syn_word_t                       job_syndromes_i,
  input  col_t      [MAX_PARITY-1:0]      job_columns_i,

  input  logic                            trial_row_valid_i,
  output logic                            trial_row_ready_o,
  input  trial_row_t                      trial_row_i,

  output logic                            wr_valid_o,
  input  logic                            wr_ready_i,
  output logic      [SLOT_W-1:0]          wr_slot_o,
  output logic      [ ROW_W-1:0]          wr_row_o,
  output ctx_kind_e                       wr_kind_o,
  output syn_word_t                       wr_word_o,

  output logic                            done_valid_o,
  output logic      [ TAG_W-1:0]          done_tag_o,

  output logic                            trial_done_valid_o,
  output logic      [SLOT_W-1:0]          trial_done_slot_o
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------
  localparam int unsigned JOBS = 8;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned RESERVED = 4;
  localparam int unsigned FACTORS = 4;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned PAIR_W = COL_W + 1;
  localparam int unsigned POWERS = 1 << PAIR_W;

  typedef col_t [MAX_PARITY-1:0] list_t;
  typedef sym_t power_table_t[POWERS];

  // alpha^e for e up to 2 * 255, the sum of two column numbers
  function automatic power_table_t build_powers();
    power_table_t table_out;
    sym_t         value;
    value = 8'h01;
    for (int e = 0; e < POWERS; e++) begin
      table_out[e] = value;
      value        = gf_xtime(value);
    end
    return table_out;
  endfunction

  localparam power_table_t POWER = build_powers();

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
    logic [LEN_W-1:0]  count;
    logic [LEN_W-1:0]  parity;
    logic [TAG_W-1:0]  tag;
    logic              last;
    logic              trial;
  } job_meta_t;

  typedef struct packed {
    logic             first;
    logic             last;
    logic [JOB_W-1:0] job;
  } group_tag_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Job queue
  syn_word_t                             job_syndromes_q[JOBS];
  list_t                                 job_columns_q  [JOBS];
  job_meta_t                             job_meta_q     [JOBS];
  logic       [JOB_W-1:0]                tail_q;
  logic       [JOB_W-1:0]                issue_q;
  logic       [JOB_W-1:0]                free_q;
  logic       [  JOB_W:0]                held_q;
  logic       [  JOB_W:0]                waiting_q;

  logic                                  push;
  logic                                  push_job;
  logic                                  push_trial;
  logic                                  release_job;

  // Issue
  logic       [GROUP_W-1:0]              group_q;
  logic       [  LEN_W-1:0]              issue_count;
  list_t                                 issue_columns;
  logic       [GROUP_W-1:0]              last_group;
  logic                                  issue_fire;
  logic                                  issue_last;

  // Stage 1: columns of one group
  logic                                  s1_valid_q;
  group_tag_t                            s1_tag_q;
  col_t       [FACTORS-1:0]              s1_column_q;
  logic       [FACTORS-1:0]              s1_use_q;
  sym_t       [FACTORS-1:0]              root_d;
  logic       [ PAIR_W-1:0]              pair_exponent  [2];
  sym_t       [        1:0]              pair_product_d;

  // Stage 2: two quadratics
  logic                                  s2_valid_q;
  group_tag_t                            s2_tag_q;
  sym_t       [        1:0]              s2_sum_q;
  sym_t       [        1:0]              s2_product_q;

  // Stage 3: quartic coefficients
  logic                                  s3_valid_q;
  group_tag_t                            s3_tag_q;
  sym_t       [ FACTORS:1]               s3_coef_q;
  sym_t       [ FACTORS:1]               coef_d;

  // Product with the syndromes
  syn_word_t                             product_q;
  syn_word_t                             base;
  syn_word_t                             product_d;

  // Output
  logic                                  out_valid_q;
  logic                                  out_erased_q;
  logic       [JOB_W-1:0]                out_job_q;
  syn_word_t                             out_product_q;
  job_meta_t                             out_meta_q;
  logic       [ MAX_PARITY:0]            out_shift_q;
  logic       [MAX_PARITY-1:0]           out_keep_q;
  job_meta_t                             load_meta;
  logic       [  LEN_W-1:0]              load_length;
  logic                                  out_load;
  syn_word_t                             modified;
  logic                                  wr_fire;
  logic                                  out_finish;

  logic                                  stall;
  logic                                  advance;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  // An entry stays held until its words are written, because the product
  // stage reads the syndromes and the writer reads the columns in place.
  assign job_ready_o = (held_q < (JOB_W + 1)'(JOBS));
  assign push_job    = job_valid_i && job_ready_o;
  assign push        = push_job || push_trial;
  assign release_job = out_finish;

  // A trial row is taken only when it issues in the same clock, with nothing
  // waiting and no job arriving, so a row of the syndrome unit never waits
  // behind one. It also leaves RESERVED entries free for the syndrome unit.
  assign trial_row_ready_o = (held_q < (JOB_W + 1)'(JOBS - RESERVED)) && (waiting_q == '0)
                             && !job_valid_i && advance;
  assign push_trial        = trial_row_valid_i && trial_row_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q    <= '0;
      free_q    <= '0;
      held_q    <= '0;
      waiting_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_job) begin
        free_q <= free_q + 1'b1;
      end
      held_q    <= held_q + (JOB_W + 1)'(push) - (JOB_W + 1)'(release_job);
      waiting_q <= waiting_q + (JOB_W + 1)'(push) - (JOB_W + 1)'(issue_fire && issue_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_trial) begin
      job_syndromes_q[tail_q] <= trial_row_i.syndromes;
      job_columns_q[tail_q]   <= trial_row_i.columns;
      job_meta_q[tail_q]      <= '{
          slot: trial_row_i.slot,
          row: trial_row_i.row,
          count: trial_row_i.count,
          parity: trial_row_i.parity,
          tag: '0,
          last: trial_row_i.last,
          trial: 1'b1
      };
    end else if (push_job) begin
      job_syndromes_q[tail_q] <= job_syndromes_i;
      job_columns_q[tail_q]   <= job_columns_i;
      job_meta_q[tail_q]      <= '{
          slot: job_slot_i,
          row: job_row_i,
          count: job_count_i,
          parity: job_parity_i,
          tag: job_tag_i,
          last: job_last_i,
          trial: 1'b0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: four columns per clock
  // ---------------------------------------------------------------------------
  // A trial row issues its first group straight from the port
  assign issue_count   = push_trial ? trial_row_i.count : job_meta_q[issue_q].count;
  assign issue_columns = push_trial ? trial_row_i.columns : job_columns_q[issue_q];
  assign last_group    = GROUP_W'((issue_count - 1'b1) >> 2);
  assign issue_fire    = (advance && (waiting_q != '0)) || push_trial;
  assign issue_last    = (group_q == last_group);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      group_q <= '0;
    end else if (issue_fire) begin
      if (issue_last) begin
        issue_q <= issue_q + 1'b1;
        group_q <= '0;
      end else begin
        group_q <= group_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: roots alpha^c and their pairs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= issue_fire;
    end
  end

  // Columns past the count of the row become factors of 1, which leave the
  // product unchanged.
  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      s1_tag_q <= '{first: (group_q == '0), last: issue_last, job: issue_q};
      for (int f = 0; f < FACTORS; f++) begin
        s1_column_q[f] <= issue_columns[FACTORS*group_q+f];
        s1_use_q[f]    <= ((LEN_W + 1)'(FACTORS * group_q + f) < (LEN_W + 1)'(issue_count));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FACTORS; f++) begin
      root_d[f] = s1_use_q[f] ? gf_alpha_pow(s1_column_q[f]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // (1 + a x)(1 + b x) = 1 + (a + b) x + ab x^2. The product of two roots is
  // taken from the sum of their columns, to keep a general multiply after
  // the root tables out of this stage.
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      pair_exponent[q]  = PAIR_W'(s1_column_q[2*q]) + PAIR_W'(s1_column_q[2*q+1]);
      pair_product_d[q] = (s1_use_q[2*q] && s1_use_q[2*q+1]) ? POWER[pair_exponent[q]] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) begin
      s2_tag_q        <= s1_tag_q;
      s2_sum_q[0]     <= root_d[0] ^ root_d[1];
      s2_product_q[0] <= pair_product_d[0];
      s2_sum_q[1]     <= root_d[2] ^ root_d[3];
      s2_product_q[1] <= pair_product_d[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: quartic from two quadratics
  // ---------------------------------------------------------------------------
  always_comb begin
    coef_d[1] = s2_sum_q[0] ^ s2_sum_q[1];
    coef_d[2] = s2_product_q[0] ^ s2_product_q[1] ^ gf_mul(s2_sum_q[0], s2_sum_q[1]);
    coef_d[3] = gf_mul(s2_sum_q[0], s2_product_q[1]) ^ gf_mul(s2_sum_q[1], s2_product_q[0]);
    coef_d[4] = gf_mul(s2_product_q[0], s2_product_q[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s2_valid_q) begin
      s3_tag_q  <= s2_tag_q;
      s3_coef_q <= coef_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: multiply the syndrome polynomial by the quartic
  // ---------------------------------------------------------------------------
  // Only the low 32 coefficients are kept. Coefficient j of the product
  // depends on S_0 to S_j alone, so the ones the row keeps are exact.
  assign base = s3_tag_q.first ? job_syndromes_q[s3_tag_q.job] : product_q;

  always_comb begin
    for (int i = 0; i < MAX_PARITY; i++) begin
      product_d[i] = base[i];
      for (int f = 1; f <= FACTORS; f++) begin
        if (i >= f) begin
          product_d[i] = product_d[i] ^ gf_mul(s3_coef_q[f], base[i-f]);
        end
      end
    end
  end

  // A finished row waits here while the writer still holds the one before
  assign stall   = s3_valid_q && s3_tag_q.last && out_valid_q && !out_finish;
  assign advance = !stall;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && !stall) begin
      product_q <= product_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Writer: modified syndromes, then the erased columns
  // ---------------------------------------------------------------------------
  // A trial row writes its modified syndromes alone. Its flagged columns are
  // already in CTX_ERASED, where the evaluator still reads them.
  assign out_load = s3_valid_q && s3_tag_q.last && !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_erased_q <= 1'b0;
      out_job_q    <= '0;
    end else begin
      if (out_load) begin
        out_valid_q  <= 1'b1;
        out_erased_q <= 1'b0;
        out_job_q    <= s3_tag_q.job;
      end else if (out_finish) begin
        out_valid_q <= 1'b0;
      end else if (wr_fire) begin
        out_erased_q <= 1'b1;
      end
    end
  end

  // The shift and the mask of the row are decoded as the writer loads, so
  // the word leaves the writer through one select.
  assign load_meta   = job_meta_q[s3_tag_q.job];
  assign load_length = load_meta.parity - load_meta.count;

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_product_q <= product_d;
      out_meta_q    <= load_meta;
      for (int e = 0; e <= MAX_PARITY; e++) begin
        out_shift_q[e] <= (load_meta.count == LEN_W'(e));
      end
      for (int i = 0; i < MAX_PARITY; i++) begin
        out_keep_q[i] <= (LEN_W'(i) < load_length);
      end
    end
  end

  // T_i is coefficient e + i of the product, for i below N - K - e
  always_comb begin
    for (int i = 0; i < MAX_PARITY; i++) begin
      modified[i] = '0;
      for (int e = 0; e <= MAX_PARITY; e++) begin
        if ((i + e < MAX_PARITY) && out_shift_q[e]) begin
          modified[i] = modified[i] | out_product_q[i+e];
        end
      end
      if (!out_keep_q[i]) begin
        modified[i] = '0;
      end
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_slot_o  = out_meta_q.slot;
  assign wr_row_o   = out_meta_q.row;
  assign wr_kind_o  = out_erased_q ? CTX_ERASED : CTX_MOD;
  assign wr_word_o  = out_erased_q ? syn_word_t'(job_columns_q[out_job_q]) : modified;

  assign wr_fire    = wr_valid_o && wr_ready_i;
  assign out_finish = wr_fire && (out_erased_q || out_meta_q.trial);

  assign done_valid_o = out_finish && out_meta_q.last && !out_meta_q.trial;
  assign done_tag_o   = out_meta_q.tag;

  assign trial_done_valid_o = out_finish && out_meta_q.last && out_meta_q.trial;
  assign trial_done_slot_o  = out_meta_q.slot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT(JobCountInRange_A, job_valid_i |-> (job_count_i != '0) && (job_count_i <= job_parity_i)
                                                && (job_parity_i <= LEN_W'(MAX_PARITY)))
  `TK_ASSERT(JobHeldInRange_A, held_q <= (JOB_W + 1)'(JOBS))
  `TK_ASSERT(JobWaitingHeld_A, waiting_q <= held_q)
  `TK_ASSERT(IssueWhenWaiting_A, (waiting_q != '0) |-> (held_q != '0))
  `TK_ASSERT(TrialCountInRange_A, trial_row_valid_i |-> (trial_row_i.count != '0)
                                  && (trial_row_i.count <= trial_row_i.parity)
                                  && (trial_row_i.parity <= LEN_W'(MAX_PARITY)))
  `TK_ASSERT(OnePush_A, !(push_job && push_trial))
  `TK_ASSERT(TrialLeavesRoom_A, push_trial |-> (held_q + (JOB_W + 1)'(1 + RESERVED)
                                                <= (JOB_W + 1)'(JOBS)))
  `TK_ASSERT(TrialIssuesAtOnce_A, push_trial |-> (waiting_q == '0) && (group_q == '0)
                                                  && (issue_q == tail_q))
  `TK_ASSERT(TrialWaitsOnlyInRow_A, (waiting_q != '0) && job_meta_q[issue_q].trial
                                    |-> (group_q != '0))
  `TK_ASSERT(TrialWritesModOnly_A, wr_valid_o && out_meta_q.trial |-> (wr_kind_o == CTX_MOD))
  `TK_ASSERT(ReleaseInOrder_A, out_finish |-> (out_job_q == free_q))
  `TK_ASSERT(GroupInRange_A, (waiting_q != '0) |-> (group_q <= last_group))
  `TK_ASSERT(WriterHoldsJob_A, out_valid_q |-> (held_q != '0))
  `TK_ASSERT(WriterMeta_A, out_valid_q |-> (out_meta_q == job_meta_q[out_job_q]))
  `TK_ASSERT(WriterShiftOneHot_A, out_valid_q |-> $onehot(out_shift_q))
  `TK_ASSERT_HANDSHAKE(Write_A, wr_valid_o, wr_ready_i, {wr_slot_o, wr_row_o, wr_kind_o, wr_word_o})
  `TK_ASSERT_KNOWN(WriteValidKnown_A, wr_valid_o)
  `TK_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)
  `TK_ASSERT_KNOWN(TrialReadyKnown_A, trial_row_ready_o)
  `TK_ASSERT_KNOWN(TrialDoneKnown_A, trial_done_valid_o)
  `TK_ASSERT_HANDSHAKE(TrialRow_A, trial_row_valid_i, trial_row_ready_o, trial_row_i)

  `TK_COVER(QueueFull_C, !job_ready_o)
  `TK_COVER(WriterStall_C, stall)
  `TK_COVER(FullRow_C, issue_fire && (issue_count == LEN_W'(MAX_PARITY)) && issue_last)
  `TK_COVER(TrialBehindJob_C, trial_row_valid_i && (waiting_q != '0))
  `TK_COVER(TrialAtRoomLimit_C, trial_row_valid_i && (waiting_q == '0)
                                && (held_q == (JOB_W + 1)'(JOBS - RESERVED)))
  `TK_COVER(TrialBesideJob_C, trial_row_valid_i && job_valid_i && (waiting_q == '0))
  `TK_COVER(TrialDone_C, trial_done_valid_o)

endmodule
