// =============================================================================
// tk_reset_x_tb.sv : netlist reset from unknown state
// =============================================================================
`timescale 1ns / 10ps

module tk_reset_x_tb;

  localparam time         HalfPeriod   = 5ns;
  localparam int unsigned ResetClocks  = 8;
  localparam int unsigned IdleClocks   = 200;
  localparam int unsigned ControlCount = 10;

  // Tuser fields: ERASE, PROFILE, MARK and HEADER
  localparam int unsigned EraseW       = 16;
  localparam int unsigned ProfileW     = 4;
  localparam int unsigned HeaderW      = 1;
  localparam int unsigned MarkW        = 1;
  localparam int unsigned RelW         = 48;
  localparam int unsigned DecInUserW   = EraseW + ProfileW + HeaderW + RelW;
  localparam int unsigned DecOutUserW  = EraseW + MarkW + HeaderW;
  localparam int unsigned EncInUserW   = ProfileW + HeaderW;
  localparam int unsigned EncOutUserW  = DecInUserW;

  // ---------------------------------------------------------------------------
  // Block
  // ---------------------------------------------------------------------------
  logic                   clk_i;
  logic                   rst_ni;
  logic                   dec_in_tvalid_i;
  logic                   dec_in_tready_o;
  logic           [127:0] dec_in_tdata_i;
  logic  [DecInUserW-1:0] dec_in_tuser_i;
  logic                   dec_in_tlast_i;
  logic                   dec_out_tvalid_o;
  logic                   dec_out_tready_i;
  logic           [127:0] dec_out_tdata_o;
  logic [DecOutUserW-1:0] dec_out_tuser_o;
  logic                   dec_out_tlast_o;
  logic                   sts_tvalid_o;
  logic                   sts_tready_i;
  logic           [ 63:0] sts_tdata_o;
  logic                   apb_psel_i;
  logic                   apb_penable_i;
  logic                   apb_pwrite_i;
  logic           [ 11:0] apb_paddr_i;
  logic           [ 31:0] apb_pwdata_i;
  logic           [  3:0] apb_pstrb_i;
  logic           [  2:0] apb_pprot_i;
  logic                   apb_pready_o;
  logic           [ 31:0] apb_prdata_o;
  logic                   apb_pslverr_o;
  logic                   irq_o;
  logic                   enc_in_tvalid_i;
  logic                   enc_in_tready_o;
  logic           [127:0] enc_in_tdata_i;
  logic  [EncInUserW-1:0] enc_in_tuser_i;
  logic                   enc_in_tlast_i;
  logic                   enc_out_tvalid_o;
  logic                   enc_out_tready_i;
  logic           [127:0] enc_out_tdata_o;
  logic [EncOutUserW-1:0] enc_out_tuser_o;
  logic                   enc_out_tlast_o;

  tk_irs_top u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .dec_in_tvalid_i (dec_in_tvalid_i),
    .dec_in_tready_o (dec_in_tready_o),
    .dec_in_tdata_i  (dec_in_tdata_i),
    .dec_in_tuser_i  (dec_in_tuser_i),
    .dec_in_tlast_i  (dec_in_tlast_i),
    .dec_out_tvalid_o(dec_out_tvalid_o),
    .dec_out_tready_i(dec_out_tready_i),
    .dec_out_tdata_o (dec_out_tdata_o),
    .dec_out_tuser_o (dec_out_tuser_o),
    .dec_out_tlast_o (dec_out_tlast_o),
    .sts_tvalid_o    (sts_tvalid_o),
    .sts_tready_i    (sts_tready_i),
    .sts_tdata_o     (sts_tdata_o),
    .apb_psel_i      (apb_psel_i),
    .apb_penable_i   (apb_penable_i),
    .apb_pwrite_i    (apb_pwrite_i),
    .apb_paddr_i     (apb_paddr_i),
    .apb_pwdata_i    (apb_pwdata_i),
    .apb_pstrb_i     (apb_pstrb_i),
    .apb_pprot_i     (apb_pprot_i),
    .apb_pready_o    (apb_pready_o),
    .apb_prdata_o    (apb_prdata_o),
    .apb_pslverr_o   (apb_pslverr_o),
    .irq_o           (irq_o),
    .enc_in_tvalid_i (enc_in_tvalid_i),
    .enc_in_tready_o (enc_in_tready_o),
    .enc_in_tdata_i  (enc_in_tdata_i),
    .enc_in_tuser_i  (enc_in_tuser_i),
    .enc_in_tlast_i  (enc_in_tlast_i),
    .enc_out_tvalid_o(enc_out_tvalid_o),
    .enc_out_tready_i(enc_out_tready_i),
    .enc_out_tdata_o (enc_out_tdata_o),
    .enc_out_tuser_o (enc_out_tuser_o),
    .enc_out_tlast_o (enc_out_tlast_o)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  // Order of the names below
  function automatic logic [ControlCount-1:0] controls();
    return {dec_in_tready_o, dec_out_tvalid_o, dec_out_tlast_o, sts_tvalid_o, apb_pready_o,
            apb_pslverr_o, irq_o, enc_in_tready_o, enc_out_tvalid_o, enc_out_tlast_o};
  endfunction

  string control_names[ControlCount] = '{
    "dec_in_tready_o", "dec_out_tvalid_o", "dec_out_tlast_o", "sts_tvalid_o", "apb_pready_o",
    "apb_pslverr_o", "irq_o", "enc_in_tready_o", "enc_out_tvalid_o", "enc_out_tlast_o"
  };

  int unsigned errors = 0;

  function automatic void fail(string phase, int unsigned clock, string text);
    errors++;
    $error("%s, clock %0d: %s", phase, clock, text);
  endfunction

  function automatic void check_known(string phase, int unsigned clock);
    logic [ControlCount-1:0] value;
    value = controls();
    for (int i = 0; i < ControlCount; i++) begin
      if ($isunknown(value[ControlCount-1-i])) begin
        fail(phase, clock, $sformatf("%s is %b", control_names[i], value[ControlCount-1-i]));
      end
    end
  endfunction

  // Nothing is offered or accepted in reset
  function automatic void check_in_reset(int unsigned clock);
    check_known("in reset", clock);
    if (dec_in_tready_o !== 1'b0 || enc_in_tready_o !== 1'b0 || apb_pready_o !== 1'b0) begin
      fail("in reset", clock, "a ready output is not low");
    end
    if (dec_out_tvalid_o !== 1'b0 || sts_tvalid_o !== 1'b0 || enc_out_tvalid_o !== 1'b0) begin
      fail("in reset", clock, "a tvalid output is not low");
    end
    if (irq_o !== 1'b0) fail("in reset", clock, "irq_o is not low");
  endfunction

  // Idle inputs: nothing to offer, no interrupt source, never an error
  function automatic void check_idle(int unsigned clock);
    check_known("after reset", clock);
    if (dec_out_tvalid_o !== 1'b0 || sts_tvalid_o !== 1'b0 || enc_out_tvalid_o !== 1'b0) begin
      fail("after reset", clock, "a tvalid output is high with no input");
    end
    if (irq_o !== 1'b0) fail("after reset", clock, "irq_o is high with no event");
    if (apb_pslverr_o !== 1'b0) fail("after reset", clock, "apb_pslverr_o is not low");
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int unsigned dec_ready_clock;
  int unsigned enc_ready_clock;

  initial begin
    rst_ni           = 1'b1;
    dec_in_tvalid_i  = 1'b0;
    dec_in_tdata_i   = '0;
    dec_in_tuser_i   = '0;
    dec_in_tlast_i   = 1'b0;
    dec_out_tready_i = 1'b1;
    sts_tready_i     = 1'b1;
    apb_psel_i       = 1'b0;
    apb_penable_i    = 1'b0;
    apb_pwrite_i     = 1'b0;
    apb_paddr_i      = '0;
    apb_pwdata_i     = '0;
    apb_pstrb_i      = '0;
    apb_pprot_i      = '0;
    enc_in_tvalid_i  = 1'b0;
    enc_in_tdata_i   = '0;
    enc_in_tuser_i   = '0;
    enc_in_tlast_i   = 1'b0;
    enc_out_tready_i = 1'b1;
    dec_ready_clock  = 0;
    enc_ready_clock  = 0;

    // Assertion before the first edge, every register still unknown
    #(HalfPeriod / 5);
    rst_ni = 1'b0;
    #(HalfPeriod / 5);
    check_in_reset(0);
    for (int unsigned clock = 1; clock <= ResetClocks; clock++) begin
      @(negedge clk_i);
      check_in_reset(clock);
    end

    // Release between edges, then idle
    rst_ni = 1'b1;
    for (int unsigned clock = 1; clock <= IdleClocks; clock++) begin
      @(negedge clk_i);
      check_idle(clock);
      if (dec_ready_clock == 0 && dec_in_tready_o === 1'b1) dec_ready_clock = clock;
      if (enc_ready_clock == 0 && enc_in_tready_o === 1'b1) enc_ready_clock = clock;
    end
    if (dec_ready_clock == 0) fail("after reset", IdleClocks, "dec_in_tready_o never rose");
    if (enc_ready_clock == 0) fail("after reset", IdleClocks, "enc_in_tready_o never rose");

    // One register read, which has no wait state
    apb_psel_i = 1'b1;
    @(negedge clk_i);
    check_idle(IdleClocks + 1);
    apb_penable_i = 1'b1;
    #(HalfPeriod / 5);
    if (apb_pready_o !== 1'b1) fail("read", IdleClocks + 2, "apb_pready_o is not high");
    if ($isunknown(apb_prdata_o)) fail("read", IdleClocks + 2, "apb_prdata_o is unknown");
    @(negedge clk_i);
    apb_psel_i    = 1'b0;
    apb_penable_i = 1'b0;
    @(negedge clk_i);
    check_idle(IdleClocks + 3);

    $display("reset_x: %0d clocks in reset, %0d after, ready after %0d (dec) and %0d (enc)",
             ResetClocks, IdleClocks + 3, dec_ready_clock, enc_ready_clock);
    if (errors == 0) begin
      $display("TEST reset_x: PASS");
    end else begin
      $display("TEST reset_x: FAIL %0d checks", errors);
    end
    $finish;
  end

endmodule
