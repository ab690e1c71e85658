// =============================================================================
// tk_syndrome.sv : row syndromes of every ingress frame
// =============================================================================
`include "tk_assert.svh"

module tk_syndrome
  import tk_pkg::*;
  import tk_gf_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input logic clk_i,
  input logic rst_ni,

  output logic start_ready_o,
  output logic start_pair_ready_o,

  input logic                     beat_valid_i,
  input logic                     beat_first_i,
  input frame_desc_t              beat_desc_i,
  input logic        [DATA_W-1:0] beat_data_i,
  input logic        [ LANES-1:0] beat_flags_i,
  input lane_t       [ LANES-1:0] beat_lane_i,

  input logic        close_valid_i,
  input frame_desc_t close_desc_i,

  input  logic                list_valid_i,
  output logic                list_ready_o,
  input  logic   [SLOT_W-1:0] list_slot_i,
  input  trial_list_t         list_i,

  output logic                   ctx_wr_valid_o,
  input  logic                   ctx_wr_ready_i,
  output logic      [SLOT_W-1:0] ctx_wr_slot_o,
  output logic      [ ROW_W-1:0] ctx_wr_row_o,
  output ctx_kind_e              ctx_wr_kind_o,
  output syn_word_t              ctx_wr_word_o,

  output logic      desc_valid_o,
  input  logic      desc_ready_i,
  output syn_desc_t desc_o,

  input  logic                    trial_row_valid_i,
  output logic                    trial_row_ready_o,
  input  trial_row_t              trial_row_i,
  output logic                    trial_done_valid_o,
  output logic       [SLOT_W-1:0] trial_done_slot_o
);

  // ---------------------------------------------------------------------------
  // Parameters and tables
  // ---------------------------------------------------------------------------
  localparam int unsigned SETS = 2;
  localparam int unsigned SET_W = 1;
  localparam int unsigned QUEUE_DEPTH = SLOTS;
  localparam int unsigned QUEUE_W = SLOT_W;
  localparam int unsigned SPAN_MAX = LANES;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned DELTA_W = 5;
  localparam int unsigned DELTAS = 1 << DELTA_W;
  localparam int unsigned EXPONENT_W = SYM_W + 1;
  localparam int unsigned INDEX_W = SYM_W + 2;
  localparam int unsigned POWERS = 1 << INDEX_W;

  // Largest column offset + 1 that row r can take inside one beat, over every
  // profile. Offsets are taken from the last valid column of the beat.
  localparam int unsigned ROW_SPAN[MAX_ROWS] = '{16, 8, 6, 4, 4, 4, 4, 2};

  typedef sym_t weight_table_t[MAX_PARITY*SPAN_MAX];
  typedef sym_t step_table_t[DELTAS*MAX_PARITY];
  typedef sym_t power_table_t[POWERS];

  // alpha^(i*j): weight of offset j in syndrome i
  function automatic weight_table_t build_weights();
    weight_table_t table_out;
    sym_t          root;
    sym_t          value;
    root = 8'h01;
    for (int i = 0; i < MAX_PARITY; i++) begin
      value = 8'h01;
      for (int j = 0; j < SPAN_MAX; j++) begin
        table_out[i*SPAN_MAX+j] = value;
        value                   = gf_mul(value, root);
      end
      root = gf_xtime(root);
    end
    return table_out;
  endfunction

  // alpha^(i*delta): Horner step for a reference column moved down by delta
  function automatic step_table_t build_steps();
    step_table_t table_out;
    sym_t        root;
    sym_t        value;
    root = 8'h01;
    for (int i = 0; i < MAX_PARITY; i++) begin
      value = 8'h01;
      for (int d = 0; d < DELTAS; d++) begin
        table_out[d*MAX_PARITY+i] = value;
        value                     = gf_mul(value, root);
      end
      root = gf_xtime(root);
    end
    return table_out;
  endfunction

  // alpha^e for e up to 3 * 255, so the half-folded exponent plus the symbol
  // logarithm needs no end-around carry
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

  localparam weight_table_t WEIGHT = build_weights();
  localparam step_table_t STEP = build_steps();
  localparam power_table_t POWER = build_powers();

  typedef logic [MAX_ROWS-1:0][COL_W-1:0] dims_t;

  typedef struct packed {
    frame_desc_t                    desc;
    logic                           has_rows;
    logic [SET_W-1:0]               set;
    logic [MAX_ROWS-1:0][LEN_W-1:0] parity;
  } queue_entry_t;

  typedef struct packed {
    logic [CNT9_W-1:0]              erasures;
    logic [MAX_ROWS-1:0][LEN_W-1:0] erased;
    logic                           overflow;
    logic                           fast;
  } queue_result_t;

  typedef col_t [MAX_PARITY-1:0] list_t;
  typedef logic [MAX_TRIALS-1:0][LEN_W-1:0] taken_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Frame tracking
  logic                          open_q;
  logic         [     SET_W-1:0] frame_set_q;
  dims_t                         frame_dims_q;
  logic                          frame_erasure_q;
  col_t                          last_ref_q;
  logic         [     SET_W-1:0] next_set_q;
  logic         [      SETS-1:0] set_free_q;
  logic         [      SETS-1:0] set_done_q;
  logic         [     QUEUE_W:0] inflight_q;

  logic                          frame_start;
  logic                          has_beats;
  logic                          close_only;
  logic                          close_keep;
  logic                          close_drop;
  logic         [     SET_W-1:0] beat_set;
  dims_t                         beat_dims;
  logic                          beat_erasure;
  col_t                          ref_col;

  // Stage 1: twiddle exponents and lane placement
  logic                          s1_valid_q;
  logic                          s1_first_q;
  logic         [     SET_W-1:0] s1_set_q;
  logic                          s1_keep_q;
  logic                          s1_drop_q;
  logic         [   DELTA_W-1:0] s1_delta_q;
  sym_t                          s1_log_q         [      LANES];
  logic         [     LANES-1:0] s1_zero_q;
  logic         [EXPONENT_W-1:0] s1_exponent_q    [      LANES];
  logic         [     LANES-1:0] s1_lane_valid_q;
  logic         [     LANES-1:0] s1_flag_q;
  col_t                          s1_ref_q;
  logic [LANES-1:0][ROW_W-1:0]    s1_row_q;
  logic [LANES-1:0][OFFSET_W-1:0] s1_offset_q;

  logic         [EXPONENT_W-1:0] exponent_d       [      LANES];
  logic         [   2*SYM_W-1:0] product_exponent;
  logic         [  OFFSET_W-1:0] offset_d         [      LANES];
  logic         [   DELTA_W-1:0] delta;

  // Stage 2: twiddled symbols sorted by row and offset
  logic                          s2_valid_q;
  logic                          s2_first_q;
  logic         [     SET_W-1:0] s2_set_q;
  logic                          s2_keep_q;
  logic                          s2_drop_q;
  sym_t                          s2_step_q        [ MAX_PARITY];
  sym_t                          s2_slot_q        [   MAX_ROWS] [SPAN_MAX];

  logic         [   INDEX_W-1:0] power_index      [      LANES];
  sym_t                          product_d        [      LANES];
  sym_t                          slot_d           [   MAX_ROWS] [SPAN_MAX];

  // Stage 3: accumulators, one set per frame in flight
  syn_word_t                     acc_q            [       SETS] [MAX_ROWS];
  syn_word_t                     partial_d        [   MAX_ROWS];
  syn_word_t                     acc_d            [   MAX_ROWS];

  // Completed frames, in arrival order
  queue_entry_t                  queue_q          [QUEUE_DEPTH];
  queue_result_t                 result_q         [QUEUE_DEPTH];
  logic         [QUEUE_DEPTH-1:0] written_q;
  logic         [QUEUE_DEPTH-1:0] pending_q;
  logic         [QUEUE_DEPTH-1:0] listed_q;
  logic         [   QUEUE_W-1:0] queue_head_q;
  logic         [   QUEUE_W-1:0] queue_tail_q;
  logic         [     QUEUE_W:0] queue_count_q;

  queue_entry_t                  close_entry;
  queue_entry_t                  head;
  logic                          head_valid;
  logic                          desc_fire;

  // Drain: raw syndromes to the store, erasure jobs to the product unit
  logic         [   QUEUE_W-1:0] drain_q;
  queue_entry_t                  drain_entry_q;
  logic         [     QUEUE_W:0] undrained_q;
  logic         [     ROW_W-1:0] drain_row_q;
  logic                          drain_zero_q;
  logic         [    CNT9_W-1:0] drain_sum_q;
  logic                          era_hold_q;

  queue_entry_t                  drain;
  logic         [   QUEUE_W-1:0] drain_next;
  queue_entry_t                  entry_same;
  queue_entry_t                  entry_next;
  logic                          drain_ready;
  logic                          drain_skip;
  logic                          drain_valid;
  logic                          drain_fire;
  logic                          drain_done;
  logic                          last_row;
  logic [MAX_ROWS-1:0][LEN_W-1:0] row_count;
  logic [MAX_ROWS-1:0][LEN_W-1:0] row_erased;
  logic         [  MAX_ROWS-1:0] row_over;
  logic         [    CNT9_W-1:0] erased_sum;
  logic         [     ROW_W-1:0] last_erased_row;
  logic                          write_erased;
  syn_word_t                     write_word;
  list_t                         row_list;
  list_t                         write_list;
  logic                          set_release;

  // Erasure jobs and their writes
  logic                          job_valid;
  logic                          job_ready;
  logic                          era_wr_valid;
  logic                          era_wr_ready;
  logic         [    SLOT_W-1:0] era_wr_slot;
  logic         [     ROW_W-1:0] era_wr_row;
  ctx_kind_e                     era_wr_kind;
  syn_word_t                     era_wr_word;
  logic                          era_done_valid;
  logic         [   QUEUE_W-1:0] era_done_tag;

  // Trial lists
  logic         [   QUEUE_W-1:0] list_q;
  logic         [     QUEUE_W:0] unlisted_q;
  logic                          list_word_q;
  logic                          list_hold_q;
  logic                          list_empty;
  logic                          list_wr_valid;
  logic                          list_wr_fire;
  logic                          list_take;
  syn_word_t                     list_word;
  taken_t                        taken_q          [QUEUE_DEPTH];

  // ---------------------------------------------------------------------------
  // Frame tracking
  // ---------------------------------------------------------------------------
  assign frame_start = beat_valid_i && beat_first_i;
  assign has_beats = open_q || frame_start;
  assign close_only = close_valid_i && !has_beats;
  assign close_keep = close_valid_i && has_beats && (close_desc_i.verdict == ING_OK);
  assign close_drop = close_valid_i && has_beats && (close_desc_i.verdict != ING_OK);
  assign beat_set = frame_start ? next_set_q : frame_set_q;
  // Only the stage 1 registers use the dimensions, and they load on valid
  // beats alone, so the select leaves beat_valid_i out of the timing path.
  assign beat_dims = beat_first_i ? beat_desc_i.prof.dim : frame_dims_q;
  assign beat_erasure = beat_first_i ? beat_desc_i.prof.erasure_en : frame_erasure_q;

  // A new frame needs a queue entry and the next accumulator set. The set may
  // be the one whose last row is being drained in this clock.
  assign start_ready_o = (inflight_q < (QUEUE_W + 1)'(QUEUE_DEPTH))
                         && (set_free_q[next_set_q] || (set_release && (drain.set == next_set_q)));

  // Two starts in a row, for an ingress that has one start still on its way
  logic [SETS-1:0] set_open;

  for (genvar s = 0; s < SETS; s++) begin : g_set_open
    assign set_open[s] = set_free_q[s] || (set_release && (drain.set == SET_W'(s)));
  end

  assign start_pair_ready_o = (inflight_q < (QUEUE_W + 1)'(QUEUE_DEPTH - 1)) && (&set_open);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      frame_set_q     <= '0;
      frame_dims_q    <= '0;
      frame_erasure_q <= 1'b0;
      last_ref_q      <= '0;
      next_set_q      <= '0;
    end else begin
      if (frame_start) begin
        frame_set_q     <= next_set_q;
        frame_dims_q    <= beat_desc_i.prof.dim;
        frame_erasure_q <= beat_desc_i.prof.erasure_en;
        next_set_q      <= next_set_q + 1'b1;
      end
      if (close_valid_i) begin
        open_q <= 1'b0;
      end else if (frame_start) begin
        open_q <= 1'b1;
      end
      if (beat_valid_i) begin
        last_ref_q <= ref_col;
      end
    end
  end

  // Set ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_free_q <= '1;
      set_done_q <= '0;
    end else begin
      if (set_release) begin
        set_free_q[drain.set] <= 1'b1;
        set_done_q[drain.set] <= 1'b0;
      end
      if (s2_drop_q) begin
        set_free_q[s2_set_q] <= 1'b1;
      end
      if (s2_keep_q) begin
        set_done_q[s2_set_q] <= 1'b1;
      end
      if (frame_start) begin
        set_free_q[next_set_q] <= 1'b0;
      end
    end
  end

  // Frames between their start and their descriptor handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + (QUEUE_W + 1)'(frame_start || close_only)
                    - (QUEUE_W + 1)'(desc_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: twiddle exponents and lane placement
  // ---------------------------------------------------------------------------
  // Columns fall along the beat, so the last lane holds the lowest column. A
  // beat with padding is the last of its frame and always ends at column 0.
  assign ref_col = beat_lane_i[LANES-1].valid ? beat_lane_i[LANES-1].col : '0;
  assign delta   = DELTA_W'(last_ref_q - ref_col);

  // Only K_r * c folded once (256 = 1 mod 255) is formed here, and the power
  // table in stage 2 absorbs the rest of the modulo. The row select, the full
  // modulo and the table in series miss the clock, and a stage of its own
  // would exceed the l = 1 latency budget.
  always_comb begin
    product_exponent = '0;
    for (int k = 0; k < LANES; k++) begin
      product_exponent = (2 * SYM_W)'(beat_dims[beat_lane_i[k].row])
                         * (2 * SYM_W)'(beat_lane_i[k].col);
      exponent_d[k] = EXPONENT_W'(product_exponent[2*SYM_W-1:SYM_W])
                      + EXPONENT_W'(product_exponent[SYM_W-1:0]);
      offset_d[k] = OFFSET_W'(beat_lane_i[k].col - ref_col);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_set_q   <= '0;
      s1_keep_q  <= 1'b0;
      s1_drop_q  <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid_i;
      s1_first_q <= frame_start;
      s1_set_q   <= beat_set;
      s1_keep_q  <= close_keep;
      s1_drop_q  <= close_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      s1_delta_q <= delta;
      s1_ref_q   <= ref_col;
      for (int k = 0; k < LANES; k++) begin
        s1_log_q[k]        <= gf_log(beat_data_i[k*SYM_W+:SYM_W]);
        s1_zero_q[k]       <= (beat_data_i[k*SYM_W+:SYM_W] == '0);
        s1_exponent_q[k]   <= exponent_d[k];
        s1_lane_valid_q[k] <= beat_lane_i[k].valid;
        s1_flag_q[k]       <= ERASURE_EN && beat_erasure && beat_lane_i[k].valid
                              && beat_flags_i[k];
        s1_row_q[k]        <= beat_lane_i[k].row;
        s1_offset_q[k]     <= offset_d[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: twiddle multiply and row sort
  // ---------------------------------------------------------------------------
  // The twiddle multiply adds logarithms, because a table after a general
  // multiply misses the clock together with the row sort.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      power_index[k] = INDEX_W'(s1_exponent_q[k]) + INDEX_W'(s1_log_q[k]);
      product_d[k]   = s1_zero_q[k] ? '0 : POWER[power_index[k]];
    end
  end

  // Every valid lane lands in exactly one (row, offset) slot
  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int j = 0; j < SPAN_MAX; j++) begin
        slot_d[r][j] = '0;
        if (j < ROW_SPAN[r]) begin
          for (int k = 0; k < LANES; k++) begin
            if (s1_lane_valid_q[k] && (s1_row_q[k] == ROW_W'(r))
                && (s1_offset_q[k] == OFFSET_W'(j))) begin
              slot_d[r][j] = slot_d[r][j] | product_d[k];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_set_q   <= '0;
      s2_keep_q  <= 1'b0;
      s2_drop_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_set_q   <= s1_set_q;
      s2_keep_q  <= s1_keep_q;
      s2_drop_q  <= s1_drop_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int i = 0; i < MAX_PARITY; i++) begin
        s2_step_q[i] <= STEP[int'(s1_delta_q)*MAX_PARITY+i];
      end
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int j = 0; j < SPAN_MAX; j++) begin
          s2_slot_q[r][j] <= slot_d[r][j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: beat partial sums and Horner step
  // ---------------------------------------------------------------------------
  // Every row moves by the same reference column, so all rows share the step
  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int i = 0; i < MAX_PARITY; i++) begin
        partial_d[r][i] = '0;
        for (int j = 0; j < SPAN_MAX; j++) begin
          if (j < ROW_SPAN[r]) begin
            partial_d[r][i] = partial_d[r][i] ^ gf_mul(s2_slot_q[r][j], WEIGHT[i*SPAN_MAX+j]);
          end
        end
        if (s2_first_q) begin
          acc_d[r][i] = partial_d[r][i];
        end else begin
          acc_d[r][i] = gf_mul(acc_q[s2_set_q][r][i], s2_step_q[i]) ^ partial_d[r][i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      for (int r = 0; r < MAX_ROWS; r++) begin
        acc_q[s2_set_q][r] <= acc_d[r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Erased columns
  // ---------------------------------------------------------------------------
  if (ERASURE_EN) begin : g_capture

    tk_erasure_capture #(
      .SETS    (SETS),
      .OFFSET_W(OFFSET_W)
    ) u_capture (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (s1_valid_q),
      .beat_first_i (s1_first_q),
      .beat_set_i   (s1_set_q),
      .beat_ref_i   (s1_ref_q),
      .beat_flag_i  (s1_flag_q),
      .beat_row_i   (s1_row_q),
      .beat_offset_i(s1_offset_q),
      .read_set_i   (drain.set),
      .read_row_i   (drain_row_q),
      .count_o      (row_count),
      .list_o       (row_list)
    );

  end else begin : g_no_capture

    assign row_count = '0;
    assign row_list  = '0;

    logic unused_flags;
    assign unused_flags = ^{s1_flag_q, s1_ref_q};

  end

  // ---------------------------------------------------------------------------
  // Completed frames
  // ---------------------------------------------------------------------------
  // Every close takes an entry in arrival order. The drain passes each entry
  // once, and its descriptor leaves when the drain and every erasure job of
  // the frame are through.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (close_valid_i) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (desc_fire) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(close_valid_i) - (QUEUE_W + 1)'(desc_fire);
    end
  end

  always_comb begin
    close_entry.desc     = close_desc_i;
    close_entry.has_rows = close_keep;
    close_entry.set      = beat_set;
    for (int r = 0; r < MAX_ROWS; r++) begin
      close_entry.parity[r] = LEN_W'(close_desc_i.prof.length - close_desc_i.prof.dim[r]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid_i) begin
      queue_q[queue_tail_q] <= close_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      pending_q <= '0;
      listed_q  <= '0;
    end else begin
      if (close_valid_i) begin
        written_q[queue_tail_q] <= 1'b0;
        pending_q[queue_tail_q] <= 1'b0;
        listed_q[queue_tail_q]  <= !ERASURE_EN;
      end
      if (list_take) begin
        listed_q[list_q] <= 1'b1;
      end
      if (drain_done) begin
        written_q[drain_q] <= 1'b1;
      end
      if (job_valid && job_ready && (drain_row_q == last_erased_row)) begin
        pending_q[drain_q] <= 1'b1;
      end
      if (era_done_valid) begin
        pending_q[era_done_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_fire && last_row) begin
      result_q[drain_q] <= '{
          erasures: erased_sum,
          erased: row_erased,
          overflow: (row_over != '0),
          fast: drain_zero_q && (write_word == '0) && (row_over == '0)
      };
    end
  end

  assign head       = queue_q[queue_head_q];
  assign head_valid = (queue_count_q != '0);

  // The rest of the ingress descriptor travels in the frame queue
  logic unused_fields;
  assign unused_fields = ^{beat_desc_i, head.set, head.parity};

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  // The entry under the drain is kept in a register of its own, because the
  // queue read in front of the accumulator and list reads misses the clock.
  // A close into an empty drain goes straight to it.
  assign drain_next = drain_q + 1'b1;
  assign entry_same = (close_valid_i && (queue_tail_q == drain_q)) ? close_entry : drain_entry_q;
  assign entry_next = (close_valid_i && (queue_tail_q == drain_next)) ? close_entry
                                                                       : queue_q[drain_next];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_entry_q <= '0;
    end else begin
      drain_entry_q <= drain_done ? entry_next : entry_same;
    end
  end

  assign drain       = drain_entry_q;
  assign drain_ready = (undrained_q != '0);
  assign drain_skip  = drain_ready && !drain.has_rows;
  assign last_row    = ((ROWS_W'(drain_row_q) + 1'b1) == drain.desc.prof.rows);

  // Erasures of every row, capped at the parity count of the row. The sum
  // builds up over the drain, one row per clock.
  always_comb begin
    last_erased_row = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      row_erased[r] = '0;
      row_over[r]   = 1'b0;
      if (ROWS_W'(r) < drain.desc.prof.rows) begin
        row_over[r]   = (row_count[r] > drain.parity[r]);
        row_erased[r] = row_over[r] ? drain.parity[r] : row_count[r];
        if (row_count[r] != '0) begin
          last_erased_row = ROW_W'(r);
        end
      end
    end
  end

  assign write_erased = (row_count[drain_row_q] != '0);
  assign erased_sum   = drain_sum_q + CNT9_W'(row_erased[drain_row_q]);

  // Syndromes past N - K and columns past the count of the row are cleared
  always_comb begin
    for (int i = 0; i < MAX_PARITY; i++) begin
      write_word[i] = (LEN_W'(i) < drain.parity[drain_row_q]) ? acc_q[drain.set][drain_row_q][i]
                                                              : '0;
      write_list[i] = (LEN_W'(i) < row_erased[drain_row_q]) ? row_list[i] : '0;
    end
  end

  // A raw write that lost to an erasure write still waiting on the store
  // must not take the port from it.
  assign drain_valid = drain_ready && drain.has_rows && set_done_q[drain.set]
                       && (!write_erased || job_ready) && !era_hold_q && !list_hold_q;
  assign drain_fire  = drain_valid && ctx_wr_ready_i;
  assign drain_done  = drain_skip || (drain_fire && last_row);
  assign set_release = drain_fire && last_row;
  assign job_valid   = drain_fire && write_erased;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q      <= '0;
      undrained_q  <= '0;
      drain_row_q  <= '0;
      drain_zero_q <= 1'b1;
      drain_sum_q  <= '0;
      era_hold_q   <= 1'b0;
    end else begin
      undrained_q <= undrained_q + (QUEUE_W + 1)'(close_valid_i) - (QUEUE_W + 1)'(drain_done);
      if (drain_done) begin
        drain_q      <= drain_q + 1'b1;
        drain_row_q  <= '0;
        drain_zero_q <= 1'b1;
        drain_sum_q  <= '0;
      end else if (drain_fire) begin
        drain_row_q  <= drain_row_q + 1'b1;
        drain_zero_q <= drain_zero_q && (write_word == '0);
        drain_sum_q  <= erased_sum;
      end
      era_hold_q <= era_wr_valid && !drain_valid && !list_wr_valid && !ctx_wr_ready_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Modified syndromes
  // ---------------------------------------------------------------------------
  if (ERASURE_EN) begin : g_erasure

    tk_erasure #(
      .TAGS(QUEUE_DEPTH)
    ) u_erasure (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_valid_i        (job_valid),
      .job_ready_o        (job_ready),
      .job_slot_i         (drain.desc.slot),
      .job_row_i          (drain_row_q),
      .job_count_i        (row_erased[drain_row_q]),
      .job_parity_i       (drain.parity[drain_row_q]),
      .job_tag_i          (drain_q),
      .job_last_i         (drain_row_q == last_erased_row),
      .job_syndromes_i    (write_word),
      .job_columns_i      (write_list),
      .trial_row_valid_i  (trial_row_valid_i),
      .trial_row_ready_o  (trial_row_ready_o),
      .trial_row_i        (trial_row_i),
      .wr_valid_o         (era_wr_valid),
      .wr_ready_i         (era_wr_ready),
      .wr_slot_o          (era_wr_slot),
      .wr_row_o           (era_wr_row),
      .wr_kind_o          (era_wr_kind),
      .wr_word_o          (era_wr_word),
      .done_valid_o       (era_done_valid),
      .done_tag_o         (era_done_tag),
      .trial_done_valid_o (trial_done_valid_o),
      .trial_done_slot_o  (trial_done_slot_o)
    );

  end else begin : g_no_erasure

    assign job_ready      = 1'b1;
    assign era_wr_valid   = 1'b0;
    assign era_wr_slot    = '0;
    assign era_wr_row     = '0;
    assign era_wr_kind    = CTX_SYN;
    assign era_wr_word    = '0;
    assign era_done_valid = 1'b0;
    assign era_done_tag   = '0;

    // No trial runs without erasures
    assign trial_row_ready_o  = 1'b0;
    assign trial_done_valid_o = 1'b0;
    assign trial_done_slot_o  = '0;

    logic unused_jobs;
    assign unused_jobs = ^{job_valid, write_list, era_wr_ready, trial_row_valid_i, trial_row_i};

    `TK_ASSERT(RawWritesOnly_A, ctx_wr_valid_o |-> (ctx_wr_kind_o == CTX_SYN))

  end

  // ---------------------------------------------------------------------------
  // Trial lists
  // ---------------------------------------------------------------------------
  // Lists come in close order and pair up with the queue entries. A list is
  // written as two CTX_TRIAL words, rows 0 and 1 of its slot, and taken with
  // the second write. An empty list is taken at once without a write.
  if (ERASURE_EN) begin : g_lists

    assign list_empty    = (list_i.taken == '0);
    assign list_wr_valid = list_valid_i && !list_empty && !drain_valid && !era_hold_q;
    assign list_wr_fire  = list_wr_valid && ctx_wr_ready_i;
    assign list_take     = list_valid_i && (list_empty || (list_wr_fire && list_word_q));
    assign list_ready_o  = list_take;
    assign list_word     = list_word_q ? syn_word_t'(list_i[$bits(trial_list_t)-1:$bits(syn_word_t)])
                                       : syn_word_t'(list_i[$bits(syn_word_t)-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_q      <= '0;
        list_word_q <= 1'b0;
        list_hold_q <= 1'b0;
      end else begin
        if (list_take) begin
          list_q      <= list_q + 1'b1;
          list_word_q <= 1'b0;
        end else if (list_wr_fire) begin
          list_word_q <= 1'b1;
        end
        list_hold_q <= list_wr_valid && !ctx_wr_ready_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (list_take) begin
        taken_q[list_q] <= list_i.taken;
      end
    end

  end else begin : g_no_lists

    assign list_empty    = 1'b1;
    assign list_wr_valid = 1'b0;
    assign list_wr_fire  = 1'b0;
    assign list_take     = 1'b0;
    assign list_ready_o  = 1'b1;
    assign list_word     = '0;
    assign list_q        = '0;
    assign list_word_q   = 1'b0;
    assign list_hold_q   = 1'b0;

    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_taken
      assign taken_q[i] = '0;
    end

    logic unused_lists;
    assign unused_lists = ^{list_valid_i, list_slot_i, list_i};

  end

  // Closes whose list has not been taken yet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlisted_q <= '0;
    end else begin
      unlisted_q <= unlisted_q + (QUEUE_W + 1)'(close_valid_i && ERASURE_EN)
                    - (QUEUE_W + 1)'(list_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Context store writes
  // ---------------------------------------------------------------------------
  // Raw syndromes go first, so the accumulator sets free up at the ingress
  // rate. Trial lists come next, ahead of the erasure writes, because their
  // descriptors wait for them.
  assign era_wr_ready   = ctx_wr_ready_i && !drain_valid && !list_wr_valid;
  assign ctx_wr_valid_o = drain_valid || list_wr_valid || era_wr_valid;

  always_comb begin
    if (drain_valid) begin
      ctx_wr_slot_o = drain.desc.slot;
      ctx_wr_row_o  = drain_row_q;
      ctx_wr_kind_o = CTX_SYN;
      ctx_wr_word_o = write_word;
    end else if (list_wr_valid) begin
      ctx_wr_slot_o = list_slot_i;
      ctx_wr_row_o  = ROW_W'(list_word_q);
      ctx_wr_kind_o = CTX_TRIAL;
      ctx_wr_word_o = list_word;
    end else begin
      ctx_wr_slot_o = era_wr_slot;
      ctx_wr_row_o  = era_wr_row;
      ctx_wr_kind_o = era_wr_kind;
      ctx_wr_word_o = era_wr_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  // Only a frame with rows and trials in use waits for its list. The others
  // get an empty list, which can come after their descriptor has left.
  logic head_trials;

  assign head_trials  = ERASURE_EN && head.has_rows && (head.desc.trial.count != '0);
  assign desc_valid_o = head_valid && written_q[queue_head_q] && !pending_q[queue_head_q]
                        && (listed_q[queue_head_q] || !head_trials);
  assign desc_fire    = desc_valid_o && desc_ready_i;

  always_comb begin
    desc_o      = '0;
    desc_o.desc = head.desc;
    if (head_trials) begin
      desc_o.taken = taken_q[queue_head_q];
    end
    if (head.has_rows) begin
      desc_o.fast     = result_q[queue_head_q].fast;
      desc_o.overflow = result_q[queue_head_q].overflow;
      desc_o.erased   = result_q[queue_head_q].erased;
      desc_o.erasures = result_q[queue_head_q].erasures;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef TK_SVA_ON
  logic [SLOT_W-1:0] frame_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_slot_q <= '0;
    end else if (frame_start) begin
      frame_slot_q <= beat_desc_i.slot;
    end
  end

  // Ingress protocol
  `TK_ASSERT(StartWhenReady_A, frame_start |-> start_ready_o)
  `TK_ASSERT(StartWhenClosed_A, frame_start |-> !open_q)
  `TK_ASSERT(BeatInFrame_A, beat_valid_i && !beat_first_i |-> open_q)
  `TK_ASSERT(CloseOnlyRoom_A, close_only |-> inflight_q < (QUEUE_W + 1)'(QUEUE_DEPTH))
  `TK_ASSERT(CloseSlot_A, close_valid_i && open_q |-> close_desc_i.slot == frame_slot_q)
  `TK_ASSERT(FirstSlot_A, close_valid_i && frame_start |-> close_desc_i.slot == beat_desc_i.slot)

  // Internal bookkeeping
  `TK_ASSERT(QueueRoom_A, close_valid_i |-> queue_count_q < (QUEUE_W + 1)'(QUEUE_DEPTH))
  `TK_ASSERT(QueueWithinFlight_A, queue_count_q <= inflight_q)
  `TK_ASSERT(DrainWithinQueue_A, undrained_q <= queue_count_q)
  `TK_ASSERT(DrainEntryCopy_A, drain_ready |-> (drain_entry_q == queue_q[drain_q]))
  `TK_ASSERT(HeadDrainedFirst_A, desc_valid_o |-> undrained_q < queue_count_q)
  `TK_ASSERT(AccOwned_A, s2_valid_q |-> !set_free_q[s2_set_q])
  `TK_ASSERT(DoneOwned_A, s2_keep_q |-> !set_free_q[s2_set_q] && !set_done_q[s2_set_q])
  `TK_ASSERT(ReleaseOwned_A, set_release |-> !set_free_q[drain.set])
  `TK_ASSERT(DrainRowInFrame_A, drain_valid |-> ROWS_W'(drain_row_q) < drain.desc.prof.rows)
  `TK_ASSERT(ParityInRange_A, drain_valid |-> (drain.parity[drain_row_q] != '0)
                                              && (drain.parity[drain_row_q] <= LEN_W'(MAX_PARITY)))
  `TK_ASSERT(ErasedWithinParity_A, drain_valid |-> row_erased[drain_row_q]
                                                   <= drain.parity[drain_row_q])
  `TK_ASSERT(JobWithRoom_A, job_valid |-> job_ready)
  `TK_ASSERT(DonePending_A, era_done_valid |-> pending_q[era_done_tag])

  // Lists, one per close in close order, for the slot of the entry
  `TK_ASSERT(ListAfterClose_A, list_valid_i && ERASURE_EN |-> unlisted_q != '0)
  `TK_ASSERT(ListSlot_A, list_valid_i && ERASURE_EN |-> list_slot_i == queue_q[list_q].desc.slot)
  `TK_ASSERT(ListNotTaken_A, list_valid_i && ERASURE_EN |-> !listed_q[list_q])
  `TK_ASSERT(ListsWithinSlots_A, unlisted_q <= (QUEUE_W + 1)'(QUEUE_DEPTH))
  `TK_ASSERT(EmptyListFrames_A, list_take && !list_wr_fire && ERASURE_EN |-> list_empty)
  `TK_ASSERT(NoListWithoutTrials_A, list_valid_i && ERASURE_EN
                                    && (queue_q[list_q].desc.trial.count == '0) |-> list_empty)

  // Output handshakes
  `TK_ASSERT_HANDSHAKE(CtxWr_A, ctx_wr_valid_o, ctx_wr_ready_i, {ctx_wr_slot_o, ctx_wr_row_o,
                                                                 ctx_wr_kind_o, ctx_wr_word_o})
  `TK_ASSERT_HANDSHAKE(Desc_A, desc_valid_o, desc_ready_i, desc_o)
  `TK_ASSERT_KNOWN(CtxWrValidKnown_A, ctx_wr_valid_o)
  `TK_ASSERT_KNOWN(DescValidKnown_A, desc_valid_o)
  `TK_ASSERT_KNOWN(StartReadyKnown_A, start_ready_o)

  `TK_COVER(BackToBack_C, close_valid_i && beat_valid_i ##1 frame_start)
  `TK_COVER(SetReuse_C, set_release && frame_start)
  `TK_COVER(DrainAheadOfDesc_C, undrained_q + (QUEUE_W + 1)'(2) < queue_count_q)
  `TK_COVER(ErasureWriteWaits_C, era_wr_valid && drain_valid)
  `TK_COVER(Overflow_C, set_release && (row_over != '0))
  `TK_COVER(ListWaitsForRaw_C, list_valid_i && !list_empty && drain_valid)
  `TK_COVER(ListAheadOfErasure_C, list_wr_valid && era_wr_valid)
  `TK_COVER(DescWaitsForList_C, head_valid && written_q[queue_head_q] && !pending_q[queue_head_q]
                                && head_trials && !listed_q[queue_head_q])
  `TK_COVER(DescAheadOfList_C, desc_fire && !head_trials && !listed_q[queue_head_q])
`endif

endmodule
