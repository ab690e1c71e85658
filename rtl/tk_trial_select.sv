// =============================================================================
// tk_trial_select.sv : column ranking and trial lists per frame
// =============================================================================
`include "tk_assert.svh"

module tk_trial_select
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input logic clk_i,
  input logic rst_ni,

  output logic start_ready_o,
  output logic start_pair_ready_o,

  input logic                          beat_valid_i,
  input logic                          beat_first_i,
  input frame_desc_t                   beat_desc_i,
  input logic        [      LANES-1:0] beat_flags_i,
  input lane_t       [      LANES-1:0] beat_lane_i,
  input logic        [LANES*REL_W-1:0] beat_rel_i,
  input trial_cfg_t                    beat_trial_i,

  input logic        close_valid_i,
  input frame_desc_t close_desc_i,

  output logic                list_valid_o,
  input  logic                list_ready_i,
  output logic   [SLOT_W-1:0] list_slot_o,
  output trial_list_t         list_o
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------
  localparam int unsigned SCORE_MAX = ((1 << REL_W) - 1) * MAX_ROWS;
  localparam int unsigned SCORE_BINS = SCORE_MAX + 1;
  localparam logic [SCORE_W-1:0] SCORE_NONE = '1;

  // The scores wait in a ring of pass groups of 32 columns, each group a row
  // of two arrays of 16. A frame reserves its groups at its first beat and
  // gives each back as the pass reads it. The ring holds a largest frame
  // waiting for its pass and the short frames that follow it at full rate
  // until that pass has begun.
  localparam int unsigned PASS_COLS = 2 * LANES;
  localparam int unsigned PASS_CNT_W = $clog2(PASS_COLS + 1);
  localparam int unsigned PASS_SHIFT = $clog2(PASS_COLS);
  localparam int unsigned MAX_GROUPS = (MAX_LENGTH + PASS_COLS - 1) / PASS_COLS;
  localparam int unsigned RING_GROUPS = 3 * MAX_GROUPS;
  localparam int unsigned RING_W = $clog2(RING_GROUPS);
  localparam int unsigned GROUPS_W = $clog2(RING_GROUPS + 1);
  localparam int unsigned GROUP_W = $clog2(MAX_GROUPS);
  localparam int unsigned HALF_W = COL_W - $clog2(LANES);
  localparam int unsigned LANE_W = $clog2(LANES);

  localparam int unsigned QUEUE_DEPTH = SLOTS;
  localparam int unsigned QUEUE_W = SLOT_W;

  typedef logic [SCORE_W-1:0] score_t;
  typedef logic [MAX_TRIALS-1:0][LEN_W-1:0] trial_counts_t;
  typedef logic [PASS_COLS-1:0][PASS_CNT_W-1:0] pass_counts_t;
  typedef logic [MAX_TRIALS-1:0][PASS_COLS-1:0] trial_bits_t;

  // Ranking cut of every trial: columns scored below bound, then the first
  // quota columns at bound in stream order
  typedef struct packed {
    trial_counts_t                     taken;
    trial_counts_t                     quota;
    logic [MAX_TRIALS-1:0][SCORE_W-1:0] bound;
  } cut_t;

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic                skip;
    logic [TRIAL_W-1:0]  count;
    logic [GROUPS_W-1:0] groups;
    logic [RING_W-1:0]   base;
    col_t                length;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] index;
    logic [TRIAL_W-1:0] count;
    trial_counts_t      erase;
  } close_token_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               skip;
    logic [SLOT_W-1:0]  slot;
    logic [TRIAL_W-1:0] widest;
    trial_counts_t      taken;
    trial_counts_t      quota;
    col_t               top_col;
  } token_t;

  typedef struct packed {
    logic [TRIAL_W-1:0] level;
    col_t               col;
  } pick_t;

  // Ring groups of a frame of the given length
  function automatic logic [GROUPS_W-1:0] group_count(input col_t length);
    return GROUPS_W'((9'(length) + 9'(PASS_COLS - 1)) >> PASS_SHIFT);
  endfunction

  // Ring position a number of groups on, at most MAX_GROUPS
  function automatic logic [RING_W-1:0] ring_step(input logic [RING_W-1:0] group,
                                                   input logic [GROUPS_W-1:0] count);
    logic [RING_W:0] sum;
    sum = (RING_W + 1)'(group) + (RING_W + 1)'(count);
    return (sum >= (RING_W + 1)'(RING_GROUPS)) ? RING_W'(sum - (RING_W + 1)'(RING_GROUPS))
                                               : RING_W'(sum);
  endfunction

  // Set bits at and below every position, in log depth
  function automatic pass_counts_t running_count(input logic [PASS_COLS-1:0] bits);
    pass_counts_t count;
    for (int i = 0; i < PASS_COLS; i++) begin
      count[i] = PASS_CNT_W'(bits[i]);
    end
    for (int span = 1; span < PASS_COLS; span = span * 2) begin
      for (int i = PASS_COLS - 1; i >= span; i--) begin
        count[i] = count[i] + count[i-span];
      end
    end
    return count;
  endfunction

  // Set bits of a beat's columns, as an adder tree
  function automatic logic [LANE_W:0] lane_count(input logic [LANES-1:0] bits);
    logic [LANE_W:0] part[LANES];
    for (int i = 0; i < LANES; i++) begin
      part[i] = (LANE_W + 1)'(bits[i]);
    end
    for (int width = LANES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        part[i] = part[2*i] + part[2*i+1];
      end
    end
    return part[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Frame tracking
  logic                             open_q;
  col_t                             frame_length_q;
  logic          [    ROWS_W-1:0] frame_rows_q;
  logic                             frame_erasure_q;
  trial_cfg_t                       frame_trial_q;
  logic          [    RING_W-1:0] frame_base_q;
  logic          [  GROUPS_W-1:0] frame_groups_q;
  logic          [    RING_W-1:0] alloc_q;
  logic          [    RING_W-1:0] free_q;
  logic          [  GROUPS_W-1:0] held_q;
  logic          [     QUEUE_W:0] inflight_q;

  logic                             frame_start;
  logic                             has_beats;
  logic                             close_only;
  logic                             close_keep;
  col_t                             beat_length;
  logic          [    ROWS_W-1:0] beat_rows;
  logic                             beat_erasure;
  logic          [    RING_W-1:0] beat_base;
  logic          [  GROUPS_W-1:0] start_groups;
  trial_cfg_t                       close_trial;
  logic          [  GROUPS_W-1:0] release_groups;

  // Stage 1: rows of every column within the beat
  logic          [     REL_W-1:0] rel              [LANES];
  logic          [     LANES-1:0] lane_flag;
  score_t                           window_sum       [LANES];
  logic          [     LANES-1:0] window_flag;
  logic          [     LANES-1:0] lane_end;
  logic          [     LANES-1:0] lane_straddle;
  col_t                             lane_position    [LANES];

  logic                             s1_valid_q;
  logic                             s1_first_q;
  logic          [    RING_W-1:0] s1_base_q;
  close_token_t                     s1_close_q;
  score_t                           s1_sum_q         [LANES];
  logic          [     LANES-1:0] s1_flag_q;
  logic          [     LANES-1:0] s1_end_q;
  logic          [     LANES-1:0] s1_straddle_q;
  col_t                             s1_position_q    [LANES];

  // Stage 2: finished columns by stream position
  score_t                           carry_sum_q;
  logic                             carry_flag_q;
  score_t                           column_score     [LANES];
  logic          [     LANES-1:0] slot_valid;
  score_t                           slot_score       [LANES];
  logic          [    HALF_W-1:0] slot_half        [LANES];

  logic                             s2_valid_q;
  logic                             s2_first_q;
  logic          [    RING_W-1:0] s2_base_q;
  close_token_t                     s2_close_q;
  logic          [     LANES-1:0] s2_slot_valid_q;
  score_t                           s2_score_q       [LANES];
  logic          [    HALF_W-1:0] s2_half_q        [LANES];

  // Stage 3: score ring and counts of candidates at or below each score
  score_t                           ring_low_q       [RING_GROUPS] [LANES];
  score_t                           ring_high_q      [RING_GROUPS] [LANES];
  logic          [    RING_W-1:0] ring_group       [LANES];
  logic          [     COL_W-1:0] at_most_q        [SCORE_BINS];
  logic          [    LANE_W:0]   at_most_add      [SCORE_BINS];
  close_token_t                     s3_close_q;

  // Thresholds
  logic          [     COL_W-1:0] total;
  trial_counts_t                    limit;
  cut_t                             cut_d;
  logic [MAX_TRIALS-1:0][SCORE_MAX:0]   under;
  logic [MAX_TRIALS-1:0][SCORE_MAX-1:0] cut_edge;
  trial_counts_t                    below;

  // Frame queue, in close order
  entry_t                           queue_q          [QUEUE_DEPTH];
  cut_t                             cut_q            [QUEUE_DEPTH];
  logic          [QUEUE_DEPTH-1:0] cut_ready_q;
  logic          [   QUEUE_W-1:0] queue_head_q;
  logic          [   QUEUE_W-1:0] queue_tail_q;
  logic          [     QUEUE_W:0] queue_count_q;
  entry_t                           close_entry;

  // Pass issue and ring read
  logic          [   GROUP_W-1:0] pass_group_q;
  logic                             advance;
  entry_t                           head;
  cut_t                             head_cut;
  logic                             head_valid;
  logic                             issue;
  logic                             issue_last;
  token_t                           token_d;
  col_t                             group_rest;
  score_t                           group_score      [PASS_COLS];
  trial_bits_t                      lower_d;
  trial_bits_t                      equal_d;
  logic          [   SCORE_W-1:0] last_bound;
  logic          [    RING_W-1:0] ring_read;
  logic          [ PASS_COLS-1:0] last_lower_d;
  logic          [ PASS_COLS-1:0] last_equal_d;

  token_t                           p0_q;
  trial_bits_t                      p0_lower_q;
  trial_bits_t                      p0_equal_q;
  logic          [ PASS_COLS-1:0] p0_last_lower_q;
  logic          [ PASS_COLS-1:0] p0_last_equal_q;

  // Pass stage 1: running counts
  pass_counts_t                     equal_run        [MAX_TRIALS];
  pass_counts_t                     last_lower_run;
  pass_counts_t                     last_equal_run;

  token_t                           p1_q;
  trial_bits_t                      p1_lower_q;
  trial_bits_t                      p1_equal_q;
  pass_counts_t                     p1_equal_before_q [MAX_TRIALS];
  trial_counts_t                    p1_equal_total_q;
  logic          [ PASS_COLS-1:0] p1_last_below_q;
  logic          [ PASS_COLS-1:0] p1_last_at_q;
  pass_counts_t                     p1_last_lower_q;
  pass_counts_t                     p1_last_equal_q;
  logic          [PASS_CNT_W-1:0] p1_last_lower_total_q;
  logic          [PASS_CNT_W-1:0] p1_last_equal_total_q;

  // Pass stage 2: trial levels and list positions
  trial_counts_t                    remain_q;
  logic          [     LEN_W-1:0] fill_q;
  trial_counts_t                    remain_in;
  trial_counts_t                    remain_d;
  logic          [     LEN_W-1:0] last_remain;
  logic          [     LEN_W-1:0] fill_in;
  trial_bits_t                      take;
  logic          [ TRIAL_W-1:0]   level            [PASS_COLS];
  logic          [     LEN_W-1:0] index_d          [PASS_COLS];
  logic          [     LEN_W-1:0] chosen_total;

  token_t                           p2_q;
  logic          [ PASS_COLS-1:0] p2_chosen_q;
  logic          [ TRIAL_W-1:0]   p2_level_q       [PASS_COLS];
  logic          [     LEN_W-1:0] p2_index_q       [PASS_COLS];

  // Pass stage 3: list build and output
  pick_t         [MAX_PARITY-1:0] pick;
  pick_t         [MAX_PARITY-1:0] list_acc_q;
  pick_t         [MAX_PARITY-1:0] list_acc_d;
  logic                             out_valid_q;
  logic          [    SLOT_W-1:0] out_slot_q;
  trial_list_t                      out_list_q;
  logic                             list_fire;

  // ---------------------------------------------------------------------------
  // Frame tracking and ring groups
  // ---------------------------------------------------------------------------
  assign frame_start  = beat_valid_i && beat_first_i;
  assign has_beats    = open_q || frame_start;
  assign close_only   = close_valid_i && !has_beats;
  assign close_keep   = close_valid_i && has_beats && (close_desc_i.verdict == ING_OK);
  assign beat_length  = beat_first_i ? beat_desc_i.prof.length : frame_length_q;
  assign beat_rows    = beat_first_i ? beat_desc_i.prof.rows : frame_rows_q;
  assign beat_erasure = beat_first_i ? beat_desc_i.prof.erasure_en : frame_erasure_q;
  assign beat_base    = beat_first_i ? alloc_q : frame_base_q;
  assign start_groups = group_count(beat_desc_i.prof.length);
  assign close_trial  = frame_start ? beat_trial_i : frame_trial_q;

  // A start needs a queue entry and room for the largest frame. Two starts
  // in a row are asked for only behind a one-beat frame, and both are
  // counted at their largest, so no input reaches these outputs.
  assign start_ready_o      = (inflight_q < (QUEUE_W + 1)'(QUEUE_DEPTH))
                              && (held_q <= GROUPS_W'(RING_GROUPS - MAX_GROUPS));
  assign start_pair_ready_o = (inflight_q < (QUEUE_W + 1)'(QUEUE_DEPTH - 1))
                              && (held_q <= GROUPS_W'(RING_GROUPS - 2 * MAX_GROUPS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      frame_length_q  <= '0;
      frame_rows_q    <= '0;
      frame_erasure_q <= 1'b0;
      frame_trial_q   <= '0;
      frame_base_q    <= '0;
      frame_groups_q  <= '0;
    end else begin
      if (frame_start) begin
        frame_length_q  <= beat_desc_i.prof.length;
        frame_rows_q    <= beat_desc_i.prof.rows;
        frame_erasure_q <= beat_desc_i.prof.erasure_en;
        frame_trial_q   <= beat_trial_i;
        frame_base_q    <= alloc_q;
        frame_groups_q  <= start_groups;
      end
      if (close_valid_i) begin
        open_q <= 1'b0;
      end else if (frame_start) begin
        open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q    <= '0;
      free_q     <= '0;
      held_q     <= '0;
      inflight_q <= '0;
    end else begin
      if (frame_start) begin
        alloc_q <= ring_step(alloc_q, start_groups);
      end
      free_q     <= ring_step(free_q, release_groups);
      held_q     <= held_q + (frame_start ? start_groups : '0) - release_groups;
      inflight_q <= inflight_q + (QUEUE_W + 1)'(frame_start || close_only)
                    - (QUEUE_W + 1)'(list_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: rows of every column within the beat
  // ---------------------------------------------------------------------------
  // The window of a lane runs back over the earlier rows of its column. Rows
  // that fell in the beat before come from the carry in stage 2.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      rel[k]       = beat_rel_i[k*REL_W+:REL_W];
      lane_flag[k] = ERASURE_EN && beat_erasure && beat_lane_i[k].valid && beat_flags_i[k];
    end
    for (int k = 0; k < LANES; k++) begin
      window_sum[k]  = '0;
      window_flag[k] = 1'b0;
      for (int j = 0; j < MAX_ROWS; j++) begin
        if ((j <= k) && (ROW_W'(j) <= beat_lane_i[k].row)) begin
          window_sum[k]  = window_sum[k] + SCORE_W'(rel[k-j]);
          window_flag[k] = window_flag[k] || lane_flag[k-j];
        end
      end
      lane_end[k]      = beat_lane_i[k].valid
                         && ((ROWS_W'(beat_lane_i[k].row) + 1'b1) == beat_rows);
      lane_straddle[k] = (COL_W'(beat_lane_i[k].row) > COL_W'(k));
      lane_position[k] = beat_length - 1'b1 - beat_lane_i[k].col;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_base_q  <= '0;
      s1_close_q <= '0;
    end else begin
      s1_valid_q       <= beat_valid_i;
      s1_first_q       <= frame_start;
      s1_base_q        <= beat_base;
      s1_close_q.valid <= close_keep && (close_trial.count != '0);
      s1_close_q.index <= queue_tail_q;
      s1_close_q.count <= close_trial.count;
      s1_close_q.erase <= close_trial.erase;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      for (int k = 0; k < LANES; k++) begin
        s1_sum_q[k]      <= window_sum[k];
        s1_position_q[k] <= lane_position[k];
      end
      s1_flag_q     <= window_flag;
      s1_end_q      <= lane_end;
      s1_straddle_q <= lane_straddle;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: finished columns by stream position
  // ---------------------------------------------------------------------------
  // The last lane's window is the part of a column that goes on in the next
  // beat. A frame starts on a beat boundary, so a first beat never uses it.
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      carry_sum_q  <= s1_sum_q[LANES-1];
      carry_flag_q <= s1_flag_q[LANES-1];
    end
  end

  // A beat finishes at most 16 columns with consecutive stream positions, so
  // the low four bits of the position name a distinct slot for each.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      column_score[k] = s1_sum_q[k] + (s1_straddle_q[k] ? carry_sum_q : '0);
      if (s1_flag_q[k] || (s1_straddle_q[k] && carry_flag_q)) begin
        column_score[k] = SCORE_NONE;
      end
    end
    for (int j = 0; j < LANES; j++) begin
      slot_valid[j] = 1'b0;
      slot_score[j] = '0;
      slot_half[j]  = '0;
      for (int k = 0; k < LANES; k++) begin
        if (s1_end_q[k] && (s1_position_q[k][LANE_W-1:0] == LANE_W'(j))) begin
          slot_valid[j] = 1'b1;
          slot_score[j] = slot_score[j] | column_score[k];
          slot_half[j]  = slot_half[j] | s1_position_q[k][COL_W-1:LANE_W];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q      <= 1'b0;
      s2_first_q      <= 1'b0;
      s2_base_q       <= '0;
      s2_close_q      <= '0;
      s2_slot_valid_q <= '0;
    end else begin
      s2_valid_q      <= s1_valid_q;
      s2_first_q      <= s1_first_q;
      s2_base_q       <= s1_base_q;
      s2_close_q      <= s1_close_q;
      s2_slot_valid_q <= s1_valid_q ? slot_valid : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int j = 0; j < LANES; j++) begin
        s2_score_q[j] <= slot_score[j];
        s2_half_q[j]  <= slot_half[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: score ring and counts at or below each score
  // ---------------------------------------------------------------------------
  // Sixteen positions make half a group, so the low bit of the half picks
  // the array
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      ring_group[j] = ring_step(s2_base_q, GROUPS_W'(s2_half_q[j] >> 1));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < RING_GROUPS; g++) begin
      for (int j = 0; j < LANES; j++) begin
        if (s2_slot_valid_q[j] && (ring_group[j] == RING_W'(g))) begin
          if (s2_half_q[j][0]) begin
            ring_high_q[g][j] <= s2_score_q[j];
          end else begin
            ring_low_q[g][j] <= s2_score_q[j];
          end
        end
      end
    end
  end

  // The top bin counts every candidate, because flagged columns carry the
  // score SCORE_NONE
  always_comb begin
    for (int s = 0; s < SCORE_BINS; s++) begin
      logic [LANES-1:0] hit;
      for (int j = 0; j < LANES; j++) begin
        hit[j] = s2_slot_valid_q[j] && (s2_score_q[j] <= SCORE_W'(s));
      end
      at_most_add[s] = lane_count(hit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      for (int s = 0; s < SCORE_BINS; s++) begin
        at_most_q[s] <= (s2_first_q ? '0 : at_most_q[s]) + COL_W'(at_most_add[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_close_q <= '0;
    end else begin
      s3_close_q <= s2_close_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------
  // Trial k takes min(e_k, candidates) columns. Its bound is the lowest score
  // whose count at or below reaches that, and its quota is what is left for
  // the columns at the bound.
  assign total = at_most_q[SCORE_MAX];

  always_comb begin
    for (int k = 0; k < MAX_TRIALS; k++) begin
      limit[k] = (TRIAL_W'(k) < s3_close_q.count) ? s3_close_q.erase[k] : '0;
      cut_d.taken[k] = (COL_W'(limit[k]) < total) ? limit[k] : LEN_W'(total);
      for (int s = 0; s <= SCORE_MAX; s++) begin
        under[k][s] = (at_most_q[s] < COL_W'(limit[k])) && (at_most_q[s] < total);
      end
      for (int s = 0; s < SCORE_MAX; s++) begin
        cut_edge[k][s] = under[k][s] && !under[k][s+1];
      end
      cut_d.bound[k] = '0;
      below[k]       = '0;
      for (int s = 0; s < SCORE_MAX; s++) begin
        if (cut_edge[k][s]) begin
          cut_d.bound[k] = cut_d.bound[k] | SCORE_W'(s + 1);
          below[k]       = below[k] | LEN_W'(at_most_q[s]);
        end
      end
      cut_d.quota[k] = cut_d.taken[k] - below[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Frame queue
  // ---------------------------------------------------------------------------
  // Every close takes an entry and leaves one list, in close order, so the
  // lists pair up with the syndrome unit's descriptors. A close with a verdict
  // other than ING_OK, a close without beats and a frame with TRIALS = 0 get
  // an empty list (every level, column and taken count 0). A trial word that
  // failed the trial rules must arrive with TRIALS = 0.
  always_comb begin
    close_entry.slot   = close_desc_i.slot;
    close_entry.skip   = !close_keep || (close_trial.count == '0);
    close_entry.count  = close_trial.count;
    close_entry.groups = !has_beats ? '0 : frame_start ? start_groups : frame_groups_q;
    close_entry.base   = frame_start ? alloc_q : frame_base_q;
    close_entry.length = close_desc_i.prof.length;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      cut_ready_q   <= '0;
    end else begin
      if (close_valid_i) begin
        queue_tail_q              <= queue_tail_q + 1'b1;
        cut_ready_q[queue_tail_q] <= 1'b0;
      end
      if (s3_close_q.valid) begin
        cut_ready_q[s3_close_q.index] <= 1'b1;
      end
      if (issue && issue_last) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(close_valid_i)
                       - (QUEUE_W + 1)'(issue && issue_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid_i) begin
      queue_q[queue_tail_q] <= close_entry;
    end
    if (s3_close_q.valid) begin
      cut_q[s3_close_q.index] <= cut_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass issue and ring read
  // ---------------------------------------------------------------------------
  // The pass takes the head frame one group per clock, or in one clock when
  // its list is empty. The whole pass holds while the output waits.
  assign advance    = !out_valid_q || list_ready_i;
  assign head       = queue_q[queue_head_q];
  assign head_cut   = cut_q[queue_head_q];
  assign head_valid = (queue_count_q != '0) && (head.skip || cut_ready_q[queue_head_q]);
  assign issue      = advance && head_valid;
  assign issue_last = head.skip || ((GROUPS_W'(pass_group_q) + 1'b1) == head.groups);

  always_comb begin
    if (!issue) begin
      release_groups = '0;
    end else if (head.skip) begin
      release_groups = head.groups;
    end else begin
      release_groups = GROUPS_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_group_q <= '0;
    end else if (issue) begin
      pass_group_q <= issue_last ? '0 : pass_group_q + 1'b1;
    end
  end

  always_comb begin
    token_d.valid   = issue;
    token_d.first   = (pass_group_q == '0);
    token_d.last    = issue_last;
    token_d.skip    = head.skip;
    token_d.slot    = head.slot;
    token_d.widest  = (head.count == '0) ? '0 : head.count - 1'b1;
    token_d.taken   = head.skip ? '0 : head_cut.taken;
    token_d.quota   = head_cut.quota;
    token_d.top_col = head.length - 1'b1 - {pass_group_q, PASS_SHIFT'(0)};
  end

  // Trial index 3 and ring positions past the last group are never reached.
  // The selects read index 0 for them, so no read leaves its array.
  assign ring_read = (free_q < RING_W'(RING_GROUPS)) ? free_q : '0;

  always_comb begin
    last_bound = head_cut.bound[0];
    for (int k = 1; k < MAX_TRIALS; k++) begin
      if (token_d.widest == TRIAL_W'(k)) begin
        last_bound = head_cut.bound[k];
      end
    end
  end

  // Positions past the frame's length read as flagged columns. The last
  // trial in use decides which columns enter the list, so its compares are
  // made apart.
  assign group_rest = head.length - {pass_group_q, PASS_SHIFT'(0)};

  always_comb begin
    for (int i = 0; i < PASS_COLS; i++) begin
      group_score[i] = (i < LANES) ? ring_low_q[ring_read][i%LANES]
                                   : ring_high_q[ring_read][i%LANES];
      if (group_rest <= COL_W'(i)) begin
        group_score[i] = SCORE_NONE;
      end
      for (int k = 0; k < MAX_TRIALS; k++) begin
        lower_d[k][i] = (group_score[i] < head_cut.bound[k]);
        equal_d[k][i] = (group_score[i] == head_cut.bound[k]);
      end
      last_lower_d[i] = (group_score[i] < last_bound);
      last_equal_d[i] = (group_score[i] == last_bound);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_q <= '0;
    end else if (advance) begin
      p0_q <= token_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      p0_lower_q      <= lower_d;
      p0_equal_q      <= equal_d;
      p0_last_lower_q <= last_lower_d;
      p0_last_equal_q <= last_equal_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass stage 1: running counts
  // ---------------------------------------------------------------------------
  assign last_lower_run = running_count(p0_last_lower_q);
  assign last_equal_run = running_count(p0_last_equal_q);

  always_comb begin
    for (int k = 0; k < MAX_TRIALS; k++) begin
      equal_run[k] = running_count(p0_equal_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
    end else if (advance) begin
      p1_q <= p0_q;
    end
  end

  // Counts before each column, and over the group
  always_ff @(posedge clk_i) begin
    if (advance && p0_q.valid) begin
      p1_lower_q            <= p0_lower_q;
      p1_equal_q            <= p0_equal_q;
      p1_last_below_q       <= p0_last_lower_q;
      p1_last_at_q          <= p0_last_equal_q;
      p1_last_lower_total_q <= last_lower_run[PASS_COLS-1];
      p1_last_equal_total_q <= last_equal_run[PASS_COLS-1];
      for (int i = 0; i < PASS_COLS; i++) begin
        p1_last_lower_q[i] <= last_lower_run[i] - PASS_CNT_W'(p0_last_lower_q[i]);
        p1_last_equal_q[i] <= last_equal_run[i] - PASS_CNT_W'(p0_last_equal_q[i]);
      end
      for (int k = 0; k < MAX_TRIALS; k++) begin
        p1_equal_total_q[k] <= LEN_W'(equal_run[k][PASS_COLS-1]);
        for (int i = 0; i < PASS_COLS; i++) begin
          p1_equal_before_q[k][i] <= equal_run[k][i] - PASS_CNT_W'(p0_equal_q[k][i]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass stage 2: trial levels and list positions
  // ---------------------------------------------------------------------------
  // A column at the bound is in trial k while fewer than the remaining quota
  // of such columns came before it in the frame
  always_comb begin
    for (int k = 0; k < MAX_TRIALS; k++) begin
      remain_in[k] = p1_q.first ? p1_q.quota[k] : remain_q[k];
      for (int i = 0; i < PASS_COLS; i++) begin
        take[k][i] = p1_lower_q[k][i]
                     || (p1_equal_q[k][i] && (LEN_W'(p1_equal_before_q[k][i]) < remain_in[k]));
      end
      remain_d[k] = (remain_in[k] > p1_equal_total_q[k]) ? remain_in[k] - p1_equal_total_q[k]
                                                         : '0;
    end
  end

  // A chosen column's list index is the fill before the group, the columns of
  // the last trial below the bound ahead of it and the ties ahead of it, at
  // most the quota left.
  always_comb begin
    last_remain = remain_in[0];
    for (int k = 1; k < MAX_TRIALS; k++) begin
      if (p1_q.widest == TRIAL_W'(k)) begin
        last_remain = remain_in[k];
      end
    end
  end
  assign fill_in     = p1_q.first ? '0 : fill_q;

  always_comb begin
    for (int i = 0; i < PASS_COLS; i++) begin
      logic [LEN_W-1:0] ties;
      ties       = LEN_W'(p1_last_equal_q[i]);
      ties       = (ties < last_remain) ? ties : last_remain;
      index_d[i] = fill_in + LEN_W'(p1_last_lower_q[i]) + ties;
      if (take[0][i]) begin
        level[i] = TRIAL_W'(1);
      end else if (take[1][i]) begin
        level[i] = TRIAL_W'(2);
      end else if (take[2][i]) begin
        level[i] = TRIAL_W'(3);
      end else begin
        level[i] = '0;
      end
    end
  end

  always_comb begin
    logic [LEN_W-1:0] ties;
    ties         = LEN_W'(p1_last_equal_total_q);
    ties         = (ties < last_remain) ? ties : last_remain;
    chosen_total = LEN_W'(p1_last_lower_total_q) + ties;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q <= '0;
      fill_q   <= '0;
    end else if (advance && p1_q.valid) begin
      remain_q <= remain_d;
      fill_q   <= p1_q.skip ? '0 : fill_in + chosen_total;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_q <= '0;
    end else if (advance) begin
      p2_q <= p1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && p1_q.valid) begin
      for (int i = 0; i < PASS_COLS; i++) begin
        p2_chosen_q[i] <= !p1_q.skip
                          && (p1_last_below_q[i]
                              || (p1_last_at_q[i] && (LEN_W'(p1_last_equal_q[i]) < last_remain)));
        p2_level_q[i]  <= level[i];
        p2_index_q[i]  <= index_d[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass stage 3: list build and output
  // ---------------------------------------------------------------------------
  // Every list entry takes the one chosen column whose index names it
  always_comb begin
    for (int e = 0; e < MAX_PARITY; e++) begin
      pick[e] = '0;
      for (int i = 0; i < PASS_COLS; i++) begin
        if (p2_chosen_q[i] && (p2_index_q[i] == LEN_W'(e))) begin
          pick[e].level = pick[e].level | p2_level_q[i];
          pick[e].col   = pick[e].col | (p2_q.top_col - COL_W'(i));
        end
      end
      list_acc_d[e] = (p2_q.first ? '0 : list_acc_q[e]) | pick[e];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && p2_q.valid) begin
      list_acc_q <= list_acc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= p2_q.valid && p2_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && p2_q.valid && p2_q.last) begin
      out_slot_q       <= p2_q.slot;
      out_list_q.taken <= p2_q.taken;
      for (int e = 0; e < MAX_PARITY; e++) begin
        out_list_q.level[e] <= list_acc_d[e].level;
        out_list_q.col[e]   <= list_acc_d[e].col;
      end
    end
  end

  assign list_valid_o = out_valid_q;
  assign list_slot_o  = out_slot_q;
  assign list_o       = out_list_q;
  assign list_fire    = list_valid_o && list_ready_i;

  // The radius caps and the rest of the descriptors serve other units
  logic unused_fields;
  assign unused_fields = ^{beat_desc_i, close_desc_i, close_trial.cap, p2_q.skip, p2_q.widest,
                           p2_q.quota};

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

  // Trial words obey the commit rules
  function automatic logic trial_ok(input logic [TRIAL_W-1:0] count, input trial_counts_t erase);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < MAX_TRIALS; k++) begin
      if (TRIAL_W'(k) < count) begin
        ok = ok && (erase[k] != '0) && (erase[k] <= LEN_W'(MAX_PARITY));
        if (k > 0) begin
          ok = ok && (erase[k] > erase[k-1]);
        end
      end
    end
    return ok;
  endfunction

  // Entries packed from 0, descending columns, trial sets nested with sizes
  // taken[k-1]
  function automatic logic list_ok(input trial_list_t list);
    logic                ok;
    int unsigned         used;
    int unsigned         widest;
    int unsigned         upto;
    ok     = 1'b1;
    used   = 0;
    widest = 0;
    for (int e = 0; e < MAX_PARITY; e++) begin
      if (list.level[e] != '0) begin
        ok   = ok && (used == e);
        used = used + 1;
        if (e > 0) begin
          ok = ok && (list.col[e] < list.col[e-1]);
        end
      end else begin
        ok = ok && (list.col[e] == '0);
      end
    end
    for (int k = 0; k < MAX_TRIALS; k++) begin
      ok = ok && (list.taken[k] <= LEN_W'(MAX_PARITY));
      if (list.taken[k] != '0) begin
        upto = 0;
        for (int e = 0; e < MAX_PARITY; e++) begin
          if ((list.level[e] != '0) && (list.level[e] <= TRIAL_W'(k + 1))) begin
            upto = upto + 1;
          end
        end
        ok     = ok && (upto == int'(list.taken[k])) && (int'(list.taken[k]) >= widest);
        widest = int'(list.taken[k]);
      end
    end
    return ok && (used == widest);
  endfunction

  // Cut points move down the ranking from trial to trial
  function automatic logic cut_ordered(input cut_t cut, input logic [TRIAL_W-1:0] count);
    logic ok;
    ok = 1'b1;
    for (int k = 1; k < MAX_TRIALS; k++) begin
      if (TRIAL_W'(k) < count) begin
        ok = ok && ((cut.bound[k-1] < cut.bound[k])
                    || ((cut.bound[k-1] == cut.bound[k]) && (cut.quota[k-1] <= cut.quota[k])));
        ok = ok && (cut.taken[k-1] <= cut.taken[k]);
      end
    end
    return ok;
  endfunction

  // Ingress protocol
  `TK_ASSERT(StartWhenReady_A, frame_start |-> start_ready_o)
  `TK_ASSERT(StartWhenClosed_A, frame_start |-> !open_q)
  `TK_ASSERT(BeatInFrame_A, beat_valid_i && !beat_first_i |-> open_q)
  `TK_ASSERT(CloseOnlyRoom_A, close_only |-> inflight_q < (QUEUE_W + 1)'(QUEUE_DEPTH))
  `TK_ASSERT(CloseSlot_A, close_valid_i && open_q |-> close_desc_i.slot == frame_slot_q)
  `TK_ASSERT(FirstSlot_A, close_valid_i && frame_start |-> close_desc_i.slot == beat_desc_i.slot)
  `TK_ASSERT(CloseLength_A, close_keep && open_q |-> close_desc_i.prof.length == frame_length_q)
  `TK_ASSERT(TrialWord_A, frame_start |-> trial_ok(beat_trial_i.count, beat_trial_i.erase))

  // Ring and queue bookkeeping
  `TK_ASSERT(RingRoom_A, frame_start |-> held_q + start_groups <= GROUPS_W'(RING_GROUPS))
  `TK_ASSERT(RingRelease_A, release_groups <= held_q)
  `TK_ASSERT(QueueRoom_A, close_valid_i |-> queue_count_q < (QUEUE_W + 1)'(QUEUE_DEPTH))
  `TK_ASSERT(QueueWithinFlight_A, queue_count_q <= inflight_q)
  `TK_ASSERT(CutFree_A, s3_close_q.valid |-> !cut_ready_q[s3_close_q.index])
  `TK_ASSERT(CutOrdered_A, s3_close_q.valid |-> cut_ordered(cut_d, s3_close_q.count))
  `TK_ASSERT(CutWithinTotal_A, s3_close_q.valid |-> cut_d.taken[s3_close_q.count-1'b1]
                                                     <= LEN_W'(MAX_PARITY))
  `TK_ASSERT(PassInFrame_A, issue && !head.skip |-> GROUPS_W'(pass_group_q) < head.groups)
  `TK_ASSERT(PassReadsOwnGroup_A, issue && (head.groups != '0)
                                  |-> free_q == ring_step(head.base, GROUPS_W'(pass_group_q)))
  `TK_ASSERT(FillWithinList_A, advance && p1_q.valid |-> fill_in + chosen_total
                                                         <= LEN_W'(MAX_PARITY))

  // Output
  `TK_ASSERT_HANDSHAKE(List_A, list_valid_o, list_ready_i, {list_slot_o, list_o})
  `TK_ASSERT(ListWellFormed_A, list_valid_o |-> list_ok(list_o))
  `TK_ASSERT_KNOWN(ListValidKnown_A, list_valid_o)
  `TK_ASSERT_KNOWN(StartReadyKnown_A, start_ready_o)
  `TK_ASSERT_KNOWN(StartPairReadyKnown_A, start_pair_ready_o)

  `TK_COVER(BackToBack_C, close_valid_i && beat_valid_i ##1 frame_start)
  `TK_COVER(RingWrap_C, frame_start && (ring_step(alloc_q, start_groups) < alloc_q))
  `TK_COVER(FullList_C, list_fire && (list_o.level[MAX_PARITY-1] != '0))
  `TK_COVER(ListWaits_C, list_valid_o && !list_ready_i)
`endif

endmodule
