// =============================================================================
// tk_syndrome_fv.sv : context writes and descriptor order of the syndrome unit
// =============================================================================
`include "tk_fv.svh"

module tk_syndrome_fv
  import tk_pkg::*;
#(
  parameter  bit          ERASURE_EN = 1,
  // Accumulator sets and the width of a frame queue entry of the unit
  localparam int unsigned SETS       = 2,
  localparam int unsigned ENTRY_W    = $bits(frame_desc_t) + 2 + MAX_ROWS * LEN_W
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  start_ready_o,
  input logic                                  start_pair_ready_o,
  input logic                                  beat_valid_i,
  input logic                                  beat_first_i,
  input frame_desc_t                           beat_desc_i,
  input logic                                  close_valid_i,
  input frame_desc_t                           close_desc_i,
  input logic                                  list_valid_i,
  input logic                                  list_ready_o,
  input logic        [SLOT_W-1:0]              list_slot_i,
  input trial_list_t                           list_i,
  input logic                                  ctx_wr_valid_o,
  input logic                                  ctx_wr_ready_i,
  input logic        [SLOT_W-1:0]              ctx_wr_slot_o,
  input logic        [ROW_W-1:0]               ctx_wr_row_o,
  input ctx_kind_e                             ctx_wr_kind_o,
  input logic                                  desc_valid_o,
  input logic                                  desc_ready_i,
  input syn_desc_t                             desc_o,
  input logic                                  trial_row_valid_i,
  input logic                                  trial_row_ready_o,
  input trial_row_t                            trial_row_i,
  input logic                                  trial_done_valid_o,
  input logic        [SLOT_W-1:0]              trial_done_slot_o,
  // Internal state, for the invariants that close the induction
  input logic                                  open_q,
  input logic        [SLOT_W:0]                inflight_q,
  input logic        [SETS-1:0]                set_free_q,
  input logic        [SETS-1:0]                set_done_q,
  input logic                                  frame_set_q,
  input logic                                  next_set_q,
  input logic                                  s1_valid_q,
  input logic                                  s1_set_q,
  input logic                                  s1_keep_q,
  input logic                                  s1_drop_q,
  input logic                                  s2_valid_q,
  input logic                                  s2_set_q,
  input logic                                  s2_keep_q,
  input logic                                  s2_drop_q,
  input logic        [ENTRY_W-1:0]             queue_q [SLOTS],
  input logic        [SLOT_W-1:0]              queue_head_q,
  input logic        [SLOT_W-1:0]              queue_tail_q,
  input logic        [SLOT_W:0]                queue_count_q,
  input logic        [SLOTS-1:0]               written_q,
  input logic        [SLOTS-1:0]               pending_q,
  input logic        [SLOTS-1:0]               listed_q,
  input logic        [SLOT_W-1:0]              list_q,
  input logic        [SLOT_W:0]                unlisted_q,
  input logic                                  list_word_q,
  input logic        [SLOT_W-1:0]              drain_q,
  input logic        [SLOT_W:0]                undrained_q,
  input logic        [ROW_W-1:0]               drain_row_q,
  input logic        [ENTRY_W-1:0]             drain,
  input logic        [MAX_ROWS-1:0][LEN_W-1:0] row_count,
  input logic        [ROW_W-1:0]               last_erased_row
);

  localparam int unsigned COUNT_W = SLOT_W + 1;

  typedef logic [SLOT_W-1:0] slot_t;

  // ---------------------------------------------------------------------------
  // Frames in the unit
  // ---------------------------------------------------------------------------
  // A frame owns its slot from its first beat, or from its close when it has
  // no beats, until its descriptor is taken. Descriptors leave in close order.
  logic                 started_q;
  slot_t                started_slot_q;
  logic [  SLOTS-1:0]   owned_q;
  logic [  SLOTS-1:0]   closed_q;
  slot_t [SLOTS-1:0]    order_q;
  logic [ SLOT_W-1:0]   order_head_q;
  logic [ SLOT_W-1:0]   order_tail_q;
  logic [COUNT_W-1:0]   frames_q;
  logic [COUNT_W-1:0]   waiting_q;
  logic                 frame_start;
  logic                 has_beats;
  logic                 close_only;
  logic                 desc_fire;
  logic                 write_fire;
  slot_t                head_slot;

  assign frame_start = beat_valid_i && beat_first_i;
  assign has_beats   = started_q || frame_start;
  assign close_only  = close_valid_i && !has_beats;
  assign desc_fire   = desc_valid_o && desc_ready_i;
  assign write_fire  = ctx_wr_valid_o && ctx_wr_ready_i;
  assign head_slot   = order_q[order_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      started_slot_q <= '0;
      owned_q        <= '0;
      closed_q       <= '0;
      order_q        <= '0;
      order_head_q   <= '0;
      order_tail_q   <= '0;
      frames_q       <= '0;
      waiting_q      <= '0;
    end else begin
      if (close_valid_i) begin
        started_q <= 1'b0;
      end else if (frame_start) begin
        started_q <= 1'b1;
      end
      if (frame_start) begin
        started_slot_q <= beat_desc_i.slot;
      end

      if (desc_fire) begin
        owned_q[head_slot]  <= 1'b0;
        closed_q[head_slot] <= 1'b0;
        order_head_q        <= order_head_q + 1'b1;
      end
      if (frame_start) begin
        owned_q[beat_desc_i.slot] <= 1'b1;
      end
      if (close_only) begin
        owned_q[close_desc_i.slot] <= 1'b1;
      end
      if (close_valid_i) begin
        closed_q[close_desc_i.slot] <= 1'b1;
        order_q[order_tail_q]       <= close_desc_i.slot;
        order_tail_q                <= order_tail_q + 1'b1;
      end

      frames_q  <= frames_q + COUNT_W'(frame_start || close_only) - COUNT_W'(desc_fire);
      waiting_q <= waiting_q + COUNT_W'(close_valid_i) - COUNT_W'(desc_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Trial jobs
  // ---------------------------------------------------------------------------
  // A trial job holds its slot from its first row taken to its done pulse,
  // and its rows are open until the row marked last is taken.
  logic [SLOTS-1:0] trial_slot_q;
  logic [SLOTS-1:0] trial_open_q;
  logic             trial_take;

  assign trial_take = trial_row_valid_i && trial_row_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_slot_q <= '0;
      trial_open_q <= '0;
    end else begin
      if (trial_done_valid_o) begin
        trial_slot_q[trial_done_slot_o] <= 1'b0;
      end
      if (trial_take) begin
        trial_slot_q[trial_row_i.slot] <= 1'b1;
        trial_open_q[trial_row_i.slot] <= !trial_row_i.last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress behaviour
  // ---------------------------------------------------------------------------
  logic profile_sane;

  always_comb begin
    profile_sane = (close_desc_i.prof.rows != '0)
                   && (close_desc_i.prof.rows <= ROWS_W'(MAX_ROWS));
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < close_desc_i.prof.rows) begin
        profile_sane = profile_sane && (close_desc_i.prof.dim[r] < close_desc_i.prof.length)
                       && (close_desc_i.prof.length - close_desc_i.prof.dim[r]
                           <= COL_W'(MAX_PARITY));
      end
    end
  end

  `TK_FV_ASSUME(StartWhenReady_M, frame_start, start_ready_o)
  `TK_FV_ASSUME(StartWhenClosed_M, frame_start, !started_q)
  `TK_FV_ASSUME(BeatInFrame_M, beat_valid_i && !beat_first_i, started_q)
  `TK_FV_ASSUME(CloseOnlyRoom_M, close_only, frames_q < COUNT_W'(SLOTS))
  `TK_FV_ASSUME(CloseOwnSlot_M, close_valid_i && started_q, close_desc_i.slot == started_slot_q)
  `TK_FV_ASSUME(CloseFirstSlot_M, close_valid_i && frame_start,
                close_desc_i.slot == beat_desc_i.slot)
  `TK_FV_ASSUME(CloseSaneProfile_M, close_valid_i && has_beats && (close_desc_i.verdict == ING_OK),
                profile_sane)
  // The store offers only free slots and takes a slot back with the verdict
  `TK_FV_ASSUME(StartFreeSlot_M, frame_start, !owned_q[beat_desc_i.slot])
  `TK_FV_ASSUME(CloseFreeSlot_M, close_only, !owned_q[close_desc_i.slot])
  // The tracker runs trials on slots past their descriptor, one job at a time
  // per slot with its rows in order, and those slots stay out of the store's
  // hands until the trial is written
  `TK_FV_ASSUME(StartNotInTrial_M, frame_start, !trial_slot_q[beat_desc_i.slot])
  `TK_FV_ASSUME(CloseNotInTrial_M, close_only, !trial_slot_q[close_desc_i.slot])
  `TK_FV_ASSUME(TrialSlotFree_M, trial_row_valid_i, !owned_q[trial_row_i.slot]
                && !(frame_start && (beat_desc_i.slot == trial_row_i.slot))
                && !(close_only && (close_desc_i.slot == trial_row_i.slot)))
  `TK_FV_ASSUME(TrialRowsInJob_M, trial_row_valid_i && trial_slot_q[trial_row_i.slot],
                trial_open_q[trial_row_i.slot])
  `TK_FV_ASSUME(TrialCountSane_M, trial_row_valid_i, (trial_row_i.count != '0)
                && (trial_row_i.count <= trial_row_i.parity)
                && (trial_row_i.parity <= LEN_W'(MAX_PARITY)))

  // ---------------------------------------------------------------------------
  // Trial lists
  // ---------------------------------------------------------------------------
  // The selection unit gives one list per close in close order and holds it
  // until it is taken. A list has columns only for a frame with rows and
  // trials in use, and a frame keeps its slot until its list is taken. A
  // list belongs to the queue entry of its close, which no close overwrites
  // while the list waits.
  typedef struct packed {
    frame_desc_t                    desc;
    logic                           has_rows;
    logic                           set;
    logic [MAX_ROWS-1:0][LEN_W-1:0] parity;
  } list_entry_t;

  logic [COUNT_W-1:0] lists_due_q;
  slot_t              list_head_q;
  logic               list_held_q;
  slot_t              held_slot_q;
  trial_list_t        held_list_q;
  logic               list_take;
  list_entry_t        list_entry;
  list_entry_t        order_entry;
  logic               list_columns;
  logic               head_waits;
  logic [SLOTS-1:0]   slot_due;

  assign list_take    = list_valid_i && list_ready_o;
  assign list_entry   = list_entry_t'(queue_q[list_head_q]);
  assign order_entry  = list_entry_t'(queue_q[order_head_q]);
  assign list_columns = list_entry.has_rows && (list_entry.desc.trial.count != '0);
  assign head_waits   = ERASURE_EN && order_entry.has_rows && (order_entry.desc.trial.count != '0);

  // Entries from the list head on wait for their lists
  logic [SLOTS-1:0] list_waits;

  for (genvar i = 0; i < SLOTS; i++) begin : g_list_age
    slot_t list_age;

    assign list_age      = SLOT_W'(i) - list_head_q;
    assign list_waits[i] = (COUNT_W'(list_age) < lists_due_q);
  end

  always_comb begin
    slot_due = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (list_waits[i]) begin
        slot_due[list_entry_t'(queue_q[i]).desc.slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lists_due_q <= '0;
      list_head_q <= '0;
      list_held_q <= 1'b0;
    end else begin
      lists_due_q <= lists_due_q + COUNT_W'(close_valid_i && ERASURE_EN) - COUNT_W'(list_take);
      if (list_take) begin
        list_head_q <= list_head_q + 1'b1;
      end
      list_held_q <= list_valid_i && !list_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    held_slot_q <= list_slot_i;
    held_list_q <= list_i;
  end

  if (ERASURE_EN) begin : g_list_source
    `TK_FV_ASSUME(ListAfterClose_M, list_valid_i, lists_due_q != '0)
    `TK_FV_ASSUME(ListSlot_M, list_valid_i, list_slot_i == list_entry.desc.slot)
    `TK_FV_ASSUME(ListEmptyWithoutTrials_M, list_valid_i && !list_columns, list_i.taken == '0)
    `TK_FV_ASSUME(ListHeld_M, list_held_q, list_valid_i && (list_slot_i == held_slot_q)
                  && (list_i == held_list_q))
    `TK_FV_ASSUME(CloseListRoom_M, close_valid_i, lists_due_q < COUNT_W'(SLOTS))
    `TK_FV_ASSUME(StartListTaken_M, frame_start, !slot_due[beat_desc_i.slot])
    `TK_FV_ASSUME(CloseListTaken_M, close_only, !slot_due[close_desc_i.slot])
  end else begin : g_no_list_source
    `TK_FV_ASSUME(NoLists_M, 1'b1, !list_valid_i)
  end

  // A CTX_TRIAL write carries a word of the list at the head, for a frame
  // with trials, and a frame that waits for its list leaves after it
  `TK_FV_ASSERT(TrialWriteOfList_A, ctx_wr_valid_o && (ctx_wr_kind_o == CTX_TRIAL),
                (lists_due_q != '0) && list_valid_i && list_columns
                && (ctx_wr_slot_o == list_entry.desc.slot)
                && (ctx_wr_row_o == ROW_W'(list_word_q)))
  `TK_FV_ASSERT(DescAfterList_A, desc_valid_o && head_waits, lists_due_q < waiting_q)
  `TK_FV_ASSERT(TakenOnlyWithTrials_A, desc_valid_o && !head_waits, desc_o.taken == '0)
  `TK_FV_COVER(TrialWordsWritten_C, ctx_wr_valid_o && (ctx_wr_kind_o == CTX_TRIAL)
                                    && (ctx_wr_row_o == ROW_W'(1)))
  `TK_FV_COVER(DescAfterItsList_C, desc_fire && head_waits)

  // ---------------------------------------------------------------------------
  // Scope of the proof
  // ---------------------------------------------------------------------------
  // One or two rows for a frame that writes its syndromes. Every other close
  // keeps any rows, among them the zero profile of a header error or a short
  // header.
  logic rows_in_scope;

  assign rows_in_scope = (close_desc_i.prof.rows == ROWS_W'(1))
                         || (close_desc_i.prof.rows == ROWS_W'(2));

  `TK_FV_RESTRICT(RowsInScope_R, close_valid_i && has_beats && (close_desc_i.verdict == ING_OK),
                  rows_in_scope)

  // ---------------------------------------------------------------------------
  // Ownership and order
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(WriteOwnSlot_A, ctx_wr_valid_o, owned_q[ctx_wr_slot_o]
                || trial_slot_q[ctx_wr_slot_o])
  `TK_FV_ASSERT(WriteClosedFrame_A, ctx_wr_valid_o, closed_q[ctx_wr_slot_o]
                || trial_slot_q[ctx_wr_slot_o])
  `TK_FV_ASSERT(TrialDoneOfJob_A, trial_done_valid_o, trial_slot_q[trial_done_slot_o]
                && !trial_open_q[trial_done_slot_o])
  `TK_FV_ASSERT(TrialSlotNotOwned_I, 1'b1, (trial_slot_q & owned_q) == '0)
  `TK_FV_ASSERT(TrialOpenInJob_I, 1'b1, (trial_open_q & ~trial_slot_q) == '0)
  `TK_FV_ASSERT(DescInCloseOrder_A, desc_valid_o,
                (waiting_q != '0) && (desc_o.desc.slot == head_slot))
  // The ingress admits a start behind one in flight on the pair ready alone
  `TK_FV_ASSERT(PairReadyWithReady_A, start_pair_ready_o, start_ready_o)

  `TK_FV_COVER(AllSlotsOwned_C, &owned_q)
  `TK_FV_COVER(TrialDone_C, trial_done_valid_o)
  `TK_FV_COVER(TrialBesideFrame_C, trial_done_valid_o && (queue_count_q != '0))
  `TK_FV_COVER(WriteAfterReuse_C, ctx_wr_valid_o && (order_tail_q == '0)
               && (waiting_q == COUNT_W'(1)))
  `TK_FV_COVER(DescWaitsOnErasure_C, (queue_count_q != '0) && written_q[queue_head_q]
               && pending_q[queue_head_q])
  `TK_FV_COVER(HeaderErrorLeaves_C, desc_fire && desc_o.desc.header
                                    && (desc_o.desc.verdict == ING_HEADER)
                                    && (desc_o.desc.prof.rows == '0))

  // ---------------------------------------------------------------------------
  // Descriptor bound
  // ---------------------------------------------------------------------------
  // With the store and the tracker always ready, the frame at the head of the
  // queue leaves within DESC_BOUND clocks, so together with
  // DescInCloseOrder_A every close gives exactly one descriptor. Proved on
  // the build without erasures only (TK_FV_LIVE).
`ifdef TK_FV_LIVE
  if (!ERASURE_EN) begin : g_bound
    localparam int unsigned DESC_BOUND = 5;
    localparam int unsigned WAIT_W     = $clog2(DESC_BOUND + 1);

    logic [WAIT_W-1:0] head_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_wait_q <= '0;
      end else if (desc_fire || (waiting_q == '0)) begin
        head_wait_q <= '0;
      end else if (head_wait_q != WAIT_W'(DESC_BOUND)) begin
        head_wait_q <= head_wait_q + 1'b1;
      end
    end

    `TK_FV_RESTRICT(StoreReady_R, 1'b1, ctx_wr_ready_i)
    `TK_FV_RESTRICT(TrackerReady_R, 1'b1, desc_ready_i)
    `TK_FV_ASSERT(DescWithinBound_A, 1'b1, head_wait_q < WAIT_W'(DESC_BOUND))
  end
`endif

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The shadow agrees with the unit's frame queue and drain, and the
  // accumulator set under the drain takes no beat. They close the induction.
  // The cover run leaves them out (TK_FV_COVER_RUN).
`ifndef TK_FV_COVER_RUN
  typedef struct packed {
    frame_desc_t                    desc;
    logic                           has_rows;
    logic                           set;
    logic [MAX_ROWS-1:0][LEN_W-1:0] parity;
  } entry_t;

  entry_t             entry         [SLOTS];
  entry_t             drain_entry;
  logic [  SLOTS-1:0] live;
  logic [  SLOTS-1:0] drained;
  logic [COUNT_W-1:0] drained_count;
  logic               draining;
  logic               drain_rows;
  logic               s1_close;
  logic               s2_close;

  assign drain_entry   = entry_t'(drain);
  assign drained_count = queue_count_q - undrained_q;
  assign draining      = (undrained_q != '0);
  assign drain_rows    = draining && drain_entry.has_rows;
  assign s1_close      = s1_keep_q || s1_drop_q;
  assign s2_close      = s2_keep_q || s2_drop_q;

  // Frames and queue
  `TK_FV_ASSERT(StartedIsOpen_I, 1'b1, started_q == open_q)
  `TK_FV_ASSERT(FramesInFlight_I, 1'b1, frames_q == inflight_q)
  `TK_FV_ASSERT(WaitingInQueue_I, 1'b1, waiting_q == queue_count_q)
  `TK_FV_ASSERT(OrderHeadAtQueue_I, 1'b1, order_head_q == queue_head_q)
  `TK_FV_ASSERT(OrderTailAtQueue_I, 1'b1, order_tail_q == queue_tail_q)
  `TK_FV_ASSERT(QueueEnds_I, 1'b1, queue_tail_q == queue_head_q + SLOT_W'(queue_count_q))
  `TK_FV_ASSERT(QueueBounded_I, 1'b1, queue_count_q <= COUNT_W'(SLOTS))
  `TK_FV_ASSERT(FlightIsQueueAndOpen_I, 1'b1, inflight_q == queue_count_q + COUNT_W'(open_q))
  `TK_FV_ASSERT(OpenSlotNotClosed_I, open_q, !closed_q[started_slot_q])

  // Lists
  `TK_FV_ASSERT(ListHeadAtUnit_I, 1'b1, list_q == list_head_q)
  `TK_FV_ASSERT(ListsDueAtUnit_I, 1'b1, unlisted_q == lists_due_q)
  `TK_FV_ASSERT(ListsBounded_I, 1'b1, lists_due_q <= COUNT_W'(SLOTS))
  `TK_FV_ASSERT(ListHeadBehindTail_I, ERASURE_EN,
                list_head_q == queue_tail_q - SLOT_W'(lists_due_q))
  `TK_FV_ASSERT(ListWordOfHead_I, list_word_q, (lists_due_q != '0) && list_columns
                && list_held_q)
  `TK_FV_ASSERT(NoListsWithoutErasures_I, !ERASURE_EN, (lists_due_q == '0) && !list_word_q)

  for (genvar i = 0; i < SLOTS; i++) begin : g_entry
    logic [SLOT_W-1:0] age;

    assign entry[i]   = entry_t'(queue_q[i]);
    assign age        = SLOT_W'(i) - queue_head_q;
    assign live[i]    = (COUNT_W'(age) < queue_count_q);
    assign drained[i] = (COUNT_W'(age) < drained_count);

    `TK_FV_ASSERT(OrderAtEntry_I, live[i], order_q[i] == entry[i].desc.slot)
    `TK_FV_ASSERT(ListedWhenTaken_I, live[i] && ERASURE_EN,
                  listed_q[i] == !list_waits[i])
    `TK_FV_ASSERT(WaitingForListLive_I, list_waits[i] && entry[i].has_rows
                  && (entry[i].desc.trial.count != '0), live[i])
    `TK_FV_ASSERT(WrittenWhenDrained_I, live[i], written_q[i] == drained[i])
    `TK_FV_ASSERT(RowsInEntry_I, live[i] && entry[i].has_rows,
                  (entry[i].desc.prof.rows != '0)
                  && (entry[i].desc.prof.rows <= ROWS_W'(MAX_ROWS)))

    for (genvar j = i + 1; j < SLOTS; j++) begin : g_other
      `TK_FV_ASSERT(EntrySlotsDiffer_I, live[i] && live[j],
                    entry[i].desc.slot != entry[j].desc.slot)
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic in_queue;

    always_comb begin
      in_queue = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        in_queue = in_queue || (live[i] && (entry[i].desc.slot == SLOT_W'(slot)));
      end
    end

    `TK_FV_ASSERT(ClosedInQueue_I, 1'b1, closed_q[slot] == in_queue)
    `TK_FV_ASSERT(OwnedClosedOrOpen_I, 1'b1, owned_q[slot] == (closed_q[slot]
                  || (open_q && (started_slot_q == SLOT_W'(slot)))))
  end

  // Drain
  `TK_FV_ASSERT(UndrainedInQueue_I, 1'b1, undrained_q <= queue_count_q)
  `TK_FV_ASSERT(DrainBehindTail_I, 1'b1, drain_q == queue_tail_q - SLOT_W'(undrained_q))
  `TK_FV_ASSERT(DrainEntryCopy_I, draining,
                (drain_entry.desc.slot == entry[drain_q].desc.slot)
                && (drain_entry.desc.prof.rows == entry[drain_q].desc.prof.rows)
                && (drain_entry.has_rows == entry[drain_q].has_rows)
                && (drain_entry.set == entry[drain_q].set))
  `TK_FV_ASSERT(DrainRowIdle_I, !drain_rows, drain_row_q == '0)
  `TK_FV_ASSERT(DrainRowInFrame_I, drain_rows, ROWS_W'(drain_row_q) < drain_entry.desc.prof.rows)
  `TK_FV_ASSERT(DrainSetDone_I, drain_rows && (drain_row_q != '0), set_done_q[drain_entry.set])

  // Accumulator sets
  `TK_FV_ASSERT(NextSetAfterFrame_I, open_q || s1_close || s2_close, next_set_q == !frame_set_q)
  `TK_FV_ASSERT(OpenSetHeld_I, open_q, !set_free_q[frame_set_q] && !set_done_q[frame_set_q])
  `TK_FV_ASSERT(CloseOneSetHeld_I, s1_close, !set_free_q[s1_set_q] && !set_done_q[s1_set_q])
  `TK_FV_ASSERT(CloseTwoSetHeld_I, s2_close, !set_free_q[s2_set_q] && !set_done_q[s2_set_q])
  `TK_FV_ASSERT(FreeSetNotDone_I, 1'b1, (set_free_q & set_done_q) == '0)
  `TK_FV_ASSERT(CloseOneBesideOpen_I, open_q && s1_close, s1_set_q != frame_set_q)
  `TK_FV_ASSERT(CloseTwoBesideOpen_I, open_q && s2_close, s2_set_q != frame_set_q)
  `TK_FV_ASSERT(ClosesApart_I, s1_close && s2_close, s1_set_q != s2_set_q)
  `TK_FV_ASSERT(BeatOneOfOpen_I, s1_valid_q && !s1_close, open_q && (s1_set_q == frame_set_q))
  `TK_FV_ASSERT(BeatTwoOfFrame_I, s2_valid_q && !s2_close,
                (s1_close && (s1_set_q == s2_set_q)) || (open_q && (frame_set_q == s2_set_q)))

`ifdef FORMAL
  // Erasure jobs. Each job of the drain belongs to a drained frame, or to the
  // frame under the drain, and the last job of a frame is its youngest and
  // holds the frame's pending flag until it is written. A trial row belongs
  // to the trial job of its slot, whose last row is its youngest. The job
  // queue is read through hierarchical names, so this part stays out of the
  // simulator.
  if (ERASURE_EN) begin : g_jobs
    // Depth of the job queue of tk_erasure
    localparam int unsigned JOBS  = 8;
    localparam int unsigned JOB_W = $clog2(JOBS);

    typedef logic [JOB_W-1:0] job_t;

    job_t               job_tail;
    job_t               job_issue;
    job_t               job_free;
    logic [  JOB_W:0]   job_held;
    logic [  JOB_W:0]   job_waiting;
    logic [      3:1]   stage_valid;
    logic [      3:1]   stage_last;
    job_t [      3:1]   stage_job;
    logic               out_valid;
    job_t               out_job;
    slot_t              out_slot;
    slot_t              out_tag;
    logic               out_last;
    logic               out_trial;
    logic               sort_valid;
    logic               sort_set;
    slot_t [JOBS-1:0]   meta_slot;
    slot_t [JOBS-1:0]   meta_tag;
    logic  [JOBS-1:0]   meta_last;
    logic  [JOBS-1:0]   meta_trial;
    logic  [JOBS-1:0]   held;
    job_t  [JOBS-1:0]   job_age;
    logic  [SLOTS-1:0]  last_held;
    logic               drain_open;
    job_t               stage_three_job;
    job_t               stage_two_job;
    job_t               stage_one_job;
    job_t               issued;
    job_t [      3:1]   stage_age;

    assign job_tail       = tk_syndrome.g_erasure.u_erasure.tail_q;
    assign job_issue      = tk_syndrome.g_erasure.u_erasure.issue_q;
    assign job_free       = tk_syndrome.g_erasure.u_erasure.free_q;
    assign job_held       = tk_syndrome.g_erasure.u_erasure.held_q;
    assign job_waiting    = tk_syndrome.g_erasure.u_erasure.waiting_q;
    assign stage_valid[1] = tk_syndrome.g_erasure.u_erasure.s1_valid_q;
    assign stage_valid[2] = tk_syndrome.g_erasure.u_erasure.s2_valid_q;
    assign stage_valid[3] = tk_syndrome.g_erasure.u_erasure.s3_valid_q;
    assign stage_last[1]  = tk_syndrome.g_erasure.u_erasure.s1_tag_q.last;
    assign stage_last[2]  = tk_syndrome.g_erasure.u_erasure.s2_tag_q.last;
    assign stage_last[3]  = tk_syndrome.g_erasure.u_erasure.s3_tag_q.last;
    assign stage_job[1]   = tk_syndrome.g_erasure.u_erasure.s1_tag_q.job;
    assign stage_job[2]   = tk_syndrome.g_erasure.u_erasure.s2_tag_q.job;
    assign stage_job[3]   = tk_syndrome.g_erasure.u_erasure.s3_tag_q.job;
    assign out_valid      = tk_syndrome.g_erasure.u_erasure.out_valid_q;
    assign out_job        = tk_syndrome.g_erasure.u_erasure.out_job_q;
    assign out_slot       = tk_syndrome.g_erasure.u_erasure.out_meta_q.slot;
    assign out_tag        = tk_syndrome.g_erasure.u_erasure.out_meta_q.tag;
    assign out_last       = tk_syndrome.g_erasure.u_erasure.out_meta_q.last;
    assign out_trial      = tk_syndrome.g_erasure.u_erasure.out_meta_q.trial;
    assign sort_valid     = tk_syndrome.g_capture.u_capture.sort_valid_q;
    assign sort_set       = tk_syndrome.g_capture.u_capture.sort_set_q;

    // Issued jobs sit in the writer and in the stages, oldest first
    assign stage_three_job = job_free + JOB_W'(out_valid);
    assign stage_two_job   = stage_three_job + JOB_W'(stage_valid[3] && stage_last[3]);
    assign stage_one_job   = stage_two_job + JOB_W'(stage_valid[2] && stage_last[2]);

    assign issued       = job_issue - job_free;
    assign stage_age[3] = stage_three_job - job_free;
    assign stage_age[2] = stage_two_job - job_free;
    assign stage_age[1] = stage_one_job - job_free;

    // The frame under the drain has erased rows still to come
    assign drain_open = drain_rows && (drain_row_q <= last_erased_row)
                        && (row_count[last_erased_row] != '0);

    for (genvar k = 0; k < JOBS; k++) begin : g_meta
      assign meta_slot[k] = tk_syndrome.g_erasure.u_erasure.job_meta_q[k].slot;
      assign meta_tag[k]  = tk_syndrome.g_erasure.u_erasure.job_meta_q[k].tag;
      assign meta_last[k] = tk_syndrome.g_erasure.u_erasure.job_meta_q[k].last;
      assign meta_trial[k] = tk_syndrome.g_erasure.u_erasure.job_meta_q[k].trial;
      assign job_age[k]   = JOB_W'(k) - job_free;
      assign held[k]      = ((JOB_W + 1)'(job_age[k]) < job_held);
    end

    always_comb begin
      last_held = '0;
      for (int k = 0; k < JOBS; k++) begin
        if (held[k] && meta_last[k] && !meta_trial[k]) begin
          last_held[meta_tag[k]] = 1'b1;
        end
      end
    end

    // Job queue and pipeline
    `TK_FV_ASSERT(JobsHeld_I, 1'b1, (job_held <= (JOB_W + 1)'(JOBS))
                  && (JOB_W'(job_held) == job_tail - job_free))
    `TK_FV_ASSERT(JobsIssued_I, 1'b1, job_held == job_waiting + (JOB_W + 1)'(issued))
    `TK_FV_ASSERT(IssueAfterStages_I, 1'b1,
                  job_issue == stage_one_job + JOB_W'(stage_valid[1] && stage_last[1]))
    `TK_FV_ASSERT(WriterAtFree_I, out_valid, (out_job == job_free) && (job_held != '0))
    `TK_FV_ASSERT(WriterMeta_I, out_valid, (out_slot == meta_slot[out_job])
                  && (out_tag == meta_tag[out_job]) && (out_last == meta_last[out_job])
                  && (out_trial == meta_trial[out_job]))
    `TK_FV_ASSERT(TrialWriteSlot_A, ctx_wr_valid_o && trial_slot_q[ctx_wr_slot_o],
                  out_valid && out_trial && (ctx_wr_slot_o == out_slot)
                  && !tk_syndrome.drain_valid)
    `TK_FV_ASSERT(StageThreeJob_I, stage_valid[3], (stage_job[3] == stage_three_job)
                  && ((JOB_W + 1)'(stage_age[3]) < job_held))
    `TK_FV_ASSERT(StageTwoJob_I, stage_valid[2], (stage_job[2] == stage_two_job)
                  && ((JOB_W + 1)'(stage_age[2]) < job_held))
    `TK_FV_ASSERT(StageOneJob_I, stage_valid[1], (stage_job[1] == stage_one_job)
                  && ((JOB_W + 1)'(stage_age[1]) < job_held))

    // Frames of the jobs
    `TK_FV_ASSERT(SortWithStageTwo_I, 1'b1, (sort_valid == s2_valid_q) && (sort_set == s2_set_q))
    `TK_FV_ASSERT(PendingIsLastHeld_I, 1'b1, pending_q == last_held)
    `TK_FV_ASSERT(DrainLastAhead_I, drain_rows && (drain_row_q <= last_erased_row),
                  !last_held[drain_q])

    for (genvar k = 0; k < JOBS; k++) begin : g_job
      logic syn_job;
      logic trial_job;

      assign syn_job   = held[k] && !meta_trial[k];
      assign trial_job = held[k] && meta_trial[k];

      `TK_FV_ASSERT(JobOfFrame_I, syn_job, live[meta_tag[k]]
                    && (drained[meta_tag[k]] || (draining && (meta_tag[k] == drain_q))))
      `TK_FV_ASSERT(JobSlot_I, syn_job, meta_slot[k] == entry[meta_tag[k]].desc.slot)
      `TK_FV_ASSERT(JobLastFollows_I, syn_job && !meta_last[k],
                    last_held[meta_tag[k]] || (drain_open && (meta_tag[k] == drain_q)))
      `TK_FV_ASSERT(JobAfterFirstRow_I, syn_job && draining && (meta_tag[k] == drain_q),
                    drain_rows && (drain_row_q != '0))
      `TK_FV_ASSERT(TrialJobSlot_I, trial_job, trial_slot_q[meta_slot[k]])
      `TK_FV_ASSERT(TrialLastClosed_I, trial_job && meta_last[k], !trial_open_q[meta_slot[k]])

      for (genvar m = 0; m < JOBS; m++) begin : g_younger
        if (m != k) begin : g_pair
          `TK_FV_ASSERT(JobLastYoungest_I, syn_job && held[m] && !meta_trial[m] && meta_last[k]
                        && (meta_tag[k] == meta_tag[m]), job_age[m] < job_age[k])
          `TK_FV_ASSERT(TrialLastYoungest_I, trial_job && held[m] && meta_trial[m]
                        && meta_last[k] && (meta_slot[k] == meta_slot[m]),
                        job_age[m] < job_age[k])
        end
      end
    end
  end else begin : g_no_jobs
    `TK_FV_ASSERT(NoPending_I, 1'b1, pending_q == '0)
  end
`endif
`endif

`ifndef FORMAL
  int unsigned writes_seen;
  int unsigned descs_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_seen <= 0;
      descs_seen  <= 0;
    end else begin
      writes_seen <= writes_seen + 32'(write_fire);
      descs_seen  <= descs_seen + 32'(desc_fire);
    end
  end

  final begin
    $display("%m: checked %0d context writes and %0d descriptors", writes_seen, descs_seen);
  end

  // Read by the proof only
  logic unused_proof;
  assign unused_proof = ^{ERASURE_EN, row_count, last_erased_row, rows_in_scope, list_q,
                         unlisted_q, listed_q};
`else
  logic unused_fire;
  assign unused_fire = write_fire;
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

bind tk_syndrome tk_syndrome_fv #(
  .ERASURE_EN(ERASURE_EN)
) u_syndrome_fv (
  .*
);
