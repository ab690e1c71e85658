// =============================================================================
// tk_enc_lookahead.sv : per-frame lookahead vectors from the generator table
// =============================================================================
`include "tk_assert.svh"

module tk_enc_lookahead
  import tk_pkg::*;
  import tk_enc_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 start_i,
  input  profile_t                             start_prof_i,
  input  logic         [      PROF_W-1:0]      start_profile_id_i,
  input  logic                                 start_bank_i,
  input  logic                                 start_buffer_i,
  output logic                                 idle_o,
  output logic         [NUM_PROFILES-1:0][1:0] gen_busy_o,
  output logic                                 gen_rd_valid_o,
  input  logic                                 gen_rd_ready_i,
  output logic                                 gen_rd_bank_o,
  output logic         [  GEN_ADDR_W-1:0]      gen_rd_addr_o,
  input  logic                                 gen_rsp_valid_i,
  input  logic         [       GEN_W-1:0]      gen_rsp_data_i,
  output logic         [ VEC_BUFFERS-1:0]      ready_o,
  output vec_buffers_t                         vectors_o
);

  typedef enum logic [2:0] {
    LA_IDLE      = 3'd0,
    LA_READ_LOW  = 3'd1,
    LA_READ_HIGH = 3'd2,
    LA_WAIT      = 3'd3,
    LA_CHAIN     = 3'd4
  } la_state_e;

  la_state_e                      state_q;
  la_state_e                      state_d;
  profile_t                       prof_q;
  logic         [     PROF_W-1:0] profile_id_q;
  logic                           bank_q;
  logic                           buffer_q;
  logic         [      ROW_W-1:0] row_q;
  logic         [ VEC_SLOT_W-1:0] slot_q;
  logic         [    COUNT_W-1:0] step_q;
  logic         [    COUNT_W-1:0] depth_q;
  logic                           rsp_high_q;
  logic         [      GEN_W-1:0] low_q;
  vec_t                           seed_q;
  vec_t                           work_q;
  logic         [VEC_BUFFERS-1:0] ready_q;
  vec_buffers_t                   vectors_q;

  logic                           last_row;
  logic                           last_step;
  logic                           rd_fire;
  logic                           rsp_high;
  logic         [      COL_W-1:0] parity;
  logic         [            5:0] align;
  logic         [    2*GEN_W-1:0] generator;
  vec_t                           seed;
  vec_t                           chained;
  logic                           write;
  vec_t                           write_data;

  assign last_row = (row_q == ROW_W'(prof_q.rows - 1'b1));
  assign last_step = (step_q == depth_q - 1'b1);
  assign rd_fire = gen_rd_valid_o && gen_rd_ready_i;
  assign rsp_high = gen_rsp_valid_i && rsp_high_q;

  // ---------------------------------------------------------------------------
  // Generator read
  // ---------------------------------------------------------------------------
  assign gen_rd_valid_o = (state_q == LA_READ_LOW) || (state_q == LA_READ_HIGH);
  assign gen_rd_bank_o = bank_q;
  assign gen_rd_addr_o = {profile_id_q, row_q, state_q == LA_READ_HIGH};

  // Busy from capture to the last read response of the frame
  always_comb begin
    gen_busy_o = '0;
    if ((state_q == LA_READ_LOW) || (state_q == LA_READ_HIGH) || (state_q == LA_WAIT)
        || ((state_q == LA_CHAIN) && !last_row)) begin
      gen_busy_o[profile_id_q][bank_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // x^p mod g, top aligned
  // ---------------------------------------------------------------------------
  // Coefficient i of g lands at index 32 - p + i, and the unused ones fall off.
  assign parity    = prof_q.length - prof_q.dim[row_q];
  assign align     = 6'(MAX_PARITY) - 6'(parity);
  assign generator = {gen_rsp_data_i, low_q};
  assign seed      = vec_t'(generator << (SYM_W * align));

  // ---------------------------------------------------------------------------
  // x^(p+j+1) mod g from x^(p+j) mod g
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < int'(MAX_PARITY); m++) begin
      chained[m] = tk_gf_pkg::gf_mul(work_q[MAX_PARITY-1], seed_q[m]);
      if (m > 0) begin
        chained[m] = chained[m] ^ work_q[m-1];
      end
    end
  end

  assign write      = ((state_q == LA_WAIT) && rsp_high) || (state_q == LA_CHAIN);
  assign write_data = (state_q == LA_CHAIN) ? chained : seed;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LA_IDLE: begin
        if (start_i) begin
          state_d = LA_READ_LOW;
        end
      end
      LA_READ_LOW: begin
        if (rd_fire) begin
          state_d = LA_READ_HIGH;
        end
      end
      LA_READ_HIGH: begin
        if (rd_fire) begin
          state_d = LA_WAIT;
        end
      end
      LA_WAIT: begin
        if (rsp_high) begin
          state_d = LA_CHAIN;
        end
      end
      LA_CHAIN: begin
        if (last_step) begin
          state_d = last_row ? LA_IDLE : LA_READ_LOW;
        end
      end
      default: state_d = LA_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LA_IDLE;
      prof_q       <= '0;
      profile_id_q <= '0;
      bank_q       <= 1'b0;
      buffer_q     <= 1'b0;
      row_q        <= '0;
      slot_q       <= '0;
      step_q       <= '0;
      depth_q      <= '0;
      rsp_high_q   <= 1'b0;
      ready_q      <= '0;
    end else begin
      state_q <= state_d;

      if ((state_q == LA_IDLE) && start_i) begin
        prof_q                  <= start_prof_i;
        profile_id_q            <= start_profile_id_i;
        bank_q                  <= start_bank_i;
        buffer_q                <= start_buffer_i;
        row_q                   <= '0;
        slot_q                  <= '0;
        depth_q                 <= row_depth(start_prof_i.rows);
        ready_q[start_buffer_i] <= 1'b0;
      end

      if (gen_rsp_valid_i) begin
        rsp_high_q <= !rsp_high_q;
      end

      if (write) begin
        slot_q <= slot_q + 1'b1;
        step_q <= (state_q == LA_CHAIN) ? step_q + 1'b1 : COUNT_W'(1);
      end

      if ((state_q == LA_CHAIN) && last_step) begin
        if (last_row) begin
          ready_q[buffer_q] <= 1'b1;
        end else begin
          row_q <= row_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (gen_rsp_valid_i && !rsp_high_q) begin
      low_q <= gen_rsp_data_i;
    end
    if (write) begin
      work_q                      <= write_data;
      vectors_q[buffer_q][slot_q] <= write_data;
    end
    if ((state_q == LA_WAIT) && rsp_high) begin
      seed_q <= seed;
    end
  end

  logic unused_profile_fields;
  assign unused_profile_fields = ^{prof_q.policy, prof_q.erasure_en, prof_q.cap};

  assign idle_o    = (state_q == LA_IDLE);
  assign ready_o   = ready_q;
  assign vectors_o = vectors_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(GenReadHold_A, gen_rd_valid_o, gen_rd_ready_i, {gen_rd_bank_o, gen_rd_addr_o
                       })
  `TK_ASSERT(StartWhenIdle_A, start_i |-> state_q == LA_IDLE)
  `TK_ASSERT(ResponseExpected_A,
             gen_rsp_valid_i |-> (state_q == LA_READ_HIGH) || (state_q == LA_WAIT))
  `TK_ASSERT(SlotInRange_A, write |-> slot_q < VEC_SLOT_W'(VEC_SLOTS))
  `TK_ASSERT(ParityInRange_A,
             state_q != LA_IDLE |-> (parity >= 1) && (parity <= COL_W'(MAX_PARITY)))
  `TK_ASSERT(DepthInRange_A, state_q != LA_IDLE |-> (depth_q >= 2) && (depth_q <= COUNT_W'(LANES)))
  `TK_ASSERT(BufferNotReadyWhileWritten_A, state_q != LA_IDLE |-> !ready_q[buffer_q])
  `TK_COVER(ChainStep_C, state_q == LA_CHAIN)

endmodule
