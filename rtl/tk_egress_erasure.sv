// =============================================================================
// tk_egress_erasure.sv : erasure values of the egress beats
// =============================================================================
`include "tk_assert.svh"

module tk_egress_erasure
  import tk_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,

  input  logic                        start_valid_i,
  input  logic                        start_erasure_i,
  input  erasure_values_t             start_values_i,

  input  logic                        header_valid_i,
  input  logic                        beat_valid_i,
  input  logic [LANES-1:0]            beat_flags_i,
  input  logic [LANES-1:0][ROW_W-1:0] lane_row_i,
  input  logic [LANES-1:0]            lane_pad_i,

  input  logic [LANES-1:0][ROW_W-1:0] win_row_i,
  output sym_t [LANES-1:0]            win_value_o
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned SEEN_W = LEN_W;
  localparam int unsigned RANK_W = $clog2(LANES);

  typedef logic [SEEN_W-1:0] seen_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef sym_t [MAX_PARITY-1:0] row_values_t;
  typedef logic [LANES-1:0][LANES-1:0] lane_pairs_t;

  // ---------------------------------------------------------------------------
  // Value windows
  // ---------------------------------------------------------------------------
  // Lane k of row r takes value seen_r + rank_k of its row, where rank_k counts
  // the flagged lanes of the same row below k. Each row's next values are cut
  // out here into a window as deep as the row's lanes in a beat, ceil(16/(r+1)),
  // and the lane picks from it in the window stage.
  function automatic int unsigned window_depth(input int unsigned row);
    return (LANES + row) / (row + 1);
  endfunction

  function automatic int unsigned window_base(input int unsigned row);
    int unsigned base;
    base = 0;
    for (int unsigned r = 0; r < row; r++) begin
      base += window_depth(r);
    end
    return base;
  endfunction

  localparam int unsigned EV_ENTRIES = window_base(MAX_ROWS);

  logic                       erasure_q;
  erasure_values_t            values_q;
  seen_t [MAX_ROWS-1:0]       seen_q;

  logic [LANES-1:0]           lane_erased;
  lane_pairs_t                same_row;
  rank_t [LANES-1:0]          lane_rank;
  seen_t [MAX_ROWS-1:0]       row_erased;
  row_values_t [MAX_ROWS-1:0] row_ahead;
  sym_t [EV_ENTRIES-1:0]      value_window;

  // Flags outside padding lanes, for frames that apply erasure values
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_erased[k] = erasure_q && beat_flags_i[k] && !lane_pad_i[k];
    end
  end

  // Lanes j < k share a row exactly when their registered rows are equal, so
  // the rank counts start from flops and not from the geometry table.
  always_comb begin
    logic [LANES-1:0] row_lanes;
    for (int k = 0; k < LANES; k++) begin
      for (int j = 0; j < LANES; j++) begin
        same_row[k][j] = (j < k) && (lane_row_i[j] == lane_row_i[k]);
      end
      lane_rank[k] = rank_t'($countones(lane_erased & same_row[k]));
    end
    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int k = 0; k < LANES; k++) begin
        row_lanes[k] = lane_erased[k] && (lane_row_i[k] == ROW_W'(r));
      end
      row_erased[r] = seen_t'($countones(row_lanes));
    end
  end

  // Row values from the next unused one on, by a shift of seen_r entries
  always_comb begin
    row_values_t level;
    for (int r = 0; r < MAX_ROWS; r++) begin
      level = values_q[r];
      for (int b = 0; b < SEEN_W; b++) begin
        if (seen_q[r][b]) begin
          for (int i = 0; i < MAX_PARITY; i++) begin
            level[i] = (i + (1 << b) < MAX_PARITY) ? level[i+(1<<b)] : '0;
          end
        end
      end
      row_ahead[r] = level;
    end
    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int j = 0; j < window_depth(r); j++) begin
        value_window[window_base(r)+j] = row_ahead[r][j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erasure_q <= 1'b0;
      seen_q    <= '0;
    end else if (start_valid_i) begin
      erasure_q <= start_erasure_i;
      seen_q    <= '0;
    end else if (beat_valid_i) begin
      for (int r = 0; r < MAX_ROWS; r++) begin
        seen_q[r] <= seen_q[r] + row_erased[r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      values_q <= start_values_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Window stage
  // ---------------------------------------------------------------------------
  // The rank of lane k counts lanes below it, so lane k keeps only the bits
  // of k and lane 0 keeps none. A header beat clears the erased lanes, so it
  // takes no value from the data beat before it.
  logic [LANES-1:0]      win_erased_q;
  sym_t [EV_ENTRIES-1:0] win_values_q;
  rank_t [LANES-1:0]     win_rank;

  always_ff @(posedge clk_i) begin
    if (beat_valid_i || header_valid_i) begin
      win_erased_q <= lane_erased & {LANES{!header_valid_i}};
    end
    if (beat_valid_i) begin
      win_values_q <= value_window;
    end
  end

  assign win_rank[0] = '0;

  for (genvar k = 1; k < LANES; k++) begin : g_rank
    localparam int unsigned LANE_RANK_W = $clog2(k + 1);

    logic [LANE_RANK_W-1:0] win_rank_q;

    always_ff @(posedge clk_i) begin
      if (beat_valid_i) begin
        win_rank_q <= lane_rank[k][LANE_RANK_W-1:0];
      end
    end

    assign win_rank[k] = rank_t'(win_rank_q);

    `TK_ASSERT(RankStored_A, beat_valid_i |=> (win_rank[k] == $past(lane_rank[k])))
  end

  // Value of each flagged lane from its row's window
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      win_value_o[k] = '0;
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int j = 0; j < window_depth(r); j++) begin
          if (win_erased_q[k] && (win_row_i[k] == ROW_W'(r)) && (win_rank[k] == RANK_W'(j))) begin
            win_value_o[k] = win_value_o[k] | win_values_q[window_base(r)+j];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic rank_in_window(input logic [LANES-1:0] erased,
                                          input logic [LANES-1:0][ROW_W-1:0] row,
                                          input rank_t [LANES-1:0] rank);
    logic in_window;
    in_window = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (erased[k] && (int'(rank[k]) >= window_depth(int'(row[k])))) begin
        in_window = 1'b0;
      end
    end
    return in_window;
  endfunction

  // A row of a decoded frame has at most N - K_r <= 32 erasures
  for (genvar r = 0; r < MAX_ROWS; r++) begin : g_row_checks
    `TK_ASSERT(ErasuresSeenRange_A, erasure_q |-> seen_q[r] <= seen_t'(MAX_PARITY))
  end
  `TK_ASSERT(ErasureRankInWindow_A,
             beat_valid_i |-> rank_in_window(lane_erased, lane_row_i, lane_rank))

endmodule
