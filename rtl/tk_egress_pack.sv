// =============================================================================
// tk_egress_pack.sv : egress fix application and symbol packing
// =============================================================================
`include "tk_assert.svh"

module tk_egress_pack
  import tk_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  logic                           start_valid_i,
  input  logic [ROW_W-1:0]               start_last_row_i,
  input  logic [COL_W-1:0]               start_length_i,
  input  logic [MAX_ROWS-1:0][COL_W-1:0] start_dims_i,
  input  logic [LEN_W-1:0]               start_cap_i,
  input  policy_e                        start_policy_i,
  input  logic                           start_erasure_en_i,
  input  fix_t [MAX_PARITY-1:0]          start_fixes_i,
  input  logic [LEN_W-1:0]               start_count_i,
  input  logic                           start_flags_i,
  input  logic                           start_erasure_i,
  input  erasure_values_t                start_values_i,

  input  logic                           header_valid_i,

  output logic                           beat_ready_o,
  input  logic                           beat_valid_i,
  input  logic                           beat_last_i,
  input  logic [DATA_W-1:0]              beat_data_i,
  input  logic [LANES-1:0]               beat_flags_i,

  output logic                           dec_out_tvalid_o,
  input  logic                           dec_out_tready_i,
  output logic [DATA_W-1:0]              dec_out_tdata_o,
  output logic [LANES+1:0]               dec_out_tuser_o,
  output logic                           dec_out_tlast_o
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned WINDOW      = LANES;
  localparam int unsigned SHIFT_W     = $clog2(WINDOW + 1);
  localparam int unsigned DCOL_W      = 5;
  localparam int unsigned GEO_LANE_W  = 5;
  localparam int unsigned GEO_INDEX_W = 2 * ROW_W + GEO_LANE_W;
  localparam int unsigned GEO_ENTRIES = 1 << GEO_INDEX_W;
  localparam int unsigned LANE_COL_W  = COL_W + 1;
  localparam int unsigned POS_W       = $clog2(LANES);
  localparam int unsigned COUNT_W     = $clog2(LANES + 1);
  localparam int unsigned MERGED      = 2 * LANES;
  localparam int unsigned OUT_DEPTH   = 8;
  localparam int unsigned OUT_PTR_W   = $clog2(OUT_DEPTH);
  localparam int unsigned CREDIT_W    = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TUSER_W     = LANES + 2;
  localparam int unsigned USER_MARK   = LANES;
  localparam int unsigned USER_HEADER = LANES + 1;

  typedef logic [LANE_COL_W-1:0] lane_col_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  typedef struct packed {
    logic valid;
    fix_t fix;
  } fix_entry_t;

  typedef struct packed {
    logic flag;
    sym_t sym;
  } lane_sym_t;

  typedef struct packed {
    logic [DCOL_W-1:0] dcol;
    logic [ROW_W-1:0]  row;
  } lane_geo_t;

  typedef struct packed {
    logic                last;
    logic [TUSER_W-1:0]  user;
    logic [DATA_W-1:0]   data;
  } out_beat_t;

  typedef logic [$bits(lane_geo_t)-1:0] geo_table_t[GEO_ENTRIES];

  // PROF_CFG register layout
  typedef struct packed {
    logic              valid;
    logic [3:0]        reserved2;
    policy_e           policy;
    logic              erasure_en;
    logic [1:0]        reserved1;
    logic [LEN_W-1:0]  cap;
    logic [COL_W-1:0]  length;
    logic [3:0]        reserved0;
    logic [ROWS_W-1:0] rows;
  } prof_cfg_t;

  typedef struct packed {
    logic [DATA_W-$bits(prof_cfg_t)-MAX_ROWS*COL_W-1:0] reserved;
    logic [MAX_ROWS-1:0][COL_W-1:0]                     dims;
    prof_cfg_t                                          cfg;
  } header_beat_t;

  // ---------------------------------------------------------------------------
  // Lane geometry table
  // ---------------------------------------------------------------------------
  // Entry {l-1, r0, k} gives row (r0+k) mod l and column offset (r0+k)/l of
  // lane k in a beat whose lane 0 is row r0. Lane LANES gives the next beat.
  function automatic geo_table_t build_geo_table();
    geo_table_t               table_out;
    lane_geo_t                entry;
    logic [GEO_INDEX_W-1:0]   index;
    for (int rows = 1; rows <= MAX_ROWS; rows++) begin
      for (int row0 = 0; row0 < MAX_ROWS; row0++) begin
        for (int lane = 0; lane < (1 << GEO_LANE_W); lane++) begin
          index            = {ROW_W'(rows - 1), ROW_W'(row0), GEO_LANE_W'(lane)};
          entry.row        = ROW_W'((row0 + lane) % rows);
          entry.dcol       = DCOL_W'((row0 + lane) / rows);
          table_out[index] = entry;
        end
      end
    end
    return table_out;
  endfunction

  localparam geo_table_t GEO_TABLE = build_geo_table();

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  // The row count is kept as l - 1. Lane 0 is never padding, so only lanes 1
  // and up keep a pad flag. MARK is formed from the flags and the policy.
  logic [ROW_W-1:0]               last_row_q;
  logic [MAX_ROWS-1:0][COL_W-1:0] dims_q;
  logic [LEN_W-1:0]               cap_q;
  policy_e                        policy_q;
  logic                           erasure_en_q;
  logic                           flags_q;
  logic                           mark;
  logic [COL_W-1:0]               index0_q;
  logic [COL_W-1:0]               column0_q;
  logic [MAX_PARITY-1:0]          list_valid_q;
  fix_t [MAX_PARITY-1:0]          list_fix_q;
  fix_entry_t [MAX_PARITY-1:0]    list_q;
  logic [LANES-1:0][ROW_W-1:0]    lane_row_q;
  logic [LANES-1:1]               lane_pad_q;
  logic [LANES-1:0]               lane_pad;

  fix_entry_t [MAX_PARITY-1:0]    start_list;
  lane_geo_t                      next_geo;
  logic [LANES-1:0][ROW_W-1:0]    start_lane_row;
  logic [LANES-1:1]               start_lane_pad;
  logic [LANES-1:0][ROW_W-1:0]    next_lane_row;
  logic [LANES-1:1]               next_lane_pad;

  always_comb begin
    for (int i = 0; i < MAX_PARITY; i++) begin
      list_q[i].valid     = list_valid_q[i];
      list_q[i].fix       = list_fix_q[i];
      start_list[i].valid = (LEN_W'(i) < start_count_i);
      start_list[i].fix   = start_fixes_i[i];
    end
  end

  assign mark     = flags_q && (policy_q == POLICY_MARKED);
  assign lane_pad = {lane_pad_q, 1'b0};
  assign next_geo = GEO_TABLE[{last_row_q, lane_row_q[0], GEO_LANE_W'(LANES)}];

  // Row and padding of every lane in the coming beat
  // Lane k of the next beat is lane LANES + k of this one. Column 0 wraps once
  // a frame has run past its end, and lanes after the wrap are not padding, so
  // the lower bound keeps the flags equal to those from the table.
  always_comb begin
    lane_geo_t        start_geo;
    lane_geo_t        ahead_geo;
    logic [COL_W-1:0] start_column0;
    lane_col_t        start_column;
    start_column0 = start_length_i - 1'b1;
    for (int k = 0; k < LANES; k++) begin
      start_geo         = GEO_TABLE[{start_last_row_i, ROW_W'(0), GEO_LANE_W'(k)}];
      start_column      = {1'b0, start_column0} - LANE_COL_W'(start_geo.dcol);
      start_lane_row[k] = start_geo.row;

      ahead_geo        = GEO_TABLE[{last_row_q, lane_row_q[0], GEO_LANE_W'(LANES + k)}];
      next_lane_row[k] = ahead_geo.row;

      if (k > 0) begin
        start_lane_pad[k] = start_column[COL_W];
        next_lane_pad[k]  = (column0_q >= COL_W'(next_geo.dcol))
                            && (column0_q < COL_W'(ahead_geo.dcol));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header beat
  // ---------------------------------------------------------------------------
  // Rows at and past l already carry K = 0 in the frame's profile. The beat
  // goes out before the first data beat, while column 0 still holds N - 1,
  // so N and l are formed from the frame state and only the cap, policy and
  // erasure enable have registers of their own.
  prof_cfg_t    header_cfg;
  header_beat_t header_beat;

  always_comb begin
    header_cfg            = '0;
    header_cfg.valid      = 1'b1;
    header_cfg.policy     = policy_q;
    header_cfg.erasure_en = erasure_en_q;
    header_cfg.cap        = cap_q;
    header_cfg.length     = column0_q + 1'b1;
    header_cfg.rows       = ROWS_W'(last_row_q) + 1'b1;
    header_beat           = '0;
    header_beat.dims      = dims_q;
    header_beat.cfg       = header_cfg;
  end

  // ---------------------------------------------------------------------------
  // Fix window
  // ---------------------------------------------------------------------------
  // Fixes are sorted by descending column, so the ones whose column lies
  // above this beat form a prefix of the list and are shifted out here.
  logic [WINDOW-1:0]           passed;
  logic [SHIFT_W-1:0]          shift_amount;
  fix_entry_t [MAX_PARITY-1:0] shift_level[SHIFT_W+1];
  fix_entry_t [MAX_PARITY-1:0] list_shifted;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      passed[i] = list_q[i].valid && (list_q[i].fix.col > column0_q);
    end
    shift_amount = SHIFT_W'(WINDOW);
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (!passed[i]) begin
        shift_amount = SHIFT_W'(i);
      end
    end
  end

  always_comb begin
    shift_level[0] = list_q;
    for (int b = 0; b < SHIFT_W; b++) begin
      for (int i = 0; i < MAX_PARITY; i++) begin
        if (!shift_amount[b]) begin
          shift_level[b+1][i] = shift_level[b][i];
        end else if (i + (1 << b) < MAX_PARITY) begin
          shift_level[b+1][i] = shift_level[b][i+(1<<b)];
        end else begin
          shift_level[b+1][i] = '0;
        end
      end
    end
  end

  assign list_shifted = shift_level[SHIFT_W];

  // ---------------------------------------------------------------------------
  // Lane geometry
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][ROW_W-1:0] table_row;
  logic [LANES-1:0]            table_pad;
  lane_col_t [LANES-1:0]       lane_index;
  lane_col_t [LANES-1:0]       lane_column;

  always_comb begin
    lane_geo_t geo;
    for (int k = 0; k < LANES; k++) begin
      geo            = GEO_TABLE[{last_row_q, lane_row_q[0], GEO_LANE_W'(k)}];
      table_row[k]   = geo.row;
      lane_index[k]  = {1'b0, index0_q} + LANE_COL_W'(geo.dcol);
      lane_column[k] = {1'b0, column0_q} - LANE_COL_W'(geo.dcol);
      table_pad[k]   = lane_column[k][COL_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state update
  // ---------------------------------------------------------------------------
  // A new frame can start on the clock that takes the last beat of the
  // previous one. That beat still sees the old state, which is replaced here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q   <= '0;
      dims_q       <= '0;
      cap_q        <= '0;
      policy_q     <= POLICY_RAW;
      erasure_en_q <= 1'b0;
      flags_q      <= 1'b0;
      index0_q     <= '0;
      column0_q    <= '0;
      list_valid_q <= '0;
      lane_row_q   <= '0;
      lane_pad_q   <= '1;
    end else if (start_valid_i) begin
      last_row_q   <= start_last_row_i;
      dims_q       <= start_dims_i;
      cap_q        <= start_cap_i;
      policy_q     <= start_policy_i;
      erasure_en_q <= start_erasure_en_i;
      flags_q      <= start_flags_i;
      index0_q     <= '0;
      column0_q    <= start_length_i - 1'b1;
      for (int i = 0; i < MAX_PARITY; i++) begin
        list_valid_q[i] <= start_list[i].valid;
      end
      lane_row_q <= start_lane_row;
      lane_pad_q <= start_lane_pad;
    end else if (beat_valid_i) begin
      index0_q  <= index0_q + COL_W'(next_geo.dcol);
      column0_q <= column0_q - COL_W'(next_geo.dcol);
      for (int i = 0; i < MAX_PARITY; i++) begin
        list_valid_q[i] <= list_shifted[i].valid;
      end
      lane_row_q <= next_lane_row;
      lane_pad_q <= next_lane_pad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      for (int i = 0; i < MAX_PARITY; i++) begin
        list_fix_q[i] <= start_list[i].fix;
      end
    end else if (beat_valid_i) begin
      for (int i = 0; i < MAX_PARITY; i++) begin
        list_fix_q[i] <= list_shifted[i].fix;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window stage
  // ---------------------------------------------------------------------------
  logic                           win_valid_q;
  logic                           win_last_q;
  logic                           win_header_q;
  logic                           win_mark_q;
  logic [DATA_W-1:0]              win_data_q;
  logic [LANES-1:0]               win_flags_q;
  logic [LANES-1:0][COL_W-1:0]    win_dim_q;
  logic [LANES-1:0][ROW_W-1:0]    win_row_q;
  lane_col_t [LANES-1:0]          win_index_q;
  lane_col_t [LANES-1:0]          win_column_q;
  fix_entry_t [WINDOW-1:0]        win_fix_q;

  // Each lane's dimension is selected by its row a stage ahead, because the
  // row select of all lanes fanned out too far ahead of the keep count.
  logic [LANES-1:0][COL_W-1:0] lane_dim;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_dim[k] = dims_q[lane_row_q[k]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      win_last_q  <= 1'b0;
    end else begin
      win_valid_q <= beat_valid_i || header_valid_i;
      win_last_q  <= beat_valid_i && beat_last_i;
    end
  end

  // A header beat takes the frame's mark and no flags, and leaves the lane
  // state of the frame alone. It keeps every lane and meets no fix, because
  // its lanes enter with index 0 against a dimension of 255 and with a column
  // below column 0. Forcing these here keeps the header out of the keep and
  // fix match logic, which is the egress's longest path.
  always_ff @(posedge clk_i) begin
    if (beat_valid_i || header_valid_i) begin
      win_header_q <= header_valid_i;
      win_mark_q   <= mark;
      win_data_q   <= header_valid_i ? DATA_W'(header_beat) : beat_data_i;
      win_flags_q  <= beat_flags_i & {LANES{flags_q && !header_valid_i}};
      win_dim_q    <= header_valid_i ? '1 : lane_dim;
      win_row_q    <= header_valid_i ? '0 : lane_row_q;
      win_index_q  <= header_valid_i ? '0 : lane_index;
      win_column_q <= header_valid_i ? '1 : lane_column;
    end
    if (beat_valid_i) begin
      win_fix_q <= list_shifted[WINDOW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Erasure values
  // ---------------------------------------------------------------------------
  sym_t [LANES-1:0] erasure_value;

  tk_egress_erasure u_erasure (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_valid_i  (start_valid_i),
    .start_erasure_i(start_erasure_i),
    .start_values_i (start_values_i),
    .header_valid_i (header_valid_i),
    .beat_valid_i   (beat_valid_i),
    .beat_flags_i   (beat_flags_i),
    .lane_row_i     (lane_row_q),
    .lane_pad_i     (lane_pad),
    .win_row_i      (win_row_q),
    .win_value_o    (erasure_value)
  );

  // ---------------------------------------------------------------------------
  // Lane matching and keep mask
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][WINDOW-1:0] lane_hit;
  lane_sym_t [LANES-1:0]        fixed_sym;
  logic [LANES-1:0]             keep;
  pos_t [LANES-1:0]             keep_pos;
  count_t                       keep_count;

  function automatic logic hits_unique(input logic [LANES-1:0][WINDOW-1:0] hits);
    logic unique_hits;
    unique_hits = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      unique_hits = unique_hits && $onehot0(hits[k]);
    end
    return unique_hits;
  endfunction

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < WINDOW; i++) begin
        lane_hit[k][i] = win_fix_q[i].valid && !win_column_q[k][COL_W]
                         && (win_fix_q[i].fix.col == win_column_q[k][COL_W-1:0]);
      end
    end
  end

  // A located column carries 0 in the rows where it is erased, so the two
  // corrections never meet on one symbol.
  always_comb begin
    sym_t fix_value;
    for (int k = 0; k < LANES; k++) begin
      fix_value = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (lane_hit[k][i]) begin
          fix_value = fix_value | win_fix_q[i].fix.value[win_row_q[k]];
        end
      end
      fixed_sym[k].sym  = win_data_q[k*SYM_W+:SYM_W] ^ fix_value ^ erasure_value[k];
      fixed_sym[k].flag = win_flags_q[k];
      keep[k]           = win_index_q[k] < {1'b0, win_dim_q[k]};
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      keep_pos[k] = POS_W'($countones(keep & ((LANES'(1) << k) - 1'b1)));
    end
    keep_count = COUNT_W'($countones(keep));
  end

  // ---------------------------------------------------------------------------
  // Fix stage
  // ---------------------------------------------------------------------------
  logic                  fixed_valid_q;
  logic                  fixed_last_q;
  logic                  fixed_header_q;
  logic                  fixed_mark_q;
  lane_sym_t [LANES-1:0] fixed_sym_q;
  logic [LANES-1:0]      fixed_keep_q;
  pos_t [LANES-1:0]      fixed_pos;
  count_t                fixed_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_valid_q <= 1'b0;
      fixed_last_q  <= 1'b0;
    end else begin
      fixed_valid_q <= win_valid_q;
      fixed_last_q  <= win_valid_q && win_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_q) begin
      fixed_header_q <= win_header_q;
      fixed_mark_q   <= win_mark_q;
      fixed_sym_q    <= fixed_sym;
      fixed_keep_q   <= keep;
      fixed_count_q  <= keep_count;
    end
  end

  // The position of lane k counts the kept lanes below it, so lane k stores
  // only the bits of k. Lane 0 is at 0 and lane 1 at the keep bit of lane 0.
  assign fixed_pos[0] = '0;
  assign fixed_pos[1] = pos_t'(fixed_keep_q[0]);

  for (genvar k = 2; k < LANES; k++) begin : g_fixed_pos
    localparam int unsigned LANE_POS_W = $clog2(k + 1);

    logic [LANE_POS_W-1:0] fixed_pos_q;

    always_ff @(posedge clk_i) begin
      if (win_valid_q) begin
        fixed_pos_q <= keep_pos[k][LANE_POS_W-1:0];
      end
    end

    assign fixed_pos[k] = pos_t'(fixed_pos_q);
  end

  // ---------------------------------------------------------------------------
  // Compaction
  // ---------------------------------------------------------------------------
  lane_sym_t [LANES-1:0] compacted;

  always_comb begin
    for (int m = 0; m < LANES; m++) begin
      compacted[m] = '0;
      for (int k = m; k < LANES; k++) begin
        if (fixed_keep_q[k] && (fixed_pos[k] == POS_W'(m))) begin
          compacted[m] = compacted[m] | fixed_sym_q[k];
        end
      end
    end
  end

  // The room left by the compacted beat is LANES less its count. LANES is
  // even, so the low bit of the room is that of the count and is not stored.
  localparam count_t ROOM_EMPTY = count_t'(LANES);

  logic                  compact_valid_q;
  logic                  compact_last_q;
  logic                  compact_header_q;
  logic                  compact_mark_q;
  lane_sym_t [LANES-1:0] compact_sym_q;
  count_t                compact_count_q;
  logic [COUNT_W-1:1]    compact_room_q;
  count_t                fixed_room;
  count_t                compact_room;

  if (LANES % 2 != 0) begin : g_bad_lanes
    $fatal(1, "tk_egress_pack: the room of %0d lanes needs its low bit", LANES);
  end

  assign fixed_room   = ROOM_EMPTY - fixed_count_q;
  assign compact_room = {compact_room_q, compact_count_q[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compact_valid_q <= 1'b0;
      compact_last_q  <= 1'b0;
      compact_count_q <= '0;
      compact_room_q  <= ROOM_EMPTY[COUNT_W-1:1];
    end else begin
      compact_valid_q <= fixed_valid_q;
      compact_last_q  <= fixed_valid_q && fixed_last_q;
      if (fixed_valid_q) begin
        compact_count_q <= fixed_count_q;
        compact_room_q  <= fixed_room[COUNT_W-1:1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fixed_valid_q) begin
      compact_header_q <= fixed_header_q;
      compact_mark_q   <= fixed_mark_q;
      compact_sym_q    <= compacted;
    end
  end

  // ---------------------------------------------------------------------------
  // Carry merge
  // ---------------------------------------------------------------------------
  // Symbols at or past the fill count are kept at zero in both the carry and
  // the compacted beat, so the merge is an OR and padding comes out as zero.
  // A header beat keeps all 16 lanes and meets an empty carry, because the
  // last beat of the frame before it flushed the carry, so it leaves whole.
  lane_sym_t [LANES-1:0]  carry_q;
  pos_t                   carry_count_q;
  lane_sym_t [MERGED-1:0] merge_level[POS_W+1];
  lane_sym_t [MERGED-1:0] merged;
  count_t                 merge_total;
  logic                   fills_beat;
  logic                   spills_beat;
  logic                   write_first;
  logic                   write_second;
  out_beat_t              first_beat;
  out_beat_t              second_beat;

  always_comb begin
    merge_level[0] = {{LANES{lane_sym_t'('0)}}, compact_sym_q};
    for (int b = 0; b < POS_W; b++) begin
      for (int q = 0; q < MERGED; q++) begin
        if (!carry_count_q[b]) begin
          merge_level[b+1][q] = merge_level[b][q];
        end else if (q >= (1 << b)) begin
          merge_level[b+1][q] = merge_level[b][q-(1<<b)];
        end else begin
          merge_level[b+1][q] = '0;
        end
      end
    end
    merged = merge_level[POS_W] | {{LANES{lane_sym_t'('0)}}, carry_q};
  end

  // The room left by the compacted beat is registered with it, so the beat
  // decisions compare the carry count against a flop instead of a sum.
  assign merge_total  = COUNT_W'(carry_count_q) + compact_count_q;
  assign fills_beat   = COUNT_W'(carry_count_q) >= compact_room;
  assign spills_beat  = COUNT_W'(carry_count_q) > compact_room;
  assign write_first  = compact_valid_q && (fills_beat || compact_last_q);
  assign write_second = compact_valid_q && compact_last_q && spills_beat;

  always_comb begin
    first_beat.last  = compact_last_q && !spills_beat;
    second_beat.last = 1'b1;
    first_beat.user  = '0;
    second_beat.user = '0;
    first_beat.user[USER_MARK]   = compact_mark_q;
    first_beat.user[USER_HEADER] = compact_header_q;
    second_beat.user[USER_MARK]  = compact_mark_q;
    for (int k = 0; k < LANES; k++) begin
      first_beat.data[k*SYM_W+:SYM_W]  = merged[k].sym;
      first_beat.user[k]               = merged[k].flag;
      second_beat.data[k*SYM_W+:SYM_W] = merged[LANES+k].sym;
      second_beat.user[k]              = merged[LANES+k].flag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q       <= '0;
      carry_count_q <= '0;
    end else if (compact_valid_q) begin
      if (compact_last_q) begin
        carry_q       <= '0;
        carry_count_q <= '0;
      end else if (fills_beat) begin
        carry_q       <= merged[MERGED-1:LANES];
        carry_count_q <= merge_total[POS_W-1:0];
      end else begin
        carry_q       <= merged[LANES-1:0];
        carry_count_q <= merge_total[POS_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO and credits
  // ---------------------------------------------------------------------------
  // Every beat entering the pipeline holds one FIFO entry, and the last beat
  // of a frame two, because it may flush a full beat and the carry together.
  // Entries not used by the merge are handed back there.
  out_beat_t                out_mem_q[OUT_DEPTH];
  logic [OUT_PTR_W-1:0]     out_wr_ptr_q;
  logic [OUT_PTR_W-1:0]     out_rd_ptr_q;
  credit_t                  out_count_q;
  credit_t                  credits_q;
  logic                     out_pop;
  logic [1:0]               out_writes;
  logic [1:0]               credit_take;
  logic [1:0]               credit_return;

  assign out_pop       = dec_out_tvalid_o && dec_out_tready_i;
  assign out_writes    = 2'(write_first) + 2'(write_second);
  assign credit_take   = beat_valid_i ? (beat_last_i ? 2'd2 : 2'd1) : 2'(header_valid_i);
  assign credit_return = compact_valid_q ? ((compact_last_q ? 2'd2 : 2'd1) - out_writes) : 2'd0;
  assign beat_ready_o  = (credits_q >= credit_t'(2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
      out_count_q  <= '0;
      credits_q    <= credit_t'(OUT_DEPTH);
    end else begin
      out_wr_ptr_q <= out_wr_ptr_q + OUT_PTR_W'(out_writes);
      out_rd_ptr_q <= out_rd_ptr_q + OUT_PTR_W'(out_pop);
      out_count_q  <= out_count_q + credit_t'(out_writes) - credit_t'(out_pop);
      credits_q    <= credits_q - credit_t'(credit_take) + credit_t'(credit_return)
                      + credit_t'(out_pop);
    end
  end

  // The entries at the write pointer are held by the beat's credits, so they
  // are written whenever a beat is in the merge and only the pointer waits for
  // the fill decision. This keeps the carry compare off the write enables.
  always_ff @(posedge clk_i) begin
    if (compact_valid_q) begin
      out_mem_q[out_wr_ptr_q] <= first_beat;
    end
    if (compact_valid_q && compact_last_q) begin
      out_mem_q[out_wr_ptr_q+1'b1] <= second_beat;
    end
  end

  assign dec_out_tvalid_o = (out_count_q != '0);
  assign dec_out_tdata_o  = out_mem_q[out_rd_ptr_q].data;
  assign dec_out_tuser_o  = out_mem_q[out_rd_ptr_q].user;
  // Qualified by valid, because the output storage has no reset
  assign dec_out_tlast_o  = dec_out_tvalid_o && out_mem_q[out_rd_ptr_q].last;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Lanes j < k of one beat hold the same row exactly when l divides k - j,
  // whatever the row of lane 0
  function automatic logic rows_by_distance(input logic [LANES-1:0][ROW_W-1:0] lane_row,
                                            input logic [ROW_W-1:0] last_row);
    logic match;
    match = 1'b1;
    for (int l = 1; l <= MAX_ROWS; l++) begin
      if (last_row == ROW_W'(l - 1)) begin
        for (int k = 0; k < LANES; k++) begin
          for (int j = 0; j < k; j++) begin
            if ((lane_row[k] == lane_row[j]) != (((k - j) % l) == 0)) begin
              match = 1'b0;
            end
          end
        end
      end
    end
    return match;
  endfunction

  `TK_ASSERT_HANDSHAKE(DecOutHold_A, dec_out_tvalid_o, dec_out_tready_i,
                       {dec_out_tdata_o, dec_out_tuser_o, dec_out_tlast_o})
  `TK_ASSERT(DecOutQuietInReset_A, !rst_ni |-> !dec_out_tvalid_o, clk_i, 1'b1)
  `TK_ASSERT_KNOWN(DecOutValidKnown_A, dec_out_tvalid_o)
  `TK_ASSERT_KNOWN(DecOutLastKnown_A, dec_out_tlast_o)
  `TK_ASSERT(MergeEntriesFree_A,
            compact_valid_q |-> (out_count_q <= credit_t'(OUT_DEPTH - 1 - int'(compact_last_q))))
  `TK_ASSERT(RoomMatchesCount_A, compact_room == ROOM_EMPTY - compact_count_q)
  `TK_ASSERT(FillsMatchesTotal_A, fills_beat == merge_total[COUNT_W-1])
  `TK_ASSERT(BeatHasCredit_A, beat_valid_i |-> beat_ready_o)
  `TK_ASSERT(CreditsBounded_A, credits_q <= credit_t'(OUT_DEPTH))
  `TK_ASSERT(OutFifoNoOverflow_A,
             out_count_q + credit_t'(out_writes) <= credit_t'(OUT_DEPTH) + credit_t'(out_pop))
  `TK_ASSERT(FixesSorted_A, (passed & (passed + 1'b1)) == '0)
  `TK_ASSERT(OneFixPerLane_A, win_valid_q |-> hits_unique(lane_hit))
  `TK_ASSERT(LastBeatNotEmpty_A, compact_valid_q && compact_last_q |-> merge_total != '0)
  `TK_ASSERT(LaneGeometryRegistered_A,
             (lane_row_q == table_row) && (lane_pad == table_pad))
  `TK_ASSERT(SameRowByDistance_A, rows_by_distance(lane_row_q, last_row_q))
  `TK_ASSERT(NextBeatRowAtLane0_A, next_geo.row == next_lane_row[0])
  `TK_ASSERT(RoomLowBitIsCount_A, fixed_valid_q |-> (fixed_room[0] == fixed_count_q[0]))
  `TK_ASSERT(HeaderAlone_A, header_valid_i |-> !beat_valid_i && !start_valid_i)
  `TK_ASSERT(HeaderHasCredit_A, header_valid_i |-> beat_ready_o)
  `TK_ASSERT(HeaderAtFrameStart_A, header_valid_i |-> (index0_q == '0) && (lane_row_q[0] == '0))
  `TK_ASSERT(HeaderNoErasure_A, win_valid_q && win_header_q |-> (erasure_value == '0))
  `TK_ASSERT(HeaderBeatWhole_A,
             compact_valid_q && compact_header_q |-> (carry_count_q == '0) && !compact_last_q
                                                     && (compact_count_q == count_t'(LANES)))
  `TK_COVER(HeaderBeat_C, write_first && first_beat.user[USER_HEADER])
  `TK_COVER(ErasureApplied_C, win_valid_q && (erasure_value != '0))

  for (genvar k = 0; k < LANES; k++) begin : g_lane_checks
    `TK_ASSERT(FixedPosStored_A, win_valid_q |=> (fixed_pos[k] == $past(keep_pos[k])))
  end

endmodule
