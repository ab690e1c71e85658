// =============================================================================
// tk_ram_1p.sv : single-port RAM wrapper
// =============================================================================
`include "tk_assert.svh"

module tk_ram_1p #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              ce_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 256;

  // ---------------------------------------------------------------------------
  // Macro or flop array
  // ---------------------------------------------------------------------------
  if (DEPTH == MACRO_DEPTH && WIDTH == 256) begin : g_macro_256x256

    fakeram7_256x256 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );

  end else if (DEPTH == MACRO_DEPTH && WIDTH == 32) begin : g_macro_256x32

    fakeram7_256x32 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );

  end else if (DEPTH == MACRO_DEPTH && WIDTH == 128) begin : g_macro_256x128

    fakeram_256x128 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );

  end else if (DEPTH * WIDTH <= MAX_FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (ce_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_no_macro

    $fatal(1, "tk_ram_1p: %0d x %0d needs a macro", DEPTH, WIDTH);

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The wrapper has no reset, so the checks run from the first clock
  `TK_ASSERT_KNOWN(CeKnown_A, ce_i, clk_i, 1'b1)
  `TK_ASSERT(AddrInRange_A, !ce_i || ((ADDR_W + 1)'(addr_i) < (ADDR_W + 1)'(DEPTH)), clk_i, 1'b1)
  `TK_ASSERT(AccessKnown_A, !ce_i || !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
