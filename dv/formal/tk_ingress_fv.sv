// =============================================================================
// tk_ingress_fv.sv : takes, writes, starts and closes of the ingress
// =============================================================================
`include "tk_fv.svh"

module tk_ingress_fv
  import tk_pkg::*;
#(
  parameter  int unsigned DELAY_SPARE   = 0,
  // Entries of the delay buffer, sized as tk_ingress_delay sizes them
  localparam int unsigned DELAY_DEPTH   = 2 * ((MAX_BEATS + DELAY_SPARE + 3) / 2),
  localparam int unsigned DELAY_PTR_W   = $clog2(DELAY_DEPTH),
  localparam int unsigned DELAY_COUNT_W = $clog2(DELAY_DEPTH + 1),
  localparam int unsigned DELAY_ENTRY_W = LANES + $bits(ingress_e) + 3,
  localparam int unsigned FRAME_DEPTH   = (SLOTS < 8) ? SLOTS : 8,
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAME_DEPTH + 1),
  localparam int unsigned FRAME_PTR_W   = (FRAME_DEPTH > 1) ? $clog2(FRAME_DEPTH) : 1,
  localparam int unsigned FRAME_W       = $bits(frame_desc_t) + 2,
  localparam int unsigned RESULT_W      = 1 + BEATS_W + HDR_FIXED_W + $bits(profile_t)
                                          + $bits(hdr_cause_e)
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           dec_in_tvalid_i,
  input logic                           dec_in_tready_o,
  input logic        [            68:0] dec_in_tuser_i,
  input logic                           dec_in_tlast_i,
  input profile_t    [NUM_PROFILES-1:0] profiles_i,
  input logic        [NUM_PROFILES-1:0] profile_valid_i,
  input logic                           alloc_valid_i,
  input logic        [      SLOT_W-1:0] alloc_slot_i,
  input logic        [     STORE_W-1:0] alloc_base_i,
  input logic                           alloc_take_o,
  input logic        [     BEATS_W-1:0] alloc_beats_o,
  input logic                           wr_valid_o,
  input logic        [     STORE_W-1:0] wr_pos_o,
  input logic                           store_close_o,
  input logic                           start_ready_i,
  input logic                           start_pair_ready_i,
  input logic                           beat_valid_o,
  input logic                           beat_first_o,
  input frame_desc_t                    beat_desc_o,
  input logic                           close_valid_o,
  input frame_desc_t                    close_desc_o,
  input hdr_cfg_t                       hdr_cfg_i,
  input logic                           hdr_start_ready,
  input logic                           header_beat,
  input logic                           header_second,
  input logic                           result_valid,
  input hdr_cause_e                     result_cause,
  input profile_t                       result_prof
`ifdef FORMAL
  ,
  input logic                           delay_entry_full,
  input logic                           delay_entry_write,
  input logic                           delay_frame_full,
  input logic                           delay_frame_write,
  input logic                           delay_result_room,
  input logic                           delay_holding,
  input logic        [DELAY_ENTRY_W-1:0] delay_entries         [DELAY_DEPTH],
  input logic        [   DELAY_PTR_W-1:0] delay_read,
  input logic        [ DELAY_COUNT_W-1:0] delay_count,
  input logic                           push_first_entry,
  input logic                           push_closes_only,
  input logic        [ FRAME_COUNT_W-1:0] delay_reserved,
  input logic        [ FRAME_COUNT_W-1:0] delay_frames,
  input logic        [ FRAME_COUNT_W-1:0] delay_results,
  input logic        [       FRAME_W-1:0] delay_frame_mem       [FRAME_DEPTH],
  input logic        [   FRAME_PTR_W-1:0] delay_frame_read,
  input logic                           header_unpushed,
  input logic                           first_unpushed,
  input logic        [   DELAY_PTR_W-1:0] delay_write,
  input logic                           delay_entry_read,
  input logic        [   FRAME_PTR_W-1:0] delay_frame_write_ptr,
  input logic                           delay_frame_out,
  input logic        [     BEATS_W-1:0] delay_sent,
  input logic                           delay_header,
  input hdr_cause_e                     delay_cause,
  input logic        [   FRAME_PTR_W-1:0] result_write_ptr,
  input logic        [   FRAME_PTR_W-1:0] result_read_ptr,
  input logic                           result_pop,
  input logic        [      RESULT_W-1:0] result_mem            [FRAME_DEPTH],
  input frame_desc_t                    ingress_desc,
  input logic        [       SEQ_W-1:0] ingress_seq,
  input logic        [     BEATS_W-1:0] ingress_sent,
  input logic                           ingress_in_frame,
  input logic                           ingress_discard,
  input logic                           ingress_wait_first,
  input logic                           stage_valid,
  input logic                           stage_start,
  input logic                           stage_last,
  input logic                           ingress_decode,
  input logic        [     BEATS_W-1:0] ingress_beats,
  input logic                           ingress_active,
  input logic                           source_frame,
  input logic        [     STORE_W-1:0] store_next,
  input logic        [     BEATS_W-1:0] delay_total,
  input logic                           delay_discard,
  input logic        [             1:0] ingress_phase,
  input logic                           ingress_decoded
