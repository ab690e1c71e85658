// =============================================================================
// tk_root_search_fv.sv : job order through the root search
// =============================================================================
`include "tk_fv.svh"

module tk_root_search_fv
  import tk_pkg::*;
(
  input logic            clk_i,
  input logic            rst_ni,
  input logic            locate_valid_i,
  input logic            locate_ready_o,
  input locate_job_t     locate_i,
  input logic            outcome_valid_o,
  input logic            outcome_ready_i,
  input search_outcome_t outcome_o
);

  // The shadow is deeper than the unit, so a third job taken while two are
  // held shows up as a count of three instead of being lost
  localparam int unsigned PTR_W  = 2;
  localparam int unsigned DEPTH  = 1 << PTR_W;
  localparam int unsigned CNT_W  = PTR_W + 1;
  localparam int unsigned WAIT_W = 5;
  localparam int unsigned HELD   = 2;
  // Frame pass, the frame pass of the next job taken up to two clocks later,
  // the outer pass, then the flag and rank stages and the offer register
  localparam int unsigned SEARCH_CLOCKS = 21;

  logic accept;
  logic leave;

  assign accept = locate_valid_i && locate_ready_o;
  assign leave  = outcome_valid_o && outcome_ready_i;

  // ---------------------------------------------------------------------------
  // Jobs in acceptance order
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0][SLOT_W-1:0] slots_q;
  logic [DEPTH-1:0]             decode_q;
  logic [DEPTH-1:0][TRIAL_W-1:0] pass_q;
  logic [PTR_W-1:0]             head_q;
  logic [CNT_W-1:0]             count_q;
  logic [WAIT_W-1:0]            wait_q;
  logic [1:0]                   turns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q  <= '0;
      decode_q <= '0;
      pass_q   <= '0;
      head_q   <= '0;
      count_q  <= '0;
      turns_q  <= '0;
    end else begin
      if (accept) begin
        slots_q[head_q + PTR_W'(count_q)]  <= locate_i.sd.desc.slot;
        decode_q[head_q + PTR_W'(count_q)] <= locate_i.decode;
        pass_q[head_q + PTR_W'(count_q)]   <= locate_i.pass;
      end
      if (leave) begin
        head_q <= head_q + 1'b1;
      end
      if (leave && (head_q == '1) && (turns_q != '1)) begin
        turns_q <= turns_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(accept) - CNT_W'(leave);
    end
  end

  // Clocks since the oldest job was taken or became the oldest, up to its
  // offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if ((accept && (count_q == '0)) || leave) begin
      wait_q <= '0;
    end else if ((count_q != '0) && !outcome_valid_o && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(LeaveInOrder_A, outcome_valid_o,
                (count_q != '0) && (outcome_o.slot == slots_q[head_q]))
  `TK_FV_ASSERT(LeavePass_A, outcome_valid_o, outcome_o.pass == pass_q[head_q])
  // Only the causes of the engine and the search, the ones the tracker's fit
  // test reads
  `TK_FV_ASSERT(LeaveCause_A, outcome_valid_o && decode_q[head_q],
                (outcome_o.cause == CAUSE_NONE) || (outcome_o.cause == CAUSE_CAPACITY)
                || (outcome_o.cause == CAUSE_RADIUS) || (outcome_o.cause == CAUSE_EQUATION)
                || (outcome_o.cause == CAUSE_AMBIGUOUS) || (outcome_o.cause == CAUSE_DEGREE)
                || (outcome_o.cause == CAUSE_BEYOND) || (outcome_o.cause == CAUSE_ROOTS))
  `TK_FV_ASSERT(TwoJobsHeld_A, 1'b1, count_q <= CNT_W'(HELD))
  `TK_FV_ASSERT(OfferInBudget_A, count_q != '0, wait_q < WAIT_W'(SEARCH_CLOCKS))

  `TK_FV_COVER(DecodeLeaves_C, leave && decode_q[head_q])
  `TK_FV_COVER(BypassLeaves_C, leave && !decode_q[head_q])
  `TK_FV_COVER(TrialLeaves_C, leave && (outcome_o.pass != '0))
  `TK_FV_COVER(HeldOffer_C, outcome_valid_o && !outcome_ready_i)
  `TK_FV_COVER(LongestWait_C, wait_q == WAIT_W'(SEARCH_CLOCKS - 1))
  `TK_FV_COVER(SecondTurn_C, leave && (turns_q == 2'd1) && (head_q == '1))

`ifndef FORMAL
  int unsigned jobs_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_seen <= 0;
    end else begin
      jobs_seen <= jobs_seen + 32'(leave);
    end
  end

  final begin
    $display("%m: checked the order of %0d jobs", jobs_seen);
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

bind tk_root_search tk_root_search_fv u_root_search_fv (.*);
