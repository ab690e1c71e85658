// =============================================================================
// tk_ingress.sv : decoder ingress, frame checks and lane positions
// =============================================================================
`include "tk_assert.svh"

module tk_ingress
  import tk_pkg::*;
#(
  parameter bit          ERASURE_EN  = 1,
  parameter int unsigned DELAY_SPARE = 2 * (HDR_LATENCY + 2)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           dec_in_tvalid_i,
  output logic                           dec_in_tready_o,
  input  logic        [           127:0] dec_in_tdata_i,
  input  logic        [            68:0] dec_in_tuser_i,
  input  logic                           dec_in_tlast_i,
  input  profile_t    [NUM_PROFILES-1:0] profiles_i,
  input  logic        [NUM_PROFILES-1:0] profile_valid_i,
  input  trial_cfg_t  [NUM_PROFILES-1:0] trials_i,
  input  logic                           alloc_valid_i,
  input  logic        [      SLOT_W-1:0] alloc_slot_i,
  input  logic        [     STORE_W-1:0] alloc_base_i,
  output logic                           alloc_take_o,
  output logic        [     BEATS_W-1:0] alloc_beats_o,
  output logic                           wr_valid_o,
  output logic        [     STORE_W-1:0] wr_pos_o,
  output logic        [      DATA_W-1:0] wr_data_o,
  output logic        [       LANES-1:0] wr_flags_o,
  output logic                           store_close_o,
  input  hdr_cfg_t                       hdr_cfg_i,
  input  trial_cfg_t                     hdr_trial_i,
  input  logic                           start_ready_i,
  input  logic                           start_pair_ready_i,
  output logic                           beat_valid_o,
  output logic                           beat_first_o,
  output frame_desc_t                    beat_desc_o,
  output logic        [      DATA_W-1:0] beat_data_o,
  output logic        [ LANES*REL_W-1:0] beat_rel_o,
  output logic        [       LANES-1:0] beat_flags_o,
  output lane_t       [       LANES-1:0] beat_lane_o,
  output logic                           close_valid_o,
  output frame_desc_t                    close_desc_o,
  output logic                           frame_event_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned TUSER_W     = 69;
  localparam int unsigned FLAGS_LSB   = 0;
  localparam int unsigned PROFILE_LSB = 16;
  localparam int unsigned HEADER_BIT  = 20;
  localparam int unsigned REL_LSB     = 21;
  localparam int unsigned REL_BITS    = LANES * REL_W;
  localparam int unsigned LAST_W      = 4;

  typedef enum logic [1:0] {
    PHASE_BEAT0 = 2'd0,
    PHASE_BEAT1 = 2'd1,
    PHASE_DATA  = 2'd2
  } phase_e;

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
  logic     hdr_start_ready;
  logic     delay_room;
  logic     wait_first_q;

  assign in_beat.data = dec_in_tdata_i;
  assign in_beat.user = dec_in_tuser_i;
  assign in_beat.last = dec_in_tlast_i;

  // A first beat needs a slot and ring room, which the store counts one clock
  // after a take, and a place in the delay buffer. Its accumulator set is
  // taken when it leaves the delay buffer. The header decoder is asked at
  // every first beat, because the header bit must not reach tready. It is
  // only low within four clocks of a header.
  assign dec_in_tready_o = active_q && (src_frame_q || (alloc_valid_i && !stage_start_q
                                                        && delay_room && hdr_start_ready));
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

  // Profile entry and header configuration of a starting frame
  // Both are taken with the accepted beat, a clock ahead of their use. A
  // commit or a HDR_CFG write at the end of this clock is seen by the next
  // frame only. The trial words are taken in the same clock.
  logic       [PROF_W-1:0] in_profile_id;
  profile_t                entry_q;
  logic                    entry_valid_q;
  hdr_cfg_t                hdr_cfg_q;
  trial_cfg_t              entry_trial_q;
  trial_cfg_t              hdr_trial_q;
  trial_cfg_t              in_entry_trial;
  trial_cfg_t              in_hdr_trial;

  assign in_profile_id = dec_in_tuser_i[PROFILE_LSB+:PROF_W];

  if (ERASURE_EN) begin : g_trials
    assign in_entry_trial = trials_i[in_profile_id];
    assign in_hdr_trial   = hdr_trial_i;
  end else begin : g_no_trials
    logic unused_trials;

    assign unused_trials  = ^{trials_i, hdr_trial_i};
    assign in_entry_trial = '0;
    assign in_hdr_trial   = '0;

    `TK_ASSERT(NoTrials_A, beat_first_o |-> beat_desc_o.trial == '0)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q       <= '0;
      entry_valid_q <= 1'b0;
      hdr_cfg_q     <= '0;
      entry_trial_q <= '0;
      hdr_trial_q   <= '0;
    end else if (in_start) begin
      entry_q       <= profiles_i[in_profile_id];
      entry_valid_q <= profile_valid_i[in_profile_id];
      hdr_cfg_q     <= hdr_cfg_i;
      entry_trial_q <= in_entry_trial;
      hdr_trial_q   <= in_hdr_trial;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  logic                    fire;
  logic                    start;
  logic     [  PROF_W-1:0] profile_id;
  profile_t                entry;
  logic                    entry_valid;
  logic                    start_header;
  logic                    start_decode;
  logic     [ BEATS_W-1:0] entry_beats;
  logic     [   LAST_W-1:0] entry_last_lanes;

  // The slot and base are taken with the staged beat. No other start can fall
  // in between, so the slot is still free. The base counts the write of the
  // previous frame's last beat in the same clock.
  assign fire         = stage_valid_q;
  assign start        = stage_start_q;
  assign alloc_take_o = start;

  assign profile_id    = stage_q.user[PROFILE_LSB+:PROF_W];
  assign entry         = entry_q;
  assign entry_valid   = entry_valid_q;
  assign start_header  = stage_q.user[HEADER_BIT];
  assign start_decode  = start_header && hdr_cfg_q.enable;
  assign entry_beats   = frame_beats(entry.rows, entry.length);
  assign entry_last_lanes = LAST_W'(entry.rows) * entry.length[LAST_W-1:0];

  // A committed frame claims the beats it can write, and a header frame the
  // most any profile can write. A profile-error frame writes none.
  always_comb begin
    if (start_header) begin
      alloc_beats_o = start_decode ? BEATS_W'(MAX_BEATS) : '0;
    end else begin
      alloc_beats_o = entry_valid ? entry_beats : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  logic                    in_frame_q;
  logic                    discard_q;
  logic                    decode_q;
  logic                    decoded_q;
  phase_e                  phase_q;
  logic     [ BEATS_W-1:0] beats_q;
  logic     [ BEATS_W-1:0] sent_q;
  logic     [  LAST_W-1:0] last_lanes_q;
  logic     [SEQ_W-1:0]    seq_q;
  frame_desc_t             desc_q;

  logic                    in_frame_d;
  logic                    discard_d;
  logic                    decode;
  logic                    decoded_d;
  phase_e                  phase;
  phase_e                  phase_d;
  logic     [ BEATS_W-1:0] beats;
  logic     [ BEATS_W-1:0] sent;
  logic     [  LAST_W-1:0] last_lanes;
  frame_desc_t             desc_d;
  logic                    is_last;
  logic                    send;
  logic                    close;
  logic                    header_beat;
  logic                    push;
  logic                    push_beat;
  ingress_e                push_verdict;

  assign decode     = start ? start_decode : decode_q;
  assign phase      = start ? PHASE_BEAT0 : phase_q;
  assign beats      = start ? entry_beats : beats_q;
  assign sent       = start ? '0 : sent_q;
  assign last_lanes = start ? entry_last_lanes : last_lanes_q;
  assign is_last    = (sent + 1'b1 == beats);

  always_comb begin
    in_frame_d   = in_frame_q;
    discard_d    = discard_q;
    decoded_d    = start ? 1'b0 : decoded_q;
    phase_d      = phase;
    desc_d       = desc_q;
    send         = 1'b0;
    close        = 1'b0;
    header_beat  = 1'b0;
    push         = 1'b0;
    push_beat    = 1'b0;
    push_verdict = ING_OK;

    if (start) begin
      desc_d.prof       = start_header ? '0 : entry;
      desc_d.profile_id = profile_id;
      desc_d.seq        = seq_q;
      desc_d.slot       = alloc_slot_i;
      desc_d.base       = alloc_base_i;
      desc_d.verdict    = ING_OK;
      desc_d.header     = start_header;
      desc_d.hdr_cause  = HDR_CAUSE_NONE;
      desc_d.hdr_fixed  = '0;
      desc_d.trial      = start_header ? hdr_trial_q : entry_trial_q;
    end

    if (fire) begin
      close      = stage_q.last;
      in_frame_d = !stage_q.last;
      if (start && !(start_header ? start_decode : entry_valid)) begin
        desc_d.verdict = ING_PROFILE;
        discard_d      = !stage_q.last;
      end else if (in_frame_q && discard_q) begin
        discard_d = !stage_q.last;
      end else if (decode && (phase != PHASE_DATA)) begin
        // Header beats go to the decoder only. Beat 0 is held back when the
        // frame ends on it, so the decoder never sees half a header.
        header_beat = !stage_q.last || (phase == PHASE_BEAT1);
        decoded_d   = (phase == PHASE_BEAT1);
        phase_d     = (phase == PHASE_BEAT0) ? PHASE_BEAT1 : PHASE_DATA;
        if (stage_q.last) begin
          desc_d.verdict = ING_SHORT;
        end
      end else if (decode) begin
        send = (sent < BEATS_W'(MAX_BEATS));
      end else begin
        send = 1'b1;
        if (stage_q.last) begin
          desc_d.verdict = is_last ? ING_OK : ING_SHORT;
        end else if (is_last) begin
          desc_d.verdict = ING_LONG;
          discard_d      = 1'b1;
        end
      end
    end

    // Towards the delay buffer: every data beat of a header frame, only the
    // beats and the close of a committed-profile frame
    if (fire) begin
      if (decode && (phase != PHASE_DATA)) begin
        push         = stage_q.last;
        push_verdict = ING_SHORT;
      end else if (decode) begin
        // Beats past MAX_BEATS are not pushed, only the frame's end, so a
        // frame never pushes more than MAX_BEATS + 1 entries
        push      = send || stage_q.last;
        push_beat = send;
      end else begin
        push         = send || close;
        push_beat    = send;
        push_verdict = desc_d.verdict;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q   <= 1'b0;
      discard_q    <= 1'b0;
      decode_q     <= 1'b0;
      decoded_q    <= 1'b0;
      phase_q      <= PHASE_BEAT0;
      beats_q      <= '0;
      sent_q       <= '0;
      last_lanes_q <= '0;
      wait_first_q <= 1'b0;
      seq_q        <= '0;
      desc_q       <= '0;
    end else begin
      in_frame_q   <= in_frame_d;
      discard_q    <= discard_d;
      decode_q     <= decode;
      decoded_q    <= decoded_d;
      phase_q      <= phase_d;
      beats_q      <= beats;
      last_lanes_q <= last_lanes;
      desc_q       <= desc_d;
      if (send || start) begin
        sent_q <= sent + BEATS_W'(send);
      end
      if (start || push) begin
        wait_first_q <= start && !push;
      end
      if (start) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header decoder
  // ---------------------------------------------------------------------------
  logic                   result_valid;
  hdr_cause_e             result_cause;
  profile_t               result_prof;
  logic [HDR_FIXED_W-1:0] result_fixed;
  logic                   result_trial_ok;

  tk_hdr_decoder #(
    .ERASURE_EN(ERASURE_EN)
  ) u_hdr_decoder (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_ready_o (hdr_start_ready),
    .stage_valid_i (fire),
    .stage_header_i(start && start_decode),
    .beat_valid_i  (header_beat),
    .beat_second_i (phase == PHASE_BEAT1),
    .beat_data_i   (stage_q.data),
    .cfg_i         (hdr_cfg_q),
    .trial_i       (hdr_trial_q),
    .result_valid_o(result_valid),
    .result_cause_o(result_cause),
    .result_prof_o (result_prof),
    .result_fixed_o(result_fixed),
    .result_trial_ok_o(result_trial_ok)
  );

  // ---------------------------------------------------------------------------
  // Store writes
  // ---------------------------------------------------------------------------
  logic [STORE_W-1:0] store_next_q;
  logic [STORE_W-1:0] store_pos;
  logic [  LANES-1:0] pad_mask;
  logic               wr_valid_q;
  logic               store_close_q;
  logic [STORE_W-1:0] wr_pos_q;
  logic [ DATA_W-1:0] wr_data_q;
  logic [  LANES-1:0] wr_flags_q;
  logic [  LANES-1:0] flags;

  // Beats of a frame go to consecutive ring positions from its base
  assign store_pos = start ? alloc_base_i : store_next_q;

  // Padding lanes of a committed frame's last beat carry no flag. A header
  // frame's profile is not known yet, and the egress never reads those lanes.
  logic [LANES-1:0] last_keep;

  assign last_keep = LANES'((LANES + 1)'(1) << last_lanes) - 1'b1;
  assign pad_mask  = (decode || !is_last || (last_lanes == '0)) ? '1 : last_keep;

  // REL is data. It goes to the delay buffer with its beat and is never
  // written to the frame store.
  logic [REL_BITS-1:0] rel;

  if (ERASURE_EN) begin : g_flags
    assign flags = stage_q.user[FLAGS_LSB+:LANES];
    assign rel   = stage_q.user[REL_LSB+:REL_BITS];
  end else begin : g_no_flags
    logic unused_flags;

    assign unused_flags = ^stage_q.user[FLAGS_LSB+:LANES] ^ (^stage_q.user[REL_LSB+:REL_BITS]);
    assign flags        = '0;
    assign rel          = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_next_q  <= '0;
      wr_valid_q    <= 1'b0;
      store_close_q <= 1'b0;
      wr_pos_q      <= '0;
      wr_flags_q    <= '0;
    end else begin
      wr_valid_q    <= send;
      store_close_q <= close;
      if (send) begin
        store_next_q <= store_pos + 1'b1;
        wr_pos_q     <= store_pos;
        wr_flags_q   <= flags & pad_mask;
      end else if (start) begin
        store_next_q <= alloc_base_i;
      end
    end
  end

  // Taken from every staged beat, so no frame check selects the 128 bits.
  // The store reads it only in the clock after a send.
  always_ff @(posedge clk_i) begin
    if (fire) begin
      wr_data_q <= stage_q.data;
    end
  end

  assign wr_valid_o    = wr_valid_q;
  assign wr_pos_o      = wr_pos_q;
  assign wr_data_o     = wr_data_q;
  assign wr_flags_o    = wr_flags_q;
  assign store_close_o = store_close_q;
  assign frame_event_o = store_close_q;

  // ---------------------------------------------------------------------------
  // Delay buffer and lane positions
  // ---------------------------------------------------------------------------
  tk_ingress_delay #(
    .ERASURE_EN(ERASURE_EN),
    .SPARE     (DELAY_SPARE)
  ) u_delay (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .reserve_i         (in_start),
    .room_o            (delay_room),
    .push_valid_i      (push),
    .push_first_i      (start || wait_first_q),
    .push_beat_i       (push_beat),
    .push_last_i       (close),
    .push_verdict_i    (push_verdict),
    .push_data_i       (stage_q.data),
    .push_flags_i      (flags),
    .push_rel_i        (rel),
    .push_desc_i       (desc_d),
    .push_header_i     (decode),
    .push_decoded_i    (decoded_d),
    .result_valid_i    (result_valid),
    .result_cause_i    (result_cause),
    .result_prof_i     (result_prof),
    .result_fixed_i    (result_fixed),
    .result_trial_ok_i (result_trial_ok),
    .start_ready_i     (start_ready_i),
    .start_pair_ready_i(start_pair_ready_i),
    .beat_valid_o      (beat_valid_o),
    .beat_first_o      (beat_first_o),
    .beat_desc_o       (beat_desc_o),
    .beat_data_o       (beat_data_o),
    .beat_rel_o        (beat_rel_o),
    .beat_flags_o      (beat_flags_o),
    .beat_lane_o       (beat_lane_o),
    .close_valid_o     (close_valid_o),
    .close_desc_o      (close_desc_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [STORE_W-1:0] write_offset;

  assign write_offset = wr_pos_o - desc_q.base;

  `TK_ASSERT(ReadyInsideFrame_A, active_q && src_frame_q |-> dec_in_tready_o)
  `TK_ASSERT(StageFrameAgrees_A, fire |-> (start == !in_frame_q))
  `TK_ASSERT(EntryFromAcceptClock_A,
             start |-> (entry_q == $past(profiles_i, 1)[profile_id])
                       && (entry_valid_q == $past(profile_valid_i, 1)[profile_id]))
  `TK_ASSERT(TakeFindsSlotAndRoom_A, alloc_take_o |-> alloc_valid_i && $past(alloc_valid_i))
  `TK_ASSERT(OneTakeAtATime_A, alloc_take_o |-> !$past(alloc_take_o))
  `TK_ASSERT(
      CommittedProfileSane_A,
      start && !start_header && entry_valid |-> (entry.rows != '0) && (entry.rows <= ROWS_W'(MAX_ROWS)) && (entry.length >= COL_W'(MIN_LENGTH)))
  `TK_ASSERT(WriteInsideClaim_A, wr_valid_o |-> write_offset < STORE_W'(MAX_BEATS))
  `TK_ASSERT(OnePushBeforeFirst_A, wait_first_q |-> !start)
  `TK_ASSERT(HeaderBeatsToDecoder_A, header_beat |-> decode && (phase != PHASE_DATA))
  `TK_ASSERT(ProfileErrorSendsNothing_A, beat_valid_o |-> close_desc_o.verdict != ING_PROFILE)
  `TK_ASSERT(HeaderErrorSendsNothing_A, beat_valid_o |-> close_desc_o.verdict != ING_HEADER)
  `TK_ASSERT_HANDSHAKE(DecIn_A, dec_in_tvalid_i, dec_in_tready_o, {dec_in_tdata_i, dec_in_tuser_i,
                                                                 dec_in_tlast_i})
  `TK_ASSERT_KNOWN(ReadyKnown_A, dec_in_tready_o)
  `TK_ASSERT_KNOWN(ControlKnown_A, {alloc_take_o, beat_valid_o, beat_first_o, close_valid_o,
                                    store_close_o})
  `TK_ASSERT_KNOWN(WritePosKnown_A, wr_valid_o ? wr_pos_o : '0)
  `TK_ASSERT_KNOWN(DescKnown_A, close_valid_o || beat_first_o ? close_desc_o : '0)
  `TK_ASSERT(CommittedTrialCaptured_A,
             start && !start_header |-> entry_trial_q == (ERASURE_EN ? $past(trials_i, 1)[profile_id]
                                                                     : '0))
  `TK_COVER(WaitForDelayRoom_C, active_q && dec_in_tvalid_i && !src_frame_q && alloc_valid_i
                                && !stage_start_q && !delay_room)

endmodule
