// =============================================================================
// tk_syndrome_fv.sv : context writes of the syndrome unit
// =============================================================================
`include "tk_fv.svh"

module tk_syndrome_fv
  import tk_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              start_ready_o,
  input logic              beat_valid_i,
  input logic              beat_first_i,
  input frame_desc_t       beat_desc_i,
  input logic              close_valid_i,
  input frame_desc_t       close_desc_i,
  input logic              ctx_wr_valid_o,
  input logic              ctx_wr_ready_i,
  input logic [SLOT_W-1:0] ctx_wr_slot_o,
  input logic              desc_valid_o,
  input logic              desc_ready_i,
  input syn_desc_t         desc_o
);

  localparam int unsigned COUNT_W = SLOT_W + 1;

  typedef logic [SLOT_W-1:0] slot_t;

  // ---------------------------------------------------------------------------
  // Frames in the unit
  // ---------------------------------------------------------------------------
  // A frame owns its slot from its first beat, or from its close when it has
  // no beats, until its descriptor is taken. Descriptors leave in close order.
  logic                 open_q;
  slot_t                open_slot_q;
  logic [  SLOTS-1:0]   owned_q;
  slot_t [SLOTS-1:0]    order_q;
  logic [ SLOT_W-1:0]   order_head_q;
  logic [ SLOT_W-1:0]   order_tail_q;
  logic [COUNT_W-1:0]   inflight_q;
  logic [COUNT_W-1:0]   closed_q;
  logic                 frame_start;
  logic                 has_beats;
  logic                 close_only;
  logic                 desc_fire;
  slot_t                head_slot;

  assign frame_start = beat_valid_i && beat_first_i;
  assign has_beats   = open_q || frame_start;
  assign close_only  = close_valid_i && !has_beats;
  assign desc_fire   = desc_valid_o && desc_ready_i;
  assign head_slot   = order_q[order_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_slot_q  <= '0;
      owned_q      <= '0;
      order_q      <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
      inflight_q   <= '0;
      closed_q     <= '0;
    end else begin
      if (close_valid_i) begin
        open_q <= 1'b0;
      end else if (frame_start) begin
        open_q <= 1'b1;
      end
      if (frame_start) begin
        open_slot_q <= beat_desc_i.slot;
      end

      if (desc_fire) begin
        owned_q[head_slot] <= 1'b0;
        order_head_q       <= order_head_q + 1'b1;
      end
      if (frame_start) begin
        owned_q[beat_desc_i.slot] <= 1'b1;
      end
      if (close_only) begin
        owned_q[close_desc_i.slot] <= 1'b1;
      end
      if (close_valid_i) begin
        order_q[order_tail_q] <= close_desc_i.slot;
        order_tail_q          <= order_tail_q + 1'b1;
      end

      inflight_q <= inflight_q + COUNT_W'(frame_start || close_only) - COUNT_W'(desc_fire);
      closed_q   <= closed_q + COUNT_W'(close_valid_i) - COUNT_W'(desc_fire);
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
  `TK_FV_ASSUME(StartWhenClosed_M, frame_start, !open_q)
  `TK_FV_ASSUME(BeatInFrame_M, beat_valid_i && !beat_first_i, open_q)
  `TK_FV_ASSUME(CloseOnlyRoom_M, close_only, inflight_q < COUNT_W'(SLOTS))
  `TK_FV_ASSUME(CloseOwnSlot_M, close_valid_i && open_q, close_desc_i.slot == open_slot_q)
  `TK_FV_ASSUME(CloseFirstSlot_M, close_valid_i && frame_start,
                close_desc_i.slot == beat_desc_i.slot)
  `TK_FV_ASSUME(CloseSaneProfile_M, close_valid_i && has_beats && (close_desc_i.verdict == ING_OK),
                profile_sane)
  // The store offers only free slots and takes a slot back with the verdict
  `TK_FV_ASSUME(StartFreeSlot_M, frame_start, !owned_q[beat_desc_i.slot])
  `TK_FV_ASSUME(CloseFreeSlot_M, close_only, !owned_q[close_desc_i.slot])

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(WriteOwnSlot_A, ctx_wr_valid_o, owned_q[ctx_wr_slot_o])
  `TK_FV_ASSERT(WriteClosedFrame_A, ctx_wr_valid_o, closed_q != '0)
  `TK_FV_ASSERT(DescInCloseOrder_A, desc_valid_o, (closed_q != '0) && (desc_o.desc.slot == head_slot))

  `TK_FV_COVER(AllSlotsOwned_C, &owned_q)
  `TK_FV_COVER(WriteAfterReuse_C, ctx_wr_valid_o && (order_tail_q == '0) && (closed_q == COUNT_W'(1)))

`ifndef FORMAL
  int unsigned writes_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_seen <= 0;
    end else begin
      writes_seen <= writes_seen + 32'(ctx_wr_valid_o && ctx_wr_ready_i);
    end
  end

  final begin
    $display("%m: checked %0d context writes", writes_seen);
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

bind tk_syndrome tk_syndrome_fv u_syndrome_fv (.*);
