// =============================================================================
// tk_enc_lfsr.sv : encoder datapath, gather, lookahead LFSR, assembly
// =============================================================================
`include "tk_assert.svh"

module tk_enc_lfsr
  import tk_pkg::*;
  import tk_enc_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           plan_valid_i,
  output logic                           plan_ready_o,
  input  enc_plan_t                      plan_i,
  input  logic                           beat_valid_i,
  output logic                           beat_ready_o,
  input  logic         [     DATA_W-1:0] beat_data_i,
  input  logic                           beat_end_i,
  input  vec_buffers_t                   vectors_i,
  input  logic         [VEC_BUFFERS-1:0] vectors_ready_i,
  input  logic                           credit_i,
  output logic                           issue_o,
  output logic                           release_valid_o,
  output logic                           release_buffer_o,
  output logic                           out_valid_o,
  output logic         [     DATA_W-1:0] out_data_o,
  output logic         [     PROF_W-1:0] out_profile_id_o,
  output logic                           out_header_o,
  output logic                           out_last_o
);

  localparam int unsigned WINDOW = 16;
  localparam int unsigned WINDOW_W = 4;

  typedef sym_t [LANES-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Input beat window
  // ---------------------------------------------------------------------------
  beat_t                window_data_q  [WINDOW];
  logic  [  WINDOW-1:0] window_end_q;
  logic  [WINDOW_W-1:0] window_read_q;
  logic  [WINDOW_W-1:0] window_write_q;
  logic  [  WINDOW_W:0] window_count_q;
  logic                 push;
  logic  [         1:0] pops;
  beat_t                head;
  beat_t                next;
  logic                 head_end;
  logic                 next_end;

  assign beat_ready_o = (window_count_q != (WINDOW_W + 1)'(WINDOW));
  assign push         = beat_valid_i && beat_ready_o;
  assign head         = window_data_q[window_read_q];
  assign next         = window_data_q[window_read_q+1'b1];
  assign head_end     = window_end_q[window_read_q];
  assign next_end     = window_end_q[window_read_q+1'b1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_end_q   <= '0;
      window_read_q  <= '0;
      window_write_q <= '0;
      window_count_q <= '0;
    end else begin
      if (push) begin
        window_end_q[window_write_q] <= beat_end_i;
        window_write_q               <= window_write_q + 1'b1;
      end
      window_read_q  <= window_read_q + WINDOW_W'(pops);
      window_count_q <= window_count_q + (WINDOW_W + 1)'(push) - (WINDOW_W + 1)'(pops);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      window_data_q[window_write_q] <= beat_t'(beat_data_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  logic                             issued_q;
  logic [  LANE_W-1:0]              pointer_q;
  logic                             done_q;
  logic [  INFO_W-1:0]              remaining_q;
  logic                             frame_open_q;
  logic [MAX_ROWS-1:0][COUNT_W-1:0] pending_q;

  logic [  LANE_W-1:0]              pointer;
  logic                             done;
  logic [  INFO_W-1:0]              remaining;
  logic [ COUNT_W-1:0]              count;
  logic [         5:0]              reach;
  logic                             need_head;
  logic                             need_next;
  logic                             final_info;
  logic                             available;
  logic                             issue;
  logic                             done_next;

  assign pointer = plan_i.first ? '0 : pointer_q;
  assign done = plan_i.first ? 1'b0 : done_q;
  assign remaining = plan_i.first ? plan_i.info_total : remaining_q;
  assign count = plan_i.info_count;
  assign reach = 6'(pointer) + 6'(count);
  assign need_head = (count != '0) && !done;
  assign need_next = need_head && (reach > 6'(LANES)) && !head_end;
  assign final_info = need_head && (INFO_W'(count) == remaining);

  assign available = (!need_head || (window_count_q >= 1)) && (!need_next || (window_count_q >= 2));

  // Header beats need no vectors and leave while the frame's vectors are still
  // derived, either queued ahead of the frame's admission or straight after
  // another beat. An encoder that starts from idle therefore never sends a
  // header and then waits for the vectors.
  assign issue = plan_valid_i && available && credit_i
                 && (vectors_ready_i[plan_i.buffer]
                     || (plan_i.header && (plan_i.header_ahead || issued_q)));

  // The beat that holds the last information symbol of a frame is popped with
  // it, together with its padding.
  always_comb begin
    pops = 2'd0;
    if (issue && need_head) begin
      if (need_next && final_info) begin
        pops = 2'd2;
      end else if ((reach >= 6'(LANES)) || final_info) begin
        pops = 2'd1;
      end
    end
  end

  assign done_next        = done || ((pops != 2'd0) && head_end) || ((pops == 2'd2) && next_end);

  assign plan_ready_o     = issue;
  assign issue_o          = issue;
  assign release_valid_o  = issue && plan_i.last;
  assign release_buffer_o = plan_i.buffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= issue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q    <= '0;
      done_q       <= 1'b0;
      remaining_q  <= '0;
      frame_open_q <= 1'b0;
      pending_q    <= '0;
    end else if (issue && !plan_i.header) begin
      pointer_q    <= LANE_W'(reach);
      done_q       <= done_next;
      remaining_q  <= remaining - INFO_W'(count);
      frame_open_q <= !plan_i.last;
      pending_q    <= plan_i.row_parity;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: information symbols and lookahead vectors per lane
  // ---------------------------------------------------------------------------
  logic                                              s1_valid_q;
  logic                                              s1_first_q;
  logic                                              s1_last_q;
  logic                                              s1_header_q;
  logic                                              s1_header_first_q;
  logic      [  PROF_W-1:0]                          s1_profile_id_q;
  enc_lane_t [   LANES-1:0]                          s1_lanes_q;
  beat_t                                             s1_symbols_q;
  vec_t      [   LANES-1:0]                          s1_vectors_q;
  logic      [MAX_ROWS-1:0][ COUNT_W-1:0]            s1_shift_q;
  logic      [   LANES-1:0][MAX_ROWS-1:0][LANES-1:0] s1_select_q;

  beat_t                                             symbols;
  vec_t      [   LANES-1:0]                          vectors;
  vec_bank_t                                         bank;
  logic      [   LANES-1:0][MAX_ROWS-1:0][LANES-1:0] select;

  assign bank = vectors_i[plan_i.buffer];

  always_comb begin
    logic [4:0] position;
    for (int k = 0; k < int'(LANES); k++) begin
      position   = 5'(pointer) + 5'(plan_i.lanes[k].prefix);
      symbols[k] = '0;
      vectors[k] = '0;
      if (plan_i.lanes[k].info) begin
        for (int v = 0; v < int'(VEC_SLOTS); v++) begin
          if (plan_i.lanes[k].slot == VEC_SLOT_W'(v)) begin
            vectors[k] = bank[v];
          end
        end
        if (!done) begin
          if (!position[4]) begin
            symbols[k] = head[position[3:0]];
          end else if (!head_end) begin
            symbols[k] = next[position[3:0]];
          end
        end
      end
      if (plan_i.header) begin
        symbols[k] = plan_i.header_data[k];
      end
    end
  end

  // State symbol each lane meets. The first beat of a frame meets zeros, so the
  // frame start is folded in here and stays off the loop.
  always_comb begin
    select = '0;
    for (int k = 0; k < int'(LANES); k++) begin
      for (int r = 0; r < int'(MAX_ROWS); r++) begin
        for (int i = 0; i < int'(LANES); i++) begin
          if (INDEX_CANDIDATES[k][r][i]) begin
            select[k][r][i] = !plan_i.first && (plan_i.lanes[k].row == ROW_W'(r))
                              && (plan_i.lanes[k].index == LANE_W'(i));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_first_q      <= plan_i.first;
      s1_last_q       <= plan_i.last;
      s1_header_q       <= plan_i.header;
      s1_header_first_q <= plan_i.header_first;
      s1_profile_id_q <= plan_i.profile_id;
      s1_lanes_q      <= plan_i.lanes;
      s1_symbols_q    <= symbols;
      s1_vectors_q    <= vectors;
      s1_select_q     <= select;
      for (int r = 0; r < int'(MAX_ROWS); r++) begin
        s1_shift_q[r] <= plan_i.row_info[r] + pending_q[r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: lookahead LFSR, one multiply and one XOR tree per loop
  // ---------------------------------------------------------------------------
  // R' = shift_d(R) + sum over the row's information lanes of t * v, where t
  // is the state symbol the lane meets plus its input and v the lane's vector.
  vec_t [MAX_ROWS-1:0] state_q;
  vec_t [MAX_ROWS-1:0] start;
  vec_t [MAX_ROWS-1:0] state_d;
  vec_t [LANES-1:0]    products;
  sym_t [LANES-1:0]    feedback;

  always_comb begin
    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      start[r] = s1_first_q ? '0 : state_q[r];
    end

    for (int k = 0; k < int'(LANES); k++) begin
      feedback[k] = s1_symbols_q[k];
      for (int r = 0; r < int'(MAX_ROWS); r++) begin
        for (int i = 0; i < int'(LANES); i++) begin
          if (INDEX_CANDIDATES[k][r][i] && s1_select_q[k][r][i]) begin
            feedback[k] = feedback[k] ^ state_q[r][MAX_PARITY-1-i];
          end
        end
      end
      for (int m = 0; m < int'(MAX_PARITY); m++) begin
        products[k][m] = tk_gf_pkg::gf_mul(feedback[k], s1_vectors_q[k][m]);
      end
    end

    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      state_d[r] = vec_t'(start[r] << (SYM_W * s1_shift_q[r]));
      for (int k = 0; k < int'(LANES); k++) begin
        if (s1_lanes_q[k].info && (s1_lanes_q[k].row == ROW_W'(r))) begin
          state_d[r] = state_d[r] ^ products[k];
        end
      end
    end
  end

  logic                   s2_valid_q;
  logic                   s2_last_q;
  logic                   s2_header_q;
  logic                   s2_header_first_q;
  logic      [PROF_W-1:0] s2_profile_id_q;
  enc_lane_t [ LANES-1:0] s2_lanes_q;
  beat_t                  s2_symbols_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // A header beat leaves the state alone
  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !s1_header_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_last_q         <= s1_last_q;
      s2_header_q       <= s1_header_q;
      s2_header_first_q <= s1_header_first_q;
      s2_profile_id_q <= s1_profile_id_q;
      s2_lanes_q      <= s1_lanes_q;
      s2_symbols_q    <= s1_symbols_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: information and parity into the output beat
  // ---------------------------------------------------------------------------
  // The state now holds this beat's parity symbols of a row from its top down.
  beat_t assembled;

  always_comb begin
    for (int k = 0; k < int'(LANES); k++) begin
      assembled[k] = '0;
      if (s2_header_q) begin
        assembled[k] = s2_symbols_q[k];
      end else if (s2_lanes_q[k].valid) begin
        if (s2_lanes_q[k].info) begin
          assembled[k] = s2_symbols_q[k];
        end else begin
          for (int r = 0; r < int'(MAX_ROWS); r++) begin
            for (int e = 0; e < int'(LANES); e++) begin
              if (PARITY_CANDIDATES[k][r][e]) begin
                if ((s2_lanes_q[k].row == ROW_W'(r)) && (s2_lanes_q[k].parity == LANE_W'(e))) begin
                  assembled[k] = assembled[k] | state_q[r][MAX_PARITY-1-e];
                end
              end
            end
          end
        end
      end
    end
  end

  assign out_valid_o      = s2_valid_q;
  assign out_data_o       = DATA_W'(assembled);
  assign out_profile_id_o = s2_profile_id_q;
  assign out_last_o       = s2_last_q;
  assign out_header_o     = s2_header_first_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [MAX_ROWS-1:0] both_shifts;

  always_comb begin
    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      both_shifts[r] = (plan_i.row_info[r] != '0) && (pending_q[r] != '0);
    end
  end

  `TK_ASSERT(WindowCountInRange_A, window_count_q <= (WINDOW_W + 1)'(WINDOW))
  `TK_ASSERT(WindowNoUnderflow_A, (WINDOW_W + 1)'(pops) <= window_count_q)
  `TK_ASSERT(PointerAdvance_A, issue && (reach > 6'(LANES)) && !final_info |-> pops <= 2'd1)
  `TK_ASSERT(RemainingInRange_A, issue |-> INFO_W'(count) <= remaining)
  `TK_ASSERT(EndBeatAtLastInfo_A, issue && final_info |-> done_next)
  `TK_ASSERT(FrameDrained_A, issue && plan_i.last |-> (remaining == INFO_W'(count)) && done_next)
  `TK_ASSERT(BeatInFrame_A, issue && !plan_i.header |-> (plan_i.first != frame_open_q))
  `TK_ASSERT(HeaderBetweenFrames_A, issue && plan_i.header |-> !frame_open_q && (count == '0))
  `TK_ASSERT(IssueWithVectors_A, issue && !plan_i.header |-> vectors_ready_i[plan_i.buffer])
  `TK_ASSERT(LoopSingleShift_A, issue && !plan_i.first |-> both_shifts == '0)
  `TK_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `TK_ASSERT(OutDataKnown_A, out_valid_o |-> !$isunknown({out_data_o, out_last_o}))
  `TK_COVER(TwoPops_C, pops == 2'd2)
  `TK_COVER(ShortFrameZeros_C, issue && done && (count != '0))
  `TK_COVER(HeaderBeforeVectors_C, issue && plan_i.header && !vectors_ready_i[plan_i.buffer])
  `TK_COVER(HeaderAhead_C, issue && plan_i.header_ahead && !issued_q)

endmodule
