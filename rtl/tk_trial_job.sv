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

  localparam int unsigned WORD_W   = MAX_PARITY * SYM_W;
  localparam int unsigned POS_W    = $clog2(MAX_PARITY);
  localparam int unsigned INDEX_W  = POS_W + 1;
  localparam int unsigned WORDS    = 4;
  localparam int unsigned WORDS_W  = $clog2(WORDS + 1);

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_LOAD   = 3'd1,
    STATE_RUN    = 3'd2,
    STATE_DONE   = 3'd3,
    STATE_ENGINE = 3'd4
  } state_e;

  // Words taken from the response buffer, in the order they were read
  typedef enum logic [2:0] {
    TAKE_COLS   = 3'd0,
    TAKE_LEVELS = 3'd1,
    TAKE_SYN    = 3'd2,
    TAKE_FLAGS  = 3'd3,
    TAKE_BUILD  = 3'd4,
    TAKE_END    = 3'd5,
    TAKE_COUNT  = 3'd6,
    TAKE_PACK   = 3'd7
  } take_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                                state_d;
  state_e                                state_q;
  logic      [      SLOT_W-1:0]          slot_q;
  logic      [     TRIAL_W-1:0]          pass_q;
  logic      [      ROWS_W-1:0]          rows_q;
  logic      [MAX_ROWS-1:0][LEN_W-1:0]   parity_q;
  logic      [MAX_ROWS-1:0][LEN_W-1:0]   flags_q;
  logic      [       LEN_W-1:0]          erase_q;
  syn_word_t                             list_cols_q;
  syn_word_t                             levels_q;
  logic      [  MAX_PARITY-1:0]          taken_d;
  logic      [  MAX_PARITY-1:0]          taken_q;
  logic      [MAX_PARITY-1:0][INDEX_W-1:0] index_d;
  logic      [MAX_PARITY-1:0][INDEX_W-1:0] index_q;
  col_t      [  MAX_PARITY-1:0]          packed_d;
  col_t      [  MAX_PARITY-1:0]          packed_q;
  syn_word_t                             syn_q;
  syn_word_t                             flag_word_q;
  trial_row_t                            row_next;
  trial_row_t                            row_out_q;
  logic                                  row_valid_d;
  logic                                  row_valid_q;

  // Read sequence: both list words, then CTX_SYN and, with flags,
  // CTX_ERASED of every row
  logic                                  read_list_d;
  logic                                  read_list_q;
  logic                                  read_second_d;
  logic                                  read_second_q;
  logic                                  read_end_d;
  logic                                  read_end_q;
  logic      [       ROW_W-1:0]          read_row_d;
  logic      [       ROW_W-1:0]          read_row_q;
  logic      [     WORDS_W-1:0]          in_flight_q;
  logic                                  read_room;

  take_e                                 take_d;
  take_e                                 take_q;
  logic      [       ROW_W-1:0]          take_row_d;
  logic      [       ROW_W-1:0]          take_row_q;
  logic                                  take_last;

  logic                                  word_valid;
  logic                                  word_pop;
  syn_word_t                             word;
  logic      [     WORDS_W-1:0]          word_count;
  logic                                  word_ready;

  logic                                  job_fire;
  logic                                  req_fire;
  logic                                  row_fire;
  logic                                  done_hit;

  assign job_ready_o = (state_q == STATE_IDLE);
  assign job_fire    = job_valid_i && job_ready_o;
  assign req_fire    = req_valid_o && req_ready_i;
  assign row_fire    = row_valid_o && row_ready_i;
  assign done_hit    = done_valid_i && (done_slot_i == slot_q);
  assign take_last   = (ROWS_W'(take_row_q) == rows_q - ROWS_W'(1));

  // ---------------------------------------------------------------------------
  // Context reads
  // ---------------------------------------------------------------------------
  // Reads are issued back to back while the response buffer has room for
  // every word in flight.
  assign read_room   = (in_flight_q + word_count) < WORDS_W'(WORDS);
  assign req_valid_o = (state_q == STATE_RUN) && !read_end_q && read_room;
  assign req_row_o   = read_list_q ? ROW_W'(read_second_q) : read_row_q;

  always_comb begin
    if (read_list_q) begin
      req_kind_o = CTX_TRIAL;
    end else begin
      req_kind_o = read_second_q ? CTX_ERASED : CTX_SYN;
    end
  end

  always_comb begin
    read_list_d   = read_list_q;
    read_second_d = read_second_q;
    read_end_d    = read_end_q;
    read_row_d    = read_row_q;
    if (state_q == STATE_LOAD) begin
      read_list_d   = 1'b1;
      read_second_d = 1'b0;
      read_end_d    = 1'b0;
      read_row_d    = '0;
    end else if (req_fire) begin
      if (read_list_q) begin
        read_second_d = !read_second_q;
        read_list_d   = !read_second_q;
      end else if (!read_second_q && (flags_q[read_row_q] != '0)) begin
        read_second_d = 1'b1;
      end else begin
        read_second_d = 1'b0;
        read_row_d    = read_row_q + ROW_W'(1);
        read_end_d    = (ROWS_W'(read_row_q) == rows_q - ROWS_W'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_list_q   <= 1'b0;
      read_second_q <= 1'b0;
      read_end_q    <= 1'b1;
      read_row_q    <= '0;
      in_flight_q   <= '0;
    end else begin
      read_list_q   <= read_list_d;
      read_second_q <= read_second_d;
      read_end_q    <= read_end_d;
      read_row_q    <= read_row_d;
      in_flight_q   <= in_flight_q + WORDS_W'(req_fire) - WORDS_W'(rsp_valid_i);
    end
  end

  tk_fifo #(
    .WIDTH(WORD_W),
    .DEPTH(WORDS)
  ) u_words (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rsp_valid_i),
    .in_ready_o (word_ready),
    .in_data_i  (WORD_W'(rsp_word_i)),
    .out_valid_o(word_valid),
    .out_ready_i(word_pop),
    .out_data_o (word),
    .count_o    (word_count)
  );

  // ---------------------------------------------------------------------------
  // Trial columns
  // ---------------------------------------------------------------------------
  // Entries whose level is 1 to the pass are packed from entry 0 in list
  // order. The level word is registered, the next clock forms each entry's
  // place by a prefix count in five doubling levels, and the clock after
  // moves the entries to their places.
  always_comb begin
    logic [WORD_W-1:0]                  levels;
    logic [MAX_PARITY-1:0][INDEX_W-1:0] prefix;
    logic [MAX_PARITY-1:0][INDEX_W-1:0] level;
    levels = WORD_W'(levels_q);
    for (int i = 0; i < MAX_PARITY; i++) begin
      taken_d[i] = (levels[2*i+:2] != '0) && (levels[2*i+:2] <= pass_q);
      prefix[i]  = INDEX_W'(taken_d[i]);
    end
    for (int step = 1; step < MAX_PARITY; step = step * 2) begin
      level = prefix;
      for (int i = step; i < MAX_PARITY; i++) begin
        prefix[i] = level[i] + level[i-step];
      end
    end
    for (int i = 0; i < MAX_PARITY; i++) begin
      index_d[i] = prefix[i] - INDEX_W'(taken_d[i]);
    end
  end

  always_comb begin
    for (int s = 0; s < MAX_PARITY; s++) begin
      packed_d[s] = '0;
      for (int i = 0; i < MAX_PARITY; i++) begin
        if (taken_q[i] && (index_q[i] == INDEX_W'(s))) begin
          packed_d[s] = packed_d[s] | list_cols_q[i];
        end
      end
    end
  end

  // Flags of the row first, then the trial columns shifted past them
  always_comb begin
    logic [LEN_W-1:0] flags;
    flags              = flags_q[take_row_q];
    row_next           = '0;
    row_next.syndromes = syn_q;
    row_next.parity    = parity_q[take_row_q];
    row_next.count     = flags + erase_q;
    row_next.last      = take_last;
    row_next.row       = take_row_q;
    row_next.slot      = slot_q;
    for (int i = 0; i < MAX_PARITY; i++) begin
      if (LEN_W'(i) < flags) begin
        row_next.columns[i] = flag_word_q[i];
      end else begin
        row_next.columns[i] = packed_q[POS_W'(LEN_W'(i)-flags)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  // A row is built once its words are taken and the row ahead has left the
  // output register, so the next row's words can wait in the buffer.
  always_comb begin
    take_d      = take_q;
    take_row_d  = take_row_q;
    word_pop    = 1'b0;
    row_valid_d = row_valid_q && !row_ready_i;
    unique case (take_q)
      TAKE_COLS: begin
        word_pop = word_valid;
        if (word_valid) take_d = TAKE_LEVELS;
      end
      TAKE_LEVELS: begin
        word_pop = word_valid;
        if (word_valid) take_d = TAKE_COUNT;
      end
      TAKE_COUNT: begin
        take_d = TAKE_PACK;
      end
      TAKE_PACK: begin
        take_d = TAKE_SYN;
      end
      TAKE_SYN: begin
        word_pop = word_valid;
        if (word_valid) take_d = (flags_q[take_row_q] != '0) ? TAKE_FLAGS : TAKE_BUILD;
      end
      TAKE_FLAGS: begin
        word_pop = word_valid;
        if (word_valid) take_d = TAKE_BUILD;
      end
      TAKE_BUILD: begin
        if (!row_valid_q || row_ready_i) begin
          row_valid_d = 1'b1;
          take_d      = take_last ? TAKE_END : TAKE_SYN;
          take_row_d  = take_row_q + ROW_W'(1);
        end
      end
      default: ;
    endcase
    if (state_q == STATE_LOAD) begin
      take_d     = TAKE_COLS;
      take_row_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q      <= TAKE_END;
      take_row_q  <= '0;
      row_valid_q <= 1'b0;
    end else begin
      take_q      <= take_d;
      take_row_q  <= take_row_d;
      row_valid_q <= row_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_pop) begin
      unique case (take_q)
        TAKE_COLS:   list_cols_q <= word;
        TAKE_LEVELS: levels_q    <= word;
        TAKE_SYN:    syn_q       <= word;
        default:     flag_word_q <= word;
      endcase
    end
    if (take_q == TAKE_COUNT) begin
      taken_q <= taken_d;
      index_q <= index_d;
    end
    if (take_q == TAKE_PACK) begin
      packed_q <= packed_d;
    end
    if ((take_q == TAKE_BUILD) && (!row_valid_q || row_ready_i)) begin
      row_out_q <= row_next;
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_o       = row_out_q;

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      STATE_IDLE: begin
        if (job_fire) state_d = STATE_LOAD;
      end
      STATE_LOAD: begin
        state_d = STATE_RUN;
      end
      STATE_RUN: begin
        if ((take_q == TAKE_END) && (!row_valid_q || row_ready_i)) state_d = STATE_DONE;
      end
      STATE_DONE: begin
        if (done_hit) state_d = STATE_ENGINE;
      end
      STATE_ENGINE: begin
        if (engine_ready_i) state_d = STATE_IDLE;
      end
      default: state_d = STATE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
    end else begin
      state_q <= state_d;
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
  end

  assign slot_o = slot_q;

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
  `TK_ASSERT(RspExpected_A, rsp_valid_i |-> (in_flight_q != '0) && word_ready)
  `TK_ASSERT(ReadsInJob_A, (state_q != STATE_RUN) |-> read_end_q && (in_flight_q == '0))
  `TK_ASSERT(WordsInJob_A, (state_q != STATE_RUN) |-> !word_valid)
  `TK_ASSERT(DoneAfterRows_A, done_valid_i && (done_slot_i == slot_q) && (state_q != STATE_IDLE)
                              |-> (state_q == STATE_DONE))
  `TK_ASSERT(TrialPass_A, (state_q == STATE_LOAD) |-> (pass_i != '0))
  `TK_ASSERT(TrialFits_A, row_valid_o |-> (row_o.count <= row_o.parity))
  `TK_ASSERT_KNOWN(StateKnown_A, state_q)

  `TK_COVER(FlaggedRow_C, row_fire && (row_o.count != LEN_W'(erase_q)))
  `TK_COVER(FullRow_C, row_fire && (row_o.count == row_o.parity))

endmodule
