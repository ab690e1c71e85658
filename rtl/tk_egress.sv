// =============================================================================
// tk_egress.sv : decoder egress, read-ahead, release and status
// =============================================================================
`include "tk_assert.svh"

module tk_egress
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  input  logic                       order_valid_i,
  output logic                       order_ready_o,
  input  syn_desc_t                  order_i,

  input  logic                       verdict_valid_i,
  output logic                       verdict_ready_o,
  input  verdict_t                   verdict_i,

  output logic                       rd_valid_o,
  input  logic                       rd_ready_i,
  output logic [STORE_W-1:0]         rd_pos_o,
  input  logic                       rsp_valid_i,
  input  logic [DATA_W-1:0]          rsp_data_i,
  input  logic [LANES-1:0]           rsp_flags_i,

  output logic                       release_valid_o,

  output logic                       slot_release_valid_o,
  output logic [SLOT_W-1:0]          slot_release_o,

  output logic                       dec_out_tvalid_o,
  input  logic                       dec_out_tready_i,
  output logic [DATA_W-1:0]          dec_out_tdata_o,
  output logic [LANES+1:0]           dec_out_tuser_o,
  output logic                       dec_out_tlast_o,

  output logic                       sts_tvalid_o,
  input  logic                       sts_tready_i,
  output logic [$bits(status_t)-1:0] sts_tdata_o,

  output logic                       event_valid_o,
  output status_t                    event_o
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned QUEUE_IDX_W  = $clog2(SLOTS);
  localparam int unsigned QUEUE_PTR_W  = QUEUE_IDX_W + 1;
  localparam int unsigned FRAMES_W     = $clog2(SLOTS + 1);
  localparam int unsigned INFO_POS_W   = 11;
  localparam int unsigned BUFFER_DEPTH = 24;
  localparam int unsigned BUFFER_PTR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned BUFFER_CNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned BLOCK_DEPTH  = 8;
  localparam int unsigned BLOCK_PTR_W  = $clog2(BLOCK_DEPTH);
  localparam int unsigned BLOCKS       = BUFFER_DEPTH / BLOCK_DEPTH;
  localparam int unsigned BLOCK_SEL_W  = BUFFER_PTR_W - BLOCK_PTR_W;
  localparam int unsigned TAG_DEPTH    = 8;
  localparam int unsigned TAG_PTR_W    = $clog2(TAG_DEPTH);
  localparam int unsigned TAG_CNT_W    = $clog2(TAG_DEPTH + 1);
  localparam int unsigned STS_PTR_W    = $clog2(STATUS_DEPTH);
  localparam int unsigned STS_CNT_W    = $clog2(STATUS_DEPTH + 1);
  localparam int unsigned BEAT_SHIFT   = $clog2(LANES);

  typedef logic [QUEUE_IDX_W-1:0] queue_idx_t;
  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [INFO_POS_W-1:0] info_pos_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [STORE_W-1:0] store_pos_t;
  typedef logic [BUFFER_PTR_W-1:0] buffer_ptr_t;
  typedef logic [BUFFER_CNT_W-1:0] buffer_cnt_t;

  typedef struct packed {
    logic [LANES-1:0]  flags;
    logic [DATA_W-1:0] data;
  } store_beat_t;

  typedef struct packed {
    logic       last;
    queue_idx_t index;
  } read_tag_t;

  // ---------------------------------------------------------------------------
  // Order intake
  // ---------------------------------------------------------------------------
  // The info beat count is ceil((P + 1) / 16), where P is the largest stream
  // position (K_r - 1) * l + r of an information symbol.
  logic                           order_take;
  logic                           order_ready_q;
  logic [FRAMES_W-1:0]            frames_q;
  logic [FRAMES_W-1:0]            frames_d;

  logic                           intake_valid_q;
  store_pos_t                     intake_base_q;
  logic                           intake_ok_q;
  logic [ROWS_W-1:0]              intake_rows_q;
  logic [MAX_ROWS-1:0][COL_W-1:0] intake_dims_q;

  logic                           position_valid_q;
  store_pos_t                     position_base_q;
  logic                           position_ok_q;
  info_pos_t [MAX_ROWS-1:0]       position_q;
  info_pos_t [MAX_ROWS-1:0]       row_position;

  logic                           reduce_valid_q;
  store_pos_t                     reduce_base_q;
  logic                           reduce_ok_q;
  info_pos_t [MAX_ROWS/2-1:0]     reduce_q;
  info_pos_t [MAX_ROWS/2-1:0]     pair_max;
  info_pos_t                      last_position;
  beats_t                         info_beats;

  logic unused_order_fields;

  assign unused_order_fields = ^{order_i.erasures, order_i.erased, order_i.overflow, order_i.fast,
                                 order_i.desc.prof.policy, order_i.desc.prof.erasure_en,
                                 order_i.desc.prof.cap, order_i.desc.prof.length,
                                 order_i.desc.profile_id, order_i.desc.seq, order_i.desc.slot,
                                 order_i.desc.header, order_i.desc.hdr_fixed,
                                 order_i.desc.hdr_cause};
  assign order_ready_o       = order_ready_q;
  assign order_take          = order_valid_i && order_ready_o;

  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < intake_rows_q) begin
        row_position[r] = (info_pos_t'(intake_dims_q[r]) - 1'b1) * info_pos_t'(intake_rows_q)
                          + info_pos_t'(r);
      end else begin
        row_position[r] = '0;
      end
    end
  end

  always_comb begin
    info_pos_t upper;
    info_pos_t lower;
    for (int p = 0; p < MAX_ROWS / 2; p++) begin
      pair_max[p] = (position_q[2*p] > position_q[2*p+1]) ? position_q[2*p] : position_q[2*p+1];
    end
    upper         = (reduce_q[3] > reduce_q[2]) ? reduce_q[3] : reduce_q[2];
    lower         = (reduce_q[1] > reduce_q[0]) ? reduce_q[1] : reduce_q[0];
    last_position = (upper > lower) ? upper : lower;
    info_beats    = reduce_ok_q ? beats_t'(last_position >> BEAT_SHIFT) + 1'b1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q   <= 1'b0;
      position_valid_q <= 1'b0;
      reduce_valid_q   <= 1'b0;
    end else begin
      intake_valid_q   <= order_take;
      position_valid_q <= intake_valid_q;
      reduce_valid_q   <= position_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_take) begin
      intake_base_q <= order_i.desc.base;
      intake_ok_q   <= (order_i.desc.verdict == ING_OK);
      intake_rows_q <= order_i.desc.prof.rows;
      intake_dims_q <= order_i.desc.prof.dim;
    end
    if (intake_valid_q) begin
      position_base_q <= intake_base_q;
      position_ok_q   <= intake_ok_q;
      position_q      <= row_position;
    end
    if (position_valid_q) begin
      reduce_base_q <= position_base_q;
      reduce_ok_q   <= position_ok_q;
      reduce_q      <= pair_max;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame queue
  // ---------------------------------------------------------------------------
  store_pos_t        queue_base_q[SLOTS];
  beats_t            queue_beats_q[SLOTS];
  logic [SLOTS-1:0]  queue_read_done_q;
  logic [SLOTS-1:0]  queue_verdict_done_q;
  queue_ptr_t        wr_ptr_q;
  queue_ptr_t        fetch_ptr_q;
  queue_ptr_t        verdict_ptr_q;
  queue_ptr_t        head_ptr_q;

  queue_idx_t        wr_index;
  queue_idx_t        fetch_index;
  queue_idx_t        verdict_index;
  queue_idx_t        head_index;

  assign wr_index      = wr_ptr_q[QUEUE_IDX_W-1:0];
  assign fetch_index   = fetch_ptr_q[QUEUE_IDX_W-1:0];
  assign verdict_index = verdict_ptr_q[QUEUE_IDX_W-1:0];
  assign head_index    = head_ptr_q[QUEUE_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Read-ahead requests
  // ---------------------------------------------------------------------------
  logic                 fetch_present;
  beats_t               fetch_beats;
  logic                 fetch_skip;
  logic                 request_last;
  logic                 request_load;
  logic [BEAT_W-1:0]    fetch_beat_q;
  logic                 rd_valid_q;
  store_pos_t           rd_pos_q;
  buffer_cnt_t          claimed_q;

  read_tag_t            tag_mem_q[TAG_DEPTH];
  logic [TAG_PTR_W-1:0] tag_wr_ptr_q;
  logic [TAG_PTR_W-1:0] tag_rd_ptr;
  logic [TAG_CNT_W-1:0] tag_count_q;
  read_tag_t            rsp_tag;

  assign fetch_present = (fetch_ptr_q != wr_ptr_q);
  assign fetch_beats   = queue_beats_q[fetch_index];
  assign fetch_skip    = fetch_present && (fetch_beats == '0);
  assign request_last  = (beats_t'(fetch_beat_q) + 1'b1 == fetch_beats);
  assign request_load  = fetch_present && (fetch_beats != '0) && (!rd_valid_q || rd_ready_i)
                         && (claimed_q < buffer_cnt_t'(BUFFER_DEPTH))
                         && (tag_count_q < TAG_CNT_W'(TAG_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ptr_q  <= '0;
      fetch_beat_q <= '0;
      rd_valid_q   <= 1'b0;
      rd_pos_q     <= '0;
    end else begin
      if (request_load) begin
        rd_valid_q <= 1'b1;
        rd_pos_q   <= queue_base_q[fetch_index] + store_pos_t'(fetch_beat_q);
      end else if (rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end

      if (fetch_skip || (request_load && request_last)) begin
        fetch_ptr_q  <= fetch_ptr_q + 1'b1;
        fetch_beat_q <= '0;
      end else if (request_load) begin
        fetch_beat_q <= fetch_beat_q + 1'b1;
      end
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_pos_o   = rd_pos_q;

  // ---------------------------------------------------------------------------
  // Outstanding read tags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_ptr_q <= '0;
      tag_count_q  <= '0;
    end else begin
      tag_wr_ptr_q <= tag_wr_ptr_q + TAG_PTR_W'(request_load);
      tag_count_q  <= tag_count_q + TAG_CNT_W'(request_load) - TAG_CNT_W'(rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_load) begin
      tag_mem_q[tag_wr_ptr_q] <= '{last: request_last, index: fetch_index};
    end
  end

  // ---------------------------------------------------------------------------
  // Read-ahead buffer
  // ---------------------------------------------------------------------------
  // Space is claimed when a request is issued, so a response always has an
  // entry even though responses cannot be held off.
  //
  // The entries are kept in blocks of 8. The low pointer bits pick the entry
  // and the high bits the block, so no read index can pass the end of its
  // array. Pointer values 24 to 31 are never reached and read the last block.
  store_beat_t   buffer_q[BLOCKS][BLOCK_DEPTH];
  buffer_ptr_t   buffer_wr_q;
  buffer_ptr_t   buffer_rd_q;
  buffer_cnt_t   buffer_count_q;
  logic          pop;

  function automatic buffer_ptr_t buffer_next(input buffer_ptr_t ptr);
    return (ptr == buffer_ptr_t'(BUFFER_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Entries between the pointers match the count, full when they meet
  function automatic logic buffer_fill(input buffer_ptr_t wr, input buffer_ptr_t rd,
                                       input buffer_cnt_t count);
    int unsigned between;
    between = (int'(wr) + BUFFER_DEPTH - int'(rd)) % BUFFER_DEPTH;
    return (count == buffer_cnt_t'(BUFFER_DEPTH)) ? (between == 0) : (int'(count) == between);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_wr_q    <= '0;
      buffer_rd_q    <= '0;
      buffer_count_q <= '0;
      claimed_q      <= '0;
    end else begin
      if (rsp_valid_i) begin
        buffer_wr_q <= buffer_next(buffer_wr_q);
      end
      if (pop) begin
        buffer_rd_q <= buffer_next(buffer_rd_q);
      end
      buffer_count_q <= buffer_count_q + buffer_cnt_t'(rsp_valid_i) - buffer_cnt_t'(pop);
      claimed_q      <= claimed_q + buffer_cnt_t'(request_load) - buffer_cnt_t'(pop);
    end
  end

  if (BUFFER_DEPTH % BLOCK_DEPTH != 0) begin : g_bad_buffer_depth
    $fatal(1, "tk_egress: %0d entries are not whole blocks", BUFFER_DEPTH);
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      for (int b = 0; b < BLOCKS; b++) begin
        if (buffer_wr_q[BUFFER_PTR_W-1:BLOCK_PTR_W] == BLOCK_SEL_W'(b)) begin
          buffer_q[b][buffer_wr_q[BLOCK_PTR_W-1:0]] <= '{flags: rsp_flags_i, data: rsp_data_i};
        end
      end
    end
  end

  // Every response takes the next tag and fills the next buffer entry, and
  // the buffer depth is a multiple of the tag depth, so the oldest tag is at
  // the buffer write pointer modulo TAG_DEPTH.
  if (BUFFER_DEPTH % TAG_DEPTH != 0) begin : g_bad_tag_depth
    $fatal(1, "tk_egress: %0d tags do not divide the buffer", TAG_DEPTH);
  end

  assign tag_rd_ptr = buffer_wr_q[TAG_PTR_W-1:0];
  assign rsp_tag    = tag_mem_q[tag_rd_ptr];

  // ---------------------------------------------------------------------------
  // Verdict and beat consumer
  // ---------------------------------------------------------------------------
  // A verdict that arrives while the current frame still pops its beats waits
  // in a hold register, so the evaluator can go on with the next frame. A
  // frame starts on the clock that pops the last beat of the current one,
  // directly from the verdict when the hold register is empty, so
  // back-to-back frames leave no gap. A header frame sends its header beat on
  // the clock after its start and pops its first beat one clock later.
  typedef struct packed {
    erasure_values_t                values;
    fix_t [MAX_PARITY-1:0]          fixes;
    logic [MAX_ROWS-1:0][COL_W-1:0] dims;
    logic [COL_W-1:0]               length;
    logic [ROW_W-1:0]               last_row;
    logic [LEN_W-1:0]               cap;
    policy_e                        policy;
    logic                           erasure_en;
    logic                           header;
    logic [LEN_W-1:0]               count;
    logic                           failed;
    logic                           erasure;
    logic                           emit;
    beats_t                         beats;
  } start_t;

  logic                 consume_active_q;
  logic                 consume_emit_q;
  logic                 header_due_q;
  logic                 header_send;
  beats_t               beats_left_q;
  logic                 pack_ready;
  logic                 pop_last;
  logic                 consume_free;
  logic                 verdict_present;
  logic                 verdict_take;
  logic                 take_failed;
  policy_e              take_policy;
  start_t               take_start;
  logic                 held_valid_q;
  start_t               held_start_q;
  logic                 start_now;
  start_t               start;
  logic                 pack_start;
  logic [STS_CNT_W-1:0] sts_count_q;

  assign header_send     = header_due_q && pack_ready;
  assign pop             = consume_active_q && !header_due_q && (buffer_count_q != '0)
                           && (!consume_emit_q || pack_ready);
  assign pop_last        = pop && (beats_left_q == beats_t'(1));
  assign consume_free    = !consume_active_q || pop_last;
  assign verdict_present = (verdict_ptr_q != wr_ptr_q);
  assign verdict_ready_o = verdict_present && (sts_count_q < STS_CNT_W'(STATUS_DEPTH))
                           && (!held_valid_q || consume_free);
  assign verdict_take    = verdict_valid_i && verdict_ready_o;
  assign take_policy     = verdict_i.sd.desc.prof.policy;
  assign take_failed     = (verdict_i.outcome == OUT_FAILED);

  always_comb begin
    take_start            = '0;
    take_start.fixes      = verdict_i.fixes;
    take_start.dims       = verdict_i.sd.desc.prof.dim;
    take_start.length     = verdict_i.sd.desc.prof.length;
    take_start.last_row   = ROW_W'(verdict_i.sd.desc.prof.rows - 1'b1);
    take_start.cap        = verdict_i.sd.desc.prof.cap;
    take_start.policy     = take_policy;
    take_start.erasure_en = ERASURE_EN && verdict_i.sd.desc.prof.erasure_en;
    take_start.header     = verdict_i.sd.desc.header;
    take_start.count      = (verdict_i.outcome == OUT_CORRECTED) ? verdict_i.count : '0;
    take_start.failed     = take_failed;
    take_start.erasure    = ERASURE_EN && (verdict_i.outcome == OUT_CORRECTED)
                            && verdict_i.sd.desc.prof.erasure_en;
    take_start.emit       = (verdict_i.outcome == OUT_CLEAN) || (verdict_i.outcome == OUT_CORRECTED)
                            || (take_failed && (take_policy != POLICY_DROP));
    take_start.beats      = queue_beats_q[verdict_index];
    if (ERASURE_EN) begin
      take_start.values = verdict_i.erasure_values;
    end
  end

  assign start_now  = consume_free && (held_valid_q || verdict_take);
  assign start      = held_valid_q ? held_start_q : take_start;
  assign pack_start = start_now && start.emit && (start.beats != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (verdict_take && (held_valid_q || !consume_free)) begin
      held_valid_q <= 1'b1;
    end else if (start_now) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verdict_take && (held_valid_q || !consume_free)) begin
      held_start_q <= take_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consume_active_q <= 1'b0;
      consume_emit_q   <= 1'b0;
      header_due_q     <= 1'b0;
      beats_left_q     <= '0;
      verdict_ptr_q    <= '0;
    end else begin
      if (pack_start) begin
        header_due_q <= start.header;
      end else if (header_send) begin
        header_due_q <= 1'b0;
      end

      if (verdict_take) begin
        verdict_ptr_q <= verdict_ptr_q + 1'b1;
      end
      if (start_now) begin
        consume_active_q <= (start.beats != '0);
        consume_emit_q   <= start.emit;
        beats_left_q     <= start.beats;
      end else if (pop_last) begin
        consume_active_q <= 1'b0;
        beats_left_q     <= '0;
      end else if (pop) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue entries and store release
  // ---------------------------------------------------------------------------
  // The store beats of the head frame are released once its needed beats are
  // in the buffer and its verdict is taken. The data may still wait in the
  // buffer after that.
  logic release_now;
  logic release_valid_q;

  assign frames_d    = frames_q + FRAMES_W'(order_take) - FRAMES_W'(release_now);
  assign release_now = (head_ptr_q != wr_ptr_q) && queue_read_done_q[head_index]
                       && queue_verdict_done_q[head_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q             <= '0;
      head_ptr_q           <= '0;
      frames_q             <= '0;
      order_ready_q        <= 1'b0;
      queue_read_done_q    <= '0;
      queue_verdict_done_q <= '0;
      release_valid_q      <= 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        queue_base_q[i]  <= '0;
        queue_beats_q[i] <= '0;
      end
    end else begin
      if (reduce_valid_q) begin
        queue_base_q[wr_index]         <= reduce_base_q;
        queue_beats_q[wr_index]        <= info_beats;
        queue_read_done_q[wr_index]    <= 1'b0;
        queue_verdict_done_q[wr_index] <= 1'b0;
        wr_ptr_q                       <= wr_ptr_q + 1'b1;
      end
      if (fetch_skip) begin
        queue_read_done_q[fetch_index] <= 1'b1;
      end
      if (rsp_valid_i && rsp_tag.last) begin
        queue_read_done_q[rsp_tag.index] <= 1'b1;
      end
      if (verdict_take) begin
        queue_verdict_done_q[verdict_index] <= 1'b1;
      end
      if (release_now) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      frames_q        <= frames_d;
      order_ready_q   <= (frames_d < FRAMES_W'(SLOTS));
      release_valid_q <= release_now;
    end
  end

  assign release_valid_o = release_valid_q;

  // ---------------------------------------------------------------------------
  // Slot release, status FIFO and event
  // ---------------------------------------------------------------------------
  // The verdict is the last use of the decode slot outside the egress. The
  // slot release and the event both follow the verdict take by one clock and
  // share its valid register.
  typedef struct packed {
    logic [TRIAL_W-1:0]     trial;
    logic [HDR_FIXED_W-1:0] hdr_fixed;
    logic [CNT9_W-1:0]      corrected;
    logic [CNT9_W-1:0]      erasures;
    logic [LEN_W-1:0]       t;
    cause_e                 cause;
    logic                   header;
    outcome_e               outcome;
    logic [PROF_W-1:0]      profile;
    logic [SEQ_W-1:0]       seq;
  } status_entry_t;

  // The reserved fields are not stored, and read as 0
  function automatic status_t status_record(input status_entry_t entry);
    status_t record;
    record           = '0;
    record.seq       = entry.seq;
    record.profile   = entry.profile;
    record.outcome   = entry.outcome;
    record.cause     = entry.cause;
    record.t         = entry.t;
    record.erasures  = entry.erasures;
    record.corrected = entry.corrected;
    record.header    = entry.header;
    record.hdr_fixed = entry.hdr_fixed;
    record.trial     = entry.trial;
    return record;
  endfunction

  logic                 verdict_taken_q;
  logic [SLOT_W-1:0]    slot_release_q;
  status_entry_t        take_entry;
  status_entry_t        sts_mem_q[STATUS_DEPTH];
  logic [STS_PTR_W-1:0] sts_wr_ptr;
  logic [STS_PTR_W-1:0] sts_rd_ptr_q;
  logic                 sts_pop;
  status_entry_t        event_q;

  // ERASURES adds l e_k of the last pass to the flags taken, even when the
  // profile's erasure enable is off.
  logic [TRIAL_W-1:0] last_pass;
  logic [LEN_W-1:0]   last_erase;
  logic [CNT9_W-1:0]  trial_erasures;

  always_comb begin
    last_pass  = ERASURE_EN ? verdict_i.pass : '0;
    last_erase = '0;
    for (int k = 1; k <= MAX_TRIALS; k++) begin
      if (last_pass == TRIAL_W'(k)) begin
        last_erase = verdict_i.sd.desc.trial.erase[k-1];
      end
    end
    trial_erasures = CNT9_W'(last_erase) * CNT9_W'(verdict_i.sd.desc.prof.rows);
  end

  always_comb begin
    take_entry.seq       = verdict_i.sd.desc.seq;
    take_entry.profile   = verdict_i.sd.desc.profile_id;
    take_entry.outcome   = verdict_i.outcome;
    take_entry.header    = verdict_i.sd.desc.header;
    take_entry.cause     = verdict_i.cause;
    take_entry.t         = verdict_i.t;
    take_entry.erasures  = verdict_i.sd.erasures + trial_erasures;
    take_entry.corrected = verdict_i.corrected;
    take_entry.hdr_fixed = verdict_i.sd.desc.hdr_fixed;
    take_entry.trial     = last_pass;
  end

  // Entries are written in verdict order, so the write pointer is the low
  // part of the verdict pointer.
  if (STS_PTR_W > QUEUE_PTR_W) begin : g_bad_status_depth
    $fatal(1, "tk_egress: %0d status entries need their own write pointer", STATUS_DEPTH);
  end

  assign sts_wr_ptr = verdict_ptr_q[STS_PTR_W-1:0];
  assign sts_pop    = sts_tvalid_o && sts_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_taken_q <= 1'b0;
      slot_release_q  <= '0;
      sts_rd_ptr_q    <= '0;
      sts_count_q     <= '0;
      event_q         <= '0;
    end else begin
      verdict_taken_q <= verdict_take;
      sts_rd_ptr_q    <= sts_rd_ptr_q + STS_PTR_W'(sts_pop);
      sts_count_q     <= sts_count_q + STS_CNT_W'(verdict_take) - STS_CNT_W'(sts_pop);
      if (verdict_take) begin
        slot_release_q <= verdict_i.sd.desc.slot;
        event_q        <= take_entry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (verdict_take) begin
      sts_mem_q[sts_wr_ptr] <= take_entry;
    end
  end

  always_comb begin
    sts_tdata_o = status_record(sts_mem_q[sts_rd_ptr_q]);
    event_o     = status_record(event_q);
  end

  assign slot_release_valid_o = verdict_taken_q;
  assign slot_release_o       = slot_release_q;
  assign sts_tvalid_o         = (sts_count_q != '0);
  assign event_valid_o        = verdict_taken_q;

  // ---------------------------------------------------------------------------
  // Fixes and packing
  // ---------------------------------------------------------------------------
  store_beat_t [BLOCKS-1:0] block_beat;
  store_beat_t              pop_beat;

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      block_beat[b] = buffer_q[b][buffer_rd_q[BLOCK_PTR_W-1:0]];
    end
    pop_beat = block_beat[BLOCKS-1];
    for (int b = 0; b < BLOCKS - 1; b++) begin
      if (buffer_rd_q[BUFFER_PTR_W-1:BLOCK_PTR_W] == BLOCK_SEL_W'(b)) begin
        pop_beat = block_beat[b];
      end
    end
  end

  tk_egress_pack u_pack (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_valid_i     (pack_start),
    .start_last_row_i  (start.last_row),
    .start_length_i    (start.length),
    .start_dims_i      (start.dims),
    .start_cap_i       (start.cap),
    .start_policy_i    (start.policy),
    .start_erasure_en_i(start.erasure_en),
    .start_fixes_i     (start.fixes),
    .start_count_i     (start.count),
    .start_flags_i     (start.failed),
    .start_erasure_i   (start.erasure),
    .start_values_i    (start.values),
    .header_valid_i    (header_send),
    .beat_ready_o      (pack_ready),
    .beat_valid_i      (pop && consume_emit_q),
    .beat_last_i       (beats_left_q == beats_t'(1)),
    .beat_data_i       (pop_beat.data),
    .beat_flags_i      (pop_beat.flags),
    .dec_out_tvalid_o  (dec_out_tvalid_o),
    .dec_out_tready_i  (dec_out_tready_i),
    .dec_out_tdata_o   (dec_out_tdata_o),
    .dec_out_tuser_o   (dec_out_tuser_o),
    .dec_out_tlast_o   (dec_out_tlast_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_HANDSHAKE(OrderHold_A, order_valid_i, order_ready_o, order_i)
  `TK_ASSERT_HANDSHAKE(VerdictHold_A, verdict_valid_i, verdict_ready_o, verdict_i)
  `TK_ASSERT_HANDSHAKE(ReadHold_A, rd_valid_o, rd_ready_i, rd_pos_o)
  `TK_ASSERT_HANDSHAKE(StatusHold_A, sts_tvalid_o, sts_tready_i, sts_tdata_o)
  `TK_ASSERT(QuietInReset_A,
             !rst_ni |-> !sts_tvalid_o && !rd_valid_o && !release_valid_o && !slot_release_valid_o
                         && !event_valid_o && !order_ready_o && !verdict_ready_o, clk_i, 1'b1)
  `TK_ASSERT_KNOWN(OrderValidKnown_A, order_valid_i)
  `TK_ASSERT_KNOWN(VerdictValidKnown_A, verdict_valid_i)
  `TK_ASSERT_KNOWN(ResponseValidKnown_A, rsp_valid_i)
  `TK_ASSERT_KNOWN(StatusValidKnown_A, sts_tvalid_o)
  `TK_ASSERT_KNOWN(ReleaseValidKnown_A, release_valid_o)
  `TK_ASSERT_KNOWN(SlotReleaseValidKnown_A, slot_release_valid_o)
  `TK_ASSERT_KNOWN(ReadValidKnown_A, rd_valid_o)
  `TK_ASSERT(ReadPosKnown_A, rd_valid_o |-> !$isunknown(rd_pos_o))
  `TK_ASSERT(SlotReleaseKnown_A, slot_release_valid_o |-> !$isunknown(slot_release_o))
  `TK_ASSERT(OrderKnown_A, order_valid_i |-> !$isunknown({order_i.desc.base, order_i.desc.slot}))
  `TK_ASSERT(VerdictSlotKnown_A, verdict_valid_i |-> !$isunknown(verdict_i.sd.desc.slot))
  `TK_ASSERT(ResponseExpected_A, rsp_valid_i |-> (tag_count_q != '0))
  `TK_ASSERT(BufferNoOverflow_A, rsp_valid_i |-> (buffer_count_q < buffer_cnt_t'(BUFFER_DEPTH)))
  `TK_ASSERT(BufferClaimBounded_A, claimed_q <= buffer_cnt_t'(BUFFER_DEPTH))
  `TK_ASSERT(BufferPopClaimed_A, pop |-> (buffer_count_q != '0))
  `TK_ASSERT(BufferWriteIndexInRange_A, buffer_wr_q < buffer_ptr_t'(BUFFER_DEPTH))
  `TK_ASSERT(BufferReadIndexInRange_A, buffer_rd_q < buffer_ptr_t'(BUFFER_DEPTH))
  `TK_ASSERT(BufferWriteWrap_A,
             rsp_valid_i && (buffer_wr_q == buffer_ptr_t'(BUFFER_DEPTH - 1))
             |=> (buffer_wr_q == '0))
  `TK_ASSERT(BufferReadWrap_A,
             pop && (buffer_rd_q == buffer_ptr_t'(BUFFER_DEPTH - 1)) |=> (buffer_rd_q == '0))
  `TK_ASSERT(BufferFill_A, buffer_fill(buffer_wr_q, buffer_rd_q, buffer_count_q))
  `TK_COVER(BufferWrap_C, pop && (buffer_rd_q == buffer_ptr_t'(BUFFER_DEPTH - 1)))
  `TK_ASSERT(TagsNoOverflow_A, tag_count_q <= TAG_CNT_W'(TAG_DEPTH))
  `TK_ASSERT(TagPointersMatchCount_A, tag_wr_ptr_q - tag_rd_ptr == TAG_PTR_W'(tag_count_q))
  `TK_ASSERT(StatusNoOverflow_A, sts_count_q <= STS_CNT_W'(STATUS_DEPTH))
  `TK_ASSERT(StatusPointersMatchCount_A, sts_wr_ptr - sts_rd_ptr_q == STS_PTR_W'(sts_count_q))
  `TK_ASSERT(OrderQueueBounded_A, frames_q <= FRAMES_W'(SLOTS))
  `TK_COVER(OrderQueueFull_C, order_valid_i && (frames_q == FRAMES_W'(SLOTS)))
  `TK_ASSERT(VerdictMatchesOrder_A,
             verdict_take |-> (verdict_i.sd.desc.base == queue_base_q[verdict_index])
                              && ((verdict_i.sd.desc.verdict == ING_OK)
                                  == (take_start.beats != '0)))
  `TK_ASSERT(StartRowsLegal_A,
             verdict_take && take_start.emit && (take_start.beats != '0)
             |-> (verdict_i.sd.desc.prof.rows != '0)
                 && (verdict_i.sd.desc.prof.rows <= ROWS_W'(MAX_ROWS)))
  `TK_ASSERT(HeldStartsFirst_A, held_valid_q && consume_free |-> start_now)
  `TK_ASSERT(HeaderBeforeData_A, header_due_q |-> consume_active_q && consume_emit_q && !pop)
  `TK_ASSERT(HeaderOnlyWithData_A, pack_start && start.header |-> start.emit)
  `TK_COVER(HeaderBackToBack_C, header_send && $past(pop_last))
  `TK_ASSERT(HeldNotOverwritten_A, held_valid_q && !consume_free |-> !verdict_take)
  `TK_COVER(VerdictHeld_C, verdict_take && !consume_free)
  `TK_ASSERT(ReleaseComplete_A,
             release_now |-> queue_read_done_q[head_index] && queue_verdict_done_q[head_index])
  `TK_COVER(ReadRingEnd_C,
            rd_valid_o && rd_ready_i && (rd_pos_o == store_pos_t'(STORE_BEATS - 1)))
  `TK_ASSERT(SlotReleaseAfterVerdict_A,
             verdict_take |=> slot_release_valid_o
                              && (slot_release_o == $past(verdict_i.sd.desc.slot)))
  `TK_ASSERT(SlotReleaseOnlyAfterVerdict_A, slot_release_valid_o |-> $past(verdict_take))
  `TK_ASSERT(TrialInUse_A, verdict_take |-> verdict_i.pass <= verdict_i.sd.desc.trial.count)

`ifdef TK_SVA_ON
  // Slots held between order and slot release, frames between order and
  // store release
  logic [SLOTS-1:0] held_q;
  int unsigned      unreleased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      unreleased_q <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (order_take && (order_i.desc.slot == SLOT_W'(s))) begin
          held_q[s] <= 1'b1;
        end else if (verdict_taken_q && (slot_release_q == SLOT_W'(s))) begin
          held_q[s] <= 1'b0;
        end
      end
      unreleased_q <= unreleased_q + 32'(order_take) - 32'(release_valid_q);
    end
  end

  `TK_ASSERT(OrderSlotFree_A, order_take |-> !held_q[order_i.desc.slot])
  `TK_ASSERT(SlotReleaseHeld_A, slot_release_valid_o |-> held_q[slot_release_o])
  `TK_ASSERT(VerdictSlotHeld_A, verdict_take |-> held_q[verdict_i.sd.desc.slot])
  `TK_ASSERT(ReleaseWithinTaken_A, release_valid_o |-> (unreleased_q != 0))
  `TK_ASSERT(UnreleasedBounded_A, unreleased_q <= SLOTS + 1)
`endif

endmodule
