// =============================================================================
// tk_frame_tracker.sv : frame order, engine dispatch and release
// =============================================================================
`include "tk_assert.svh"

module tk_frame_tracker
  import tk_pkg::*;
#(
  parameter int unsigned NUM_ENGINES = 1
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
  output locate_job_t                           locate_o
);

  // ---------------------------------------------------------------------------
  // Local sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned ENGINE_W   = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int unsigned READ_AHEAD = 4;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned READ_CNT_W = $clog2(READ_AHEAD + 1);

  typedef logic [ENGINE_W-1:0] engine_idx_t;

  typedef struct packed {
    engine_idx_t      engine;
    logic [ROW_W-1:0] row;
    logic             last;
  } read_tag_t;

  // ---------------------------------------------------------------------------
  // Accept and order port
  // ---------------------------------------------------------------------------
  logic                    desc_fire;
  logic                    desc_decode;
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

  logic                    job_in_ready;
  logic                    job_out_valid;
  logic                    job_out_ready;
  engine_job_t             job_in;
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
  // Sequence length per row, N - K_r - e_r
  always_comb begin
    logic [COL_W-1:0] parity;
    job_in      = '0;
    job_in.slot = desc_i.desc.slot;
    job_in.rows = desc_i.desc.prof.rows;
    for (int r = 0; r < MAX_ROWS; r++) begin
      parity = desc_i.desc.prof.length - desc_i.desc.prof.dim[r];
      if (ROWS_W'(r) < desc_i.desc.prof.rows) begin
        job_in.seq_len[r] = LEN_W'(parity - COL_W'(desc_i.erased[r]));
      end
    end
  end

  tk_fifo #(
    .WIDTH($bits(engine_job_t)),
    .DEPTH(SLOTS)
  ) u_job_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (desc_fire && desc_decode),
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
  assign req_free      = !req_active_q || (req_fire && req_last);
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
  // Syndrome reads
  // ---------------------------------------------------------------------------
  assign ctx_req_valid_o = req_active_q && tag_in_ready;
  assign ctx_req_slot_o  = req_slot_q;
  assign ctx_req_row_o   = req_row_q;
  assign req_fire        = ctx_req_valid_o && ctx_req_ready_i;
  assign req_last        = (req_row_q == req_last_row_q);

  always_comb begin
    req_active_d = req_active_q;
    req_row_d    = req_row_q;
    if (load_fire) begin
      req_active_d = 1'b1;
      req_row_d    = '0;
    end else if (req_fire) begin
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

  assign tag_in = '{engine: req_engine_q, row: req_row_q, last: req_last};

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

  // ---------------------------------------------------------------------------
  // Syndrome words to the engines
  // ---------------------------------------------------------------------------
  logic [NUM_ENGINES-1:0] syn_valid_d;
  logic [NUM_ENGINES-1:0] syn_valid_q;
  logic [      ROW_W-1:0] syn_row_q;
  syn_word_t              syn_word_q;

  always_comb begin
    syn_valid_d = '0;
    if (ctx_rsp_valid_i) begin
      syn_valid_d[tag_out.engine] = 1'b1;
    end
  end

  always_comb begin
    stream_busy_d = stream_busy_q;
    if (ctx_rsp_valid_i && tag_out.last) begin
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
    if (ctx_rsp_valid_i) begin
      syn_row_q  <= tag_out.row;
      syn_word_q <= ctx_rsp_word_i;
    end
  end

  assign syn_valid_o = syn_valid_q;
  assign syn_row_o   = syn_row_q;
  assign syn_word_o  = syn_word_q;

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  logic      [SLOTS-1:0] queued_d;
  logic      [SLOTS-1:0] queued_q;
  logic      [SLOTS-1:0] decode_d;
  logic      [SLOTS-1:0] decode_q;
  logic      [SLOTS-1:0] dispatched_d;
  logic      [SLOTS-1:0] dispatched_q;
  logic      [SLOTS-1:0] done_d;
  logic      [SLOTS-1:0] done_q;
  logic      [SLOTS-1:0] result_write;
  syn_desc_t             desc_table_q     [SLOTS];
  syn_word_t             lambda_table_q   [SLOTS];
  logic      [LEN_W-1:0] len_table_q      [SLOTS];
  logic      [SLOTS-1:0] capacity_table_q;
  logic      [SLOTS-1:0] ambiguous_table_q;

  assign result_ready_o = '1;

  always_comb begin
    result_write = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (result_valid_i[e]) begin
        result_write[result_i[e].slot] = 1'b1;
      end
    end
  end

  // Release clears a slot before a new arrival can set it again
  always_comb begin
    queued_d     = queued_q;
    decode_d     = decode_q;
    dispatched_d = dispatched_q;
    done_d       = done_q | result_write;
    if (release_fire) begin
      queued_d[head_slot_q]     = 1'b0;
      decode_d[head_slot_q]     = 1'b0;
      dispatched_d[head_slot_q] = 1'b0;
      done_d[head_slot_q]       = 1'b0;
    end
    if (desc_fire) begin
      queued_d[desc_i.desc.slot] = 1'b1;
      decode_d[desc_i.desc.slot] = desc_decode;
    end
    if (load_fire) begin
      dispatched_d[load_job_q.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q     <= '0;
      decode_q     <= '0;
      dispatched_q <= '0;
      done_q       <= '0;
    end else begin
      queued_q     <= queued_d;
      decode_q     <= decode_d;
      dispatched_q <= dispatched_d;
      done_q       <= done_d;
    end
  end

  // Descriptor and result tables. Lambda_0 is always 1 and is not stored,
  // which keeps the Lambda table at 4,096 bits for 16 slots.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (desc_fire && (desc_i.desc.slot == SLOT_W'(s))) begin
        desc_table_q[s] <= desc_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (result_valid_i[e]) begin
        lambda_table_q[result_i[e].slot]    <= result_i[e].lambda[MAX_PARITY:1];
        len_table_q[result_i[e].slot]       <= result_i[e].len;
        capacity_table_q[result_i[e].slot]  <= result_i[e].capacity;
        ambiguous_table_q[result_i[e].slot] <= result_i[e].ambiguous;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release to the root search
  // ---------------------------------------------------------------------------
  logic        locate_valid_d;
  logic        locate_valid_q;
  logic        head_ready;
  locate_job_t locate_d;
  locate_job_t locate_q;

  assign head_ready   = head_valid_q && (!decode_q[head_slot_q] || done_q[head_slot_q]);
  assign release_fire = head_ready && (!locate_valid_q || locate_ready_i);

  always_comb begin
    locate_d    = '0;
    locate_d.sd = desc_table_q[head_slot_q];
    if (decode_q[head_slot_q]) begin
      locate_d.decode               = 1'b1;
      locate_d.capacity             = capacity_table_q[head_slot_q];
      locate_d.len                  = len_table_q[head_slot_q];
      locate_d.lambda[0]            = sym_t'(1);
      locate_d.lambda[MAX_PARITY:1] = lambda_table_q[head_slot_q];
      locate_d.ambiguous            = ambiguous_table_q[head_slot_q];
    end
  end

  always_comb begin
    locate_valid_d = locate_valid_q;
    if (release_fire) begin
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
    if (release_fire) begin
      locate_q <= locate_d;
    end
  end

  assign locate_valid_o = locate_valid_q;
  assign locate_o       = locate_q;

  // ---------------------------------------------------------------------------
  // Unused
  // ---------------------------------------------------------------------------
  logic unused_counts;
  assign unused_counts = ^{slot_count, job_count, tag_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(DescHold_A, desc_valid_i, desc_ready_o, desc_i)
  `TK_ASSERT_HANDSHAKE(OrderHold_A, order_valid_o, order_ready_i, order_o)
  `TK_ASSERT_HANDSHAKE(CtxReqHold_A, ctx_req_valid_o, ctx_req_ready_i,
                       {ctx_req_slot_o, ctx_req_row_o})
  `TK_ASSERT_HANDSHAKE(LocateHold_A, locate_valid_o, locate_ready_i, locate_o)

  `TK_ASSERT(LoadOneHot_A, $onehot0(load_valid_o))
  `TK_ASSERT(SynOneHot_A, $onehot0(syn_valid_o))
  `TK_ASSERT(LoadReadIdle_A, load_fire |-> !req_active_q)
  `TK_ASSERT(RspExpected_A, ctx_rsp_valid_i |-> tag_out_valid)
  `TK_ASSERT(SlotFree_A, desc_fire |-> !queued_q[desc_i.desc.slot])
  `TK_ASSERT(QueueOverflow_A, slot_count + SLOT_CNT_W'(head_valid_q) <= SLOT_CNT_W'(SLOTS))
  `TK_ASSERT(QueueUnderflow_A, release_fire |-> head_valid_q && queued_q[head_slot_q])
  `TK_ASSERT(HeadFirst_A, !head_valid_q |-> !slot_out_valid)
  `TK_ASSERT(HeadQueued_A, head_valid_q |-> queued_q[head_slot_q])
  `TK_ASSERT(DispatchOrder_A, job_count <= slot_count + SLOT_CNT_W'(head_valid_q))

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_checks
    `TK_ASSERT_HANDSHAKE(LoadHold_A, load_valid_o[e], load_ready_i[e], load_job_o)
    `TK_ASSERT(ResultDispatched_A, result_valid_i[e] |-> dispatched_q[result_i[e].slot])
    `TK_ASSERT(ResultOnce_A, result_valid_i[e] |-> !done_q[result_i[e].slot])
    `TK_ASSERT(ResultMonic_A, result_valid_i[e] |-> (result_i[e].lambda[0] == sym_t'(1)))
    for (genvar f = e + 1; f < NUM_ENGINES; f++) begin : gen_pair
      `TK_ASSERT(ResultDistinct_A,
                 result_valid_i[e] && result_valid_i[f] |-> result_i[e].slot != result_i[f].slot)
    end
  end

  `TK_COVER(HeadBypass_C, desc_fire && head_bypass)
  `TK_COVER(HeadFromQueue_C, release_fire && slot_out_valid)
  `TK_COVER(AllSlotsQueued_C, slot_count + SLOT_CNT_W'(head_valid_q) == SLOT_CNT_W'(SLOTS))

endmodule
