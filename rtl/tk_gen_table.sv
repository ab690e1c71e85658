// =============================================================================
// tk_gen_table.sv : generator coefficient banks of the encoder
// =============================================================================
`include "tk_assert.svh"

module tk_gen_table
  import tk_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  wr_valid_i,
  output logic                  wr_ready_o,
  input  logic                  wr_bank_i,
  input  logic [GEN_ADDR_W-1:0] wr_addr_i,
  input  logic [     GEN_W-1:0] wr_data_i,
  input  logic                  rd_valid_i,
  output logic                  rd_ready_o,
  input  logic                  rd_bank_i,
  input  logic [GEN_ADDR_W-2:0] rd_addr_i,
  output logic                  rsp_valid_o,
  output logic [   2*GEN_W-1:0] rsp_data_o
);

  // One macro holds the low words of both banks and one the high words, so a
  // read returns a whole generator in one clock.
  localparam int unsigned HALVES = 2;
  localparam int unsigned DEPTH = 1 << GEN_ADDR_W;

  logic [    HALVES-1:0]            ce;
  logic [    HALVES-1:0]            we;
  logic [GEN_ADDR_W-1:0]            rd_addr;
  logic [GEN_ADDR_W-1:0]            wr_addr;
  logic                             wr_half;
  logic [    HALVES-1:0][GEN_W-1:0] rdata;
  logic                             rsp_valid_q;
  logic                             rd_fire;
  logic                             wr_fire;

  // ---------------------------------------------------------------------------
  // Arbitration, reads first
  // ---------------------------------------------------------------------------
  assign rd_ready_o = 1'b1;
  assign wr_ready_o = !rd_valid_i;
  assign rd_fire    = rd_valid_i;
  assign wr_fire    = wr_valid_i && wr_ready_o;

  assign rd_addr    = {rd_bank_i, rd_addr_i};
  assign wr_addr    = {wr_bank_i, wr_addr_i[GEN_ADDR_W-1:1]};
  assign wr_half    = wr_addr_i[0];

  always_comb begin
    ce = '0;
    we = '0;
    if (rd_fire) begin
      ce = '1;
    end
    if (wr_fire) begin
      ce[wr_half] = 1'b1;
      we[wr_half] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Halves
  // ---------------------------------------------------------------------------
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    tk_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(GEN_W)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ce[h]),
      .we_i   (we[h]),
      .addr_i (we[h] ? wr_addr : rd_addr),
      .wdata_i(wr_data_i),
      .rdata_o(rdata[h])
    );
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rd_fire;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_data_o  = rdata;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(GenReqKnown_A, {rd_valid_i, wr_valid_i})
  `TK_ASSERT(GenReadAddrKnown_A, rd_valid_i |-> !$isunknown({rd_bank_i, rd_addr_i}))
  `TK_ASSERT(GenWriteKnown_A, wr_valid_i |-> !$isunknown({wr_bank_i, wr_addr_i, wr_data_i}))
  `TK_ASSERT_HANDSHAKE(GenWriteHold_A, wr_valid_i, wr_ready_o, {wr_bank_i, wr_addr_i, wr_data_i})
  `TK_ASSERT(ReadsFirst_A, rd_valid_i |-> !wr_fire)
  `TK_ASSERT(ResponseNextClock_A, rd_fire |=> rsp_valid_o)
  `TK_ASSERT(ResponseOnlyAfterRead_A, rsp_valid_o |-> $past(rd_fire))
  `TK_COVER(WriteBlocked_C, wr_valid_i && !wr_ready_o)

endmodule
