// =============================================================================
// tk_fifo.sv : flop FIFO, first word falls through
// =============================================================================
`include "tk_assert.svh"

module tk_fifo #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1)),
  localparam int unsigned PTR_W   = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               in_valid_i,
  output logic               in_ready_o,
  input  logic [  WIDTH-1:0] in_data_i,
  output logic               out_valid_o,
  input  logic               out_ready_i,
  output logic [  WIDTH-1:0] out_data_o,
  output logic [COUNT_W-1:0] count_o
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_d, wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_d, rd_ptr_q;
  logic [COUNT_W-1:0] count_d, count_q;
  logic push, pop;

  assign in_ready_o  = (count_q != FULL_COUNT);
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;

    if (push) begin
      wr_ptr_d = (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  localparam int unsigned SUM_W = PTR_W + COUNT_W;

  function automatic logic [PTR_W-1:0] ptr_after(input logic [PTR_W-1:0] ptr,
                                                 input logic [COUNT_W-1:0] steps);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(ptr) + SUM_W'(steps);
    if (sum >= SUM_W'(DEPTH)) begin
      sum = sum - SUM_W'(DEPTH);
    end
    return PTR_W'(sum);
  endfunction

  `TK_ASSERT(CountInRange_A, count_q <= FULL_COUNT)
  `TK_ASSERT(NoOverflow_A, in_valid_i && (count_q == FULL_COUNT) |-> !in_ready_o)
  `TK_ASSERT(NoUnderflow_A, out_ready_i && (count_q == '0) |-> !out_valid_o)
  `TK_ASSERT(PointersAgree_A, wr_ptr_q == ptr_after(rd_ptr_q, count_q))
  `TK_ASSERT_HANDSHAKE(InStable_A, in_valid_i, in_ready_o, in_data_i)
  `TK_ASSERT_HANDSHAKE(OutStable_A, out_valid_o, out_ready_i, out_data_o)
  `TK_ASSERT_KNOWN(OutDataKnown_A, out_valid_o ? out_data_o : '0)

endmodule
