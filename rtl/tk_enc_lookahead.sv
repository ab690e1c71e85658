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
  output logic         [  GEN_ADDR_W-2:0]      gen_rd_addr_o,
  input  logic                                 gen_rsp_valid_i,
  input  logic         [     2*GEN_W-1:0]      gen_rsp_data_i,
  output logic         [ VEC_BUFFERS-1:0]      ready_o,
  output vec_buffers_t                         vectors_o
);

  localparam int unsigned PRODUCTS = 3;
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned ALIGN_W = 6;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                           busy_q;
  profile_t                       prof_q;
  logic         [     PROF_W-1:0] profile_id_q;
  logic                           bank_q;
  logic                           buffer_q;
  logic         [    COUNT_W-1:0] depth_q;
  logic         [    COUNT_W-1:0] row_clocks_q;

  logic         [      ROW_W-1:0] read_row_q;
  logic                           reads_done_q;
  logic         [    COUNT_W-1:0] read_wait_q;
  logic                           rsp_expected_q;
  logic                           rsp_last_q;
  logic         [    ALIGN_W-1:0] align_q;

  vec_t                           seed_q;
  logic                           load_q;
  logic                           seed_last_q;

  vec_t                           work_q;
  logic         [    COUNT_W-1:0] left_q;
  logic                           chain_last_q;
  logic         [ VEC_SLOT_W-1:0] slot_q;
  logic         [    PHASE_W-1:0] phase_q;

  logic         [VEC_BUFFERS-1:0] ready_q;
  vec_buffers_t                   vectors_q;

  // ---------------------------------------------------------------------------
  // Generator read, one row per read
  // ---------------------------------------------------------------------------
  // A row is read only once the rows before it leave the chain a free clock
  // at its response, so the seed register never holds two rows.
  logic                           rd_fire;
  logic                           last_read;
  logic         [      COL_W-1:0] parity;
  logic         [    ALIGN_W-1:0] align;

  assign last_read      = (ROWS_W'(read_row_q) + 1'b1 == prof_q.rows);
  assign gen_rd_valid_o = busy_q && !reads_done_q && (read_wait_q == '0);
  assign gen_rd_bank_o  = bank_q;
  assign gen_rd_addr_o  = {profile_id_q, read_row_q};
  assign rd_fire        = gen_rd_valid_o && gen_rd_ready_i;

  assign parity         = prof_q.length - prof_q.dim[read_row_q];
  assign align          = ALIGN_W'(MAX_PARITY) - ALIGN_W'(parity);

  // Busy from capture to the last read response
  always_comb begin
    gen_busy_o = '0;
    if (busy_q && (!reads_done_q || rsp_expected_q)) begin
      gen_busy_o[profile_id_q][bank_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // x^p mod g, top aligned
  // ---------------------------------------------------------------------------
  // Coefficient i of g lands at index 32 - p + i, and the unused ones fall off.
  vec_t seed;

  assign seed = vec_t'(gen_rsp_data_i << (SYM_W * align_q));

  // ---------------------------------------------------------------------------
  // Chain, two steps per clock
  // ---------------------------------------------------------------------------
  // x^(p+j+1) mod g = shift_1(x^(p+j) mod g) + top symbol * (x^p mod g). The
  // second step multiplies by the first one's top symbol, two multiplies in
  // series.
  logic                 active;
  logic                 row_done;
  logic                 row_last;
  vec_t                 work;
  vec_t                 first_step;
  vec_t                 second_step;
  vec_t [ PRODUCTS-1:0] products;
  vec_t [ PRODUCTS-1:0] rotated;
  logic [  COUNT_W-1:0] remaining;
  logic [  COUNT_W-1:0] count;
  logic [  COUNT_W-1:0] left_next;
  logic [ VEC_SLOT_W:0] slot_end;
  logic [    PHASE_W:0] phase_sum;
  logic [VEC_SLOTS-1:0] slot_write;

  assign active = load_q || (left_q != '0);
  assign work   = load_q ? seed_q : work_q;

  always_comb begin
    for (int m = 0; m < int'(MAX_PARITY); m++) begin
      first_step[m] = tk_gf_pkg::gf_mul(work[MAX_PARITY-1], seed_q[m]);
      if (m > 0) begin
        first_step[m] = first_step[m] ^ work[m-1];
      end
    end
    for (int m = 0; m < int'(MAX_PARITY); m++) begin
      second_step[m] = tk_gf_pkg::gf_mul(first_step[MAX_PARITY-1], seed_q[m]);
      if (m > 0) begin
        second_step[m] = second_step[m] ^ first_step[m-1];
      end
    end
  end

  // The first clock of a row writes x^p, x^(p+1) and x^(p+2) mod g
  assign products[0] = load_q ? seed_q : first_step;
  assign products[1] = load_q ? first_step : second_step;
  assign products[2] = second_step;

  always_comb begin
    remaining = load_q ? depth_q : left_q;
    count     = '0;
    if (load_q) begin
      count = (depth_q > COUNT_W'(PRODUCTS)) ? COUNT_W'(PRODUCTS) : depth_q;
    end else if (left_q != '0) begin
      count = (left_q > COUNT_W'(2)) ? COUNT_W'(2) : left_q;
    end
  end

  assign left_next = active ? remaining - count : '0;
  assign row_done  = active && (left_next == '0);
  assign row_last  = load_q ? seed_last_q : chain_last_q;
  assign slot_end  = (VEC_SLOT_W + 1)'(slot_q) + (VEC_SLOT_W + 1)'(count);
  assign phase_sum = (PHASE_W + 1)'(phase_q) + (PHASE_W + 1)'(count);

  // Slot s always takes product s mod 3, rotated by the first slot's phase,
  // so no slot selects among the three products.
  always_comb begin
    for (int residue = 0; residue < int'(PRODUCTS); residue++) begin
      unique case (phase_q)
        2'd0:    rotated[residue] = products[residue];
        2'd1:    rotated[residue] = products[(residue+2)%PRODUCTS];
        default: rotated[residue] = products[(residue+1)%PRODUCTS];
      endcase
    end
    for (int s = 0; s < int'(VEC_SLOTS); s++) begin
      slot_write[s] = active && ((VEC_SLOT_W + 1)'(s) >= (VEC_SLOT_W + 1)'(slot_q))
                      && ((VEC_SLOT_W + 1)'(s) < slot_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      prof_q         <= '0;
      profile_id_q   <= '0;
      bank_q         <= 1'b0;
      buffer_q       <= 1'b0;
      depth_q        <= '0;
      row_clocks_q   <= '0;
      read_row_q     <= '0;
      reads_done_q   <= 1'b0;
      read_wait_q    <= '0;
      rsp_expected_q <= 1'b0;
      rsp_last_q     <= 1'b0;
      align_q        <= '0;
      load_q         <= 1'b0;
      seed_last_q    <= 1'b0;
      left_q         <= '0;
      chain_last_q   <= 1'b0;
      slot_q         <= '0;
      phase_q        <= '0;
      ready_q        <= '0;
    end else begin
      rsp_expected_q <= rd_fire;
      load_q         <= gen_rsp_valid_i;

      // Frame
      if (start_i) begin
        busy_q                  <= 1'b1;
        prof_q                  <= start_prof_i;
        profile_id_q            <= start_profile_id_i;
        bank_q                  <= start_bank_i;
        buffer_q                <= start_buffer_i;
        depth_q                 <= row_depth(start_prof_i.rows);
        row_clocks_q            <= row_clocks(row_depth(start_prof_i.rows));
        read_row_q              <= '0;
        reads_done_q            <= 1'b0;
        read_wait_q             <= '0;
        slot_q                  <= '0;
        phase_q                 <= '0;
        ready_q[start_buffer_i] <= 1'b0;
      end

      // Reads
      if (rd_fire) begin
        read_row_q   <= read_row_q + 1'b1;
        reads_done_q <= last_read;
        read_wait_q  <= row_clocks_q - 1'b1;
        align_q      <= align;
        rsp_last_q   <= last_read;
      end else if (read_wait_q != '0) begin
        read_wait_q <= read_wait_q - 1'b1;
      end

      if (gen_rsp_valid_i) begin
        seed_last_q <= rsp_last_q;
      end

      // Chain
      if (load_q) begin
        chain_last_q <= seed_last_q;
      end
      if (active) begin
        left_q <= left_next;
        slot_q <= VEC_SLOT_W'(slot_end);
        phase_q <= (phase_sum >= (PHASE_W + 1)'(PRODUCTS)) ? PHASE_W'(phase_sum - PRODUCTS)
                                                            : PHASE_W'(phase_sum);
      end
      if (row_done && row_last) begin
        busy_q            <= 1'b0;
        ready_q[buffer_q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (gen_rsp_valid_i) begin
      seed_q <= seed;
    end
    if (active) begin
      work_q <= second_step;
    end
    for (int s = 0; s < int'(VEC_SLOTS); s++) begin
      if (slot_write[s]) begin
        vectors_q[buffer_q][s] <= rotated[s%PRODUCTS];
      end
    end
  end

  logic unused_profile_fields;
  assign unused_profile_fields = ^{prof_q.policy, prof_q.erasure_en, prof_q.cap};

  assign idle_o    = !busy_q;
  assign ready_o   = ready_q;
  assign vectors_o = vectors_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(GenReadHold_A, gen_rd_valid_o, gen_rd_ready_i, {gen_rd_bank_o, gen_rd_addr_o
                       })
  `TK_ASSERT(StartWhenIdle_A, start_i |-> !busy_q)
  `TK_ASSERT(ResponseExpected_A, gen_rsp_valid_i |-> rsp_expected_q)
  `TK_ASSERT(ChainFreeAtResponse_A, gen_rsp_valid_i |-> left_next == '0)
  `TK_ASSERT(ChainFreeAtLoad_A, load_q |-> left_q == '0)
  `TK_ASSERT(SlotInRange_A, active |-> slot_end <= (VEC_SLOT_W + 1)'(VEC_SLOTS))
  `TK_ASSERT(PhaseInRange_A, phase_q < PHASE_W'(PRODUCTS))
  `TK_ASSERT(ParityInRange_A, rd_fire |-> (parity >= 1) && (parity <= COL_W'(MAX_PARITY)))
  `TK_ASSERT(DepthInRange_A, busy_q |-> (depth_q >= 2) && (depth_q <= COUNT_W'(LANES)))
  `TK_ASSERT(AllSlotsWritten_A,
             row_done && row_last |-> 32'(slot_end) == 32'(prof_q.rows) * 32'(depth_q))
  `TK_ASSERT(BufferNotReadyWhileWritten_A, busy_q |-> !ready_q[buffer_q])
  `TK_ASSERT(ChainOnlyWhenBusy_A, active |-> busy_q)
  `TK_COVER(RowInOneClock_C, load_q && row_done)
  `TK_COVER(ReadStalled_C, gen_rd_valid_o && !gen_rd_ready_i)

endmodule
