// =============================================================================
// tk_gen_expand.sv : generator expansion into the idle bank
// =============================================================================
`include "tk_assert.svh"

module tk_gen_expand
  import tk_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              start_i,
  input  profile_t                          prof_i,
  input  logic     [            PROF_W-1:0] id_i,
  input  logic                              bank_i,
  input  logic     [NUM_PROFILES-1:0][1:0]  gen_busy_i,
  output logic                              gen_wr_valid_o,
  input  logic                              gen_wr_ready_i,
  output logic                              gen_wr_bank_o,
  output logic     [        GEN_ADDR_W-1:0] gen_wr_addr_o,
  output logic     [             GEN_W-1:0] gen_wr_data_o,
  output logic                              busy_o,
  output logic                              done_o
);

  localparam int unsigned HALF_COEFS = GEN_W / SYM_W;
  localparam int unsigned COUNT_W    = LEN_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT,
    ST_SELECT,
    ST_LOAD,
    ST_PREPARE,
    ST_STEP,
    ST_WRITE_LOW,
    ST_WRITE_HIGH
  } state_e;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  state_e             state_d;
  state_e             state_q;
  logic [ROW_W-1:0]   row_d;
  logic [ROW_W-1:0]   row_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;
  logic [COL_W-1:0]   dim_q;
  logic [COUNT_W-1:0] parity_q;
  logic               bank_free;
  logic               last_row;
  logic               write_fire;

  assign bank_free  = !gen_busy_i[id_i][bank_i];
  assign last_row   = ROWS_W'(row_q) + ROWS_W'(1) >= prof_i.rows;
  assign write_fire = gen_wr_valid_o && gen_wr_ready_i;

  always_comb begin
    state_d = state_q;
    row_d   = row_q;
    count_d = count_q;
    done_o  = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d = ST_WAIT;
          row_d   = '0;
        end
      end
      // An encoder frame may still read the idle bank, so nothing is written
      // until it ends. No later frame can take that bank before the switch.
      ST_WAIT: begin
        if (bank_free) begin
          state_d = ST_SELECT;
        end
      end
      ST_SELECT: begin
        state_d = ST_LOAD;
      end
      ST_LOAD: begin
        state_d = ST_PREPARE;
      end
      // An odd factor is taken by the start value, the rest go two a clock
      ST_PREPARE: begin
        count_d = parity_q >> 1;
        state_d = (parity_q >> 1) == '0 ? ST_WRITE_LOW : ST_STEP;
      end
      ST_STEP: begin
        count_d = count_q - COUNT_W'(1);
        if (count_q == COUNT_W'(1)) begin
          state_d = ST_WRITE_LOW;
        end
      end
      ST_WRITE_LOW: begin
        if (write_fire) begin
          state_d = ST_WRITE_HIGH;
        end
      end
      ST_WRITE_HIGH: begin
        if (write_fire) begin
          if (last_row) begin
            state_d = ST_IDLE;
            done_o  = 1'b1;
          end else begin
            state_d = ST_SELECT;
            row_d   = row_q + ROW_W'(1);
          end
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      row_q   <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      row_q   <= row_d;
      count_q <= count_d;
    end
  end

  assign busy_o = state_q != ST_IDLE;

  // ---------------------------------------------------------------------------
  // Row select
  // ---------------------------------------------------------------------------
  logic [MAX_PARITY-1:0] mask_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SELECT) begin
      dim_q    <= prof_i.dim[row_q];
      parity_q <= COUNT_W'(prof_i.length - prof_i.dim[row_q]);
    end
  end

  // Coefficient n of a degree-n generator is the implicit leading 1
  always_ff @(posedge clk_i) begin
    if (state_q == ST_LOAD) begin
      for (int i = 0; i < MAX_PARITY; i++) begin
        mask_q[i] <= COUNT_W'(i) < parity_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Product of (x + alpha^j) for j = K to N-1
  // ---------------------------------------------------------------------------
  // A step multiplies by (x + a)(x + b) = x^2 + sum x + product with
  // b = alpha * a. The next pair is alpha^2 further on, so sum advances by
  // alpha^2 and product by alpha^4.
  localparam sym_t ALPHA_1   = 8'h02;
  localparam sym_t ALPHA_2   = 8'h04;
  localparam sym_t ALPHA_3   = 8'h08;
  localparam sym_t ALPHA_4   = 8'h10;
  localparam sym_t ONE_ALPHA = 8'h03;
  localparam sym_t ALPHA_1_2 = 8'h06;
  localparam int unsigned TOP = MAX_PARITY - 2;

  sym_t                root_q;
  sym_t                square;
  sym_t                sum_q;
  sym_t                product_q;
  sym_t [MAX_PARITY:0] poly_q;
  sym_t [MAX_PARITY:0] poly_next;
  logic                odd;

  assign odd    = parity_q[0];
  assign square = tk_gf_pkg::gf_mul(root_q, root_q);

  always_ff @(posedge clk_i) begin
    if (state_q == ST_LOAD) begin
      root_q <= tk_gf_pkg::gf_alpha_pow(dim_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_PREPARE) begin
      poly_q    <= '0;
      poly_q[0] <= odd ? root_q : 8'h01;
      poly_q[1] <= odd ? 8'h01 : 8'h00;
      sum_q     <= tk_gf_pkg::gf_mul(root_q, odd ? ALPHA_1_2 : ONE_ALPHA);
      product_q <= tk_gf_pkg::gf_mul(square, odd ? ALPHA_3 : ALPHA_1);
    end else if (state_q == ST_STEP) begin
      sum_q     <= tk_gf_pkg::gf_mul(sum_q, ALPHA_2);
      product_q <= tk_gf_pkg::gf_mul(product_q, ALPHA_4);
      poly_q    <= poly_next;
    end
  end

  // Before a step the degree is at most 30, so the top two terms are 0
  always_comb begin
    poly_next = '0;
    for (int i = 0; i <= TOP; i++) begin
      poly_next[i]   = poly_next[i] ^ tk_gf_pkg::gf_mul(product_q, poly_q[i]);
      poly_next[i+1] = poly_next[i+1] ^ tk_gf_pkg::gf_mul(sum_q, poly_q[i]);
      poly_next[i+2] = poly_next[i+2] ^ poly_q[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  logic                    high;
  sym_t [HALF_COEFS-1:0]   half_coefs;

  assign high = state_q == ST_WRITE_HIGH;

  always_comb begin
    for (int i = 0; i < HALF_COEFS; i++) begin
      if (high) begin
        half_coefs[i] = mask_q[HALF_COEFS+i] ? poly_q[HALF_COEFS+i] : '0;
      end else begin
        half_coefs[i] = mask_q[i] ? poly_q[i] : '0;
      end
    end
  end

  assign gen_wr_valid_o = (state_q == ST_WRITE_LOW) || (state_q == ST_WRITE_HIGH);
  assign gen_wr_bank_o  = bank_i;
  assign gen_wr_addr_o  = {id_i, row_q, high};
  assign gen_wr_data_o  = half_coefs;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(StateKnown_A, state_q)
  `TK_ASSERT_HANDSHAKE(GenWriteHold_A, gen_wr_valid_o, gen_wr_ready_i,
                       {gen_wr_bank_o, gen_wr_addr_o, gen_wr_data_o})
  `TK_ASSERT(StartWhenIdle_A, start_i |-> state_q == ST_IDLE)
  `TK_ASSERT(JobHeld_A, busy_o && !done_o |=> $stable({prof_i, id_i, bank_i}))
  `TK_ASSERT(StepsInRange_A,
             state_q == ST_STEP |-> (count_q >= COUNT_W'(1)) &&
                                    (count_q <= COUNT_W'(MAX_PARITY / 2)))
  `TK_ASSERT(DegreeRoom_A, state_q == ST_STEP |-> (poly_q[MAX_PARITY] == '0) &&
                                                  (poly_q[MAX_PARITY-1] == '0))
  `TK_ASSERT(RowInProfile_A, busy_o && (state_q != ST_WAIT) |-> ROWS_W'(row_q) < prof_i.rows)
  `TK_ASSERT(IdleBankFree_A, gen_wr_valid_o |-> !gen_busy_i[id_i][bank_i])
  `TK_ASSERT(MonicTop_A, state_q == ST_WRITE_LOW |-> poly_q[parity_q] == 8'h01)
  `TK_COVER(BankWait_C, state_q == ST_WAIT && !bank_free)
  `TK_COVER(WriteStall_C, gen_wr_valid_o && !gen_wr_ready_i)

endmodule
