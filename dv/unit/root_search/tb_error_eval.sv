// =============================================================================
// tb_error_eval.sv : smoke testbench for the error evaluator
// =============================================================================
module tb_error_eval;
  import tk_pkg::*;

  localparam int unsigned TIMEOUT = 40000;

  logic                   clk;
  logic                   rst_n;
  logic                   eval_valid;
  logic                   eval_ready;
  eval_job_t              eval;
  logic                   req_valid;
  logic                   req_ready;
  logic      [SLOT_W-1:0] req_slot;
  logic      [ ROW_W-1:0] req_row;
  ctx_kind_e              req_kind;
  logic                   rsp_valid;
  syn_word_t              rsp_word;
  logic                   verdict_valid;
  logic                   verdict_ready;
  verdict_t               verdict;

  `include "error_eval_cases.svh"

tk_error_eval dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .eval_valid_i   (eval_valid),
    .eval_ready_o   (eval_ready),
    .eval_i         (eval),
    .ctx_req_valid_o(req_valid),
    .ctx_req_ready_i(req_ready),
    .ctx_req_slot_o (req_slot),
    .ctx_req_row_o  (req_row),
    .ctx_req_kind_o (req_kind),
    .ctx_rsp_valid_i(rsp_valid),
    .ctx_rsp_word_i (rsp_word),
    .verdict_valid_o(verdict_valid),
    .verdict_ready_i(verdict_ready),
    .verdict_o      (verdict)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int   errors;
  int   checked;
  int   cycle;
  int   current;
  int   sent_at [EV_CASES];
  int   shown_at[EV_CASES];
  logic seen;
  logic steady;

  always @(posedge clk) cycle <= cycle + 1;

  // The testbench drives and samples on the falling edge, so a handshake
  // seen there completes on the next rising edge. Budget cases run without
  // backpressure.
  always @(negedge clk) begin
    req_ready     = steady || ($urandom_range(3) != 0);
    verdict_ready = steady || ($urandom_range(3) != 0);
  end

  // Context store, two clocks from request to word. Cases sent without
  // waiting for the previous verdict are copies of one frame, so the words of
  // the newest case serve them all.
  logic      store_valid;
  syn_word_t store_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
      rsp_valid   <= 1'b0;
    end else begin
      store_valid <= req_valid && req_ready;
      store_word  <= (req_kind == CTX_ERASED) ? ev_erased[current][req_row]
                                              : ev_word[current][req_row];
      rsp_valid   <= store_valid;
      rsp_word    <= store_word;
      if (req_valid && req_ready && req_slot != ev_job[current].sd.desc.slot) begin
        $display("case %0d: request for slot %0d", current, req_slot);
        errors++;
      end
    end
  end

  // Source
  initial begin
    load_cases();
    errors     = 0;
    cycle      = 0;
    current    = 0;
    steady     = 1'b0;
    eval_valid = 1'b0;
    eval       = '0;
    rst_n      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int n = 0; n < EV_CASES; n++) begin
      if (ev_period[n] == 0) begin
        while (checked < n) @(negedge clk);
        repeat ($urandom_range(2)) @(negedge clk);
      end
      steady     = ev_steady[n];
      eval_valid = 1'b1;
      eval       = ev_job[n];
      while (!eval_ready) @(negedge clk);
      current    = n;
      sent_at[n] = cycle;
      @(negedge clk);
      eval_valid = 1'b0;
    end
  end

  // Sink
  initial begin
    checked = 0;
    seen    = 1'b0;
    while (checked < EV_CASES) begin
      @(negedge clk);
      #0;
      if (verdict_valid && !seen) begin
        seen = 1'b1;
        shown_at[checked] = cycle;
        $display("case %0d (%s): verdict after %0d clocks", checked, ev_name[checked],
                 cycle - sent_at[checked] - 1);
        if (ev_period[checked] != 0) begin
          $display("case %0d: %0d clocks after the previous verdict", checked,
                   cycle - shown_at[checked-1]);
          if (cycle - shown_at[checked-1] > ev_period[checked]) begin
            $display("case %0d: over the period of %0d clocks", checked, ev_period[checked]);
            errors++;
          end
        end
        if (ev_budget[checked] != 0 && cycle - sent_at[checked] - 1 > ev_budget[checked]) begin
          $display("case %0d: over the budget of %0d clocks", checked, ev_budget[checked]);
          errors++;
        end
      end
      if (verdict_valid && verdict_ready) begin
        seen = 1'b0;
        if (verdict != ev_expect[checked]) begin
          $display("case %0d (%s): outcome %0d/%0d cause %0d/%0d t %0d/%0d corrected %0d/%0d",
                   checked, ev_name[checked], verdict.outcome, ev_expect[checked].outcome,
                   verdict.cause, ev_expect[checked].cause, verdict.t, ev_expect[checked].t,
                   verdict.corrected, ev_expect[checked].corrected);
          for (int j = 0; j < MAX_PARITY; j++) begin
            if (verdict.fixes[j] != ev_expect[checked].fixes[j]) begin
              $display("  fix %0d: %h / %h", j, verdict.fixes[j], ev_expect[checked].fixes[j]);
            end
          end
          for (int r = 0; r < MAX_ROWS; r++) begin
            if (verdict.erasure_values[r] != ev_expect[checked].erasure_values[r]) begin
              $display("  erasure values row %0d: %h / %h", r, verdict.erasure_values[r],
                       ev_expect[checked].erasure_values[r]);
            end
          end
          errors++;
        end
        checked++;
      end
    end
    if (errors != 0) begin
      $display("TEST error_eval: FAIL %0d mismatches over %0d cases", errors, EV_CASES);
      $fatal(1);
    end
    $display("TEST error_eval: PASS");
    $finish(0);
  end

  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("TEST error_eval: FAIL timeout");
    $fatal(1);
  end

endmodule
