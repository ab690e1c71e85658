// =============================================================================
// tk_trial_select_fv.sv : list order of the selection unit
// =============================================================================
`include "tk_fv.svh"

module tk_trial_select_fv
  import tk_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          start_ready_o,
  input logic                          start_pair_ready_o,
  input logic                          beat_valid_i,
  input logic                          beat_first_i,
  input frame_desc_t                   beat_desc_i,
  input trial_cfg_t                    beat_trial_i,
  input logic                          close_valid_i,
  input frame_desc_t                   close_desc_i,
  input logic                          list_valid_o,
  input logic                          list_ready_i,
  input logic        [   SLOT_W-1:0]   list_slot_o
);

  // The close queue is a power of two deep, so its pointers wrap freely
  localparam int unsigned PTR_W   = $clog2(SLOTS);
  localparam int unsigned DEPTH   = 1 << PTR_W;
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned WAIT_W  = 5;
  // Close to offer for a frame of 255 columns, 7 + ceil(N/32)
  localparam int unsigned LIST_CLOCKS = 15;

  typedef logic [SLOT_W-1:0] slot_t;

  logic  frame_start;
  logic  has_beats;
  logic  close_only;
  logic  list_fire;
  slot_t head_slot;

  // ---------------------------------------------------------------------------
  // Frames in the unit
  // ---------------------------------------------------------------------------
  // A frame holds its slot from its first beat, or from a close without
  // beats, until its list is taken. Lists leave in close order.
  logic                  started_q;
  slot_t                 started_slot_q;
  logic  [  SLOTS-1:0]   owned_q;
  slot_t [  DEPTH-1:0]   order_q;
  logic  [  DEPTH-1:0]   bare_q;
  logic  [  DEPTH-1:0]   full_q;
  logic                  started_full_q;
  logic  [  PTR_W-1:0]   order_head_q;
  logic  [COUNT_W-1:0]   waiting_q;
  logic  [COUNT_W-1:0]   frames_q;
  logic                  ready_q;
  logic                  pair_ready_q;
  logic                  start_q;
  logic                  held_q;
  logic                  fire_q;
  slot_t                 held_slot_q;
  logic  [ WAIT_W-1:0]   wait_q;
  logic  [        1:0]   turns_q;

  assign frame_start = beat_valid_i && beat_first_i;
  assign has_beats   = started_q || frame_start;
  assign close_only  = close_valid_i && !has_beats;
  assign list_fire   = list_valid_o && list_ready_i;
  assign head_slot   = order_q[order_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      started_slot_q <= '0;
      owned_q        <= '0;
      order_q        <= '0;
      bare_q         <= '0;
      full_q         <= '0;
      started_full_q <= 1'b0;
      order_head_q   <= '0;
      waiting_q      <= '0;
      frames_q       <= '0;
      turns_q        <= '0;
    end else begin
      if (close_valid_i) begin
        started_q <= 1'b0;
      end else if (frame_start) begin
        started_q <= 1'b1;
      end
      if (frame_start) begin
        started_slot_q <= beat_desc_i.slot;
        started_full_q <= beat_desc_i.prof.length == COL_W'(MAX_LENGTH);
      end

      if (list_fire) begin
        owned_q[head_slot] <= 1'b0;
        order_head_q       <= order_head_q + 1'b1;
      end
      if (list_fire && (order_head_q == PTR_W'(DEPTH - 1)) && (turns_q != '1)) begin
        turns_q <= turns_q + 1'b1;
      end
      if (frame_start) begin
        owned_q[beat_desc_i.slot] <= 1'b1;
      end
      if (close_only) begin
        owned_q[close_desc_i.slot] <= 1'b1;
      end
      if (close_valid_i) begin
        order_q[order_head_q + PTR_W'(waiting_q)] <= close_desc_i.slot;
        bare_q[order_head_q + PTR_W'(waiting_q)]  <= close_only;
        full_q[order_head_q + PTR_W'(waiting_q)]  <= frame_start ? (beat_desc_i.prof.length
                                                                    == COL_W'(MAX_LENGTH))
                                                                 : started_full_q && !close_only;
      end

      waiting_q <= waiting_q + COUNT_W'(close_valid_i) - COUNT_W'(list_fire);
      frames_q  <= frames_q + COUNT_W'(frame_start || close_only) - COUNT_W'(list_fire);
    end
  end

  // Start grants and the offer of the clock before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      pair_ready_q <= 1'b0;
      start_q      <= 1'b0;
      held_q       <= 1'b0;
      held_slot_q  <= '0;
      fire_q       <= 1'b0;
    end else begin
      ready_q      <= start_ready_o;
      pair_ready_q <= start_pair_ready_o;
      start_q      <= frame_start;
      held_q       <= list_valid_o && !list_ready_i;
      held_slot_q  <= list_slot_o;
      fire_q       <= list_fire;
    end
  end

  // Clocks since the oldest close waiting for its list arrived or became the
  // oldest, up to its offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if ((close_valid_i && (waiting_q == '0)) || list_fire) begin
      wait_q <= '0;
    end else if ((waiting_q != '0) && !list_valid_o && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress behaviour
  // ---------------------------------------------------------------------------
  // A profile of the register unit or the header decoder, and a trial word
  // that keeps the commit rules a to c
  logic profile_sane;
  logic trial_sane;

  always_comb begin
    profile_sane = (beat_desc_i.prof.rows != '0)
                   && (beat_desc_i.prof.rows <= ROWS_W'(MAX_ROWS))
                   && (beat_desc_i.prof.length >= COL_W'(MIN_LENGTH));
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < beat_desc_i.prof.rows) begin
        profile_sane = profile_sane && (beat_desc_i.prof.dim[r] < beat_desc_i.prof.length);
      end
    end
  end

  always_comb begin
    trial_sane = 1'b1;
    for (int k = 0; k < MAX_TRIALS; k++) begin
      if (TRIAL_W'(k) < beat_trial_i.count) begin
        trial_sane = trial_sane && (beat_trial_i.erase[k] <= LEN_W'(MAX_PARITY))
                     && ((k == 0) ? (beat_trial_i.erase[k] != '0)
                                  : (beat_trial_i.erase[k] > beat_trial_i.erase[k == 0 ? 0 : k - 1]));
        for (int r = 0; r < MAX_ROWS; r++) begin
          if (ROWS_W'(r) < beat_desc_i.prof.rows) begin
            trial_sane = trial_sane
                         && (COL_W'(beat_trial_i.erase[k])
                             <= beat_desc_i.prof.length - beat_desc_i.prof.dim[r]);
          end
        end
      end
    end
  end

  `TK_FV_ASSUME(StartWhenReady_M, frame_start, ready_q && (!start_q || pair_ready_q))
  `TK_FV_ASSUME(StartWhenClosed_M, frame_start, !started_q)
  `TK_FV_ASSUME(BeatInFrame_M, beat_valid_i && !beat_first_i, started_q)
  `TK_FV_ASSUME(CloseOwnSlot_M, close_valid_i && started_q, close_desc_i.slot == started_slot_q)
  `TK_FV_ASSUME(CloseFirstSlot_M, close_valid_i && frame_start,
                close_desc_i.slot == beat_desc_i.slot)
  `TK_FV_ASSUME(StartSaneProfile_M, frame_start, profile_sane)
  `TK_FV_ASSUME(StartTrialRules_M, frame_start, trial_sane)
  // A slot is taken again only once its list has been taken
  `TK_FV_ASSUME(StartFreeSlot_M, frame_start, !owned_q[beat_desc_i.slot])
  `TK_FV_ASSUME(CloseFreeSlot_M, close_only, !owned_q[close_desc_i.slot])

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(ListInCloseOrder_A, list_valid_o,
                (waiting_q != '0) && (list_slot_o == head_slot))
  `TK_FV_ASSERT(ListHeld_A, held_q, list_valid_o && (list_slot_o == held_slot_q))
  `TK_FV_ASSERT(ListInBudget_A, waiting_q != '0, wait_q < WAIT_W'(LIST_CLOCKS))
  `TK_FV_ASSERT(PairReadyWithReady_A, start_pair_ready_o, start_ready_o)
  `TK_FV_ASSERT(FramesBounded_A, 1'b1, frames_q <= COUNT_W'(SLOTS))

  `TK_FV_COVER(AllSlotsHeld_C, &owned_q)
  `TK_FV_COVER(HeldList_C, list_valid_o && !list_ready_i)
  `TK_FV_COVER(BareList_C, list_fire && bare_q[order_head_q])
  `TK_FV_COVER(FullList_C, list_fire && full_q[order_head_q])
  `TK_FV_COVER(PairStart_C, frame_start && start_q)
  `TK_FV_COVER(ListsBackToBack_C, list_fire && fire_q)
  `TK_FV_COVER(LongestWait_C, wait_q == WAIT_W'(LIST_CLOCKS - 1))
  `TK_FV_COVER(RingFull_C, !start_ready_o && ready_q && (frames_q < COUNT_W'(SLOTS)))
  `TK_FV_COVER(SecondTurn_C, list_fire && (turns_q == 2'd1) && (order_head_q == PTR_W'(DEPTH - 1)))

`ifndef FORMAL
  int unsigned lists_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lists_seen <= 0;
    end else begin
      lists_seen <= lists_seen + 32'(list_fire);
    end
  end

  final begin
    $display("%m: checked the order of %0d lists", lists_seen);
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

bind tk_trial_select tk_trial_select_fv u_trial_select_fv (.*);
