// =============================================================================
// tk_erasure_capture.sv : erased columns of every row, per frame
// =============================================================================
`include "tk_assert.svh"

module tk_erasure_capture
  import tk_pkg::*;
#(
  parameter  int unsigned SETS     = 2,
  parameter  int unsigned OFFSET_W = 4,
  localparam int unsigned SET_W    = (SETS > 1) ? $clog2(SETS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                                beat_valid_i,
  input logic                                beat_first_i,
  input logic [   SET_W-1:0]                 beat_set_i,
  input col_t                                beat_ref_i,
  input logic [   LANES-1:0]                 beat_flag_i,
  input logic [   LANES-1:0][   ROW_W-1:0]   beat_row_i,
  input logic [   LANES-1:0][OFFSET_W-1:0]   beat_offset_i,

  input  logic [SET_W-1:0]                    read_set_i,
  input  logic [ROW_W-1:0]                    read_row_i,
  output logic [MAX_ROWS-1:0][LEN_W-1:0]      count_o,
  output col_t [MAX_PARITY-1:0]               list_o
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int unsigned SPAN_MAX = LANES;
  localparam int unsigned RANK_W = $clog2(SPAN_MAX + 1);

  // A row never counts more than this, so an overflow stays visible
  localparam int unsigned COUNT_LIMIT = MAX_PARITY + 1;

  // Largest column offset + 1 that row r can take inside one beat
  localparam int unsigned ROW_SPAN[MAX_ROWS] = '{16, 8, 6, 4, 4, 4, 4, 2};

  typedef col_t [MAX_PARITY-1:0] list_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                                     sort_valid_q;
  logic                                     sort_first_q;
  logic     [   SET_W-1:0]                  sort_set_q;
  col_t                                     sort_ref_q;
  logic     [MAX_ROWS-1:0][SPAN_MAX-1:0]    sort_flag_q;
  logic     [MAX_ROWS-1:0][SPAN_MAX-1:0]    sort_flag_d;
  logic     [  RANK_W-1:0]                  sort_rank_q  [MAX_ROWS] [SPAN_MAX];
  logic     [  RANK_W-1:0]                  sort_total_q [MAX_ROWS];
  logic     [  RANK_W-1:0]                  rank_d       [MAX_ROWS] [SPAN_MAX];
  logic     [  RANK_W-1:0]                  total_d      [MAX_ROWS];

  logic     [    LEN_W:0]                   count_base;
  logic     [    LEN_W:0]                   count_total;
  logic     [    LEN_W:0]                   position     [MAX_ROWS] [SPAN_MAX];
  logic                                     count_drop;
  logic     [SPAN_MAX-1:0]                  above;
  logic     [MAX_ROWS-1:0][MAX_PARITY-1:0]  entry_write;
  list_t    [MAX_ROWS-1:0]                  entry_d;
  logic     [MAX_ROWS-1:0][   LEN_W-1:0]    count_d;

  logic     [MAX_ROWS-1:0][   LEN_W-1:0]    count_q      [    SETS];
  list_t    [MAX_ROWS-1:0]                  list_q       [    SETS];

  // ---------------------------------------------------------------------------
  // Sort flags by row and offset
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int j = 0; j < SPAN_MAX; j++) begin
        sort_flag_d[r][j] = 1'b0;
        if (j < ROW_SPAN[r]) begin
          for (int k = 0; k < LANES; k++) begin
            if (beat_flag_i[k] && (beat_row_i[k] == ROW_W'(r))
                && (beat_offset_i[k] == OFFSET_W'(j))) begin
              sort_flag_d[r][j] = 1'b1;
            end
          end
        end
      end
    end
  end

  // The stream runs down the columns, so the highest offset of a beat is the
  // first of its erasures. Its rank is the number of flags above it.
  always_comb begin
    above = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int j = 0; j < SPAN_MAX; j++) begin
        for (int b = 0; b < SPAN_MAX; b++) begin
          above[b] = (b > j);
        end
        rank_d[r][j] = RANK_W'($countones(sort_flag_d[r] & above));
      end
      total_d[r] = RANK_W'($countones(sort_flag_d[r]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sort_valid_q <= 1'b0;
      sort_first_q <= 1'b0;
      sort_set_q   <= '0;
    end else begin
      sort_valid_q <= beat_valid_i;
      sort_first_q <= beat_first_i;
      sort_set_q   <= beat_set_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      sort_ref_q   <= beat_ref_i;
      sort_flag_q  <= sort_flag_d;
      sort_rank_q  <= rank_d;
      sort_total_q <= total_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Append in stream order
  // ---------------------------------------------------------------------------
  // An erasure of rank k in the beat takes list position count + k
  always_comb begin
    count_base  = '0;
    count_total = '0;
    count_drop  = 1'b0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      count_base  = sort_first_q ? '0 : (LEN_W + 1)'(count_q[sort_set_q][r]);
      count_total = count_base + (LEN_W + 1)'(sort_total_q[r]);
      for (int j = 0; j < SPAN_MAX; j++) begin
        position[r][j] = count_base + (LEN_W + 1)'(sort_rank_q[r][j]);
      end
      count_d[r] = (count_total > (LEN_W + 1)'(COUNT_LIMIT)) ? LEN_W'(COUNT_LIMIT)
                                                              : LEN_W'(count_total);
      count_drop = count_drop || ((LEN_W + 1)'(count_d[r]) < count_base);
      for (int p = 0; p < MAX_PARITY; p++) begin
        entry_write[r][p] = 1'b0;
        entry_d[r][p]     = '0;
        for (int j = 0; j < SPAN_MAX; j++) begin
          if ((j < ROW_SPAN[r]) && sort_flag_q[r][j] && (position[r][j] == (LEN_W + 1)'(p))) begin
            entry_write[r][p] = 1'b1;
            entry_d[r][p]     = entry_d[r][p] | (sort_ref_q + COL_W'(j));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SETS; s++) begin
        count_q[s] <= '0;
      end
    end else if (sort_valid_q) begin
      count_q[sort_set_q] <= count_d;
    end
  end

  // Positions at or above the capped count are masked by the reader, so the
  // lists are never cleared.
  always_ff @(posedge clk_i) begin
    if (sort_valid_q) begin
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int p = 0; p < MAX_PARITY; p++) begin
          if (entry_write[r][p]) begin
            list_q[sort_set_q][r][p] <= entry_d[r][p];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  assign count_o = count_q[read_set_i];
  assign list_o  = list_q[read_set_i][read_row_i];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Lanes whose offset lies inside the span of their row
  function automatic logic [LANES-1:0] sort_lane_placed(
      input logic [LANES-1:0][ROW_W-1:0] rows, input logic [LANES-1:0][OFFSET_W-1:0] offsets);
    logic [LANES-1:0] placed;
    for (int k = 0; k < LANES; k++) begin
      placed[k] = (32'(offsets[k]) < ROW_SPAN[rows[k]]);
    end
    return placed;
  endfunction

  `TK_ASSERT(FlagRowInSpan_A, beat_valid_i |-> (beat_flag_i & ~sort_lane_placed(beat_row_i,
                                                                                 beat_offset_i)) == '0)
  `TK_ASSERT(CountNeverDrops_A, sort_valid_q |-> !count_drop)
  `TK_ASSERT(SetKnown_A, sort_valid_q |-> !$isunknown(sort_set_q))
  `TK_COVER(FullBeatOneRow_C, sort_valid_q && (sort_flag_q[0] == '1))
  `TK_COVER(Overflow_C, sort_valid_q && (count_d[0] == LEN_W'(COUNT_LIMIT)))

endmodule
