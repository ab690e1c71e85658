// =============================================================================
// tk_frame_store_fv.sv : slot and ring ownership of the frame store
// =============================================================================
`include "tk_fv.svh"

module tk_frame_store_fv
  import tk_pkg::*;
#(
  parameter int unsigned FRAMES = 32
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               alloc_valid_o,
  input logic [ SLOT_W-1:0] alloc_slot_o,
  input logic [STORE_W-1:0] alloc_base_o,
  input logic               alloc_take_i,
  input logic [BEATS_W-1:0] alloc_beats_i,
  input logic               close_valid_i,
  input logic               slot_release_valid_i,
  input logic [ SLOT_W-1:0] slot_release_i,
  input logic               release_valid_i,
  input logic               wr_valid_i,
  input logic [STORE_W-1:0] wr_pos_i,
  // Internal state, for the invariants that close the induction
  input logic [  SLOTS-1:0] busy_q,
  input logic [FRAMES-1:0][STORE_W-1:0] base_q,
  input logic [$clog2(FRAMES)-1:0] head_q,
  input logic [$clog2(FRAMES)-1:0] head_next_q,
  input logic [$clog2(FRAMES)-1:0] push_ptr_q,
  input logic [$clog2(FRAMES):0] count_q,
  input logic [  STORE_W:0] wr_ptr_q,
  input logic [  STORE_W:0] wr_next_q,
  input logic [  STORE_W:0] tail_q,
  input logic [  STORE_W:0] claim_q
);

  // The shadow has one entry per entry of the base queue
  localparam int unsigned FRAME_W    = $clog2(FRAMES);
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned LIVE_W     = STORE_W + 2;
  localparam int unsigned ROOM_LIMIT = STORE_BEATS - MAX_BEATS;

  typedef logic [BEAT_CNT_W-1:0] beat_count_t;

  // ---------------------------------------------------------------------------
  // Held slots
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (slot_release_valid_i) begin
        held_q[slot_release_i] <= 1'b0;
      end
      if (alloc_take_i) begin
        held_q[alloc_slot_o] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frames in the ring
  // ---------------------------------------------------------------------------
  // Beats written per frame in arrival order. A write in the clock of a take
  // still belongs to the frame before.
  beat_count_t [FRAMES-1:0] beats_q;
  logic        [FRAME_W-1:0] oldest_q;
  logic        [FRAME_W-1:0] newest_q;
  logic        [  FRAME_W:0] frames_q;
  logic        [ LIVE_W-1:0] live_q;
  logic        [STORE_W-1:0] next_pos_q;
  logic        [STORE_W-1:0] next_pos;
  beat_count_t               newest_beats;
  beat_count_t               oldest_beats;
  logic        [ LIVE_W-1:0] live_d;

  assign newest_beats = beats_q[newest_q];
  assign oldest_beats = beats_q[oldest_q];
  assign next_pos     = wr_valid_i ? next_pos_q + 1'b1 : next_pos_q;

  always_comb begin
    live_d = live_q + LIVE_W'(wr_valid_i);
    if (release_valid_i) begin
      live_d = live_d - LIVE_W'(oldest_beats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q    <= '0;
      oldest_q   <= '0;
      newest_q   <= '1;
      frames_q   <= '0;
      live_q     <= '0;
      next_pos_q <= '0;
    end else begin
      if (wr_valid_i) begin
        beats_q[newest_q] <= newest_beats + 1'b1;
      end
      if (alloc_take_i) begin
        newest_q                 <= newest_q + 1'b1;
        beats_q[newest_q + 1'b1] <= '0;
      end
      if (release_valid_i) begin
        oldest_q <= oldest_q + 1'b1;
      end
      frames_q   <= frames_q + (FRAME_W + 1)'(alloc_take_i) - (FRAME_W + 1)'(release_valid_i);
      live_q     <= live_d;
      next_pos_q <= next_pos;
    end
  end

  // ---------------------------------------------------------------------------
  // Claim of the newest frame
  // ---------------------------------------------------------------------------
  // Beats claimed at the take, and open from the take to the close. A close
  // in the clock of a take belongs to the frame before.
  beat_count_t claim_beats_q;
  logic        open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_beats_q <= '0;
      open_q        <= 1'b0;
    end else begin
      if (close_valid_i) begin
        open_q <= 1'b0;
      end
      if (alloc_take_i) begin
        claim_beats_q <= BEAT_CNT_W'(alloc_beats_i);
        open_q        <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress and egress behaviour
  // ---------------------------------------------------------------------------
  `TK_FV_ASSUME(TakeOffered_M, alloc_take_i, alloc_valid_o)
  `TK_FV_ASSUME(WriteConsecutive_M, wr_valid_i, wr_pos_i == next_pos_q)
  `TK_FV_ASSUME(WriteOwnFrame_M, wr_valid_i, frames_q != '0)
  `TK_FV_ASSUME(WriteBeforeRelease_M, release_valid_i && (frames_q == (FRAME_W + 1)'(1)),
                !wr_valid_i)
  `TK_FV_ASSUME(ClaimAtMostFrame_M, alloc_take_i, alloc_beats_i <= BEATS_W'(MAX_BEATS))
  `TK_FV_ASSUME(WriteOpenFrame_M, wr_valid_i, open_q)
  `TK_FV_ASSUME(WriteInsideClaim_M, wr_valid_i, newest_beats < claim_beats_q)
  `TK_FV_ASSUME(SlotReleaseHeld_M, slot_release_valid_i, held_q[slot_release_i])
  `TK_FV_ASSUME(ReleaseHasFrame_M, release_valid_i, frames_q != '0)
  // A frame leaves the ring at most one egress queue after its slot, so the
  // ring holds at most two frames per slot
  `TK_FV_ASSUME(FramesPerSlot_M, alloc_take_i, int'(frames_q) < 2 * SLOTS)

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  // The slot and ring properties are proved apart, because the slot proof
  // closes without the ring and the ring needs invariants (TK_FV_SLOTS,
  // TK_FV_RING). The simulator checks both.
`ifndef TK_FV_RING
  `TK_FV_ASSERT(OfferSlotRange_A, alloc_valid_o, (SLOT_W + 1)'(alloc_slot_o) < (SLOT_W + 1)'(SLOTS))
  `TK_FV_ASSERT(OfferFreeSlot_A, alloc_valid_o, !held_q[alloc_slot_o])
  `TK_FV_ASSERT(TakeFreeSlot_A, alloc_take_i, !held_q[alloc_slot_o])
`endif

`ifndef TK_FV_SLOTS
  `TK_FV_ASSERT(BaseAfterLastWrite_A, alloc_take_i, alloc_base_o == next_pos)
  `TK_FV_ASSERT(WriteOutsideLive_A, wr_valid_i, live_q < LIVE_W'(STORE_BEATS))
  `TK_FV_ASSERT(FramesBounded_A, 1'b1, frames_q <= (FRAME_W + 1)'(FRAMES))

  // An offer not taken stays, as the ingress assumes (OfferHeld_M)
  logic offer_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_kept_q <= 1'b0;
    end else begin
      offer_kept_q <= alloc_valid_o && !alloc_take_i;
    end
  end

  `TK_FV_ASSERT(OfferHeld_A, offer_kept_q, alloc_valid_o)

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The shadow and the store agree on slots, frames, ring use and the claim,
  // and the bases of queued frames lie apart by their beat counts. They close the
  // k-induction of the ring. The cover run leaves them out (TK_FV_COVER_RUN).
`ifndef TK_FV_COVER_RUN
  logic [STORE_W:0] used;
  logic [STORE_W:0] claimed;
  logic [STORE_W:0] open_beats;
  logic [ FRAMES-1:0] queued;
  logic [STORE_W:0]   offset [FRAMES];

  assign used       = wr_ptr_q - tail_q;
  assign claimed    = claim_q - tail_q;
  assign open_beats = (STORE_W + 1)'(claim_beats_q) - (STORE_W + 1)'(newest_beats);

  `TK_FV_ASSERT(HeldIsBusy_I, 1'b1, held_q == busy_q)
  `TK_FV_ASSERT(FramesQueued_I, 1'b1, frames_q == count_q)
  `TK_FV_ASSERT(OldestAtHead_I, 1'b1, oldest_q == head_q)
  `TK_FV_ASSERT(NewestAfterOldest_I, 1'b1, newest_q == oldest_q + FRAME_W'(frames_q) - 1'b1)
  `TK_FV_ASSERT(HeadNextAhead_I, 1'b1, head_next_q == head_q + 1'b1)
  `TK_FV_ASSERT(WriteNextAhead_I, 1'b1, wr_next_q == wr_ptr_q + 1'b1)
  `TK_FV_ASSERT(NewestAtPush_I, 1'b1, newest_q == push_ptr_q - 1'b1)
  `TK_FV_ASSERT(PositionAtPointer_I, 1'b1, next_pos_q == wr_ptr_q[STORE_W-1:0])
  `TK_FV_ASSERT(TailAtOldest_I, frames_q != '0, tail_q[STORE_W-1:0] == base_q[oldest_q])
  `TK_FV_ASSERT(TailAtWrite_I, frames_q == '0, tail_q == wr_ptr_q)
  `TK_FV_ASSERT(LiveBounded_I, 1'b1, live_q <= LIVE_W'(STORE_BEATS))
  `TK_FV_ASSERT(LiveIsUsed_I, 1'b1, LIVE_W'(used) == live_q)
  `TK_FV_ASSERT(OfferHasQueue_I, alloc_valid_o, frames_q < (FRAME_W + 1)'(FRAMES))
  `TK_FV_ASSERT(OfferInsideRoom_I, alloc_valid_o, LIVE_W'(claimed) <= LIVE_W'(ROOM_LIMIT))
  `TK_FV_ASSERT(ClaimBounded_I, 1'b1, claim_beats_q <= BEAT_CNT_W'(MAX_BEATS))
  `TK_FV_ASSERT(NewestInsideClaim_I, open_q, newest_beats <= claim_beats_q)
  `TK_FV_ASSERT(ClaimAtOpen_I, open_q, claim_q == wr_ptr_q + open_beats)
  `TK_FV_ASSERT(ClaimAtWrite_I, !open_q, claim_q == wr_ptr_q)
  `TK_FV_ASSERT(ClaimCoversWrites_I, 1'b1, LIVE_W'(used) <= LIVE_W'(claimed))
  `TK_FV_ASSERT(ClaimInRing_I, 1'b1, LIVE_W'(claimed) <= LIVE_W'(STORE_BEATS))
  `TK_FV_ASSERT(NewestBeatsBounded_I, 1'b1, newest_beats <= BEAT_CNT_W'(MAX_BEATS))
  `TK_FV_ASSERT(NewestEndsUsed_I, frames_q != '0,
                offset[newest_q] + (STORE_W + 1)'(newest_beats) == used)

  for (genvar frame = 0; frame < FRAMES; frame++) begin : g_frame
    localparam int unsigned NEXT = (frame + 1) % FRAMES;

    logic [STORE_W-1:0] distance;
    logic [FRAME_W-1:0] age;
    logic               older;

    // The distance wraps in the ring before it is widened
    assign distance      = base_q[frame] - tail_q[STORE_W-1:0];
    assign offset[frame] = {1'b0, distance};
    assign age           = FRAME_W'(frame) - oldest_q;
    assign queued[frame] = ((FRAME_W + 1)'(age) < frames_q);
    assign older         = queued[frame] && (FRAME_W'(frame) != newest_q);

    `TK_FV_ASSERT(BeatsBounded_I, queued[frame], beats_q[frame] <= BEAT_CNT_W'(MAX_BEATS))
    `TK_FV_ASSERT(NextFrameAfter_I, older,
                  offset[frame] + (STORE_W + 1)'(beats_q[frame]) == offset[NEXT])
  end
`endif
`endif

  `TK_FV_COVER(WriteBeyondRoom_C, wr_valid_i && (live_q > LIVE_W'(ROOM_LIMIT)))
  `TK_FV_COVER(ShortClaimReturned_C, close_valid_i && !alloc_take_i && open_q &&
               (newest_beats + BEAT_CNT_W'(wr_valid_i) < claim_beats_q))
  `TK_FV_COVER(RingWrap_C, wr_valid_i && (wr_pos_i == STORE_W'(STORE_BEATS - 1)))
  `TK_FV_COVER(AllSlotsHeld_C, &held_q)
  `TK_FV_COVER(QueueWrap_C, alloc_take_i && (newest_q == '1) && (frames_q != '0))

`ifndef FORMAL
  int unsigned takes_seen;
  int unsigned writes_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      takes_seen  <= 0;
      writes_seen <= 0;
    end else begin
      takes_seen  <= takes_seen + 32'(alloc_take_i);
      writes_seen <= writes_seen + 32'(wr_valid_i);
    end
  end

  final begin
    $display("%m: checked %0d slot takes and %0d ring writes", takes_seen, writes_seen);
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

bind tk_frame_store tk_frame_store_fv #(
  .FRAMES(QUEUE_DEPTH)
) u_frame_store_fv (
  .*
);
