// =============================================================================
// tb_root_search.sv : smoke testbench for the root search
// =============================================================================
module tb_root_search;
  import tk_pkg::*;

  localparam int unsigned TIMEOUT = 20000;
  localparam int unsigned BUDGET = 16;
  // The frame pass of the next job, up to eight groups, can run between the
  // two passes of a job
  localparam int unsigned TWO_PASS_BUDGET = BUDGET + 8;

  logic        clk;
  logic        rst_n;
  logic        locate_valid;
  logic        locate_ready;
  locate_job_t locate;
  logic            outcome_valid;
  logic            outcome_ready;
  search_outcome_t outcome;

  `include "root_search_cases.svh"

tk_root_search dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .locate_valid_i(locate_valid),
    .locate_ready_o(locate_ready),
    .locate_i      (locate),
    .outcome_valid_o(outcome_valid),
    .outcome_ready_i(outcome_ready),
    .outcome_o      (outcome)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int   errors;
  int   checked;
  int   cycle;
  int   sent_at [RS_CASES];
  int   left_at;
  int   latency;
  int   worst;
  int   worst_two;
  logic seen;

  always @(posedge clk) cycle <= cycle + 1;

  // A job whose cause can depend on a root above the groups of its frame is
  // searched in two passes
  function automatic logic two_passes(input int n);
    logic above;
    above = 1'b0;
    for (int i = 0; i < TAPS; i++) begin
      if (i > int'(rs_job[n].len) && rs_job[n].lambda[i] != '0) above = 1'b1;
    end
    return (rs_cause[n] == CAUSE_BEYOND) || (rs_cause[n] == CAUSE_ROOTS) || above;
  endfunction

  // The testbench drives and samples on the falling edge, so a handshake
  // seen there completes on the next rising edge.
  always @(negedge clk) outcome_ready = ($urandom_range(3) != 0);

  // Source
  initial begin
    load_cases();
    errors       = 0;
    cycle        = 0;
    locate_valid = 1'b0;
    locate       = '0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int n = 0; n < RS_CASES; n++) begin
      repeat ($urandom_range(2)) @(negedge clk);
      locate_valid = 1'b1;
      locate       = rs_job[n];
      while (!locate_ready) @(negedge clk);
      sent_at[n] = cycle;
      @(negedge clk);
      locate_valid = 1'b0;
    end
  end

  // Sink
  initial begin
    checked   = 0;
    left_at   = 0;
    worst     = 0;
    worst_two = 0;
    seen      = 1'b0;
    while (checked < RS_CASES) begin
      @(negedge clk);
      #0;
      // Timed from acceptance, or from the offer of the job ahead when later
      if (outcome_valid && !seen) begin
        seen    = 1'b1;
        latency = cycle - ((sent_at[checked] > left_at) ? sent_at[checked] : left_at) - 1;
        if (rs_job[checked].decode && two_passes(checked) && latency > worst_two) begin
          worst_two = latency;
        end else if (rs_job[checked].decode && !two_passes(checked) && latency > worst) begin
          worst = latency;
        end
      end
      if (outcome_valid && outcome_ready) begin
        seen    = 1'b0;
        left_at = cycle;
        if (outcome.cause != rs_cause[checked] || outcome.found != rs_found[checked]
            || outcome.cols != rs_cols[checked] || outcome.slot != rs_job[checked].sd.desc.slot
            || outcome.pass != rs_job[checked].pass) begin
          $display("case %0d (%s): cause %0d/%0d found %0d/%0d cols %s", checked, rs_name[checked],
                   outcome.cause, rs_cause[checked], outcome.found, rs_found[checked],
                   (outcome.cols == rs_cols[checked]) ? "ok" : "differ");
          errors++;
        end
        checked++;
      end
    end
    // The assertions sample the last offer on the next rising edge
    repeat (2) @(posedge clk);
    $display("root search latency %0d clocks, %0d with two passes", worst, worst_two);
    if (errors != 0) begin
      $display("TEST root_search: FAIL %0d of %0d cases differ", errors, RS_CASES);
      $fatal(1);
    end else if (worst > BUDGET) begin
      $display("TEST root_search: FAIL latency %0d over %0d", worst, BUDGET);
      $fatal(1);
    end else if (worst_two > TWO_PASS_BUDGET) begin
      $display("TEST root_search: FAIL latency %0d over %0d with two passes", worst_two,
               TWO_PASS_BUDGET);
      $fatal(1);
    end
    $display("TEST root_search: PASS");
    $finish(0);
  end

  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("TEST root_search: FAIL timeout");
    $fatal(1);
  end

endmodule
