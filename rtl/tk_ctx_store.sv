// =============================================================================
// tk_ctx_store.sv : syndrome words of every slot and row
// =============================================================================
`include "tk_assert.svh"

module tk_ctx_store
  import tk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                   wr_valid_i,
  output logic                   wr_ready_o,
  input  logic      [SLOT_W-1:0] wr_slot_i,
  input  logic      [ ROW_W-1:0] wr_row_i,
  input  ctx_kind_e              wr_kind_i,
  input  syn_word_t              wr_word_i,

  input  logic                   load_req_valid_i,
  output logic                   load_req_ready_o,
  input  logic      [SLOT_W-1:0] load_req_slot_i,
  input  logic      [ ROW_W-1:0] load_req_row_i,
  output logic                   load_rsp_valid_o,
  output syn_word_t              load_rsp_word_o,

  input  logic                   eval_req_valid_i,
  output logic                   eval_req_ready_o,
  input  logic      [SLOT_W-1:0] eval_req_slot_i,
  input  logic      [ ROW_W-1:0] eval_req_row_i,
  input  ctx_kind_e              eval_req_kind_i,
  output logic                   eval_rsp_valid_o,
  output syn_word_t              eval_rsp_word_o
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------
  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = MAX_PARITY * SYM_W;
  localparam int unsigned ADDR_W = 8;
  localparam int unsigned INDEX_W = $bits(ctx_kind_e) + SLOT_W + ROW_W;

  typedef enum logic [1:0] {
    ACCESS_IDLE  = 2'd0,
    ACCESS_WRITE = 2'd1,
    ACCESS_EVAL  = 2'd2,
    ACCESS_LOAD  = 2'd3
  } access_e;

  access_e                 access_d;
  access_e                 access_q;
  access_e                 read_q;
  logic      [INDEX_W-1:0] index_d;
  logic      [INDEX_W-1:0] index_q;
  syn_word_t               wdata_q;
  logic      [  WIDTH-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  assign wr_ready_o       = 1'b1;
  assign eval_req_ready_o = !wr_valid_i;
  assign load_req_ready_o = !wr_valid_i && !eval_req_valid_i;

  always_comb begin
    if (wr_valid_i) begin
      access_d = ACCESS_WRITE;
      index_d  = {wr_kind_i, wr_slot_i, wr_row_i};
    end else if (eval_req_valid_i) begin
      access_d = ACCESS_EVAL;
      index_d  = {eval_req_kind_i, eval_req_slot_i, eval_req_row_i};
    end else if (load_req_valid_i) begin
      access_d = ACCESS_LOAD;
      index_d  = {CTX_SYN, load_req_slot_i, load_req_row_i};
    end else begin
      access_d = ACCESS_IDLE;
      index_d  = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= ACCESS_IDLE;
    end else begin
      access_q <= access_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_d != ACCESS_IDLE) begin
      index_q <= index_d;
    end
    if (wr_valid_i) begin
      wdata_q <= wr_word_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Macro
  // ---------------------------------------------------------------------------
  tk_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk_i  (clk_i),
    .ce_i   (access_q != ACCESS_IDLE),
    .we_i   (access_q == ACCESS_WRITE),
    .addr_i (ADDR_W'(index_q)),
    .wdata_i(wdata_q),
    .rdata_o(rdata)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= ACCESS_IDLE;
    end else begin
      read_q <= (access_q == ACCESS_WRITE) ? ACCESS_IDLE : access_q;
    end
  end

  assign load_rsp_valid_o = (read_q == ACCESS_LOAD);
  assign eval_rsp_valid_o = (read_q == ACCESS_EVAL);
  assign load_rsp_word_o  = rdata;
  assign eval_rsp_word_o  = rdata;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(Write_A, wr_valid_i, wr_ready_o, {wr_slot_i, wr_row_i, wr_word_i})
  `TK_ASSERT_HANDSHAKE(LoadReq_A, load_req_valid_i, load_req_ready_o, {load_req_slot_i,
                                                                       load_req_row_i})
  `TK_ASSERT_HANDSHAKE(EvalReq_A, eval_req_valid_i, eval_req_ready_o, {eval_req_slot_i,
                                                                       eval_req_row_i})

  // Every request is answered exactly two clocks after its handshake
  `TK_ASSERT(LoadLatency_A, $past(rst_ni) && $past(rst_ni, 2) |-> load_rsp_valid_o == $past
                            (load_req_valid_i && load_req_ready_o, 2))
  `TK_ASSERT(EvalLatency_A, $past(rst_ni) && $past(rst_ni, 2) |-> eval_rsp_valid_o == $past
                            (eval_req_valid_i && eval_req_ready_o, 2))
  `TK_ASSERT(OneResponse_A, !(load_rsp_valid_o && eval_rsp_valid_o))
  `TK_ASSERT_KNOWN(LoadRspKnown_A, load_rsp_valid_o)
  `TK_ASSERT_KNOWN(EvalRspKnown_A, eval_rsp_valid_o)

  `TK_COVER(WriteBlocksEval_C, wr_valid_i && eval_req_valid_i)
  `TK_COVER(EvalBlocksLoad_C, eval_req_valid_i && load_req_valid_i && !wr_valid_i)

endmodule
