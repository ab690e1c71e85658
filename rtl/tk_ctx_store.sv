// =============================================================================
// tk_ctx_store.sv : syndrome words of every slot and row
// =============================================================================
`include "tk_assert.svh"

module tk_ctx_store
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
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
  localparam int unsigned KIND_W = $bits(ctx_kind_e);
  localparam int unsigned INDEX_W = KIND_W + SLOT_W + ROW_W;

  typedef enum logic [1:0] {
    ACCESS_IDLE  = 2'd0,
    ACCESS_WRITE = 2'd1,
    ACCESS_EVAL  = 2'd2,
    ACCESS_LOAD  = 2'd3
  } access_e;

  access_e                             access_d;
  access_e                             access_q;
  access_e                             read_q;
  logic      [INDEX_W-1:0]             index_d;
  logic      [INDEX_W-1:0]             index_q;
  logic                                zero_d;
  logic                                zero_q;
  logic                                zero_rsp_q;
  syn_word_t                           wdata_q;
  logic                                bank;
  logic                                bank_rsp_q;
  logic      [ ADDR_W-1:0]             addr;
  logic      [  WIDTH-1:0]             rdata;
  logic      [  WIDTH-1:0]             syn_rdata;
  logic      [  WIDTH-1:0]             erased_rdata;
  syn_word_t                           rsp_word;

  logic      [  SLOTS-1:0][MAX_ROWS-1:0] modified_q;
  ctx_kind_e                           eval_kind;
  ctx_kind_e                           load_kind;
  logic                                eval_zero;

  // ---------------------------------------------------------------------------
  // Rows without erasures
  // ---------------------------------------------------------------------------
  // A row without erasures has no modified syndromes and no erased columns
  // of its own. Its CTX_MOD reads are served from CTX_SYN and its CTX_ERASED
  // reads return 0, so the syndrome unit writes one word for such a row.
  if (ERASURE_EN) begin : g_alias

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        modified_q <= '0;
      end else if (wr_valid_i && wr_ready_o) begin
        if (wr_kind_i == CTX_SYN) begin
          modified_q[wr_slot_i][wr_row_i] <= 1'b0;
        end else if (wr_kind_i == CTX_MOD) begin
          modified_q[wr_slot_i][wr_row_i] <= 1'b1;
        end
      end
    end

  end else begin : g_no_alias

    assign modified_q = '0;

    `TK_ASSERT(RawWritesOnly_A, wr_valid_i |-> (wr_kind_i == CTX_SYN))

  end

  always_comb begin
    eval_kind = eval_req_kind_i;
    eval_zero = 1'b0;
    if ((eval_req_kind_i != CTX_SYN) && !modified_q[eval_req_slot_i][eval_req_row_i]) begin
      eval_kind = CTX_SYN;
      eval_zero = (eval_req_kind_i == CTX_ERASED);
    end
    load_kind = modified_q[load_req_slot_i][load_req_row_i] ? CTX_MOD : CTX_SYN;
  end

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  assign wr_ready_o       = 1'b1;
  assign eval_req_ready_o = !wr_valid_i;
  assign load_req_ready_o = !wr_valid_i && !eval_req_valid_i;

  always_comb begin
    zero_d = 1'b0;
    if (wr_valid_i) begin
      access_d = ACCESS_WRITE;
      index_d  = {wr_kind_i, wr_slot_i, wr_row_i};
    end else if (eval_req_valid_i) begin
      access_d = ACCESS_EVAL;
      index_d  = {eval_kind, eval_req_slot_i, eval_req_row_i};
      zero_d   = eval_zero;
    end else if (load_req_valid_i) begin
      access_d = ACCESS_LOAD;
      index_d  = {load_kind, load_req_slot_i, load_req_row_i};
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
      zero_q   <= 1'b0;
    end else begin
      access_q <= access_d;
      zero_q   <= zero_d;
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
  // Macros
  // ---------------------------------------------------------------------------
  // The top bit of the region picks the macro. CTX_SYN and CTX_MOD fill the
  // first one, CTX_ERASED uses the lower half of the second and CTX_TRIAL
  // rows 0 and 1 of every slot in its upper half.
  if (INDEX_W != ADDR_W + 1) begin : g_bad_index
    $fatal(1, "tk_ctx_store: index of %0d bits does not fit two macros", INDEX_W);
  end

  assign bank = index_q[INDEX_W-1];
  assign addr = index_q[ADDR_W-1:0];

  tk_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram_syn (
    .clk_i  (clk_i),
    .ce_i   ((access_q != ACCESS_IDLE) && !bank),
    .we_i   (access_q == ACCESS_WRITE),
    .addr_i (addr),
    .wdata_i(wdata_q),
    .rdata_o(syn_rdata)
  );

  if (ERASURE_EN) begin : g_erased_ram

    tk_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ram_erased (
      .clk_i  (clk_i),
      .ce_i   ((access_q != ACCESS_IDLE) && bank),
      .we_i   (access_q == ACCESS_WRITE),
      .addr_i (addr),
      .wdata_i(wdata_q),
      .rdata_o(erased_rdata)
    );

  end else begin : g_no_erased_ram

    assign erased_rdata = '0;

    `TK_ASSERT(NoErasedAccess_A, (access_q != ACCESS_IDLE) |-> !bank)

  end

  assign rdata = bank_rsp_q ? erased_rdata : syn_rdata;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= ACCESS_IDLE;
      zero_rsp_q <= 1'b0;
      bank_rsp_q <= 1'b0;
    end else begin
      read_q     <= (access_q == ACCESS_WRITE) ? ACCESS_IDLE : access_q;
      zero_rsp_q <= zero_q;
      if ((access_q == ACCESS_EVAL) || (access_q == ACCESS_LOAD)) begin
        bank_rsp_q <= bank;
      end
    end
  end

  assign rsp_word         = zero_rsp_q ? '0 : syn_word_t'(rdata);
  assign load_rsp_valid_o = (read_q == ACCESS_LOAD);
  assign eval_rsp_valid_o = (read_q == ACCESS_EVAL);
  assign load_rsp_word_o  = rsp_word;
  assign eval_rsp_word_o  = rsp_word;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(Write_A, wr_valid_i, wr_ready_o, {wr_slot_i, wr_row_i, wr_kind_i,
                                                         wr_word_i})
  `TK_ASSERT_HANDSHAKE(LoadReq_A, load_req_valid_i, load_req_ready_o, {load_req_slot_i,
                                                                       load_req_row_i})
  `TK_ASSERT_HANDSHAKE(EvalReq_A, eval_req_valid_i, eval_req_ready_o, {eval_req_slot_i,
                                                                       eval_req_row_i,
                                                                       eval_req_kind_i})
  `TK_ASSERT(TrialWriteRows_A, wr_valid_i && (wr_kind_i == CTX_TRIAL) |-> (wr_row_i <= ROW_W'(1)))
  `TK_ASSERT(EvalKindKnown_A, eval_req_valid_i |-> (eval_req_kind_i != ctx_kind_e'(2'd3)))
  `TK_ASSERT(ZeroOnlyEval_A, zero_rsp_q |-> eval_rsp_valid_o)
  `TK_ASSERT(UpperHalfTrialWrites_A, (access_q != ACCESS_IDLE) && bank && addr[ADDR_W-1]
                                    |-> (access_q == ACCESS_WRITE))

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
  `TK_COVER(ModifiedLoad_C, load_req_valid_i && load_req_ready_o && (load_kind == CTX_MOD))
  `TK_COVER(ErasedRead_C, (read_q == ACCESS_EVAL) && bank_rsp_q && !zero_rsp_q)
  `TK_COVER(ErasedZero_C, eval_req_valid_i && eval_req_ready_o && eval_zero)

endmodule
