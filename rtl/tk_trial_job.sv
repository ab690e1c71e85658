// =============================================================================
// tk_trial_job.sv : trial rows of one slot for the erasure unit
// =============================================================================
`include "tk_assert.svh"

module tk_trial_job
  import tk_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   job_valid_i,
  output logic                   job_ready_o,
  input  logic      [SLOT_W-1:0] job_slot_i,
  output logic      [SLOT_W-1:0] slot_o,
  input  syn_desc_t              desc_i,
  input  logic     [TRIAL_W-1:0] pass_i,

  output logic                   req_valid_o,
  input  logic                   req_ready_i,
  output ctx_kind_e              req_kind_o,
  output logic      [ ROW_W-1:0] req_row_o,
  input  logic                   rsp_valid_i,
  input  syn_word_t              rsp_word_i,

  output logic                   row_valid_o,
  input  logic                   row_ready_i,
  output trial_row_t             row_o,
  input  logic                   done_valid_i,
  input  logic      [SLOT_W-1:0] done_slot_i,

  output logic                   engine_valid_o,
  input  logic                   engine_ready_i,
  output engine_job_t            engine_o
);

  localparam int unsigned WORD_W  = MAX_PARITY * SYM_W;
  localparam int unsigned POS_W   = $clog2(MAX_PARITY);
  localparam int unsigned INDEX_W = POS_W + 1;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_LOAD   = 3'd1,
    STATE_LIST   = 3'd2,
    STATE_ROW    = 3'd3,
    STATE_BUILD  = 3'd4,
    STATE_OFFER  = 3'd5,
    STATE_DONE   = 3'd6,
    STATE_ENGINE = 3'd7
  } state_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                         state_d;
  state_e                         state_q;
  logic      [      SLOT_W-1:0]   slot_q;
  logic      [     TRIAL_W-1:0]   pass_q;
  logic      [      ROWS_W-1:0]   rows_q;
  logic      [MAX_ROWS-1:0][LEN_W-1:0] parity_q;
  logic      [MAX_ROWS-1:0][LEN_W-1:0] flags_q;
  logic      [       LEN_W-1:0]   erase_q;
  logic      [       ROW_W-1:0]   row_d;
  logic      [       ROW_W-1:0]   row_q;
  logic      [             1:0]   issued_d;
  logic      [             1:0]   issued_q;
  logic      [             1:0]   received_d;
  logic      [             1:0]   received_q;
  logic      [             1:0]   needed;
  logic                           last_row;
  syn_word_t                      list_cols_q;
  col_t      [  MAX_PARITY-1:0]   packed_d;
  col_t      [  MAX_PARITY-1:0]   packed_q;
  syn_word_t                      syn_q;
  syn_word_t                      flag_word_q;
  trial_row_t                     row_d_out;
  trial_row_t                     row_q_out;

  logic                           job_fire;
  logic                           req_fire;
  logic                           row_fire;
  logic                           done_hit;

  assign job_ready_o = (state_q == STATE_IDLE);
  assign job_fire    = job_valid_i && job_ready_o;
  assign req_fire    = req_valid_o && req_ready_i;
  assign row_fire    = row_valid_o && row_ready_i;
  assign done_hit    = done_valid_i && (done_slot_i == slot_q);
  assign last_row    = (ROWS_W'(row_q) == rows_q - ROWS_W'(1));

  // Reads of the phase: both list words, or CTX_SYN and, with flags, CTX_ERASED
  assign needed = (state_q == STATE_LIST) ? 2'd2
                : (flags_q[row_q] != '0)  ? 2'd2 : 2'd1;

  // ---------------------------------------------------------------------------
  // Context reads
  // ---------------------------------------------------------------------------
  assign req_valid_o = ((state_q == STATE_LIST) || (state_q == STATE_ROW)) && (issued_q < needed);

  always_comb begin
    if (state_q == STATE_LIST) begin
      req_kind_o = CTX_TRIAL;
      req_row_o  = ROW_W'(issued_q);
    end else begin
      req_kind_o = (issued_q == '0) ? CTX_SYN : CTX_ERASED;
      req_row_o  = row_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Trial columns
  // ---------------------------------------------------------------------------
  // Entries whose level is 1 to the pass are packed from entry 0 in list
  // order by a prefix count over the 32 levels.
  always_comb begin
    logic [WORD_W-1:0]                levels;
    logic [MAX_PARITY-1:0]            taken;
    logic [MAX_PARITY-1:0][INDEX_W-1:0] index;
    logic [INDEX_W-1:0]               running;
    levels  = WORD_W'(rsp_word_i);
    running = '0;
    for (int i = 0; i < MAX_PARITY; i++) begin
      taken[i] = (levels[2*i+:2] != '0) && (levels[2*i+:2] <= pass_q);
      index[i] = running;
      running  = running + INDEX_W'(taken[i]);
    end
    for (int s = 0; s < MAX_PARITY; s++) begin
      packed_d[s] = '0;
      for (int i = 0; i < MAX_PARITY; i++) begin
        if (taken[i] && (index[i] == INDEX_W'(s))) begin
          packed_d[s] = packed_d[s] | list_cols_q[i];
        end
      end
    end
  end

  // Flags of the row first, then the trial columns shifted past them
  always_comb begin
    logic [LEN_W-1:0] flags;
    flags               = flags_q[row_q];
    row_d_out           = '0;
    row_d_out.syndromes = syn_q;
    row_d_out.parity    = parity_q[row_q];
    row_d_out.count     = flags + erase_q;
    row_d_out.last      = last_row;
    row_d_out.row       = row_q;
    row_d_out.slot      = slot_q;
    for (int i = 0; i < MAX_PARITY; i++) begin
      if (LEN_W'(i) < flags) begin
        row_d_out.columns[i] = flag_word_q[i];
      end else begin
        row_d_out.columns[i] = packed_q[POS_W'(LEN_W'(i)-flags)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d    = state_q;
    row_d      = row_q;
    issued_d   = issued_q + 2'(req_fire);
    received_d = received_q + 2'(rsp_valid_i);
    unique case (state_q)
      STATE_IDLE: begin
        if (job_fire) begin
          state_d = STATE_LOAD;
        end
      end
      STATE_LOAD: begin
        state_d    = STATE_LIST;
        issued_d   = '0;
        received_d = '0;
      end
      STATE_LIST, STATE_ROW: begin
        if (received_d == needed) begin
          state_d    = (state_q == STATE_LIST) ? STATE_ROW : STATE_BUILD;
          issued_d   = '0;
          received_d = '0;
        end
      end
      STATE_BUILD: begin
        state_d = STATE_OFFER;
      end
      STATE_OFFER: begin
        if (row_fire) begin
          state_d = last_row ? STATE_DONE : STATE_ROW;
          row_d   = row_q + ROW_W'(1);
        end
      end
      STATE_DONE: begin
        if (done_hit) begin
          state_d = STATE_ENGINE;
        end
      end
      STATE_ENGINE: begin
        if (engine_ready_i) begin
          state_d = STATE_IDLE;
        end
      end
      default: state_d = STATE_IDLE;
    endcase
    if (state_q == STATE_LOAD) begin
      row_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= STATE_IDLE;
      row_q      <= '0;
      issued_q   <= '0;
      received_q <= '0;
    end else begin
      state_q    <= state_d;
      row_q      <= row_d;
      issued_q   <= issued_d;
      received_q <= received_d;
    end
  end

  // Job fields from the slot's descriptor, a clock after the job is taken
  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      slot_q <= job_slot_i;
    end
    if (state_q == STATE_LOAD) begin
      pass_q  <= pass_i;
      rows_q  <= desc_i.desc.prof.rows;
      erase_q <= desc_i.desc.trial.erase[pass_i-TRIAL_W'(1)];
      for (int r = 0; r < MAX_ROWS; r++) begin
        parity_q[r] <= LEN_W'(desc_i.desc.prof.length - desc_i.desc.prof.dim[r]);
        flags_q[r]  <= desc_i.erased[r];
      end
    end
    if (rsp_valid_i) begin
      if (state_q == STATE_LIST) begin
        if (received_q == '0) begin
          list_cols_q <= rsp_word_i;
        end else begin
          packed_q <= packed_d;
        end
      end else if (received_q == '0) begin
        syn_q <= rsp_word_i;
      end else begin
        flag_word_q <= rsp_word_i;
      end
    end
    if (state_q == STATE_BUILD) begin
      row_q_out <= row_d_out;
    end
  end

  assign slot_o      = slot_q;
  assign row_valid_o = (state_q == STATE_OFFER);
  assign row_o       = row_q_out;

  // ---------------------------------------------------------------------------
  // Engine job of the trial
  // ---------------------------------------------------------------------------
  always_comb begin
    engine_o      = '0;
    engine_o.slot = slot_q;
    engine_o.rows = rows_q;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < rows_q) begin
        engine_o.seq_len[r] = parity_q[r] - flags_q[r] - erase_q;
      end
    end
  end

  assign engine_valid_o = (state_q == STATE_ENGINE);

  // Only the lengths, flags and trial word of the descriptor are used
  logic unused_desc;
  assign unused_desc = ^desc_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(ReqHold_A, req_valid_o, req_ready_i, {req_kind_o, req_row_o})
  `TK_ASSERT_HANDSHAKE(RowHold_A, row_valid_o, row_ready_i, row_o)
  `TK_ASSERT_HANDSHAKE(EngineHold_A, engine_valid_o, engine_ready_i, engine_o)
  `TK_ASSERT(RspExpected_A, rsp_valid_i |-> ((state_q == STATE_LIST) || (state_q == STATE_ROW))
                            && (received_q < issued_q))
  `TK_ASSERT(DoneAfterRows_A, done_valid_i && (done_slot_i == slot_q) && (state_q != STATE_IDLE)
                              |-> (state_q == STATE_DONE))
  `TK_ASSERT(TrialPass_A, (state_q == STATE_LOAD) |-> (pass_i != '0))
  `TK_ASSERT(TrialFits_A, row_valid_o |-> (row_o.count <= row_o.parity))
  `TK_ASSERT_KNOWN(StateKnown_A, state_q)

  `TK_COVER(FlaggedRow_C, row_fire && (row_o.count != LEN_W'(erase_q)))
  `TK_COVER(FullRow_C, row_fire && (row_o.count == row_o.parity))

endmodule
