// =============================================================================
// fakeram_256x128.sv : simulation model of the 256x128 SRAM macro
// =============================================================================
`include "tk_assert.svh"

module fakeram_256x128 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [127:0] wd_in,
  output logic [127:0] rd_out
);

  localparam int unsigned WORDS = 256;

  logic [127:0] array_q[WORDS];
  logic [127:0] rd_q;

  // Read data is not defined after a write, so the model holds the last read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      array_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_q <= array_q[addr_in];
    end
  end

  assign rd_out = rd_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(CeKnown_A, ce_in, clk, 1'b1)
  `TK_ASSERT(AccessKnown_A, !ce_in || !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