`endif
);

  // Takes wait for their close in a queue of one entry per slot, because a
  // frame holds its slot from the take to the close and beyond
  localparam int unsigned PTR_W      = SLOT_W;
  localparam int unsigned DEPTH      = 1 << PTR_W;
  localparam int unsigned CNT_W      = PTR_W + 1;
  localparam int unsigned BEAT_CNT_W  = $clog2(MAX_BEATS + 1);
  localparam int unsigned NUMBER_W    = 4;
  localparam int unsigned HEADER_BIT  = 20;
  localparam int unsigned PROFILE_LSB = 16;
  localparam int unsigned AGE_W       = $clog2(HDR_LATENCY + 1);
  localparam int unsigned PENDING_W   = $clog2(SLOTS + 1);

  typedef logic [BEAT_CNT_W-1:0] beat_count_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    slot_t              slot;
    logic [STORE_W-1:0] base;
    beat_count_t        beats;
    logic               quiet;
    logic               decode;
  } take_t;

  function automatic logic profile_sane(input profile_t prof);
    logic sane;
    sane = (prof.rows != '0) && (prof.rows <= ROWS_W'(MAX_ROWS))
           && (prof.length >= COL_W'(MIN_LENGTH)) && (prof.policy != POLICY_BAD);
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < prof.rows) begin
        sane = sane && (prof.dim[r] != '0) && (prof.dim[r] < prof.length)
               && (prof.length - prof.dim[r] <= COL_W'(MAX_PARITY));
      end
    end
    return sane;
  endfunction

  function automatic beat_count_t least(input beat_count_t a, input beat_count_t b);
    return (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Source frames
  // ---------------------------------------------------------------------------
  logic       in_fire;
  logic       source_open_q;
  logic       first_accepted;
  logic       last_accepted;
  logic [1:0] first_accepted_q;
  logic [1:0] last_accepted_q;
  logic       ready_kept_q;
  logic       pair_kept_q;
  logic       frame_start;

  assign in_fire        = dec_in_tvalid_i && dec_in_tready_o;
  assign first_accepted = in_fire && !source_open_q;
  assign last_accepted  = in_fire && dec_in_tlast_i;
  assign frame_start    = beat_valid_o && beat_first_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_open_q    <= 1'b0;
      first_accepted_q <= '0;
      last_accepted_q  <= '0;
      ready_kept_q     <= 1'b0;
      pair_kept_q      <= 1'b0;
    end else begin
      if (in_fire) begin
        source_open_q <= !dec_in_tlast_i;
      end
      first_accepted_q <= {first_accepted_q[0], first_accepted};
      last_accepted_q  <= {last_accepted_q[0], last_accepted};
      // A free accumulator set stays free until a frame starts, and with
      // both free one is left after a start
      ready_kept_q     <= start_ready_i && !frame_start;
      pair_kept_q      <= start_pair_ready_i && frame_start;
    end
  end

  // Claim and data beats of each source frame
  // A header frame with HDR_CFG.ENABLE set sends its first two beats to the
  // header decoder, so its data beats start at the third.
  logic [PROF_W-1:0] in_profile_id;
  logic              in_header;
  logic              in_decode;
  beat_count_t       in_claim;
  beat_count_t       claim_expect_q;
  logic              decode_expect_q;
  logic [1:0]        skip_q;
  beat_count_t       data_q;
  beat_count_t       data_now;
  beat_count_t       data_last_q [2];

  assign in_profile_id = dec_in_tuser_i[PROFILE_LSB+:PROF_W];
  assign in_header     = dec_in_tuser_i[HEADER_BIT];
  assign in_decode     = in_header && hdr_cfg_i.enable;

  always_comb begin
    if (in_decode) begin
      in_claim = BEAT_CNT_W'(MAX_BEATS);
    end else if (!in_header && profile_valid_i[in_profile_id]) begin
      in_claim = BEAT_CNT_W'(frame_beats(profiles_i[in_profile_id].rows,
                                         profiles_i[in_profile_id].length));
    end else begin
      in_claim = '0;
    end
  end

  always_comb begin
    if (!source_open_q) begin
      data_now = in_decode ? '0 : BEAT_CNT_W'(1);
    end else if ((skip_q != '0) || (data_q == BEAT_CNT_W'(MAX_BEATS))) begin
      data_now = data_q;
    end else begin
      data_now = data_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_expect_q  <= '0;
      decode_expect_q <= 1'b0;
      skip_q          <= '0;
      data_q          <= '0;
      data_last_q     <= '{default: '0};
    end else begin
      if (first_accepted) begin
        claim_expect_q  <= in_claim;
        decode_expect_q <= in_decode;
      end
      if (in_fire) begin
        data_q <= data_now;
        if (!source_open_q) begin
          skip_q <= in_decode ? 2'd1 : 2'd0;
        end else if (skip_q != '0) begin
          skip_q <= skip_q - 1'b1;
        end
      end
      if (last_accepted) begin
        data_last_q[0] <= data_now;
      end
      data_last_q[1] <= data_last_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Store view
  // ---------------------------------------------------------------------------
  // Same bookkeeping as the store's checker. A write or a close in the clock
  // of a take belongs to the frame before.
  logic               offer_kept_q;
  logic [STORE_W-1:0] next_pos_q;
  logic [STORE_W-1:0] next_pos;
  beat_count_t        newest_beats_q;
  beat_count_t        claim_beats_q;
  logic [STORE_W-1:0] claim_base_q;
  logic               claim_open_q;
  logic               claim_header_q;
  beat_count_t        frame_writes;

  assign next_pos     = wr_valid_o ? next_pos_q + 1'b1 : next_pos_q;
  assign frame_writes = newest_beats_q + BEAT_CNT_W'(wr_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_kept_q   <= 1'b0;
      next_pos_q     <= '0;
      newest_beats_q <= '0;
      claim_beats_q  <= '0;
      claim_base_q   <= '0;
      claim_open_q   <= 1'b0;
      claim_header_q <= 1'b0;
    end else begin
      offer_kept_q <= alloc_valid_i && !alloc_take_o;
      next_pos_q   <= next_pos;
      if (wr_valid_o) begin
        newest_beats_q <= newest_beats_q + 1'b1;
      end
      if (store_close_o) begin
        claim_open_q <= 1'b0;
      end
      if (alloc_take_o) begin
        newest_beats_q <= '0;
        claim_beats_q  <= BEAT_CNT_W'(alloc_beats_o);
        claim_base_q   <= alloc_base_i;
        claim_open_q   <= 1'b1;
        claim_header_q <= decode_expect_q;
      end
    end
  end

  // Frames closed at the store and not yet towards the syndrome unit, which
  // the delay buffer can hold back
  logic [PTR_W:0] store_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_ahead_q <= '0;
    end else begin
      store_ahead_q <= store_ahead_q + (PTR_W + 1)'(store_close_o) - (PTR_W + 1)'(close_valid_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Syndrome unit view
  // ---------------------------------------------------------------------------
  // Open from the first beat to the close, as the syndrome unit's checker
  // keeps it. A close in the clock of a first beat ends that frame.
  logic        beats_open_q;
  slot_t       open_slot_q;
  beat_count_t open_beats_q;
  logic        has_beats;

  assign has_beats = beats_open_q || frame_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_open_q <= 1'b0;
      open_slot_q  <= '0;
      open_beats_q <= '0;
    end else begin
      if (close_valid_o) begin
        beats_open_q <= 1'b0;
      end else if (frame_start) begin
        beats_open_q <= 1'b1;
      end
      if (frame_start) begin
        open_slot_q <= beat_desc_o.slot;
      end
      if (beat_valid_o) begin
        open_beats_q <= (frame_start ? '0 : open_beats_q) + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Takes waiting for their close
  // ---------------------------------------------------------------------------
  take_t [   DEPTH-1:0] taken_q;
  logic  [   PTR_W-1:0] head_q;
  logic  [   CNT_W-1:0] count_q;
  logic                 started_q;
  logic  [         1:0] turns_q;
  logic  [NUMBER_W-1:0] closes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      head_q    <= '0;
      count_q   <= '0;
      started_q <= 1'b0;
      turns_q   <= '0;
      closes_q  <= '0;
    end else begin
      // A frame that writes nothing is marked quiet once its last beat is
      // staged, which for a one-beat frame is the clock of its take
      if (alloc_take_o) begin
        taken_q[head_q + PTR_W'(count_q)] <= '{
            slot: alloc_slot_i,
            base: alloc_base_i,
            beats: BEAT_CNT_W'(alloc_beats_o),
            quiet: last_accepted_q[0] && (least(data_last_q[0], BEAT_CNT_W'(alloc_beats_o)) == '0),
            decode: decode_expect_q
        };
      end else if (last_accepted_q[0] && (count_q != '0)
                   && (least(data_last_q[0], claim_beats_q) == '0)) begin
        taken_q[head_q + PTR_W'(count_q) - 1'b1].quiet <= 1'b1;
      end
      if (close_valid_o) begin
        head_q <= head_q + 1'b1;
      end
      if (close_valid_o && (head_q == '1) && (turns_q != '1)) begin
        turns_q <= turns_q + 1'b1;
      end
      count_q  <= count_q + CNT_W'(alloc_take_o) - CNT_W'(close_valid_o);
      closes_q <= closes_q + NUMBER_W'(close_valid_o);

      // First beat seen for the oldest take
      if (frame_start) begin
        started_q <= 1'b1;
      end
      if (close_valid_o) begin
        started_q <= 1'b0;
      end
    end
  end

  // Turns of the ring position
  logic       ring_wrap;
  logic [1:0] ring_turns_q;

  assign ring_wrap = wr_valid_o && (wr_pos_o == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_turns_q <= '0;
    end else if (ring_wrap && (ring_turns_q != '1)) begin
      ring_turns_q <= ring_turns_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Header decoder view
  // ---------------------------------------------------------------------------
  // Headers sent and not yet answered, oldest first, each with the clocks
  // since its beat 1
  logic                         header_first;
  logic                         header_last;
  logic                         header_open_q;
  logic                         header_ready_kept_q;
  logic [PENDING_W-1:0]         pending_q;
  logic [PENDING_W-1:0]         pending_kept;
  logic [PENDING_W-1:0]         pending;
  logic [SLOTS-1:0][AGE_W-1:0]  age_q;
  logic [SLOTS-1:0][AGE_W-1:0]  age_shifted;

  assign header_first = header_beat && !header_second;
  assign header_last  = header_beat && header_second;
  assign pending_kept = pending_q - PENDING_W'(result_valid);
  assign pending      = pending_kept + PENDING_W'(header_last);

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      if (!result_valid) begin
        age_shifted[i] = age_q[i];
      end else if (i + 1 < SLOTS) begin
        age_shifted[i] = age_q[i+1];
      end else begin
        age_shifted[i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_open_q       <= 1'b0;
      header_ready_kept_q <= 1'b0;
      pending_q           <= '0;
      age_q               <= '0;
    end else begin
      if (header_first) begin
        header_open_q <= 1'b1;
      end else if (header_last) begin
        header_open_q <= 1'b0;
      end
      header_ready_kept_q <= hdr_start_ready && !header_first;
      pending_q           <= pending;
      for (int i = 0; i < SLOTS; i++) begin
        if (PENDING_W'(i) >= pending) begin
          age_q[i] <= '0;
        end else if (PENDING_W'(i) == pending_kept) begin
          age_q[i] <= AGE_W'(1);
        end else if (age_shifted[i] != AGE_W'(HDR_LATENCY)) begin
          age_q[i] <= age_shifted[i] + 1'b1;
        end else begin
          age_q[i] <= age_shifted[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store, syndrome unit and register behaviour
  // ---------------------------------------------------------------------------
  logic [NUM_PROFILES-1:0] entry_sane;
  logic [NUM_PROFILES-1:0] entry_in_scope;

  for (genvar entry = 0; entry < NUM_PROFILES; entry++) begin : g_entry
    assign entry_sane[entry]     = !profile_valid_i[entry] || profile_sane(profiles_i[entry]);
    assign entry_in_scope[entry] = !profile_valid_i[entry]
                                   || (frame_beats(profiles_i[entry].rows, profiles_i[entry].length)
                                       <= BEATS_W'(MAX_BEATS));
  end

  `TK_FV_ASSUME(OfferHeld_M, offer_kept_q, alloc_valid_i)
  `TK_FV_ASSUME(BaseAtNextWrite_M, alloc_take_o, alloc_base_i == next_pos)
  `TK_FV_ASSUME(StartReadyKept_M, ready_kept_q || pair_kept_q, start_ready_i)
  `TK_FV_ASSUME(PairReadyWithReady_M, start_pair_ready_i, start_ready_i)
  // A slot is held from its take until after the close
  `TK_FV_ASSUME(SlotHeldToClose_M, alloc_valid_i, count_q < CNT_W'(SLOTS))
  `TK_FV_ASSUME(ProfileSane_M, 1'b1, &entry_sane)
  // At the shipped size every committed profile fits MAX_BEATS
  `TK_FV_RESTRICT(ProfileInScope_R, 1'b1, &entry_in_scope)

  // Header decoder contract
  // The decoder answers at exactly HDR_LATENCY clocks. Any clock up to that
  // is allowed here, so the proof does not rest on the exact figure.
  // HeaderReadyHeld_M is StartReadyHeld_A of tk_hdr_decoder_fv, with the
  // same register.
  `TK_FV_ASSUME(HeaderReadyHeld_M, header_ready_kept_q, hdr_start_ready)
  `TK_FV_ASSUME(ResultForHeader_M, result_valid, pending_q != '0)
  `TK_FV_ASSUME(ResultInLatency_M, (pending_q != '0) && (age_q[0] == AGE_W'(HDR_LATENCY)),
                result_valid)
  `TK_FV_ASSUME(ResultProfileSane_M, result_valid && (result_cause == HDR_CAUSE_NONE),
                profile_sane(result_prof))
  `TK_FV_RESTRICT(ResultInScope_R, result_valid && (result_cause == HDR_CAUSE_NONE),
                  frame_beats(result_prof.rows, result_prof.length) <= BEATS_W'(MAX_BEATS))

  // ---------------------------------------------------------------------------
  // Takes and writes, as the store assumes them
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(TakeOffered_A, alloc_take_o, alloc_valid_i)
  `TK_FV_ASSERT(TakeAfterFirstBeat_A, 1'b1, alloc_take_o == first_accepted_q[0])
  `TK_FV_ASSERT(ClaimAtMostFrame_A, alloc_take_o, alloc_beats_o <= BEATS_W'(MAX_BEATS))
  `TK_FV_ASSERT(WriteConsecutive_A, wr_valid_o, wr_pos_o == next_pos_q)
  `TK_FV_ASSERT(WriteOpenFrame_A, wr_valid_o, claim_open_q)
  `TK_FV_ASSERT(WriteInsideClaim_A, wr_valid_o, newest_beats_q < claim_beats_q)
  `TK_FV_ASSERT(FirstWriteAtBase_A, wr_valid_o && (newest_beats_q == '0), wr_pos_o == claim_base_q)
  `TK_FV_ASSERT(StoreCloseOpenFrame_A, store_close_o, claim_open_q)
  `TK_FV_ASSERT(ClaimOfProfile_A, alloc_take_o, BEAT_CNT_W'(alloc_beats_o) == claim_expect_q)
  `TK_FV_ASSERT(WritesOfFrame_A, store_close_o,
                frame_writes == least(data_last_q[1], claim_beats_q))

  // ---------------------------------------------------------------------------
  // Starts, beats and closes, as the syndrome unit assumes them
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(StartWhenReady_A, frame_start, start_ready_i)
  `TK_FV_ASSERT(FirstOnBeat_A, beat_first_o, beat_valid_o)
  `TK_FV_ASSERT(StartWhenClosed_A, frame_start, !beats_open_q)
  `TK_FV_ASSERT(BeatInFrame_A, beat_valid_o && !beat_first_o, beats_open_q)
  `TK_FV_ASSERT(CloseOwnSlot_A, close_valid_o && beats_open_q, close_desc_o.slot == open_slot_q)
  `TK_FV_ASSERT(CloseFirstSlot_A, close_valid_o && frame_start,
                close_desc_o.slot == beat_desc_o.slot)
  `TK_FV_ASSERT(CloseSaneProfile_A, close_valid_o && has_beats && (close_desc_o.verdict == ING_OK),
                profile_sane(close_desc_o.prof))

  // ---------------------------------------------------------------------------
  // Header beats, as the header decoder assumes them
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(HeaderStartWhenReady_A, header_first, hdr_start_ready)
  `TK_FV_ASSERT(HeaderFirstWhenClosed_A, header_first, !header_open_q)
  `TK_FV_ASSERT(HeaderSecondWhenOpen_A, header_last, header_open_q)
  `TK_FV_ASSERT(HeadersBounded_A, header_last, pending_kept < PENDING_W'(SLOTS))

  // ---------------------------------------------------------------------------
  // Discarded frames
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(QuietFrameSendsNothing_A, close_valid_o, !(has_beats && taken_q[head_q].quiet))
  `TK_FV_ASSERT(HeaderErrorSendsNothing_A, close_valid_o && (close_desc_o.verdict == ING_HEADER),
                !has_beats)
  `TK_FV_ASSERT(ProfileErrorUnclaimed_A, close_valid_o,
                (close_desc_o.verdict == ING_PROFILE) == (taken_q[head_q].beats == '0))
  `TK_FV_ASSERT(HeaderVerdictOfHeader_A, close_valid_o && (close_desc_o.verdict == ING_HEADER),
                close_desc_o.header)

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Delay buffer room
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(DelayEntryRoom_A, delay_entry_write, !delay_entry_full)
  `TK_FV_ASSERT(DelayFrameRoom_A, delay_frame_write, !delay_frame_full)
  `TK_FV_ASSERT(DelayResultRoom_A, result_valid, delay_result_room)

  // ---------------------------------------------------------------------------
  // Delay buffer invariants
  // ---------------------------------------------------------------------------
  // A header frame's first entry is sent without waiting for an accumulator
  // set when it carries no beat, so such an entry must carry an error.
  localparam int unsigned FIRST_BIT   = 0;
  localparam int unsigned BEAT_BIT    = 1;
  localparam int unsigned VERDICT_LSB = 3;

  logic [DELAY_DEPTH-1:0] entry_live;
  logic [DELAY_DEPTH-1:0] entry_sound;

  for (genvar entry = 0; entry < DELAY_DEPTH; entry++) begin : g_delay_entry
    logic [DELAY_PTR_W:0] offset;

    assign offset = (entry >= delay_read) ? (DELAY_PTR_W + 1)'(entry - delay_read)
                    : (DELAY_PTR_W + 1)'(entry + DELAY_DEPTH - delay_read);
    assign entry_live[entry]  = offset < (DELAY_PTR_W + 1)'(delay_count);
    assign entry_sound[entry] = !delay_entries[entry][FIRST_BIT] || delay_entries[entry][BEAT_BIT]
                                || (delay_entries[entry][VERDICT_LSB+:$bits(ingress_e)] != ING_OK);
  end

  `TK_FV_ASSERT(DelayReadInRange_I, 1'b1, 32'(delay_read) < DELAY_DEPTH)
  `TK_FV_ASSERT(FramesReserved_I, 1'b1,
                32'(delay_reserved) == 32'(delay_frames) + 32'(first_unpushed))
  `TK_FV_ASSERT(ReserveBounded_I, 1'b1, 32'(delay_reserved) <= FRAME_DEPTH)
  `TK_FV_ASSERT(HeadersReserved_I, 1'b1,
                32'(pending_q) + 32'(delay_results) <= 32'(delay_reserved))

  // Every header sent and every result waiting belongs to a decoded frame
  // that has not left the frame queue
  logic [FRAME_DEPTH-1:0] frame_decoded;

  for (genvar place = 0; place < FRAME_DEPTH; place++) begin : g_delay_frame
    logic [FRAME_PTR_W:0] offset;

    assign offset = (place >= delay_frame_read) ? (FRAME_PTR_W + 1)'(place - delay_frame_read)
                    : (FRAME_PTR_W + 1)'(place + FRAME_DEPTH - delay_frame_read);
    assign frame_decoded[place] = (offset < (FRAME_PTR_W + 1)'(delay_frames))
                                  && delay_frame_mem[place][FRAME_W-1];
  end

  `TK_FV_ASSERT(HeadersOwned_I, 1'b1,
                32'(pending_q) + 32'(delay_results) == $countones(frame_decoded)
                + 32'(header_unpushed))
  `TK_FV_ASSERT(FirstPushSound_I, push_first_entry && push_closes_only, 1'b0)
  `TK_FV_ASSERT(FirstEntrySound_I, 1'b1, &(~entry_live | entry_sound))

  // ---------------------------------------------------------------------------
  // Delay buffer against the takes
  // ---------------------------------------------------------------------------
  // Every take not yet closed towards the syndrome unit is in exactly one
  // place, oldest first: the buffer's output frame (first entry left, close
  // not yet out), the frame queue, or the ingress before its first push.
  // The entries of each frame follow its first entry, so an entry's take is
  // counted by the first entries up to it.
  localparam int unsigned LAST_BIT = 2;

  logic                   head_first;
  logic                   out_open;
  logic                   out_held;
  logic [FRAME_COUNT_W:0] out_frames;
  logic [DELAY_DEPTH-1:0] entry_first;

  assign head_first = delay_entries[delay_read][FIRST_BIT];
  assign out_open   = (delay_count != '0) ? !head_first : (ingress_in_frame && !ingress_wait_first);
  assign out_held   = out_open || close_valid_o;
  assign out_frames = (FRAME_COUNT_W + 1)'(out_held);

  take_t newest_take;

  assign newest_take = taken_q[head_q + PTR_W'(count_q) - 1'b1];

  for (genvar entry = 0; entry < DELAY_DEPTH; entry++) begin : g_entry_first
    assign entry_first[entry] = delay_entries[entry][FIRST_BIT];
  end

  // Take and claim of each live entry, in buffer order
  logic [DELAY_DEPTH-1:0]              order_live;
  logic [DELAY_DEPTH-1:0][PTR_W-1:0]   order_take;
  logic [DELAY_DEPTH-1:0][CNT_W-1:0]   order_rank;
  logic [DELAY_DEPTH-1:0]              order_beat;
  logic [DELAY_DEPTH-1:0]              order_first;
  logic [DELAY_DEPTH-1:0]              order_last;
  logic [DELAY_DEPTH-1:0]              order_profile;
  logic [DELAY_DEPTH-1:0]              order_known;
  logic [DELAY_DEPTH-1:0]              order_ok;
  logic [DELAY_DEPTH-1:0]              order_short;
  logic [DEPTH-1:0][BEAT_CNT_W+1:0]    take_beats;
  logic                                tail_last;

  always_comb begin
    logic [CNT_W-1:0] rank;
    int unsigned      place;

    rank       = CNT_W'(out_held);
    take_beats = '0;
    tail_last  = 1'b0;
    for (int k = 0; k < DELAY_DEPTH; k++) begin
      place = 32'(delay_read) + k;
      if (place >= DELAY_DEPTH) begin
        place = place - DELAY_DEPTH;
      end
      order_live[k]    = (DELAY_COUNT_W + 1)'(k) < (DELAY_COUNT_W + 1)'(delay_count);
      order_first[k]   = delay_entries[place][FIRST_BIT];
      order_beat[k]    = delay_entries[place][BEAT_BIT];
      order_last[k]    = delay_entries[place][LAST_BIT];
      order_profile[k] = delay_entries[place][VERDICT_LSB+:$bits(ingress_e)] == ING_PROFILE;
      order_known[k]   = delay_entries[place][VERDICT_LSB+:$bits(ingress_e)] <= ING_PROFILE;
      order_ok[k]      = delay_entries[place][VERDICT_LSB+:$bits(ingress_e)] == ING_OK;
      order_short[k]   = delay_entries[place][VERDICT_LSB+:$bits(ingress_e)] == ING_SHORT;
      if (order_live[k] && order_first[k]) begin
        rank = rank + 1'b1;
      end
      order_rank[k] = rank - 1'b1;
      order_take[k] = head_q + PTR_W'(order_rank[k]);
      if (order_live[k]) begin
        tail_last = order_last[k];
      end
      if (order_live[k] && order_beat[k]) begin
        take_beats[order_take[k]] = take_beats[order_take[k]] + 1'b1;
      end
    end
    if (out_held) begin
      take_beats[head_q] = take_beats[head_q] + (BEAT_CNT_W + 2)'(delay_sent);
    end
  end

  `TK_FV_ASSERT(CountsBounded_I, 1'b1,
                (32'(count_q) <= SLOTS) && (32'(delay_sent) <= MAX_BEATS)
                && (32'(ingress_sent) <= MAX_BEATS) && (32'(delay_count) <= DELAY_DEPTH)
                && (32'(open_beats_q) <= MAX_BEATS))
  `TK_FV_ASSERT(WriteAfterLive_I, 1'b1,
                32'(delay_write) == ((32'(delay_read) + 32'(delay_count)) % DELAY_DEPTH))
  `TK_FV_ASSERT(TailBeforePush_I, delay_count != '0,
                tail_last == !(ingress_in_frame && !ingress_wait_first))
  for (genvar k = 1; k < DELAY_DEPTH; k++) begin : g_chain
    `TK_FV_ASSERT(EntryChain_I, order_live[k], order_first[k] == order_last[k-1])
  end
  // Room for the pushes still to come from the ingress
  `TK_FV_ASSERT(PushesWithRoom_I, 1'b1,
                32'(delay_count) + (ingress_in_frame ? MAX_BEATS + 1 - 32'(ingress_sent) : 0)
                + (stage_start ? MAX_BEATS + 1 : 0) <= DELAY_DEPTH)
  `TK_FV_ASSERT(FrameWriteAfterLive_I, 1'b1,
                32'(delay_frame_write_ptr)
                == ((32'(delay_frame_read) + 32'(delay_frames)) % FRAME_DEPTH))
  `TK_FV_ASSERT(FirstsQueued_I, 1'b1, 32'(delay_frames) == $countones(entry_live & entry_first))
  `TK_FV_ASSERT(TakesInFlight_I, 1'b1,
                32'(count_q) == 32'(out_held) + 32'(delay_frames) + 32'(ingress_wait_first))
  `TK_FV_ASSERT(WaitInFrame_I, ingress_wait_first,
                ingress_in_frame && (ingress_sent == '0) && (ingress_decode || ingress_discard))
  `TK_FV_ASSERT(WaitForFirst_I, ingress_in_frame,
                ingress_wait_first == (ingress_decode ? (ingress_sent == '0)
                                       : (ingress_desc.verdict == ING_PROFILE)))
  `TK_FV_ASSERT(StageOfSource_I, 1'b1,
                (stage_valid ? (stage_start == !ingress_in_frame) : !stage_start)
                && (source_open_q == (stage_valid ? !stage_last : ingress_in_frame))
                && (last_accepted_q[0] == (stage_valid && stage_last))
                && (first_accepted_q[0] == stage_start) && (source_open_q == source_frame))
  `TK_FV_ASSERT(ActiveAfterReset_I, !ingress_active,
                !source_frame && !stage_valid && !ingress_in_frame && (count_q == '0)
                && (delay_count == '0))
  `TK_FV_ASSERT(OutFrameOfTake_I, out_held,
                (close_desc_o.slot == taken_q[head_q].slot)
                && (close_desc_o.base == taken_q[head_q].base)
                && (close_desc_o.seq[NUMBER_W-1:0] == closes_q))
  `TK_FV_ASSERT(IngressFrameOfTake_I, count_q != '0,
                (ingress_desc.slot == taken_q[head_q + PTR_W'(count_q) - 1'b1].slot)
                && (ingress_desc.base == taken_q[head_q + PTR_W'(count_q) - 1'b1].base)
                && (ingress_desc.seq[NUMBER_W-1:0] == closes_q + NUMBER_W'(count_q) - 1'b1))
  `TK_FV_ASSERT(IngressClaim_I, count_q != '0,
                (ingress_decode == newest_take.decode)
                && (32'(newest_take.beats)
                    == (ingress_decode ? MAX_BEATS
                        : ((ingress_desc.header || (ingress_desc.verdict == ING_PROFILE)) ? 0
                           : 32'(ingress_beats)))))
  `TK_FV_ASSERT(IngressDiscard_I, ingress_discard,
                ingress_in_frame && (count_q != '0)
                && (32'(ingress_sent) == 32'(newest_take.beats)))
  `TK_FV_ASSERT(IngressSendsInClaim_I,
                ingress_in_frame && !ingress_discard && !ingress_decode,
                ingress_sent < ingress_beats)
  `TK_FV_ASSERT(StoreClosedTakes_I, 1'b1,
                32'(store_ahead_q) + 32'(store_close_o) == 32'(count_q) - 32'(ingress_in_frame))
  `TK_FV_ASSERT(OutHeaderOfTake_I, out_held,
                (delay_header == taken_q[head_q].decode)
                && (!delay_header || close_desc_o.header)
                && (delay_header || (close_desc_o.verdict <= ING_PROFILE)))
  `TK_FV_ASSERT(OutHeaderCause_I, out_held,
                ((delay_cause == HDR_CAUSE_NONE) || (delay_header && (delay_sent == '0)))
                && ((close_desc_o.verdict != ING_HEADER) || (delay_cause != HDR_CAUSE_NONE)))
  `TK_FV_ASSERT(OutHeaderBeats_I, (out_open || (out_held && (delay_sent != '0))) && delay_header
                                  && (delay_cause == HDR_CAUSE_NONE),
                (32'(delay_total) <= MAX_BEATS) && (delay_sent <= delay_total)
                && (!delay_discard || (delay_sent == delay_total))
                && (!out_open || delay_discard || (delay_sent != delay_total)))
  `TK_FV_ASSERT(IngressHeader_I, count_q != '0,
                (ingress_desc.verdict <= ING_PROFILE)
                && (!ingress_decode || (ingress_desc.header
                                        && (!ingress_in_frame
                                            || (ingress_desc.verdict == ING_OK)))))
  // Header beats of the ingress frame: beat 0 (phase 0), beat 1 (phase 1),
  // then data (phase 2)
  `TK_FV_ASSERT(HeaderPhase_I, 1'b1,
                (header_open_q == (ingress_in_frame && ingress_decode && (ingress_phase == 2'd1)))
                && (!ingress_in_frame
                    || (ingress_decoded == (ingress_decode && (ingress_phase == 2'd2))))
                && (!ingress_in_frame || (ingress_decode != (ingress_phase == 2'd0)))
                && (ingress_phase != 2'd3)
                && (!ingress_in_frame || !ingress_decode || !ingress_discard))
  `TK_FV_ASSERT(IngressNumber_I, 1'b1,
                ingress_seq[NUMBER_W-1:0] == closes_q + NUMBER_W'(count_q))

  for (genvar place = 0; place < FRAME_DEPTH; place++) begin : g_frame_take
    logic [FRAME_PTR_W:0] offset;
    frame_desc_t          desc;
    logic [PTR_W-1:0]     take;
    logic                 queued;
    logic                 header;
    logic                 decoded;

    assign offset  = (place >= delay_frame_read) ? (FRAME_PTR_W + 1)'(place - delay_frame_read)
                     : (FRAME_PTR_W + 1)'(place + FRAME_DEPTH - delay_frame_read);
    assign desc    = frame_desc_t'(delay_frame_mem[place][$bits(frame_desc_t)-1:0]);
    assign take    = head_q + PTR_W'(out_frames) + PTR_W'(offset);
    assign queued  = offset < (FRAME_PTR_W + 1)'(delay_frames);
    assign header  = delay_frame_mem[place][FRAME_W-2];
    assign decoded = delay_frame_mem[place][FRAME_W-1];

    `TK_FV_ASSERT(QueuedFrameOfTake_I, queued,
                  (desc.slot == taken_q[take].slot) && (desc.base == taken_q[take].base)
                  && (desc.seq[NUMBER_W-1:0] == closes_q + NUMBER_W'(out_frames)
                      + NUMBER_W'(offset)))
    `TK_FV_ASSERT(QueuedClaim_I, queued,
                  ((desc.verdict == ING_PROFILE) == (taken_q[take].beats == '0))
                  && (header == taken_q[take].decode))
    `TK_FV_ASSERT(QueuedShape_I, queued,
                  (desc.verdict <= ING_PROFILE) && (!decoded || header) && (!header || desc.header)
                  && (!header || (((desc.verdict != ING_OK) || decoded)
                                  && ((desc.verdict == ING_OK) || (desc.verdict == ING_SHORT)))))
    `TK_FV_ASSERT(QueuedProfileSane_I, queued && !header && (desc.verdict != ING_PROFILE),
                  profile_sane(desc.prof))
  end

  // Beats: sent by the buffer for the output frame, live in the buffer, and
  // pushed by the ingress for its newest frame
  `TK_FV_ASSERT(BeatsOpen_I, 1'b1,
                beats_open_q == (out_held && (delay_sent != '0) && !frame_start))
  `TK_FV_ASSERT(StartedOpen_I, 1'b1, started_q == beats_open_q)
  `TK_FV_ASSERT(OpenSlot_I, beats_open_q, open_slot_q == close_desc_o.slot)
  `TK_FV_ASSERT(BeatOfOutFrame_I, beat_valid_o, out_held)
  `TK_FV_ASSERT(OpenBeatsSent_I, out_held,
                32'(delay_sent) == (beat_valid_o ? (frame_start ? 1 : 32'(open_beats_q) + 1)
                                    : (beats_open_q ? 32'(open_beats_q) : 0)))
  `TK_FV_ASSERT(SilentOutFrame_I, out_open && (delay_sent == '0),
                delay_header && (delay_cause != HDR_CAUSE_NONE))
  `TK_FV_ASSERT(IngressSentInClaim_I, count_q != '0,
                32'(ingress_sent) <= 32'(taken_q[head_q + PTR_W'(count_q) - 1'b1].beats))
  // A header frame's beats past its profile, or after a header error, are
  // dropped by the buffer unsent
  logic out_drops;

  assign out_drops = out_held && delay_header && (delay_discard || (delay_cause != HDR_CAUSE_NONE));

  `TK_FV_ASSERT(IngressBeatsKept_I, count_q != '0,
                (32'(take_beats[head_q + PTR_W'(count_q) - 1'b1]) <= 32'(ingress_sent))
                && ((out_drops && (count_q == CNT_W'(1)))
                    || (32'(take_beats[head_q + PTR_W'(count_q) - 1'b1]) == 32'(ingress_sent))))

  for (genvar take = 0; take < DEPTH; take++) begin : g_take_beats
    logic [PTR_W-1:0] offset;

    assign offset = PTR_W'(take) - head_q;

    `TK_FV_ASSERT(BeatsInClaim_I, CNT_W'(offset) < count_q,
                  (32'(take_beats[take]) <= 32'(taken_q[take].beats))
                  && (32'(taken_q[take].beats) <= MAX_BEATS)
                  && (!taken_q[take].decode || (32'(taken_q[take].beats) == MAX_BEATS))
                  && (!taken_q[take].quiet || (take_beats[take] == '0)))
  end

  // Each live entry against its frame and take
  for (genvar k = 0; k < DELAY_DEPTH; k++) begin : g_entry_take
    logic [FRAME_PTR_W:0] frame_offset;
    logic [FRAME_PTR_W:0] frame_place;
    logic [FRAME_W-1:0]   frame;

    assign frame_offset = (FRAME_PTR_W + 1)'(order_rank[k]) - (FRAME_PTR_W + 1)'(out_held);
    assign frame_place  = (32'(delay_frame_read) + 32'(frame_offset) >= FRAME_DEPTH)
                          ? (FRAME_PTR_W + 1)'(32'(delay_frame_read) + 32'(frame_offset) - FRAME_DEPTH)
                          : (FRAME_PTR_W + 1)'(32'(delay_frame_read) + 32'(frame_offset));
    assign frame        = delay_frame_mem[frame_place[FRAME_PTR_W-1:0]];

    `TK_FV_ASSERT(FirstEntryOfFrame_I, order_live[k] && order_first[k],
                  !frame[FRAME_W-2] || frame[FRAME_W-1] || !order_beat[k])
    // Header frames push their data beats as OK, and a frame that ends in
    // its header beats pushes one short close
    `TK_FV_ASSERT(EntryOfHeader_I, order_live[k] && taken_q[order_take[k]].decode,
                  order_ok[k] || (order_first[k] && order_last[k] && !order_beat[k]
                                  && order_short[k]))
    `TK_FV_ASSERT(CloseOnlyAfterBeats_I,
                  order_live[k] && !order_first[k] && !order_beat[k]
                  && taken_q[order_take[k]].decode,
                  (32'(take_beats[order_take[k]]) == MAX_BEATS)
                  || ((order_rank[k] == '0) && out_drops))
    `TK_FV_ASSERT(EntryShape_I, order_live[k],
                  (order_beat[k] || order_last[k]) && order_known[k])
    // Profile errors push one entry, their close, and carry no claim
    `TK_FV_ASSERT(EntryProfileOfClaim_I, order_live[k],
                  (order_profile[k] == (taken_q[order_take[k]].beats == '0))
                  && (!order_profile[k] || (order_first[k] && order_last[k] && !order_beat[k])))
  end

  `TK_FV_ASSERT(OutProfileOfClaim_I, out_held,
                (close_desc_o.verdict == ING_PROFILE) == (taken_q[head_q].beats == '0))
  `TK_FV_ASSERT(IngressProfileOfClaim_I, count_q != '0,
                ((ingress_desc.verdict == ING_PROFILE)
                 == (taken_q[head_q + PTR_W'(count_q) - 1'b1].beats == '0))
                && (ingress_desc.header || (ingress_desc.verdict == ING_PROFILE)
                    || profile_sane(ingress_desc.prof)))
  `TK_FV_ASSERT(IngressProfileDiscards_I,
                ingress_in_frame && (ingress_desc.verdict == ING_PROFILE),
                ingress_discard && ingress_wait_first)
  `TK_FV_ASSERT(OutProfileSane_I, out_held && (delay_sent != '0), profile_sane(close_desc_o.prof))

  // ---------------------------------------------------------------------------
  // Writes against the source frame
  // ---------------------------------------------------------------------------
  // Data beats of the frame at the stage, counted as the beats leave it
  logic        fire_q;
  logic        stage_data_q;
  beat_count_t fired_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q       <= 1'b0;
      stage_data_q <= 1'b0;
      fired_data_q <= '0;
    end else begin
      fire_q       <= in_fire;
      stage_data_q <= in_fire && (data_now != (source_open_q ? data_q : '0));
      if (fire_q) begin
        fired_data_q <= (first_accepted_q[0] ? '0 : fired_data_q) + BEAT_CNT_W'(stage_data_q);
      end
    end
  end

  `TK_FV_ASSERT(StageFired_I, 1'b1, fire_q == stage_valid)
  `TK_FV_ASSERT(DecodeExpect_I, !stage_start && (source_open_q || ingress_in_frame),
                decode_expect_q == ingress_decode)
  `TK_FV_ASSERT(DataBounded_I, 1'b1,
                (32'(data_q) <= MAX_BEATS) && (32'(fired_data_q) <= MAX_BEATS)
                && (!ingress_in_frame || !ingress_decode || (ingress_phase == 2'd2)
                    || (fired_data_q == '0)))
  `TK_FV_ASSERT(SkipHeader_I, (skip_q != '0) && source_open_q,
                (skip_q == 2'd1) && decode_expect_q && (data_q == '0)
                && (stage_start || (!stage_valid && ingress_in_frame && (ingress_phase == 2'd1))))
  `TK_FV_ASSERT(SkipAhead_I,
                (stage_start && decode_expect_q && source_open_q)
                || (!stage_valid && ingress_in_frame && ingress_decode && (ingress_phase == 2'd1)),
                source_open_q && (skip_q == 2'd1))
  `TK_FV_ASSERT(StageKind_I, stage_valid,
                stage_start ? (stage_data_q == !decode_expect_q)
                : ((stage_data_q || (32'(fired_data_q) == MAX_BEATS))
                   == (!ingress_decode || (ingress_phase == 2'd2))))
  `TK_FV_ASSERT(DataFired_I, 1'b1,
                data_q == (fire_q ? (first_accepted_q[0] ? '0 : fired_data_q)
                                    + BEAT_CNT_W'(stage_data_q) : fired_data_q))
  `TK_FV_ASSERT(SentOfData_I, count_q != '0,
                ingress_sent == BEATS_W'(least(fired_data_q, newest_take.beats)))
  `TK_FV_ASSERT(LastData_I, last_accepted_q[0], data_last_q[0] == data_q)
  `TK_FV_ASSERT(ClosedData_I, store_close_o, data_last_q[1] == fired_data_q)
  `TK_FV_ASSERT(WritesSent_I, 1'b1,
                32'(newest_beats_q) + 32'(wr_valid_o) == 32'(ingress_sent))
  `TK_FV_ASSERT(ClaimOfNewest_I, count_q != '0,
                (claim_beats_q == newest_take.beats) && (claim_base_q == newest_take.base)
                && (claim_header_q == newest_take.decode))
  `TK_FV_ASSERT(IngressQuiet_I, (count_q != '0) && newest_take.quiet,
                (ingress_sent == '0) && !ingress_in_frame
                && (least(fired_data_q, newest_take.beats) == '0))
  `TK_FV_ASSERT(ClaimOpen_I, 1'b1, claim_open_q == (ingress_in_frame || store_close_o))
  `TK_FV_ASSERT(NextWrite_I, 1'b1, store_next == next_pos)
  `TK_FV_ASSERT(BaseBeforeWrites_I, (count_q != '0) && (ingress_sent == '0),
                store_next == newest_take.base)

  // Results waiting in the FIFO passed the commit checks when good. The
  // trial check is the top bit of an entry, above the beat count.
  `TK_FV_ASSERT(ResultWriteAfterLive_I, 1'b1,
                32'(result_write_ptr) == ((32'(result_read_ptr) + 32'(delay_results)) % FRAME_DEPTH))

  for (genvar place = 0; place < FRAME_DEPTH; place++) begin : g_result
    logic [FRAME_PTR_W:0] offset;
    hdr_cause_e           cause;
    profile_t             prof;

    assign offset = (place >= result_read_ptr) ? (FRAME_PTR_W + 1)'(place - result_read_ptr)
                    : (FRAME_PTR_W + 1)'(place + FRAME_DEPTH - result_read_ptr);
    assign cause  = hdr_cause_e'(result_mem[place][$bits(hdr_cause_e)-1:0]);
    assign prof   = profile_t'(result_mem[place][$bits(hdr_cause_e)+:$bits(profile_t)]);

    `TK_FV_ASSERT(ResultSane_I,
                  (offset < (FRAME_PTR_W + 1)'(delay_results)) && (cause == HDR_CAUSE_NONE),
                  profile_sane(prof) && (32'(result_mem[place][RESULT_W-2-:BEATS_W]) <= MAX_BEATS)
                  && (result_mem[place][RESULT_W-2-:BEATS_W] == frame_beats(prof.rows, prof.length)))
  end

  // ---------------------------------------------------------------------------
  // Pointer turns
  // ---------------------------------------------------------------------------
  logic [1:0] entry_write_turns_q;
  logic [1:0] entry_read_turns_q;
  logic [1:0] frame_write_turns_q;
  logic [1:0] frame_read_turns_q;
  logic [1:0] result_write_turns_q;
  logic [1:0] result_read_turns_q;
  logic       entry_write_wrap;
  logic       entry_read_wrap;
  logic       frame_write_wrap;
  logic       frame_read_wrap;
  logic       result_write_wrap;
  logic       result_read_wrap;

  assign entry_write_wrap  = delay_entry_write && (32'(delay_write) == DELAY_DEPTH - 1);
  assign entry_read_wrap   = delay_entry_read && (32'(delay_read) == DELAY_DEPTH - 1);
  assign frame_write_wrap  = delay_frame_write && (32'(delay_frame_write_ptr) == FRAME_DEPTH - 1);
  assign frame_read_wrap   = delay_frame_out && (32'(delay_frame_read) == FRAME_DEPTH - 1);
  assign result_write_wrap = result_valid && (32'(result_write_ptr) == FRAME_DEPTH - 1);
  assign result_read_wrap  = result_pop && (32'(result_read_ptr) == FRAME_DEPTH - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_write_turns_q  <= '0;
      entry_read_turns_q   <= '0;
      frame_write_turns_q  <= '0;
      frame_read_turns_q   <= '0;
      result_write_turns_q <= '0;
      result_read_turns_q  <= '0;
    end else begin
      entry_write_turns_q  <= entry_write_turns_q + 2'(entry_write_wrap && (entry_write_turns_q != '1));
      entry_read_turns_q   <= entry_read_turns_q + 2'(entry_read_wrap && (entry_read_turns_q != '1));
      frame_write_turns_q  <= frame_write_turns_q + 2'(frame_write_wrap && (frame_write_turns_q != '1));
      frame_read_turns_q   <= frame_read_turns_q + 2'(frame_read_wrap && (frame_read_turns_q != '1));
      result_write_turns_q <= result_write_turns_q
                              + 2'(result_write_wrap && (result_write_turns_q != '1));
      result_read_turns_q  <= result_read_turns_q + 2'(result_read_wrap && (result_read_turns_q != '1));
    end
  end

  `TK_FV_COVER(EntryWriteSecondTurn_C, entry_write_wrap && (entry_write_turns_q == 2'd1))
  `TK_FV_COVER(EntryReadSecondTurn_C, entry_read_wrap && (entry_read_turns_q == 2'd1))
  `TK_FV_COVER(FrameWriteSecondTurn_C, frame_write_wrap && (frame_write_turns_q == 2'd1))
  `TK_FV_COVER(FrameReadSecondTurn_C, frame_read_wrap && (frame_read_turns_q == 2'd1))
  `TK_FV_COVER(ResultWriteSecondTurn_C, result_write_wrap && (result_write_turns_q == 2'd1))
  `TK_FV_COVER(ResultReadSecondTurn_C, result_read_wrap && (result_read_turns_q == 2'd1))
`endif

  // ---------------------------------------------------------------------------
  // Order of closes
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(StoreCloseAfterLastBeat_A, 1'b1, store_close_o == last_accepted_q[1])
  `TK_FV_ASSERT(CloseInTakeOrder_A, close_valid_o,
                (count_q != '0) && (close_desc_o.slot == taken_q[head_q].slot))
  `TK_FV_ASSERT(CloseNumbered_A, close_valid_o, close_desc_o.seq[NUMBER_W-1:0] == closes_q)
  `TK_FV_ASSERT(CloseAfterStoreClose_A, close_valid_o, (store_ahead_q != '0) || store_close_o)
  `TK_FV_ASSERT(StoreAheadOfTakes_A, 1'b1, CNT_W'(store_ahead_q) <= count_q)
  `TK_FV_ASSERT(FirstBeatOfTake_A, frame_start,
                (count_q != '0) && !started_q && (beat_desc_o.slot == taken_q[head_q].slot)
                && (beat_desc_o.base == taken_q[head_q].base))
  `TK_FV_ASSERT(BeatOfTake_A, beat_valid_o, (count_q != '0) && (started_q || frame_start))
  `TK_FV_ASSERT(BeatInsideClaim_A, beat_valid_o,
                (frame_start ? '0 : open_beats_q) < taken_q[head_q].beats)

  `TK_FV_COVER(OneBeatFrame_C, frame_start && close_valid_o)
  `TK_FV_COVER(CloseWithTake_C, close_valid_o && alloc_take_o && wr_valid_o)
  `TK_FV_COVER(ShortClaimClosed_C, close_valid_o && has_beats
               && (newest_beats_q + BEAT_CNT_W'(wr_valid_o) < claim_beats_q))
  `TK_FV_COVER(LongFrameClosed_C, close_valid_o && (close_desc_o.verdict == ING_LONG))
  `TK_FV_COVER(ProfileErrorClosed_C, close_valid_o && (close_desc_o.verdict == ING_PROFILE))
  `TK_FV_COVER(FullFrameClosed_C, close_valid_o && (close_desc_o.verdict == ING_OK)
               && (newest_beats_q + BEAT_CNT_W'(wr_valid_o) == BEAT_CNT_W'(MAX_BEATS)))
  `TK_FV_COVER(TwoRowsClosed_C, close_valid_o && (close_desc_o.verdict == ING_OK)
               && (close_desc_o.prof.rows == ROWS_W'(2)))
  `TK_FV_COVER(RingWrap_C, ring_wrap)
  `TK_FV_COVER(RingSecondTurn_C, ring_wrap && (ring_turns_q == 2'd1))
  `TK_FV_COVER(SecondTurn_C, close_valid_o && (turns_q == 2'd1) && (head_q == '1))
  `TK_FV_COVER(CloseHeldBack_C, close_valid_o && !last_accepted_q[1])
  `TK_FV_COVER(StartHeldBack_C, frame_start && !first_accepted_q[1])

  `TK_FV_COVER(HeaderFrameClosed_C, close_valid_o && close_desc_o.header && has_beats
               && (close_desc_o.verdict == ING_OK))
  `TK_FV_COVER(HeaderHeldBack_C, close_valid_o && close_desc_o.header && has_beats
               && !last_accepted_q[1])
  `TK_FV_COVER(HeaderErrorClosed_C, close_valid_o && (close_desc_o.verdict == ING_HEADER))
  `TK_FV_COVER(ShortHeaderClosed_C, close_valid_o && taken_q[head_q].quiet
               && (taken_q[head_q].beats != '0))
  `TK_FV_COVER(HeaderDisabledClosed_C, close_valid_o && close_desc_o.header
               && (close_desc_o.verdict == ING_PROFILE))
  `TK_FV_COVER(HeaderClaimReturned_C, store_close_o && claim_header_q && (frame_writes != '0)
               && (frame_writes < claim_beats_q))
  `TK_FV_COVER(TwoHeadersPending_C, pending_q == PENDING_W'(2))
`ifdef FORMAL
  if (DELAY_SPARE > 0) begin : g_spare
    `TK_FV_COVER(TakeBehindFrame_C, first_accepted && delay_holding)
  end
`endif

  // Three rows do not divide the 16 lanes, so lane rows wrap between beats
  if (MAX_ROWS > 2) begin : g_row_wrap
    `TK_FV_COVER(RowWrapClosed_C, close_valid_o && (close_desc_o.verdict == ING_OK)
                 && (close_desc_o.prof.rows == ROWS_W'(3)))
  end

`ifndef FORMAL
  int unsigned takes_seen;
  int unsigned closes_seen;
  int unsigned writes_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      takes_seen  <= 0;
      closes_seen <= 0;
      writes_seen <= 0;
    end else begin
      takes_seen  <= takes_seen + 32'(alloc_take_o);
      closes_seen <= closes_seen + 32'(close_valid_o);
      writes_seen <= writes_seen + 32'(wr_valid_o);
    end
  end

  final begin
    $display("%m: checked %0d slot takes, %0d closes and %0d ring writes", takes_seen,
             closes_seen, writes_seen);
  end
`endif

`ifdef FORMAL
  // Reset in the first clock, then none
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end
`endif

endmodule

`ifdef FORMAL
bind tk_ingress tk_ingress_fv #(
  .DELAY_SPARE(DELAY_SPARE)
) u_ingress_fv (
  .*,
  .header_second    (phase == PHASE_BEAT1),
  .delay_entry_full (32'(u_delay.entry_count_q) == u_delay.DEPTH),
  .delay_entry_write(u_delay.entry_write),
  .delay_frame_full (32'(u_delay.frame_count_q) == u_delay.FRAME_DEPTH),
  .delay_frame_write(u_delay.frame_write),
  .delay_result_room(u_delay.result_in_ready),
  .delay_holding    (u_delay.entry_count_q != '0),
  .delay_entries    (u_delay.entry_mem_q),
  .delay_read       (u_delay.entry_rd_q),
  .delay_count      (u_delay.entry_count_q),
  .push_first_entry (push && (start || wait_first_q)),
  .push_closes_only (!push_beat && (push_verdict == ING_OK)),
  .delay_reserved   (u_delay.reserved_q),
  .delay_frames     (u_delay.frame_count_q),
  .delay_results    (u_delay.result_count),
  .delay_frame_mem  (u_delay.frame_mem_q),
  .delay_frame_read (u_delay.frame_rd_q),
  .header_unpushed  (wait_first_q && decoded_q),
  .first_unpushed   (stage_start_q || wait_first_q),
  .delay_write      (u_delay.entry_wr_q),
  .delay_entry_read (u_delay.entry_read),
  .delay_frame_write_ptr(u_delay.frame_wr_q),
  .delay_frame_out  (u_delay.frame_read),
  .delay_sent       (u_delay.count_q),
  .delay_header     (u_delay.header_q),
  .delay_cause      (u_delay.cause_q),
  .result_write_ptr (u_delay.u_result_fifo.wr_ptr_q),
  .result_read_ptr  (u_delay.u_result_fifo.rd_ptr_q),
  .result_pop       (u_delay.result_pop),
  .result_mem       (u_delay.u_result_fifo.mem_q),
  .ingress_desc     (desc_q),
  .ingress_seq      (seq_q),
  .ingress_sent     (sent_q),
  .ingress_in_frame (in_frame_q),
  .ingress_discard  (discard_q),
  .ingress_wait_first(wait_first_q),
  .stage_valid      (stage_valid_q),
  .stage_start      (stage_start_q),
  .stage_last       (stage_q.last),
  .ingress_decode   (decode_q),
  .ingress_beats    (beats_q),
  .ingress_active   (active_q),
  .source_frame     (src_frame_q),
  .store_next       (store_next_q),
  .delay_total      (u_delay.beats_q),
  .delay_discard    (u_delay.discard_q),
  .ingress_phase    (phase_q),
  .ingress_decoded  (decoded_q)
);
`else
bind tk_ingress tk_ingress_fv #(
  .DELAY_SPARE(DELAY_SPARE)
) u_ingress_fv (
  .*,
  .header_second(phase == PHASE_BEAT1)
);
`endif
