// =============================================================================
// tk_synth_engine_fv.sv : completion bound of the synthesis engine
// =============================================================================
`include "tk_fv.svh"

module tk_synth_engine_fv
  import tk_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         load_valid_i,
  input logic                         load_ready_o,
  input engine_job_t                  load_job_i,
  input logic                         syn_valid_i,
  input logic           [ROW_W-1:0]   syn_row_i,
  input logic                         result_valid_o,
  input logic                         result_ready_i,
  input engine_result_t               result_o
);

  localparam int unsigned JOBS = 2;

  // Profiles of the proof: l <= 2 and N - K <= 4. The counters are cut to
  // that size there, because their width sets the proof time.
  localparam int unsigned PROOF_ROWS   = 2;
  localparam int unsigned PROOF_PARITY = 4;
`ifdef FORMAL
  localparam int unsigned STEPS_W   = 4;
  localparam int unsigned ELAPSED_W = 5;
`else
  localparam int unsigned STEPS_W   = CNT9_W;
  localparam int unsigned ELAPSED_W = 10;
`endif

  // ---------------------------------------------------------------------------
  // Jobs in the engine
  // ---------------------------------------------------------------------------
  // A job is tracked from its load to the taken result. Its clock count starts
  // on the clock after its last syndrome word.
  logic                    load_fire;
  logic                    result_fire;
  logic [   STEPS_W-1:0]   load_steps;
  logic                    pick;
  logic [      JOBS-1:0]   loading;
  logic [      JOBS-1:0]   waiting;
  logic [      JOBS-1:0]   offered;

  logic [      JOBS-1:0]   busy_q;
  logic [SLOT_W-1:0]       slot_q    [JOBS];
  logic [ROWS_W-1:0]       rows_q    [JOBS];
  logic [ROWS_W-1:0]       words_q   [JOBS];
  logic [   STEPS_W-1:0]   steps_q   [JOBS];
  logic [ ELAPSED_W-1:0]   elapsed_q [JOBS];

  assign load_fire   = load_valid_i && load_ready_o;
  assign result_fire = result_valid_o && result_ready_i;
  assign pick        = busy_q[0];

  always_comb begin
    load_steps = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < load_job_i.rows) begin
        load_steps = load_steps + STEPS_W'(load_job_i.seq_len[r]);
      end
    end
  end

  for (genvar job = 0; job < JOBS; job++) begin : g_job
    assign loading[job] = busy_q[job] && (words_q[job] != rows_q[job]);
    assign waiting[job] = busy_q[job] && (words_q[job] == rows_q[job]);
    assign offered[job] = busy_q[job] && result_valid_o && (result_o.slot == slot_q[job]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      for (int job = 0; job < JOBS; job++) begin
        slot_q[job]    <= '0;
        rows_q[job]    <= '0;
        words_q[job]   <= '0;
        steps_q[job]   <= '0;
        elapsed_q[job] <= '0;
      end
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (waiting[job]) begin
          elapsed_q[job] <= elapsed_q[job] + 1'b1;
        end
        if (syn_valid_i && loading[job]) begin
          words_q[job] <= words_q[job] + 1'b1;
        end
        if (result_fire && offered[job] && waiting[job]) begin
          busy_q[job] <= 1'b0;
        end
        if (load_fire && (pick == 1'(job))) begin
          busy_q[job]    <= 1'b1;
          slot_q[job]    <= load_job_i.slot;
          rows_q[job]    <= load_job_i.rows;
          words_q[job]   <= '0;
          steps_q[job]   <= load_steps;
          elapsed_q[job] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker behaviour
  // ---------------------------------------------------------------------------
  logic row_expected;
  logic job_rows_quiet;

  always_comb begin
    job_rows_quiet = 1'b1;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if ((ROWS_W'(r) >= load_job_i.rows) && (load_job_i.seq_len[r] != '0)) begin
        job_rows_quiet = 1'b0;
      end
    end
  end

  always_comb begin
    row_expected = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      if (loading[job] && (ROWS_W'(syn_row_i) == words_q[job])) begin
        row_expected = 1'b1;
      end
    end
  end

  `TK_FV_RESTRICT(JobRows_R, load_valid_i,
                  (load_job_i.rows != '0) && (load_job_i.rows <= ROWS_W'(PROOF_ROWS)))
  `TK_FV_RESTRICT(JobRow0Length_R, load_valid_i, load_job_i.seq_len[0] <= LEN_W'(PROOF_PARITY))
  `TK_FV_RESTRICT(JobRow1Length_R, load_valid_i, load_job_i.seq_len[1] <= LEN_W'(PROOF_PARITY))
  `TK_FV_ASSUME(JobUnusedRows_M, load_valid_i, job_rows_quiet)
  `TK_FV_ASSUME(JobSlotOwn_M, load_valid_i,
                !(busy_q[0] && (slot_q[0] == load_job_i.slot))
                && !(busy_q[1] && (slot_q[1] == load_job_i.slot)))
  `TK_FV_ASSUME(WordAfterLoad_M, syn_valid_i, !load_fire && row_expected)
  `TK_FV_ASSUME(ResultAlwaysTaken_M, 1'b1, result_ready_i)

  // ---------------------------------------------------------------------------
  // Bound
  // ---------------------------------------------------------------------------
  for (genvar job = 0; job < JOBS; job++) begin : g_bound
    logic [ELAPSED_W-1:0] budget;

    assign budget = 2 * ELAPSED_W'(steps_q[job]) + ELAPSED_W'(8);

    `TK_FV_ASSERT(ResultInBudget_A, waiting[job] && !offered[job], elapsed_q[job] < budget)
    `TK_FV_ASSERT(ResultOwnJob_A, result_valid_o && offered[job], waiting[job])
  end

  `TK_FV_ASSERT(ResultKnownSlot_A, result_valid_o, |offered)
  `TK_FV_ASSERT(LoadWithRoom_A, load_fire, !(&busy_q))

  `TK_FV_COVER(BothContexts_C, waiting[0] && waiting[1])
  `TK_FV_COVER(BothLongest_C, waiting[0] && waiting[1] && (steps_q[0] == STEPS_W'(8))
                             && (steps_q[1] == STEPS_W'(8)))
  `TK_FV_COVER(OutOfOrder_C, result_fire && offered[1] && busy_q[0] && waiting[1]
                            && (elapsed_q[0] > elapsed_q[1]))

`ifndef FORMAL
  int unsigned results_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_seen <= 0;
    end else begin
      results_seen <= results_seen + 32'(result_fire);
    end
  end

  final begin
    $display("%m: checked %0d results against the bound", results_seen);
  end
`endif

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end
`endif

endmodule

bind tk_synth_engine tk_synth_engine_fv u_synth_engine_fv (.*);
