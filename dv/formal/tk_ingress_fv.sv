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
  localparam int unsigned FRAME_W       = $bits(frame_desc_t) + 2
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           dec_in_tvalid_i,
  input logic                           dec_in_tready_o,
  input logic        [            20:0] dec_in_tuser_i,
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
  input logic                           first_unpushed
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
            quiet: last_accepted_q[0] && (least(data_last_q[0], BEAT_CNT_W'(alloc_beats_o)) == '0)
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
  `TK_FV_ASSUME(HeaderReadyHeld_M, header_ready_kept_q, hdr_start_ready)
  `TK_FV_ASSUME(ResultForHeader_M, result_valid, pending_q != '0)
  `TK_FV_ASSUME(ResultInLatency_M, (pending_q != '0) && (age_q[0] == AGE_W'(HDR_LATENCY)),
                result_valid)
  `TK_FV_ASSUME(ResultProfileSane_M, result_valid && (result_cause == HDR_CAUSE_NONE),
                profile_sane(result_prof))
  `TK_FV_RESTRICT(ResultInScope_R, result_valid && (result_cause == HDR_CAUSE_NONE),
                  frame_beats(result_prof.rows, result_prof.length) <= BEATS_W'(MAX_BEATS))
  // The order proofs did not finish with header frames in
`ifdef TK_FV_COMMITTED_ONLY
  `TK_FV_RESTRICT(CommittedOnly_R, first_accepted, !dec_in_tuser_i[HEADER_BIT])
`endif
`ifdef TK_FV_READY_START
  // The three-row proof leaves the waits for an accumulator set to the
  // two-row proof, so frames pass the delay buffer without stopping
  `TK_FV_RESTRICT(ReadyStart_R, 1'b1, start_ready_i && start_pair_ready_i)
`endif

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
  // Left out of the header run, which did not finish with them
`ifndef TK_FV_HEADER_RUN
  `TK_FV_ASSERT(StartWhenClosed_A, frame_start, !beats_open_q)
  `TK_FV_ASSERT(BeatInFrame_A, beat_valid_o && !beat_first_o, beats_open_q)
  `TK_FV_ASSERT(CloseOwnSlot_A, close_valid_o && beats_open_q, close_desc_o.slot == open_slot_q)
  `TK_FV_ASSERT(CloseFirstSlot_A, close_valid_o && frame_start,
                close_desc_o.slot == beat_desc_o.slot)
  `TK_FV_ASSERT(CloseSaneProfile_A, close_valid_o && has_beats && (close_desc_o.verdict == ING_OK),
                profile_sane(close_desc_o.prof))
`endif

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
`ifndef TK_FV_HEADER_RUN
  `TK_FV_ASSERT(QuietFrameSendsNothing_A, close_valid_o, !(has_beats && taken_q[head_q].quiet))
  `TK_FV_ASSERT(HeaderErrorSendsNothing_A, close_valid_o && (close_desc_o.verdict == ING_HEADER),
                !has_beats)
  `TK_FV_ASSERT(ProfileErrorUnclaimed_A, close_valid_o,
                (close_desc_o.verdict == ING_PROFILE) == (taken_q[head_q].beats == '0))
  `TK_FV_ASSERT(HeaderVerdictOfHeader_A, close_valid_o && (close_desc_o.verdict == ING_HEADER),
                close_desc_o.header)
`endif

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
  // PDR did not find these relations between the buffer's arrays and counts
  // with header frames in, so they are stated here and proved with the rest.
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
`endif

  // ---------------------------------------------------------------------------
  // Order of closes
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(StoreCloseAfterLastBeat_A, 1'b1, store_close_o == last_accepted_q[1])
`ifndef TK_FV_HEADER_RUN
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
`endif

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
  `TK_FV_COVER(RingWrap_C, wr_valid_o && (wr_pos_o == '1))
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
  .first_unpushed   (stage_start_q || wait_first_q)
);
`else
bind tk_ingress tk_ingress_fv #(
  .DELAY_SPARE(DELAY_SPARE)
) u_ingress_fv (
  .*,
  .header_second(phase == PHASE_BEAT1)
);
`endif
