// =============================================================================
// tk_ingress.sv : decoder ingress, frame checks and lane positions
// =============================================================================
`include "tk_assert.svh"

module tk_ingress
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           dec_in_tvalid_i,
  output logic                           dec_in_tready_o,
  input  logic        [           127:0] dec_in_tdata_i,
  input  logic        [            19:0] dec_in_tuser_i,
  input  logic                           dec_in_tlast_i,
  input  profile_t    [NUM_PROFILES-1:0] profiles_i,
  input  logic        [NUM_PROFILES-1:0] profile_valid_i,
  input  logic                           alloc_valid_i,
  input  logic        [      SLOT_W-1:0] alloc_slot_i,
  input  logic        [     STORE_W-1:0] alloc_base_i,
  output logic                           alloc_take_o,
  output logic        [     BEATS_W-1:0] alloc_beats_o,
  output logic                           wr_valid_o,
  output logic        [     STORE_W-1:0] wr_pos_o,
  output logic        [      DATA_W-1:0] wr_data_o,
  output logic        [       LANES-1:0] wr_flags_o,
  input  logic                           start_ready_i,
  output logic                           beat_valid_o,
  output logic                           beat_first_o,
  output frame_desc_t                    beat_desc_o,
  output logic        [      DATA_W-1:0] beat_data_o,
  output logic        [       LANES-1:0] beat_flags_o,
  output lane_t       [       LANES-1:0] beat_lane_o,
  output logic                           close_valid_o,
  output frame_desc_t                    close_desc_o,
  output logic                           frame_event_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned TUSER_W = 20;
  localparam int unsigned FLAGS_LSB = 0;
  localparam int unsigned PROFILE_LSB = 16;
  localparam int unsigned POS_COL_W = COL_W + 1;
  localparam int unsigned DROP_W = 5;
  localparam int unsigned END_W = DROP_W + 1;
  localparam int unsigned ROW_SUM_W = ROW_W + 1;

  // Column is kept one bit wider, and a negative column marks a padding lane
  typedef struct packed {
    logic [ROW_W-1:0]     row;
    logic [POS_COL_W-1:0] col;
  } pos_t;

  // ---------------------------------------------------------------------------
  // Lane tables
  // ---------------------------------------------------------------------------
  // Row of symbols k and k+16 for every depth with their column drop plus one,
  // and the stride of 16 symbols. Indices are genvars, so these are constants.
  // The start column is N minus the table entry, one subtraction after the
  // profile lookup instead of two.
  logic [MAX_ROWS-1:0][ LANES-1:0][ ROW_W-1:0] first_row_tab;
  logic [MAX_ROWS-1:0][ LANES-1:0][ END_W-1:0] first_end_tab;
  logic [MAX_ROWS-1:0][ LANES-1:0][ ROW_W-1:0] second_row_tab;
  logic [MAX_ROWS-1:0][ LANES-1:0][ END_W-1:0] second_end_tab;
  logic [MAX_ROWS-1:0][ ROW_W-1:0]             stride_row_tab;
  logic [MAX_ROWS-1:0][DROP_W-1:0]             stride_drop_tab;

  for (genvar depth = 1; depth <= MAX_ROWS; depth++) begin : g_depth
    assign stride_row_tab[depth-1]  = ROW_W'(LANES % depth);
    assign stride_drop_tab[depth-1] = DROP_W'(LANES / depth);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign first_row_tab[depth-1][lane]   = ROW_W'(lane % depth);
      assign first_end_tab[depth-1][lane]   = END_W'(lane / depth + 1);
      assign second_row_tab[depth-1][lane]  = ROW_W'((lane + LANES) % depth);
      assign second_end_tab[depth-1][lane]  = END_W'((lane + LANES) / depth + 1);
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic started_q;
  logic in_frame_d, in_frame_q;
  logic discard_d, discard_q;
  logic [SEQ_W-1:0] seq_q;
  pos_t [LANES-1:0] pos_d, pos_q;
  frame_desc_t desc_d, desc_q;

  // ---------------------------------------------------------------------------
  // Ingress stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [TUSER_W-1:0] user;
    logic               last;
  } in_beat_t;

  logic     active_q;
  logic     src_frame_q;
  logic     stage_valid_q;
  logic     stage_start_q;
  in_beat_t stage_q;
  in_beat_t in_beat;
  logic     in_fire;
  logic     in_start;

  assign in_beat.data = dec_in_tdata_i;
  assign in_beat.user = dec_in_tuser_i;
  assign in_beat.last = dec_in_tlast_i;

  // The beat outputs are registered, so the syndrome unit sees a start two
  // clocks after it is accepted here. Starts are refused for two clocks after
  // another, because start_ready_i does not count those still in flight. Only
  // frames of one or two beats can meet this bubble.
  assign dec_in_tready_o = active_q && (src_frame_q || (alloc_valid_i && start_ready_i
                                                        && !stage_start_q && !started_q));
  assign in_fire         = dec_in_tvalid_i && dec_in_tready_o;
  assign in_start        = in_fire && !src_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      src_frame_q   <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_start_q <= 1'b0;
    end else begin
      active_q      <= 1'b1;
      stage_valid_q <= in_fire;
      stage_start_q <= in_start;
      if (in_fire) begin
        src_frame_q <= !dec_in_tlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      stage_q <= in_beat;
    end
  end

  // Profile entry of a starting frame
  // The entry is taken with the accepted beat, a clock ahead of its use, so
  // the lane positions start from a register. A commit that switches the
  // entry at the end of this clock is seen by the next frame only.
  logic     [PROF_W-1:0] in_profile_id;
  profile_t              entry_q;
  logic                  entry_valid_q;

  assign in_profile_id = dec_in_tuser_i[PROFILE_LSB+:PROF_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q       <= '0;
      entry_valid_q <= 1'b0;
    end else if (in_start) begin
      entry_q       <= profiles_i[in_profile_id];
      entry_valid_q <= profile_valid_i[in_profile_id];
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  logic                  fire;
  logic                  start;
  logic     [PROF_W-1:0] profile_id;
  profile_t              entry;
  logic                  entry_valid;

  // The slot and base are taken with the staged beat. No other start can fall
  // in between, so the slot is still free. The base counts the write of the
  // previous frame's last beat in the same clock.
  assign fire         = stage_valid_q;
  assign start        = stage_start_q;
  assign alloc_take_o = start;

  assign profile_id   = stage_q.user[PROFILE_LSB+:PROF_W];
  assign entry        = entry_q;
  assign entry_valid  = entry_valid_q;

  // A frame claims the beats it can write. A profile-error frame writes none,
  // and a long frame stops at the profile's count.
  assign alloc_beats_o = entry_valid ? frame_beats(entry.rows, entry.length) : '0;

  // ---------------------------------------------------------------------------
  // Lane positions
  // ---------------------------------------------------------------------------
  logic [ ROW_W-1:0] depth_index;
  logic [ROWS_W-1:0] frame_rows;
  pos_t [ LANES-1:0] beat_pos;
  logic [ LANES-1:0] lane_valid;
  logic              is_last;

  // A new frame takes its depth from the entry, later beats from the descriptor
  assign frame_rows  = in_frame_q ? desc_q.prof.rows : entry.rows;
  assign depth_index = ROW_W'(frame_rows - 1'b1);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pos
    logic [ROW_SUM_W-1:0] row_sum;
    logic                 wrap;

    assign row_sum = ROW_SUM_W'(pos_q[lane].row) + ROW_SUM_W'(stride_row_tab[depth_index]);
    assign wrap    = (row_sum >= frame_rows);

    always_comb begin
      if (in_frame_q) begin
        beat_pos[lane] = pos_q[lane];
        pos_d[lane].row = wrap ? ROW_W'(row_sum - frame_rows) : ROW_W'(row_sum);
        pos_d[lane].col = pos_q[lane].col - POS_COL_W'(stride_drop_tab[depth_index]) -
                          POS_COL_W'(wrap);
      end else begin
        beat_pos[lane].row = first_row_tab[depth_index][lane];
        beat_pos[lane].col = POS_COL_W'(entry.length) - POS_COL_W'(first_end_tab[depth_index][lane]);
        pos_d[lane].row    = second_row_tab[depth_index][lane];
        pos_d[lane].col    = POS_COL_W'(entry.length) - POS_COL_W'(second_end_tab[depth_index][lane]);
      end
    end

    assign lane_valid[lane] = !beat_pos[lane].col[POS_COL_W-1];
  end

  // The beat is the last one of the frame when lane 0 of the next beat is past
  // column 0
  assign is_last = pos_d[0].col[POS_COL_W-1];

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  logic     send;
  logic     close;
  ingress_e end_verdict;

  assign end_verdict = is_last ? ING_OK : ING_SHORT;

  always_comb begin
    in_frame_d = in_frame_q;
    discard_d  = discard_q;
    desc_d     = desc_q;
    send       = 1'b0;
    close      = 1'b0;

    if (start) begin
      desc_d.prof       = entry;
      desc_d.profile_id = profile_id;
      desc_d.seq        = seq_q;
      desc_d.slot       = alloc_slot_i;
      desc_d.base       = alloc_base_i;
      desc_d.verdict    = ING_OK;
    end

    if (fire) begin
      if (start && !entry_valid) begin
        desc_d.verdict = ING_PROFILE;
        close          = stage_q.last;
        in_frame_d     = !stage_q.last;
        discard_d      = !stage_q.last;
      end else if (in_frame_q && discard_q) begin
        close      = stage_q.last;
        in_frame_d = !stage_q.last;
        discard_d  = !stage_q.last;
      end else begin
        send = 1'b1;
        if (stage_q.last) begin
          desc_d.verdict = end_verdict;
          close          = 1'b1;
          in_frame_d     = 1'b0;
        end else if (is_last) begin
          desc_d.verdict = ING_LONG;
          in_frame_d     = 1'b1;
          discard_d      = 1'b1;
        end else begin
          in_frame_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      in_frame_q <= 1'b0;
      discard_q  <= 1'b0;
      seq_q      <= '0;
      pos_q      <= '0;
      desc_q     <= '0;
    end else begin
      started_q  <= start;
      in_frame_q <= in_frame_d;
      discard_q  <= discard_d;
      desc_q     <= desc_d;
      if (start) begin
        seq_q <= seq_q + 1'b1;
      end
      if (send) begin
        pos_q <= pos_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat outputs
  // ---------------------------------------------------------------------------
  logic                beat_valid_q;
  logic                beat_first_q;
  logic                close_valid_q;
  logic  [STORE_W-1:0] store_pos_q;
  logic  [STORE_W-1:0] store_pos;
  logic  [ DATA_W-1:0] data_q;
  logic  [  LANES-1:0] flags_q;
  lane_t [  LANES-1:0] lane_q;
  logic  [  LANES-1:0] flags;
  lane_t [  LANES-1:0] lanes;

  // Beats of a frame go to consecutive ring positions from its base
  assign store_pos = start ? alloc_base_i : store_pos_q + 1'b1;

  if (ERASURE_EN) begin : g_flags
    assign flags = stage_q.user[FLAGS_LSB+:LANES] & lane_valid;
  end else begin : g_no_flags
    logic unused_flags;

    assign unused_flags = ^stage_q.user[FLAGS_LSB+:LANES];
    assign flags        = '0;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_out
    assign lanes[lane].valid = lane_valid[lane];
    assign lanes[lane].row   = lane_valid[lane] ? beat_pos[lane].row : '0;
    assign lanes[lane].col   = lane_valid[lane] ? beat_pos[lane].col[COL_W-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_first_q  <= 1'b0;
      close_valid_q <= 1'b0;
      store_pos_q   <= '0;
      flags_q       <= '0;
      lane_q        <= '0;
    end else begin
      beat_valid_q  <= send;
      beat_first_q  <= send && start;
      close_valid_q <= close;
      if (send) begin
        store_pos_q <= store_pos;
        flags_q     <= flags;
        lane_q      <= lanes;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      data_q <= stage_q.data;
    end
  end

  assign wr_valid_o    = beat_valid_q;
  assign wr_pos_o      = store_pos_q;
  assign wr_data_o     = data_q;
  assign wr_flags_o    = flags_q;
  assign beat_valid_o  = beat_valid_q;
  assign beat_first_o  = beat_first_q;
  assign beat_desc_o   = desc_q;
  assign beat_data_o   = data_q;
  assign beat_flags_o  = flags_q;
  assign beat_lane_o   = lane_q;
  assign close_valid_o = close_valid_q;
  assign close_desc_o  = desc_q;
  assign frame_event_o = close_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [STORE_W-1:0] beat_offset;

  assign beat_offset = wr_pos_o - beat_desc_o.base;

  `TK_ASSERT(ReadyInsideFrame_A, active_q && src_frame_q |-> dec_in_tready_o)
  `TK_ASSERT(StageFrameAgrees_A, fire |-> (start == !in_frame_q))
  `TK_ASSERT(EntryFromAcceptClock_A,
             start |-> (entry_q == $past(profiles_i, 1)[profile_id])
                       && (entry_valid_q == $past(profile_valid_i, 1)[profile_id]))
  `TK_ASSERT(TakeNeedsSlot_A, alloc_take_o |-> $past(alloc_valid_i))
  `TK_ASSERT(
      CommittedProfileSane_A,
      start && entry_valid |-> (entry.rows != '0) && (entry.rows <= ROWS_W'(MAX_ROWS)) && (entry.length >= COL_W'(MIN_LENGTH)))
  `TK_ASSERT(
      GoodFrameLength_A,
      close_valid_o && (close_desc_o.verdict == ING_OK) |-> beat_valid_o && (BEATS_W'(beat_offset) + 1'b1 == frame_beats(
      close_desc_o.prof.rows, close_desc_o.prof.length)))
  `TK_ASSERT(BeatInsideFrame_A, beat_valid_o |-> beat_offset < STORE_W'(MAX_BEATS))
  `TK_ASSERT(BeatInsideClaim_A,
             beat_valid_o |-> BEATS_W'(beat_offset) < frame_beats(beat_desc_o.prof.rows,
                                                                  beat_desc_o.prof.length))
  `TK_ASSERT(BeatAfterBase_A, beat_valid_o && !beat_first_o |-> beat_offset != '0)
  `TK_ASSERT(FirstBeatAtBase_A, beat_first_o |-> wr_pos_o == beat_desc_o.base)
  `TK_ASSERT(ProfileErrorSendsNothing_A, beat_valid_o |-> close_desc_o.verdict != ING_PROFILE)
  `TK_ASSERT_HANDSHAKE(DecIn_A, dec_in_tvalid_i, dec_in_tready_o, {dec_in_tdata_i, dec_in_tuser_i,
                                                                 dec_in_tlast_i})
  `TK_ASSERT_KNOWN(ReadyKnown_A, dec_in_tready_o)
  `TK_ASSERT_KNOWN(ControlKnown_A, {alloc_take_o, beat_valid_o, beat_first_o, close_valid_o})
  `TK_ASSERT_KNOWN(WritePosKnown_A, wr_valid_o ? wr_pos_o : '0)
  `TK_ASSERT_KNOWN(DescKnown_A, close_valid_o || beat_first_o ? close_desc_o : '0)

endmodule
