// =============================================================================
// tk_ingress_fv.sv : takes, writes, starts and closes of the ingress
// =============================================================================
`include "tk_fv.svh"

module tk_ingress_fv
  import tk_pkg::*;
(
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
  input frame_desc_t                    close_desc_o
);

  // Takes wait for their close in a queue of one entry per slot, because a
  // frame holds its slot from the take to the close and beyond
  localparam int unsigned PTR_W      = SLOT_W;
  localparam int unsigned DEPTH      = 1 << PTR_W;
  localparam int unsigned CNT_W      = PTR_W + 1;
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned NUMBER_W   = 4;
  localparam int unsigned HEADER_BIT = 20;

  typedef logic [BEAT_CNT_W-1:0] beat_count_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    slot_t              slot;
    logic [STORE_W-1:0] base;
    beat_count_t        beats;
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

  assign next_pos = wr_valid_o ? next_pos_q + 1'b1 : next_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_kept_q   <= 1'b0;
      next_pos_q     <= '0;
      newest_beats_q <= '0;
      claim_beats_q  <= '0;
      claim_base_q   <= '0;
      claim_open_q   <= 1'b0;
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
      if (alloc_take_o) begin
        taken_q[head_q + PTR_W'(count_q)] <= '{
            slot: alloc_slot_i,
            base: alloc_base_i,
            beats: BEAT_CNT_W'(alloc_beats_o)
        };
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
  // Header frames are left to simulation, and the header decoder is cut
  `TK_FV_RESTRICT(CommittedOnly_R, first_accepted, !dec_in_tuser_i[HEADER_BIT])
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

  // ---------------------------------------------------------------------------
  // Starts, beats and closes, as the syndrome unit assumes them
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(StartWhenReady_A, frame_start, start_ready_i)
  `TK_FV_ASSERT(StartWhenClosed_A, frame_start, !beats_open_q)
  `TK_FV_ASSERT(BeatInFrame_A, beat_valid_o && !beat_first_o, beats_open_q)
  `TK_FV_ASSERT(FirstOnBeat_A, beat_first_o, beat_valid_o)
  `TK_FV_ASSERT(CloseOwnSlot_A, close_valid_o && beats_open_q, close_desc_o.slot == open_slot_q)
  `TK_FV_ASSERT(CloseFirstSlot_A, close_valid_o && frame_start,
                close_desc_o.slot == beat_desc_o.slot)
  `TK_FV_ASSERT(CloseSaneProfile_A, close_valid_o && has_beats && (close_desc_o.verdict == ING_OK),
                profile_sane(close_desc_o.prof))

  // ---------------------------------------------------------------------------
  // Order of closes
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(CloseInTakeOrder_A, close_valid_o,
                (count_q != '0) && (close_desc_o.slot == taken_q[head_q].slot))
  `TK_FV_ASSERT(CloseNumbered_A, close_valid_o, close_desc_o.seq[NUMBER_W-1:0] == closes_q)
  `TK_FV_ASSERT(StoreCloseAfterLastBeat_A, 1'b1, store_close_o == last_accepted_q[1])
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
  `TK_FV_COVER(RingWrap_C, wr_valid_o && (wr_pos_o == '1))
  `TK_FV_COVER(SecondTurn_C, close_valid_o && (turns_q == 2'd1) && (head_q == '1))
  `TK_FV_COVER(CloseHeldBack_C, close_valid_o && !last_accepted_q[1])
  `TK_FV_COVER(StartHeldBack_C, frame_start && !first_accepted_q[1])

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

bind tk_ingress tk_ingress_fv u_ingress_fv (.*);
