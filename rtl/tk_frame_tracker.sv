// =============================================================================
// tk_frame_tracker.sv : frame order, decode passes and release
// =============================================================================
`include "tk_assert.svh"

module tk_frame_tracker
  import tk_pkg::*;
#(
  parameter int unsigned NUM_ENGINES = 1,
  parameter bit          ERASURE_EN  = 1
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  desc_valid_i,
  output logic                                  desc_ready_o,
  input  syn_desc_t                             desc_i,
  output logic                                  order_valid_o,
  input  logic                                  order_ready_i,
  output syn_desc_t                             order_o,
  output logic                                  ctx_req_valid_o,
  input  logic                                  ctx_req_ready_i,
  output logic           [SLOT_W-1:0]           ctx_req_slot_o,
  output logic           [ ROW_W-1:0]           ctx_req_row_o,
  output ctx_kind_e                             ctx_req_kind_o,
  input  logic                                  ctx_rsp_valid_i,
  input  syn_word_t                             ctx_rsp_word_i,
  output logic           [NUM_ENGINES-1:0]      load_valid_o,
  input  logic           [NUM_ENGINES-1:0]      load_ready_i,
  output engine_job_t                           load_job_o,
  output logic           [NUM_ENGINES-1:0]      syn_valid_o,
  output logic           [ ROW_W-1:0]           syn_row_o,
  output syn_word_t                             syn_word_o,
  input  logic           [NUM_ENGINES-1:0]      result_valid_i,
  output logic           [NUM_ENGINES-1:0]      result_ready_o,
  input  engine_result_t [NUM_ENGINES-1:0]      result_i,
  output logic                                  locate_valid_o,
  input  logic                                  locate_ready_i,
  output locate_job_t                           locate_o,
  input  logic                                  outcome_valid_i,
  output logic                                  outcome_ready_o,
  input  search_outcome_t                       outcome_i,
  output logic                                  trial_row_valid_o,
  input  logic                                  trial_row_ready_i,
  output trial_row_t                            trial_row_o,
  input  logic                                  trial_done_valid_i,
  input  logic           [SLOT_W-1:0]           trial_done_slot_i,
  output logic                                  eval_valid_o,
  input  logic                                  eval_ready_i,
  output eval_job_t                             eval_o
);

  // ---------------------------------------------------------------------------
  // Local sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned ENGINE_W   = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int unsigned READ_AHEAD = 4;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned READ_CNT_W = $clog2(READ_AHEAD + 1);
  localparam int unsigned COLS_DEPTH = 256;
  localparam int unsigned COLS_W     = MAX_PARITY * COL_W;
  localparam int unsigned COLS_ADDR_W = $clog2(COLS_DEPTH);

  typedef logic [ENGINE_W-1:0] engine_idx_t;

  typedef struct packed {
    logic             trial;
    engine_idx_t      engine;
    logic [ROW_W-1:0] row;
    logic             last;
  } read_tag_t;

  // Stage of a slot in the decode loop, at most one at a time
  typedef struct packed {
    logic dispatch;
    logic engine;
    logic search;
    logic trial;
  } stage_t;

  // ---------------------------------------------------------------------------
  // Accept and order port
  // ---------------------------------------------------------------------------
  logic                    desc_fire;
  logic                    desc_decode;
  logic [MAX_TRIALS-1:0]   desc_fit;
  logic                    order_room;
  logic                    order_valid_d;
  logic                    order_valid_q;
  syn_desc_t               order_q;

  logic                    slot_in_valid;
  logic                    slot_in_ready;
  logic                    slot_out_valid;
  logic [SLOT_W-1:0]       slot_out;
  logic [SLOT_CNT_W-1:0]   slot_count;
  logic                    head_load;
  logic                    head_bypass;
  logic                    head_valid_q;
  logic [SLOT_W-1:0]       head_slot_q;
  logic                    release_fire;

  logic                    job_in_valid;
  logic                    job_in_ready;
  logic                    job_out_valid;
  logic                    job_out_ready;
  engine_job_t             job_in;
  engine_job_t             job_first;
  engine_job_t             job_out;
  logic [SLOT_CNT_W-1:0]   job_count;

  assign desc_decode  = (desc_i.desc.verdict == ING_OK) && !desc_i.fast && !desc_i.overflow;
  assign order_room   = !order_valid_q || order_ready_i;
  assign desc_ready_o = slot_in_ready && job_in_ready && order_room;
  assign desc_fire    = desc_valid_i && desc_ready_o;

  always_comb begin
    order_valid_d = order_valid_q;
    if (desc_fire) begin
      order_valid_d = 1'b1;
    end else if (order_ready_i) begin
      order_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= order_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_fire) begin
      order_q <= desc_i;
    end
  end

  assign order_valid_o = order_valid_q;
  assign order_o       = order_q;

  // Fit of each trial, fixed by the descriptor: k within TRIALS, e_k
  // candidates, and f_r + e_k <= N - K_r in every row. A build without
  // erasures runs no trial, which leaves the trial job without work.
  always_comb begin
    logic [COL_W-1:0] parity;
    logic [COL_W-1:0] erased;
    for (int k = 0; k < MAX_TRIALS; k++) begin
      desc_fit[k] = ERASURE_EN && desc_decode && (TRIAL_W'(k) < desc_i.desc.trial.count)
                 && (desc_i.taken[k] == desc_i.desc.trial.erase[k]);
      for (int r = 0; r < MAX_ROWS; r++) begin
        parity = desc_i.desc.prof.length - desc_i.desc.prof.dim[r];
        erased = COL_W'(desc_i.erased[r]) + COL_W'(desc_i.desc.trial.erase[k]);
        if ((ROWS_W'(r) < desc_i.desc.prof.rows) && (erased > parity)) begin
          desc_fit[k] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot tag queue
  // ---------------------------------------------------------------------------
  // The head tag sits in a register of its own, because it selects from every
  // per-slot table and the FIFO read in front of that misses the clock. A tag
  // that arrives when the head is free goes straight to it.
  assign head_load     = !head_valid_q || release_fire;
  assign head_bypass   = head_load && !slot_out_valid;
  assign slot_in_valid = desc_fire && !head_bypass;

  tk_fifo #(
    .WIDTH(SLOT_W),
    .DEPTH(SLOTS)
  ) u_slot_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (slot_in_valid),
    .in_ready_o (slot_in_ready),
    .in_data_i  (desc_i.desc.slot),
    .out_valid_o(slot_out_valid),
    .out_ready_i(head_load),
    .out_data_o (slot_out),
    .count_o    (slot_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_slot_q  <= '0;
    end else if (head_load) begin
      head_valid_q <= slot_out_valid || desc_fire;
      head_slot_q  <= slot_out_valid ? slot_out : desc_i.desc.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch queue
  // ---------------------------------------------------------------------------
  // Pass 0 takes N - K_r - e_r per row. A trial's job comes from the trial
  // job unit once its rows are written, and waits for a clock without a new
  // first job.
  logic        trial_engine_valid;
  logic        trial_engine_ready;
  engine_job_t trial_engine;
  logic        first_valid_d;
  logic        first_valid_q;
  engine_job_t first_job_q;

  always_comb begin
    logic [COL_W-1:0] parity;
    job_first      = '0;
    job_first.slot = desc_i.desc.slot;
    job_first.rows = desc_i.desc.prof.rows;
    for (int r = 0; r < MAX_ROWS; r++) begin
      parity = desc_i.desc.prof.length - desc_i.desc.prof.dim[r];
      if (ROWS_W'(r) < desc_i.desc.prof.rows) begin
        job_first.seq_len[r] = LEN_W'(parity - COL_W'(desc_i.erased[r]));
      end
    end
  end

  // The first job is held a clock before the push. The descriptor handshake
  // then no longer steers the queue's write port, which missed the clock.
  always_comb begin
    first_valid_d = first_valid_q;
    if (desc_fire && desc_decode) begin
      first_valid_d = 1'b1;
    end else if (job_in_ready) begin
      first_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
    end else begin
      first_valid_q <= first_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_fire && desc_decode) begin
      first_job_q <= job_first;
    end
  end

  assign trial_engine_ready = job_in_ready && !first_valid_q;
  assign job_in_valid       = first_valid_q || trial_engine_valid;
  assign job_in             = first_valid_q ? first_job_q : trial_engine;

  tk_fifo #(
    .WIDTH($bits(engine_job_t)),
    .DEPTH(SLOTS)
  ) u_job_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (job_in_valid),
    .in_ready_o (job_in_ready),
    .in_data_i  (job_in),
    .out_valid_o(job_out_valid),
    .out_ready_i(job_out_ready),
    .out_data_o (job_out),
    .count_o    (job_count)
  );

  // ---------------------------------------------------------------------------
  // Engine load
  // ---------------------------------------------------------------------------
  logic        [NUM_ENGINES-1:0] stream_busy_d;
  logic        [NUM_ENGINES-1:0] stream_busy_q;
  logic        [NUM_ENGINES-1:0] load_valid_d;
  logic        [NUM_ENGINES-1:0] load_valid_q;
  engine_job_t                   load_job_q;
  engine_idx_t                   load_engine_q;
  logic                          load_fire;
  logic                          engine_found;
  engine_idx_t                   engine_pick;
  logic                          dispatch;

  logic                          req_active_d;
  logic                          req_active_q;
  logic        [SLOT_W-1:0]      req_slot_q;
  logic        [ ROW_W-1:0]      req_row_d;
  logic        [ ROW_W-1:0]      req_row_q;
  logic        [ ROW_W-1:0]      req_last_row_q;
  engine_idx_t                   req_engine_q;
  logic                          req_fire;
  logic                          load_req_fire;
  logic                          req_last;
  logic                          req_free;

  logic                          tag_in_ready;
  logic                          tag_out_valid;
  read_tag_t                     tag_in;
  read_tag_t                     tag_out;
  logic        [READ_CNT_W-1:0]  tag_count;

  // Lowest free engine
  always_comb begin
    engine_found = 1'b0;
    engine_pick  = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (load_ready_i[e] && !stream_busy_q[e]) begin
        engine_found = 1'b1;
        engine_pick  = engine_idx_t'(e);
      end
    end
  end

  assign load_fire = |(load_valid_q & load_ready_i);

  // A job is offered only when the read generator is free by the time the
  // load can complete, because the syndrome words of a job must follow its own
  // load and only one job is read at a time.
  assign req_free      = !req_active_q || (load_req_fire && req_last);
  assign dispatch      = job_out_valid && (load_valid_q == '0) && req_free && engine_found;
  assign job_out_ready = dispatch;

  always_comb begin
    load_valid_d = load_valid_q;
    if (dispatch) begin
      load_valid_d              = '0;
      load_valid_d[engine_pick] = 1'b1;
    end else if (load_fire) begin
      load_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      load_valid_q <= load_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      load_job_q    <= job_out;
      load_engine_q <= engine_pick;
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_job_o   = load_job_q;

  // ---------------------------------------------------------------------------
  // Context reads
  // ---------------------------------------------------------------------------
  // Engine loads read CTX_MOD and go first. The trial job reads the raw
  // regions. A request that waits keeps its owner, so its payload holds.
  logic                    trial_req_valid;
  logic                    trial_req_ready;
  ctx_kind_e               trial_req_kind;
  logic      [ ROW_W-1:0]  trial_req_row;
  logic      [SLOT_W-1:0]  trial_slot;
  logic                    trial_rsp_valid;
  logic                    owner_trial;
  logic                    held_d;
  logic                    held_q;
  logic                    held_trial_q;

  assign owner_trial     = held_q ? held_trial_q : !req_active_q;
  assign ctx_req_valid_o = (owner_trial ? trial_req_valid : req_active_q) && tag_in_ready;
  assign ctx_req_slot_o  = owner_trial ? trial_slot : req_slot_q;
  assign ctx_req_row_o   = owner_trial ? trial_req_row : req_row_q;
  assign ctx_req_kind_o  = owner_trial ? trial_req_kind : CTX_MOD;
  assign req_fire        = ctx_req_valid_o && ctx_req_ready_i;
  assign load_req_fire   = req_fire && !owner_trial;
  assign trial_req_ready = owner_trial && tag_in_ready && ctx_req_ready_i;
  assign req_last        = (req_row_q == req_last_row_q);
  assign held_d          = ctx_req_valid_o && !ctx_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_trial_q <= 1'b0;
    end else begin
      held_q       <= held_d;
      held_trial_q <= owner_trial;
    end
  end

  always_comb begin
    req_active_d = req_active_q;
    req_row_d    = req_row_q;
    if (load_fire) begin
      req_active_d = 1'b1;
      req_row_d    = '0;
    end else if (load_req_fire) begin
      req_active_d = !req_last;
      req_row_d    = req_row_q + ROW_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_active_q <= 1'b0;
      req_row_q    <= '0;
    end else begin
      req_active_q <= req_active_d;
      req_row_q    <= req_row_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_fire) begin
      req_slot_q     <= load_job_q.slot;
      req_last_row_q <= ROW_W'(load_job_q.rows - ROWS_W'(1));
      req_engine_q   <= load_engine_q;
    end
  end

  assign tag_in = '{trial: owner_trial, engine: req_engine_q, row: req_row_q, last: req_last};

  tk_fifo #(
    .WIDTH($bits(read_tag_t)),
    .DEPTH(READ_AHEAD)
  ) u_read_tags (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (req_fire),
    .in_ready_o (tag_in_ready),
    .in_data_i  (tag_in),
    .out_valid_o(tag_out_valid),
    .out_ready_i(ctx_rsp_valid_i),
    .out_data_o (tag_out),
    .count_o    (tag_count)
  );

  assign trial_rsp_valid = ctx_rsp_valid_i && tag_out.trial;

  // ---------------------------------------------------------------------------
  // Syndrome words to the engines
  // ---------------------------------------------------------------------------
  logic                   load_rsp_valid;
  logic [NUM_ENGINES-1:0] syn_valid_d;
  logic [NUM_ENGINES-1:0] syn_valid_q;
  logic [      ROW_W-1:0] syn_row_q;
  syn_word_t              syn_word_q;

  assign load_rsp_valid = ctx_rsp_valid_i && !tag_out.trial;

  always_comb begin
    syn_valid_d = '0;
    if (load_rsp_valid) begin
      syn_valid_d[tag_out.engine] = 1'b1;
    end
  end

  always_comb begin
    stream_busy_d = stream_busy_q;
    if (load_rsp_valid && tag_out.last) begin
      stream_busy_d[tag_out.engine] = 1'b0;
    end
    if (dispatch) begin
      stream_busy_d[engine_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_valid_q   <= '0;
      stream_busy_q <= '0;
    end else begin
      syn_valid_q   <= syn_valid_d;
      stream_busy_q <= stream_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_rsp_valid) begin
      syn_row_q  <= tag_out.row;
      syn_word_q <= ctx_rsp_word_i;
    end
  end

  assign syn_valid_o = syn_valid_q;
  assign syn_row_o   = syn_row_q;
  assign syn_word_o  = syn_word_q;

  // ---------------------------------------------------------------------------
  // Search queue
  // ---------------------------------------------------------------------------
  // Slots in completion order, results of one clock in engine order. Every
  // result is taken in its clock, so the queue takes up to NUM_ENGINES slots
  // a clock. It cannot overflow, because a slot has one pass in flight. As in
  // the slot tag queue, the head is a register of its own and a slot goes
  // straight to a free head.
  localparam int unsigned NEW_W = $clog2(NUM_ENGINES + 1);

  logic                                  search_load;
  logic                                  search_head_valid_q;
  logic [SLOT_W-1:0]                     search_head_slot_q;
  logic                                  locate_fire;
  logic [SLOTS-1:0][SLOT_W-1:0]          search_slots_d;
  logic [SLOTS-1:0][SLOT_W-1:0]          search_slots_q;
  logic [SLOT_W-1:0]                     search_read_d;
  logic [SLOT_W-1:0]                     search_read_q;
  logic [SLOT_CNT_W-1:0]                 search_count_d;
  logic [SLOT_CNT_W-1:0]                 search_count_q;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0]    new_slot;
  logic [NEW_W-1:0]                      new_count;
  logic                                  search_head_d;
  logic [SLOT_W-1:0]                     search_head_slot_d;

  if (SLOTS != (1 << SLOT_W)) begin : g_bad_slots
    $fatal(1, "tk_frame_tracker: the search queue wraps at %0d slots", 1 << SLOT_W);
  end

  assign result_ready_o = '1;
  assign search_load    = !search_head_valid_q || locate_fire;

  // Results of the clock, packed in engine order
  always_comb begin
    new_slot  = '0;
    new_count = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (result_valid_i[e]) begin
        new_slot[new_count] = result_i[e].slot;
        new_count           = new_count + NEW_W'(1);
      end
    end
  end

  always_comb begin
    logic [SLOT_W-1:0] write;
    int unsigned       first;
    search_slots_d     = search_slots_q;
    search_read_d      = search_read_q;
    search_count_d     = search_count_q;
    search_head_d      = search_head_valid_q && !locate_fire;
    search_head_slot_d = search_head_slot_q;
    first              = 0;
    if (search_load) begin
      if (search_count_q != '0) begin
        search_head_d      = 1'b1;
        search_head_slot_d = search_slots_q[search_read_q];
        search_read_d      = search_read_q + SLOT_W'(1);
        search_count_d     = search_count_q - SLOT_CNT_W'(1);
      end else if (new_count != '0) begin
        search_head_d      = 1'b1;
        search_head_slot_d = new_slot[0];
        first              = 1;
      end
    end
    write = search_read_d + SLOT_W'(search_count_d);
    for (int k = 0; k < NUM_ENGINES; k++) begin
      if ((k >= int'(first)) && (k < int'(new_count))) begin
        search_slots_d[write] = new_slot[k];
        write                 = write + SLOT_W'(1);
        search_count_d        = search_count_d + SLOT_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_head_valid_q <= 1'b0;
      search_read_q       <= '0;
      search_count_q      <= '0;
    end else begin
      search_head_valid_q <= search_head_d;
      search_read_q       <= search_read_d;
      search_count_q      <= search_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    search_head_slot_q <= search_head_slot_d;
    search_slots_q     <= search_slots_d;
  end

  // ---------------------------------------------------------------------------
  // Trial queue and trial job
  // ---------------------------------------------------------------------------
  logic                  trial_in_valid;
  logic                  trial_in_ready;
  logic                  trial_out_valid;
  logic                  trial_out_ready;
  logic [SLOT_W-1:0]     trial_out;
  logic [SLOT_CNT_W-1:0] trial_count;
  logic                  outcome_fit;
  logic                  outcome_fire;

  tk_fifo #(
    .WIDTH(SLOT_W),
    .DEPTH(SLOTS)
  ) u_trial_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (trial_in_valid),
    .in_ready_o (trial_in_ready),
    .in_data_i  (outcome_i.slot),
    .out_valid_o(trial_out_valid),
    .out_ready_i(trial_out_ready),
    .out_data_o (trial_out),
    .count_o    (trial_count)
  );

  syn_desc_t          desc_table_q [SLOTS];
  logic [TRIAL_W-1:0] pass_q       [SLOTS];

  tk_trial_job u_trial_job (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_valid_i   (trial_out_valid),
    .job_ready_o   (trial_out_ready),
    .job_slot_i    (trial_out),
    .slot_o        (trial_slot),
    .desc_i        (desc_table_q[trial_slot]),
    .pass_i        (pass_q[trial_slot]),
    .req_valid_o   (trial_req_valid),
    .req_ready_i   (trial_req_ready),
    .req_kind_o    (trial_req_kind),
    .req_row_o     (trial_req_row),
    .rsp_valid_i   (trial_rsp_valid),
    .rsp_word_i    (ctx_rsp_word_i),
    .row_valid_o   (trial_row_valid_o),
    .row_ready_i   (trial_row_ready_i),
    .row_o         (trial_row_o),
    .done_valid_i  (trial_done_valid_i),
    .done_slot_i   (trial_done_slot_i),
    .engine_valid_o(trial_engine_valid),
    .engine_ready_i(trial_engine_ready),
    .engine_o      (trial_engine)
  );

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  logic      [SLOTS-1:0]                 queued_d;
  logic      [SLOTS-1:0]                 queued_q;
  logic      [SLOTS-1:0]                 decode_d;
  logic      [SLOTS-1:0]                 decode_q;
  logic      [SLOTS-1:0]                 final_d;
  logic      [SLOTS-1:0]                 final_q;
  logic      [SLOTS-1:0][MAX_TRIALS-1:0] fit_q;
  stage_t    [SLOTS-1:0]                 stage_d;
  stage_t    [SLOTS-1:0]                 stage_q;
  logic      [TRIAL_W-1:0]               pass_d       [SLOTS];
  syn_word_t                             lambda_table_q [SLOTS];
  logic      [LEN_W-1:0]                 len_table_q  [SLOTS];
  logic      [SLOTS-1:0]                 capacity_table_q;
  logic      [SLOTS-1:0]                 ambiguous_table_q;
  cause_e                                cause_table_q [SLOTS];
  logic      [LEN_W-1:0]                 found_table_q [SLOTS];
  logic                                  trial_engine_fire;

  assign outcome_ready_o   = 1'b1;
  assign outcome_fire      = outcome_valid_i;
  assign outcome_fit       = (outcome_i.cause != CAUSE_NONE) && (outcome_i.pass != '1)
                           && fit_q[outcome_i.slot][outcome_i.pass];
  assign trial_in_valid    = outcome_fire && outcome_fit;
  assign trial_engine_fire = trial_engine_valid && trial_engine_ready;

  // Release clears a slot before a new arrival can set it again
  always_comb begin
    queued_d = queued_q;
    decode_d = decode_q;
    final_d  = final_q;
    stage_d  = stage_q;
    for (int s = 0; s < SLOTS; s++) begin
      pass_d[s] = pass_q[s];
    end
    if (release_fire) begin
      queued_d[head_slot_q] = 1'b0;
      decode_d[head_slot_q] = 1'b0;
      final_d[head_slot_q]  = 1'b0;
    end
    if (dispatch) begin
      stage_d[job_out.slot].dispatch = 1'b0;
      stage_d[job_out.slot].engine   = 1'b1;
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (result_valid_i[e]) begin
        stage_d[result_i[e].slot].engine = 1'b0;
        stage_d[result_i[e].slot].search = 1'b1;
      end
    end
    if (outcome_fire) begin
      stage_d[outcome_i.slot].search = 1'b0;
      if (outcome_fit) begin
        stage_d[outcome_i.slot].trial = 1'b1;
        pass_d[outcome_i.slot]        = outcome_i.pass + TRIAL_W'(1);
      end else begin
        final_d[outcome_i.slot] = 1'b1;
      end
    end
    if (trial_engine_fire) begin
      stage_d[trial_engine.slot].trial    = 1'b0;
      stage_d[trial_engine.slot].dispatch = 1'b1;
    end
    if (desc_fire) begin
      queued_d[desc_i.desc.slot]          = 1'b1;
      decode_d[desc_i.desc.slot]          = desc_decode;
      final_d[desc_i.desc.slot]           = !desc_decode;
      stage_d[desc_i.desc.slot]           = '0;
      stage_d[desc_i.desc.slot].dispatch  = desc_decode;
      pass_d[desc_i.desc.slot]            = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      decode_q <= '0;
      final_q  <= '0;
      stage_q  <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        pass_q[s] <= '0;
      end
    end else begin
      queued_q <= queued_d;
      decode_q <= decode_d;
      final_q  <= final_d;
      stage_q  <= stage_d;
      for (int s = 0; s < SLOTS; s++) begin
        pass_q[s] <= pass_d[s];
      end
    end
  end

  // Descriptor, result and outcome tables. Lambda_0 is always 1 and is not
  // stored, which keeps the Lambda table at 4,096 bits for 16 slots.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (desc_fire && (desc_i.desc.slot == SLOT_W'(s))) begin
        desc_table_q[s] <= desc_i;
        fit_q[s]        <= desc_fit;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (result_valid_i[e]) begin
        lambda_table_q[result_i[e].slot]    <= result_i[e].lambda[MAX_PARITY:1];
        len_table_q[result_i[e].slot]       <= result_i[e].len;
        capacity_table_q[result_i[e].slot]  <= result_i[e].capacity;
        ambiguous_table_q[result_i[e].slot] <= result_i[e].ambiguous;
      end
    end
    if (outcome_fire) begin
      cause_table_q[outcome_i.slot] <= outcome_i.cause;
      found_table_q[outcome_i.slot] <= outcome_i.found;
    end
  end

  // ---------------------------------------------------------------------------
  // Located columns
  // ---------------------------------------------------------------------------
  // Written only for an outcome without a cause. A write takes the macro
  // ahead of the release read, which then waits a clock.
  logic                   cols_write;
  logic                   cols_read;
  logic                   cols_read_q;
  logic [COLS_ADDR_W-1:0] cols_addr;
  logic [     COLS_W-1:0] cols_rdata;

  assign cols_write = outcome_fire && (outcome_i.cause == CAUSE_NONE);
  assign cols_addr  = cols_write ? COLS_ADDR_W'(outcome_i.slot) : COLS_ADDR_W'(head_slot_q);

  tk_ram_1p #(
    .DEPTH(COLS_DEPTH),
    .WIDTH(COLS_W)
  ) u_cols_ram (
    .clk_i  (clk_i),
    .ce_i   (cols_write || cols_read),
    .we_i   (cols_write),
    .addr_i (cols_addr),
    .wdata_i(COLS_W'(outcome_i.cols)),
    .rdata_o(cols_rdata)
  );

  // ---------------------------------------------------------------------------
  // Release to the root search, completion order
  // ---------------------------------------------------------------------------
  logic        locate_valid_d;
  logic        locate_valid_q;
  logic        search_release;
  locate_job_t locate_d;
  locate_job_t locate_q;

  assign search_release = search_head_valid_q && (!locate_valid_q || locate_ready_i);
  assign locate_fire    = search_release;

  always_comb begin
    syn_desc_t          sd;
    logic [TRIAL_W-1:0] pass;
    sd                            = desc_table_q[search_head_slot_q];
    pass                          = pass_q[search_head_slot_q];
    locate_d                      = '0;
    locate_d.sd                   = sd;
    locate_d.pass                 = pass;
    locate_d.cap                  = sd.desc.prof.cap;
    if (pass != '0) begin
      locate_d.cap   = sd.desc.trial.cap[pass-TRIAL_W'(1)];
      locate_d.erase = sd.desc.trial.erase[pass-TRIAL_W'(1)];
    end
    locate_d.decode               = 1'b1;
    locate_d.capacity             = capacity_table_q[search_head_slot_q];
    locate_d.len                  = len_table_q[search_head_slot_q];
    locate_d.lambda[0]            = sym_t'(1);
    locate_d.lambda[MAX_PARITY:1] = lambda_table_q[search_head_slot_q];
    locate_d.ambiguous            = ambiguous_table_q[search_head_slot_q];
  end

  always_comb begin
    locate_valid_d = locate_valid_q;
    if (search_release) begin
      locate_valid_d = 1'b1;
    end else if (locate_ready_i) begin
      locate_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_valid_q <= 1'b0;
    end else begin
      locate_valid_q <= locate_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_release) begin
      locate_q <= locate_d;
    end
  end

  assign locate_valid_o = locate_valid_q;
  assign locate_o       = locate_q;

  // ---------------------------------------------------------------------------
  // Release to the evaluator, arrival order
  // ---------------------------------------------------------------------------
  // A frame whose last pass located columns reads them a clock ahead. The
  // read is issued only while the output register will be free in the next
  // clock, so the read data is taken there.
  logic      eval_valid_d;
  logic      eval_valid_q;
  logic      eval_room;
  logic      head_final;
  logic      head_cols;
  eval_job_t eval_d;
  eval_job_t eval_q;

  assign eval_room    = !eval_valid_q || eval_ready_i;
  assign head_final   = head_valid_q && final_q[head_slot_q];
  assign head_cols    = decode_q[head_slot_q] && (cause_table_q[head_slot_q] == CAUSE_NONE);
  assign cols_read    = head_final && head_cols && !cols_read_q && !cols_write && eval_room;
  assign release_fire = cols_read_q || (head_final && !head_cols && eval_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_read_q <= 1'b0;
    end else begin
      cols_read_q <= cols_read;
    end
  end

  always_comb begin
    eval_d    = '0;
    eval_d.sd = desc_table_q[head_slot_q];
    if (decode_q[head_slot_q]) begin
      eval_d.pass                 = pass_q[head_slot_q];
      eval_d.decode               = 1'b1;
      eval_d.cause                = cause_table_q[head_slot_q];
      eval_d.found                = found_table_q[head_slot_q];
      eval_d.len                  = len_table_q[head_slot_q];
      eval_d.lambda[0]            = sym_t'(1);
      eval_d.lambda[MAX_PARITY:1] = lambda_table_q[head_slot_q];
      if (cols_read_q) begin
        eval_d.cols = cols_rdata;
      end
    end
  end

  always_comb begin
    eval_valid_d = eval_valid_q;
    if (release_fire) begin
      eval_valid_d = 1'b1;
    end else if (eval_ready_i) begin
      eval_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q <= 1'b0;
    end else begin
      eval_valid_q <= eval_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_fire) begin
      eval_q <= eval_d;
    end
  end

  assign eval_valid_o = eval_valid_q;
  assign eval_o       = eval_q;

  // ---------------------------------------------------------------------------
  // Unused
  // ---------------------------------------------------------------------------
  logic unused_counts;
  assign unused_counts = ^{slot_count, job_count, tag_count, trial_count, trial_in_ready};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(DescHold_A, desc_valid_i, desc_ready_o, desc_i)
  `TK_ASSERT_HANDSHAKE(OrderHold_A, order_valid_o, order_ready_i, order_o)
  `TK_ASSERT_HANDSHAKE(CtxReqHold_A, ctx_req_valid_o, ctx_req_ready_i,
                       {ctx_req_slot_o, ctx_req_row_o, ctx_req_kind_o})
  `TK_ASSERT_HANDSHAKE(LocateHold_A, locate_valid_o, locate_ready_i, locate_o)
  `TK_ASSERT_HANDSHAKE(EvalHold_A, eval_valid_o, eval_ready_i, eval_o)

  `TK_ASSERT(LoadOneHot_A, $onehot0(load_valid_o))
  `TK_ASSERT(SynOneHot_A, $onehot0(syn_valid_o))
  `TK_ASSERT(LoadReadIdle_A, load_fire |-> !req_active_q)
  `TK_ASSERT(RspExpected_A, ctx_rsp_valid_i |-> tag_out_valid)
  `TK_ASSERT(SlotFree_A, desc_fire |-> !queued_q[desc_i.desc.slot])
  `TK_ASSERT(QueueOverflow_A, slot_count + SLOT_CNT_W'(head_valid_q) <= SLOT_CNT_W'(SLOTS))
  `TK_ASSERT(QueueUnderflow_A, release_fire |-> head_valid_q && queued_q[head_slot_q])
  `TK_ASSERT(HeadFirst_A, !head_valid_q |-> !slot_out_valid)
  `TK_ASSERT(HeadQueued_A, head_valid_q |-> queued_q[head_slot_q])
  `TK_ASSERT(DispatchOrder_A, job_count + SLOT_CNT_W'(first_valid_q)
                             <= slot_count + SLOT_CNT_W'(head_valid_q))
  `TK_ASSERT(FirstJobStage_A, first_valid_q |-> stage_q[first_job_q.slot].dispatch)
  `TK_ASSERT(JobQueueRoom_A, job_in_valid |-> job_in_ready)
  `TK_ASSERT(SearchQueueRoom_A, search_count_q + SLOT_CNT_W'(search_head_valid_q) <= SLOT_CNT_W'(SLOTS))
  `TK_ASSERT(TrialQueueRoom_A, trial_in_valid |-> trial_in_ready)
  `TK_ASSERT(SearchHeadFirst_A, !search_head_valid_q |-> (search_count_q == '0))
  `TK_ASSERT(SearchHeadStage_A, search_head_valid_q |-> stage_q[search_head_slot_q].search)
  `TK_ASSERT(OutcomeSearched_A, outcome_valid_i |-> stage_q[outcome_i.slot].search
                                && (outcome_i.pass == pass_q[outcome_i.slot]))
  `TK_ASSERT(TrialEngineStage_A, trial_engine_valid |-> stage_q[trial_engine.slot].trial)
  `TK_ASSERT(TrialDoneStage_A, trial_done_valid_i |-> stage_q[trial_done_slot_i].trial)
  `TK_ASSERT(ColsReadHead_A, cols_read_q |-> head_final && head_cols)
  `TK_ASSERT(ColsReadRoom_A, cols_read_q |-> !eval_valid_q)
  `TK_ASSERT(ReleaseFinal_A, release_fire |-> head_final)
  `TK_ASSERT(LocateDecode_A, locate_valid_o |-> locate_o.decode && decode_q[locate_o.sd.desc.slot])

  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot_checks
    // One pass in flight per slot, and none once the frame is final
    `TK_ASSERT(OnePass_A, $onehot0(stage_q[s]))
    `TK_ASSERT(FinalIdle_A, final_q[s] |-> (stage_q[s] == '0))
    `TK_ASSERT(LoopQueued_A, (stage_q[s] != '0) |-> queued_q[s] && decode_q[s])
    `TK_ASSERT(DecodeSettles_A, queued_q[s] && decode_q[s] |-> final_q[s] || (stage_q[s] != '0))
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_checks
    `TK_ASSERT_HANDSHAKE(LoadHold_A, load_valid_o[e], load_ready_i[e], load_job_o)
    `TK_ASSERT(ResultDispatched_A, result_valid_i[e] |-> stage_q[result_i[e].slot].engine)
    `TK_ASSERT(ResultMonic_A, result_valid_i[e] |-> (result_i[e].lambda[0] == sym_t'(1)))
    for (genvar f = e + 1; f < NUM_ENGINES; f++) begin : gen_pair
      `TK_ASSERT(ResultDistinct_A,
                 result_valid_i[e] && result_valid_i[f] |-> result_i[e].slot != result_i[f].slot)
    end
  end

  `TK_COVER(HeadBypass_C, desc_fire && head_bypass)
  `TK_COVER(HeadFromQueue_C, release_fire && slot_out_valid)
  `TK_COVER(AllSlotsQueued_C, slot_count + SLOT_CNT_W'(head_valid_q) == SLOT_CNT_W'(SLOTS))
  `TK_COVER(TrialQueued_C, trial_in_valid)
  `TK_COVER(TrialDispatched_C, trial_engine_fire)
  `TK_COVER(TrialWaitsFirst_C, trial_engine_valid && first_valid_q)
  `TK_COVER(ColsReadWaits_C, head_final && head_cols && !cols_read_q && cols_write)
  `TK_COVER(ResultsTogether_C, new_count > NEW_W'(1))

endmodule
