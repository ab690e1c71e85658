// =============================================================================
// tk_egress_fv.sv : frame order and count at the egress
// =============================================================================
`include "tk_fv.svh"

module tk_egress_fv
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                order_valid_i,
  input logic                                order_ready_o,
  input syn_desc_t                           order_i,
  input logic                                verdict_valid_i,
  input logic                                verdict_ready_o,
  input verdict_t                            verdict_i,
  input logic                                rd_valid_o,
  input logic                                rd_ready_i,
  input logic [STORE_W-1:0]                  rd_pos_o,
  input logic                                rsp_valid_i,
  input logic                                release_valid_o,
  input logic                                slot_release_valid_o,
  input logic [SLOT_W-1:0]                   slot_release_o,
  input logic                                dec_out_tvalid_o,
  input logic                                dec_out_tready_i,
  input logic                                dec_out_tlast_o,
  input logic [DATA_W-1:0]                   dec_out_tdata_o,
  input logic [LANES+1:0]                    dec_out_tuser_o,
  input logic                                sts_tvalid_o,
  input logic                                sts_tready_i,
  input logic [$bits(status_t)-1:0]          sts_tdata_o,
  // Internal state, for the invariants that close the induction
  input logic                                intake_valid_q,
  input logic                                intake_ok_q,
  input logic [STORE_W-1:0]                  intake_base_q,
  input logic [ROWS_W-1:0]                   intake_rows_q,
  input logic [MAX_ROWS-1:0][COL_W-1:0]      intake_dims_q,
  input logic                                position_valid_q,
  input logic                                position_ok_q,
  input logic [STORE_W-1:0]                  position_base_q,
  input logic [MAX_ROWS-1:0][10:0]           position_q,
  input logic                                reduce_valid_q,
  input logic [STORE_W-1:0]                  reduce_base_q,
  input logic [BEATS_W-1:0]                  info_beats,
  input logic [STORE_W-1:0]                  queue_base_q[SLOTS],
  input logic [BEATS_W-1:0]                  queue_beats_q[SLOTS],
  input logic [SLOTS-1:0]                    queue_read_done_q,
  input logic [SLOTS-1:0]                    queue_verdict_done_q,
  input logic [$clog2(SLOTS):0]              wr_ptr_q,
  input logic [$clog2(SLOTS):0]              fetch_ptr_q,
  input logic [$clog2(SLOTS):0]              verdict_ptr_q,
  input logic [$clog2(SLOTS):0]              head_ptr_q,
  input logic [$clog2(SLOTS + 1)-1:0]        frames_q,
  input logic                                order_ready_q,
  input logic [BEAT_W-1:0]                   fetch_beat_q,
  input logic                                rd_valid_q,
  input logic [STORE_W-1:0]                  rd_pos_q,
  input logic [$clog2(SLOTS):0]              tag_mem_q[8],
  input logic [2:0]                          tag_wr_ptr_q,
  input logic [2:0]                          tag_rd_ptr,
  input logic [3:0]                          tag_count_q,
  input logic [SLOT_W-1:0]                   slot_release_q,
  // Status entries without the reserved fields, sequence number lowest
  input logic [57:0]                         sts_mem_q[STATUS_DEPTH],
  input logic [$clog2(STATUS_DEPTH)-1:0]     sts_wr_ptr,
  input logic [$clog2(STATUS_DEPTH)-1:0]     sts_rd_ptr_q,
  input logic [$clog2(STATUS_DEPTH + 1)-1:0] sts_count_q
`ifdef FORMAL
  ,
  // Consumer and packer state, for the data invariants of the proof
  input logic                                consume_active_q,
  input logic                                consume_emit_q,
  input logic                                header_due_q,
  input logic                                header_send,
  input logic [BEATS_W-1:0]                  beats_left_q,
  input logic                                held_valid_q,
  input logic                                held_emit,
  input logic [BEATS_W-1:0]                  held_beats,
  input logic                                held_header,
  input profile_t                            held_prof,
  input profile_t                            start_prof,
  input logic                                pop,
  input logic                                pack_start,
  input logic                                pack_ready,
  input logic [ROWS_W-1:0]                   pack_rows,
  input logic [MAX_ROWS-1:0][COL_W-1:0]      pack_dims_q,
  input logic [COL_W-1:0]                    pack_index0_q,
  input logic [LANES-1:0][ROW_W-1:0]         pack_lane_row_q,
  input logic                                pack_win_valid_q,
  input logic                                pack_win_last_q,
  input logic [LANES-1:0][COL_W:0]           pack_win_index_q,
  input logic [LANES-1:0][ROW_W-1:0]         pack_win_row_q,
  input logic [LANES-1:0][COL_W-1:0]         pack_win_dim_q,
  input logic                                pack_win_header_q,
  input logic [4:0]                          pack_keep_count,
  input logic                                pack_fixed_valid_q,
  input logic                                pack_fixed_last_q,
  input logic [4:0]                          pack_fixed_count_q,
  input logic                                pack_fixed_header_q,
  input logic                                pack_compact_valid_q,
  input logic                                pack_compact_last_q,
  input logic [4:0]                          pack_compact_count_q,
  input logic [4:0]                          pack_compact_room,
  input logic                                pack_compact_header_q,
  input logic [3:0]                          pack_carry_count_q,
  input logic                                pack_write_first,
  input logic                                pack_write_second,
  input logic [7:0]                          pack_out_last,
  input logic [7:0]                          pack_out_header,
  input logic [2:0]                          pack_out_wr_ptr_q,
  input logic [2:0]                          pack_out_rd_ptr_q,
  input logic [3:0]                          pack_out_count_q,
  input logic [3:0]                          pack_credits_q
`endif
);

  // Frames are numbered in order. The numbers wrap beyond every frame that
  // can wait in the egress queue and the status FIFO together.
  localparam int unsigned FRAME_W    = $clog2(SLOTS);
  localparam int unsigned NUMBER_W   = $clog2(SLOTS + STATUS_DEPTH) + 1;
  localparam int unsigned COUNT_W    = $clog2(MAX_BEATS + 1);
  localparam int unsigned POSITION_W = $clog2(MAX_ROWS * (MAX_LENGTH + 1));
  localparam int unsigned SYMBOLS_W  = $clog2(MAX_ROWS * (MAX_LENGTH + 1));
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned DATA_DEPTH = 16;
  // Egress tuser bits
  localparam int unsigned USER_MARK   = LANES;
  localparam int unsigned USER_HEADER = LANES + 1;
  // Header beat, in the layouts of PROF_CFG and PROF_DIM0/1
  localparam int unsigned CFG_ROWS_LSB    = 0;
  localparam int unsigned CFG_LENGTH_LSB  = 8;
  localparam int unsigned CFG_CAP_LSB     = 16;
  localparam int unsigned CFG_ERASURE_BIT = 24;
  localparam int unsigned CFG_POLICY_LSB  = 25;
  localparam int unsigned CFG_VALID_BIT   = 31;
  localparam int unsigned DIM_LSB         = 32;
  // Status record fields of header frames
  localparam int unsigned RECORD_HEADER_BIT   = 23;
  localparam int unsigned RECORD_FIXED_LSB    = 57;
  localparam int unsigned RECORD_FIXED_W      = 4;
  localparam int unsigned RECORD_RESERVED_BIT = 63;
  // The same fields in a status entry, which leaves the reserved fields out
  localparam int unsigned ENTRY_HEADER_BIT    = 23;
  localparam int unsigned ENTRY_FIXED_LSB     = 52;
`ifdef FORMAL
  // The proof reads two rows, and restricts the frames to them
  localparam int unsigned CHECK_ROWS = 2;
`else
  localparam int unsigned CHECK_ROWS = MAX_ROWS;
`endif
  localparam int unsigned DATA_PTR_W = $clog2(DATA_DEPTH);

  typedef logic [NUMBER_W-1:0] number_t;
  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [COUNT_W-1:0] beat_count_t;
  typedef logic [CHECK_ROWS-1:0][COL_W-1:0] dims_t;
  typedef logic [HDR_FIXED_W-1:0] fixed_t;

  // Profile fields of a frame besides its rows and dimensions
  typedef struct packed {
    logic [COL_W-1:0] length;
    logic [LEN_W-1:0] cap;
    logic             erasure_en;
    policy_e          policy;
  } fields_t;

  // The proof has at most two rows, where the product is a sum of two terms
  // and no multiplier enters the solver
  function automatic logic [POSITION_W-1:0] times_rows(input logic [POSITION_W-1:0] value,
                                                       input logic [ROWS_W-1:0] rows);
`ifdef FORMAL
    return (rows[0] ? value : '0) + (rows[1] ? (value << 1) : '0);
`else
    return value * POSITION_W'(rows);
`endif
  endfunction

  // Information symbol c of row r sits at stream position c * l + r, so the
  // store beats up to the last such position hold every one of them
  function automatic logic [POSITION_W-1:0] last_position(input logic [ROWS_W-1:0] rows,
                                                          input dims_t dims);
    logic [POSITION_W-1:0] position;
    logic [POSITION_W-1:0] last;
    last = '0;
    for (int r = 0; r < CHECK_ROWS; r++) begin
      if (ROWS_W'(r) < rows) begin
        position = times_rows(POSITION_W'(dims[r]) - 1'b1, rows) + POSITION_W'(r);
        if (position > last) begin
          last = position;
        end
      end
    end
    return last;
  endfunction

  function automatic beat_count_t stored_beats(input logic ok, input logic [ROWS_W-1:0] rows,
                                               input dims_t dims);
    return ok ? beat_count_t'(last_position(rows, dims) >> LANE_SHIFT) + 1'b1 : '0;
  endfunction

  // The egress packs the information symbols of all rows, LANES to a beat
  function automatic beat_count_t out_beats(input logic [ROWS_W-1:0] rows, input dims_t dims);
    logic [SYMBOLS_W-1:0] symbols;
    symbols = '0;
    for (int r = 0; r < CHECK_ROWS; r++) begin
      if (ROWS_W'(r) < rows) begin
        symbols = symbols + SYMBOLS_W'(dims[r]);
      end
    end
    return beat_count_t'((symbols + SYMBOLS_W'(LANES - 1)) >> LANE_SHIFT);
  endfunction

  function automatic fields_t profile_fields(input profile_t prof);
    return '{length: prof.length, cap: prof.cap, erasure_en: prof.erasure_en,
             policy: prof.policy};
  endfunction

  function automatic logic rows_past_clear(input profile_t prof);
    logic clear;
    clear = 1'b1;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) >= prof.rows) begin
        clear = clear && (prof.dim[r] == '0);
      end
    end
    return clear;
  endfunction

  // The header beat of a frame, with K at 0 for the rows at and past l
  function automatic logic [DATA_W-1:0] header_word(input logic [ROWS_W-1:0] rows,
                                                    input dims_t dims,
                                                    input fields_t fields);
    logic [DATA_W-1:0] word;
    word                                  = '0;
    word[CFG_ROWS_LSB+:ROWS_W]            = rows;
    word[CFG_LENGTH_LSB+:COL_W]           = fields.length;
    word[CFG_CAP_LSB+:LEN_W]              = fields.cap;
    word[CFG_ERASURE_BIT]                 = fields.erasure_en;
    word[CFG_POLICY_LSB+:$bits(policy_e)] = fields.policy;
    word[CFG_VALID_BIT]                   = 1'b1;
    for (int r = 0; r < CHECK_ROWS; r++) begin
      if (ROWS_W'(r) < rows) begin
        word[DIM_LSB+r*COL_W+:COL_W] = dims[r];
      end
    end
    return word;
  endfunction

  logic order_take;
  logic verdict_take;
  logic read_fire;
  logic out_fire;
  logic status_pop;

  assign order_take   = order_valid_i && order_ready_o;
  assign verdict_take = verdict_valid_i && verdict_ready_o;
  assign read_fire    = rd_valid_o && rd_ready_i;
  assign out_fire     = dec_out_tvalid_o && dec_out_tready_i;
  assign status_pop   = sts_tvalid_o && sts_tready_i;

  status_t status_record;

  assign status_record = status_t'(sts_tdata_o);

  // ---------------------------------------------------------------------------
  // Frame numbers
  // ---------------------------------------------------------------------------
  number_t ordered_q;
  number_t verdicts_q;
  number_t slots_freed_q;
  number_t released_q;
  number_t records_q;
  number_t queued;
  frame_t  oldest;
  frame_t  newest;
  frame_t  verdict_frame;
  frame_t  slot_frame;
  logic    awaiting;

  assign queued        = ordered_q - released_q;
  assign oldest        = frame_t'(released_q);
  assign newest        = frame_t'(ordered_q);
  assign verdict_frame = frame_t'(verdicts_q);
  assign slot_frame    = frame_t'(slots_freed_q);
  assign awaiting      = (ordered_q != verdicts_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_q     <= '0;
      verdicts_q    <= '0;
      slots_freed_q <= '0;
      released_q    <= '0;
      records_q     <= '0;
    end else begin
      ordered_q     <= ordered_q + NUMBER_W'(order_take);
      verdicts_q    <= verdicts_q + NUMBER_W'(verdict_take);
      slots_freed_q <= slots_freed_q + NUMBER_W'(slot_release_valid_o);
      released_q    <= released_q + NUMBER_W'(release_valid_o);
      records_q     <= records_q + NUMBER_W'(status_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Frames in the egress queue
  // ---------------------------------------------------------------------------
  // One entry per frame from its order to its store release, at its number
  // modulo SLOTS. A release and an order in the same clock share the entry.
  logic        [SLOTS-1:0][SLOT_W-1:0]  frame_slot_q;
  logic        [SLOTS-1:0][STORE_W-1:0] frame_base_q;
  ingress_e    [SLOTS-1:0]              frame_ingress_q;
  logic        [SLOTS-1:0][ROWS_W-1:0]  frame_rows_q;
  dims_t       [SLOTS-1:0]              frame_dims_q;
  beat_count_t [SLOTS-1:0]              frame_info_q;
  beat_count_t [SLOTS-1:0]              frame_requested_q;
  beat_count_t [SLOTS-1:0]              frame_received_q;
  logic        [SLOTS-1:0]              frame_verdict_q;
  logic        [SLOTS-1:0]              frame_header_q;
  fixed_t      [SLOTS-1:0]              frame_fixed_q;
  fields_t     [SLOTS-1:0]              frame_fields_q;

  logic   read_found;
  frame_t read_frame;
  logic   receive_found;
  frame_t receive_frame;

  // Reads go frame after frame, and responses follow the reads
  always_comb begin
    frame_t frame;
    read_found    = 1'b0;
    read_frame    = '0;
    receive_found = 1'b0;
    receive_frame = '0;
    for (int i = 0; i < SLOTS; i++) begin
      frame = oldest + frame_t'(i);
      if (NUMBER_W'(i) < queued) begin
        if (!read_found && (frame_requested_q[frame] < frame_info_q[frame])) begin
          read_found = 1'b1;
          read_frame = frame;
        end
        if (!receive_found && (frame_received_q[frame] < frame_requested_q[frame])) begin
          receive_found = 1'b1;
          receive_frame = frame;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_slot_q      <= '0;
      frame_base_q      <= '0;
      frame_ingress_q   <= {SLOTS{ING_OK}};
      frame_rows_q      <= '0;
      frame_dims_q      <= '0;
      frame_info_q      <= '0;
      frame_requested_q <= '0;
      frame_received_q  <= '0;
      frame_verdict_q   <= '0;
      frame_header_q    <= '0;
      frame_fixed_q     <= '0;
      frame_fields_q    <= '0;
    end else begin
      if (read_fire) begin
        frame_requested_q[read_frame] <= frame_requested_q[read_frame] + 1'b1;
      end
      if (rsp_valid_i) begin
        frame_received_q[receive_frame] <= frame_received_q[receive_frame] + 1'b1;
      end
      if (verdict_take) begin
        frame_verdict_q[verdict_frame] <= 1'b1;
      end
      if (order_take) begin
        frame_slot_q[newest]      <= order_i.desc.slot;
        frame_base_q[newest]      <= order_i.desc.base;
        frame_ingress_q[newest]   <= order_i.desc.verdict;
        frame_rows_q[newest]      <= order_i.desc.prof.rows;
        frame_dims_q[newest]      <= order_i.desc.prof.dim[CHECK_ROWS-1:0];
        frame_info_q[newest]      <= stored_beats(order_i.desc.verdict == ING_OK,
                                                  order_i.desc.prof.rows,
                                                  order_i.desc.prof.dim[CHECK_ROWS-1:0]);
        frame_requested_q[newest] <= '0;
        frame_received_q[newest]  <= '0;
        frame_verdict_q[newest]   <= 1'b0;
        frame_header_q[newest]    <= order_i.desc.header;
        frame_fixed_q[newest]     <= order_i.desc.hdr_fixed;
        frame_fields_q[newest]    <= profile_fields(order_i.desc.prof);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held decode slots
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (slot_release_valid_o) begin
        held_q[slot_release_o] <= 1'b0;
      end
      if (order_take) begin
        held_q[order_i.desc.slot] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data frames
  // ---------------------------------------------------------------------------
  // Profile of every data frame from its verdict to its last beat, in order.
  // The head counts whole frames, one bit beyond the queue. A header frame
  // sends its header beat first, so its beats are one more than its data.
  typedef logic [DATA_PTR_W:0] data_number_t;

  logic                      sends_data;
  logic         [ROWS_W-1:0] data_rows_q[DATA_DEPTH];
  dims_t                     data_dims_q[DATA_DEPTH];
  logic                      data_header_q[DATA_DEPTH];
  logic                      data_mark_q[DATA_DEPTH];
  fields_t                   data_fields_q[DATA_DEPTH];
  data_number_t              data_head_q;
  data_number_t              data_count_q;
  data_number_t              data_tail;
  beat_count_t               out_beat_q;
  beat_count_t               head_beats;
  logic                      head_header;
  logic                      head_mark;
  logic         [DATA_W-1:0] head_word;
  fields_t                   take_fields;
  logic                      data_push;
  logic                      data_pop;

  // Header flag, mark and header beat of a data frame by its number
  function automatic logic header_of(input data_number_t number);
    return data_header_q[DATA_PTR_W'(number)];
  endfunction

  function automatic logic mark_of(input data_number_t number);
    return data_mark_q[DATA_PTR_W'(number)];
  endfunction

  function automatic logic [DATA_W-1:0] word_of(input data_number_t number);
    return header_word(data_rows_q[DATA_PTR_W'(number)], data_dims_q[DATA_PTR_W'(number)],
                       data_fields_q[DATA_PTR_W'(number)]);
  endfunction

  assign sends_data  = (frame_ingress_q[verdict_frame] == ING_OK)
                       && ((verdict_i.outcome == OUT_CLEAN) || (verdict_i.outcome == OUT_CORRECTED)
                           || ((verdict_i.outcome == OUT_FAILED)
                               && (verdict_i.sd.desc.prof.policy != POLICY_DROP)));
  assign data_push   = verdict_take && sends_data;
  assign data_pop    = out_fire && dec_out_tlast_o;
  assign data_tail   = data_head_q + data_count_q;
  assign head_header = header_of(data_head_q);
  assign head_mark   = mark_of(data_head_q);
  assign head_word   = word_of(data_head_q);
  assign head_beats  = out_beats(data_rows_q[DATA_PTR_W'(data_head_q)],
                                 data_dims_q[DATA_PTR_W'(data_head_q)])
                       + beat_count_t'(head_header);

  // A build without erasures sends ERASURE_EN at 0
  always_comb begin
    take_fields            = profile_fields(verdict_i.sd.desc.prof);
    take_fields.erasure_en = ERASURE_EN && verdict_i.sd.desc.prof.erasure_en;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_rows_q   <= '{default: '0};
      data_dims_q   <= '{default: '0};
      data_header_q <= '{default: '0};
      data_mark_q   <= '{default: '0};
      data_fields_q <= '{default: fields_t'('0)};
      data_head_q   <= '0;
      data_count_q  <= '0;
      out_beat_q    <= '0;
    end else begin
      if (data_push) begin
        data_rows_q[DATA_PTR_W'(data_tail)]   <= verdict_i.sd.desc.prof.rows;
        data_dims_q[DATA_PTR_W'(data_tail)]   <= verdict_i.sd.desc.prof.dim[CHECK_ROWS-1:0];
        data_header_q[DATA_PTR_W'(data_tail)] <= verdict_i.sd.desc.header;
        data_mark_q[DATA_PTR_W'(data_tail)]   <= (verdict_i.outcome == OUT_FAILED)
                                                 && (verdict_i.sd.desc.prof.policy
                                                     == POLICY_MARKED);
        data_fields_q[DATA_PTR_W'(data_tail)] <= take_fields;
      end
      if (data_pop) begin
        data_head_q <= data_head_q + 1'b1;
        out_beat_q  <= '0;
      end else if (out_fire) begin
        out_beat_q <= out_beat_q + 1'b1;
      end
      data_count_q <= data_count_q + data_number_t'(data_push) - data_number_t'(data_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Status records of header frames
  // ---------------------------------------------------------------------------
  // Header flag and fixed count of every record, at its place in the FIFO
  typedef logic [$clog2(STATUS_DEPTH)-1:0] record_ptr_t;

  logic   [STATUS_DEPTH-1:0]   record_header_q;
  fixed_t [STATUS_DEPTH-1:0]   record_fixed_q;
  record_ptr_t                 record_head;
  logic                        record_header;
  logic   [RECORD_FIXED_W-1:0] record_fixed;

  assign record_head   = record_ptr_t'(records_q);
  assign record_header = sts_tdata_o[RECORD_HEADER_BIT];
  assign record_fixed  = sts_tdata_o[RECORD_FIXED_LSB+:RECORD_FIXED_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_header_q <= '0;
      record_fixed_q  <= '0;
    end else if (verdict_take) begin
      record_header_q[record_ptr_t'(verdicts_q)] <= frame_header_q[verdict_frame];
      record_fixed_q[record_ptr_t'(verdicts_q)]  <= frame_fixed_q[verdict_frame];
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker, evaluator and store behaviour
  // ---------------------------------------------------------------------------
  // Frames are numbered by the ingress from reset, and every frame reaches
  // the order port in arrival order
  `TK_FV_ASSUME(OrderInArrival_M, order_valid_i, order_i.desc.seq[NUMBER_W-1:0] == ordered_q)
  `TK_FV_ASSUME(OrderSlotFree_M, order_valid_i,
                ((SLOT_W + 1)'(order_i.desc.slot) < (SLOT_W + 1)'(SLOTS))
                && !held_q[order_i.desc.slot])

  // A frame that passed the ingress has a committed profile
  logic profile_legal;

  always_comb begin
    profile_legal = (order_i.desc.prof.rows != '0)
                    && (order_i.desc.prof.rows <= ROWS_W'(MAX_ROWS))
                    && (order_i.desc.prof.length >= COL_W'(MIN_LENGTH))
                    && (order_i.desc.prof.policy != POLICY_BAD);
    for (int r = 0; r < CHECK_ROWS; r++) begin
      if (ROWS_W'(r) < order_i.desc.prof.rows) begin
        profile_legal = profile_legal && (order_i.desc.prof.dim[r] != '0)
                        && (order_i.desc.prof.dim[r] < order_i.desc.prof.length)
                        && (order_i.desc.prof.length - order_i.desc.prof.dim[r]
                            <= COL_W'(MAX_PARITY));
      end
    end
  end

  `TK_FV_ASSUME(OrderProfileLegal_M, order_valid_i && (order_i.desc.verdict == ING_OK),
                profile_legal)

  // The evaluator gives one verdict per frame in arrival order, with the
  // frame's own descriptor, and the outcome follows the ingress verdict
  logic verdict_matches;
  logic outcome_legal;

  always_comb begin
    verdict_matches = (verdict_i.sd.desc.seq[NUMBER_W-1:0] == verdicts_q)
                      && (verdict_i.sd.desc.slot == frame_slot_q[verdict_frame])
                      && (verdict_i.sd.desc.base == frame_base_q[verdict_frame])
                      && (verdict_i.sd.desc.verdict == frame_ingress_q[verdict_frame])
                      && (verdict_i.sd.desc.prof.rows == frame_rows_q[verdict_frame])
                      && (profile_fields(verdict_i.sd.desc.prof) == frame_fields_q[verdict_frame])
                      && (verdict_i.sd.desc.header == frame_header_q[verdict_frame])
                      && (verdict_i.sd.desc.hdr_fixed == frame_fixed_q[verdict_frame]);
    for (int r = 0; r < CHECK_ROWS; r++) begin
      if (ROWS_W'(r) < frame_rows_q[verdict_frame]) begin
        verdict_matches = verdict_matches
                          && (verdict_i.sd.desc.prof.dim[r] == frame_dims_q[verdict_frame][r]);
      end
    end
    unique case (frame_ingress_q[verdict_frame])
      ING_OK: begin
        outcome_legal = ((verdict_i.outcome == OUT_CLEAN) || (verdict_i.outcome == OUT_CORRECTED)
                         || (verdict_i.outcome == OUT_FAILED))
                        && (verdict_i.sd.desc.prof.policy != POLICY_BAD);
      end
      ING_SHORT:   outcome_legal = (verdict_i.outcome == OUT_SHORT);
      ING_LONG:    outcome_legal = (verdict_i.outcome == OUT_LONG);
      ING_HEADER:  outcome_legal = (verdict_i.outcome == OUT_HEADER);
      default:     outcome_legal = (verdict_i.outcome == OUT_PROFILE);
    endcase
  end

  `TK_FV_ASSUME(VerdictInOrder_M, verdict_valid_i && awaiting, verdict_matches)
  `TK_FV_ASSUME(VerdictOutcome_M, verdict_valid_i && awaiting, outcome_legal)

  // The header decoder gives K = 0 to the rows at and past l
  `TK_FV_ASSUME(HeaderRowsClear_M, verdict_valid_i && awaiting && verdict_i.sd.desc.header
                                   && (verdict_i.sd.desc.verdict == ING_OK),
                rows_past_clear(verdict_i.sd.desc.prof))

  // The store answers every read it accepted once, in order
  `TK_FV_ASSUME(ResponseRequested_M, rsp_valid_i, receive_found)

  // Scope of the proof: one or two rows, N - K <= 4, frames of at most
  // MAX_BEATS beats. Rows past the second carry no dimension.
  logic profile_in_scope;

  always_comb begin
    profile_in_scope = (order_i.desc.prof.rows <= ROWS_W'(CHECK_ROWS))
                       && (frame_beats(order_i.desc.prof.rows, order_i.desc.prof.length)
                           <= BEATS_W'(MAX_BEATS));
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (r >= CHECK_ROWS) begin
        profile_in_scope = profile_in_scope && (order_i.desc.prof.dim[r] == '0)
                           && (verdict_i.sd.desc.prof.dim[r] == '0);
      end else if (ROWS_W'(r) < order_i.desc.prof.rows) begin
        profile_in_scope = profile_in_scope
                           && (order_i.desc.prof.length - order_i.desc.prof.dim[r] <= COL_W'(4));
      end
    end
  end

  `TK_FV_RESTRICT(ProfileInScope_R, 1'b1, profile_in_scope)

  // The order proof cuts the packer away and leaves out the data properties
  // (TK_FV_ORDER). The data proof and the simulator check all of them.
  // ---------------------------------------------------------------------------
  // Frame queue and store
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(OrderWithRoom_A, order_take,
                queued < NUMBER_W'(SLOTS) + NUMBER_W'(release_valid_o))
  `TK_FV_ASSERT(ReadInOrder_A, read_fire,
                read_found && (rd_pos_o == frame_base_q[read_frame]
                                           + STORE_W'(frame_requested_q[read_frame])))
  `TK_FV_ASSERT(ReleaseInOrder_A, release_valid_o,
                (queued != '0) && (frame_received_q[oldest] == frame_info_q[oldest])
                && frame_verdict_q[oldest])

  // ---------------------------------------------------------------------------
  // Verdicts, slots and status records
  // ---------------------------------------------------------------------------
  `TK_FV_ASSERT(VerdictForFrame_A, verdict_take, awaiting)
  `TK_FV_ASSERT(SlotReleaseHeld_A, slot_release_valid_o, held_q[slot_release_o])
  `TK_FV_ASSERT(SlotReleaseInOrder_A, slot_release_valid_o,
                (slots_freed_q != verdicts_q) && (slot_release_o == frame_slot_q[slot_frame]))
  `TK_FV_ASSERT(StatusPending_A, 1'b1, sts_tvalid_o == (records_q != verdicts_q))
  `TK_FV_ASSERT(StatusInOrder_A, sts_tvalid_o, status_record.seq[NUMBER_W-1:0] == records_q)
  `TK_FV_ASSERT(RecordHeader_A, sts_tvalid_o,
                (record_header == record_header_q[record_head])
                && (record_fixed == RECORD_FIXED_W'(record_fixed_q[record_head]))
                && !sts_tdata_o[RECORD_RESERVED_BIT])

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The egress queue, the intake stages, the read tags, the slot register and
  // the status FIFO agree with the shadow. They close the k-induction of the
  // order proof. The cover run leaves them out (TK_FV_COVER_RUN).
`ifndef TK_FV_COVER_RUN
  localparam int unsigned QUEUE_PTR_W = FRAME_W + 1;
  localparam int unsigned TAG_ENTRIES = 8;

  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;

  logic [1:0]  in_intake;
  number_t     head_number;
  number_t     write_number;
  number_t     fetch_number;
  number_t     intake_frame;
  number_t     position_frame;
  number_t     reduce_frame;
  queue_ptr_t  queue_span;
  logic [10:0] position_last;

  assign in_intake      = 2'(intake_valid_q) + 2'(position_valid_q) + 2'(reduce_valid_q);
  assign head_number    = released_q + NUMBER_W'(release_valid_o);
  assign write_number   = ordered_q - NUMBER_W'(in_intake);
  assign queue_span     = wr_ptr_q - head_ptr_q;
  assign fetch_number   = head_number + NUMBER_W'(queue_ptr_t'(fetch_ptr_q - head_ptr_q));
  assign intake_frame   = ordered_q - 1'b1;
  assign position_frame = intake_frame - NUMBER_W'(intake_valid_q);
  assign reduce_frame   = position_frame - NUMBER_W'(position_valid_q);

  always_comb begin
    position_last = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (position_q[r] > position_last) begin
        position_last = position_q[r];
      end
    end
  end

  // Pointers and counts
  `TK_FV_ASSERT(QueuedBounded_I, 1'b1, queued <= NUMBER_W'(SLOTS))
  `TK_FV_ASSERT(FramesQueued_I, 1'b1, NUMBER_W'(frames_q) == queued - NUMBER_W'(release_valid_o))
  `TK_FV_ASSERT(OrderReadyRoom_I, order_ready_q, NUMBER_W'(frames_q) < NUMBER_W'(SLOTS))
  `TK_FV_ASSERT(QueueSpan_I, 1'b1,
                queued == NUMBER_W'(queue_span) + NUMBER_W'(in_intake) + NUMBER_W'(release_valid_o))
  `TK_FV_ASSERT(WriteAtNumber_I, 1'b1, wr_ptr_q == queue_ptr_t'(write_number))
  `TK_FV_ASSERT(HeadAtNumber_I, 1'b1, head_ptr_q == queue_ptr_t'(head_number))
  `TK_FV_ASSERT(FetchInQueue_I, 1'b1, queue_ptr_t'(fetch_ptr_q - head_ptr_q) <= queue_span)
  `TK_FV_ASSERT(VerdictInQueue_I, 1'b1, verdicts_q - head_number <= NUMBER_W'(queue_span))
  `TK_FV_ASSERT(VerdictAtNumber_I, 1'b1, verdict_ptr_q == queue_ptr_t'(verdicts_q))
  `TK_FV_ASSERT(SlotAfterVerdict_I, 1'b1,
                verdicts_q == slots_freed_q + NUMBER_W'(slot_release_valid_o))
  `TK_FV_ASSERT(SlotBeforeRelease_I, 1'b1,
                (slots_freed_q - released_q <= queued)
                && (!release_valid_o || (slots_freed_q != released_q)))
  `TK_FV_ASSERT(SlotRegister_I, slot_release_valid_o,
                (slots_freed_q - released_q < queued) && (slot_release_q == frame_slot_q[slot_frame]))
  `TK_FV_ASSERT(RecordsCounted_I, 1'b1,
                (NUMBER_W'(sts_count_q) == verdicts_q - records_q)
                && (sts_count_q <= ($clog2(STATUS_DEPTH + 1))'(STATUS_DEPTH)))
  `TK_FV_ASSERT(RecordPointers_I, 1'b1,
                (sts_rd_ptr_q == ($clog2(STATUS_DEPTH))'(records_q))
                && (sts_wr_ptr == ($clog2(STATUS_DEPTH))'(verdicts_q)))

  for (genvar entry = 0; entry < STATUS_DEPTH; entry++) begin : g_record
    logic [$clog2(STATUS_DEPTH)-1:0] offset;

    assign offset = ($clog2(STATUS_DEPTH))'(entry) - sts_rd_ptr_q;

    `TK_FV_ASSERT(RecordNumber_I, ($clog2(STATUS_DEPTH + 1))'(offset) < sts_count_q,
                  (sts_mem_q[entry][NUMBER_W-1:0] == records_q + NUMBER_W'(offset))
                  && (sts_mem_q[entry][ENTRY_HEADER_BIT] == record_header_q[entry])
                  && (sts_mem_q[entry][ENTRY_FIXED_LSB+:HDR_FIXED_W] == record_fixed_q[entry]))
  end

  // Intake stages
  `TK_FV_ASSERT(IntakeStage_I, intake_valid_q,
                (intake_base_q == frame_base_q[frame_t'(intake_frame)])
                && (intake_ok_q == (frame_ingress_q[frame_t'(intake_frame)] == ING_OK))
                && (!intake_ok_q || ((intake_rows_q != '0)
                                     && (intake_rows_q <= ROWS_W'(CHECK_ROWS))
                                     && ((POSITION_W + 1)'(last_position(intake_rows_q,
                                                                        intake_dims_q[CHECK_ROWS-1:0]))
                                         < (POSITION_W + 1)'(MAX_BEATS * LANES))
                                     && (stored_beats(1'b1, intake_rows_q,
                                                      intake_dims_q[CHECK_ROWS-1:0])
                                         == frame_info_q[frame_t'(intake_frame)]))))
  `TK_FV_ASSERT(PositionStage_I, position_valid_q,
                (position_base_q == frame_base_q[frame_t'(position_frame)])
                && (position_ok_q == (frame_ingress_q[frame_t'(position_frame)] == ING_OK))
                && ((position_ok_q ? beat_count_t'(position_last >> LANE_SHIFT) + 1'b1 : '0)
                    == frame_info_q[frame_t'(position_frame)]))
  `TK_FV_ASSERT(ReduceStage_I, reduce_valid_q,
                (reduce_base_q == frame_base_q[frame_t'(reduce_frame)])
                && (info_beats == BEATS_W'(frame_info_q[frame_t'(reduce_frame)])))
  `TK_FV_ASSERT(PositionBounded_I, position_valid_q && position_ok_q,
                12'(position_last) < 12'(MAX_BEATS * LANES))
  `TK_FV_ASSERT(FetchIdle_I, fetch_ptr_q == wr_ptr_q, fetch_beat_q == '0)

  // Frames in the queue, in the intake stages and at their release
  beat_count_t [SLOTS-1:0] issued;
  logic        [SLOTS-1:0] live;
  number_t     [SLOTS-1:0] entry_number;

  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_entry
    frame_t  distance;
    number_t age;
    number_t position;

    // The distance wraps in the queue before it is widened
    assign distance            = frame_t'(entry) - oldest;
    assign entry_number[entry] = released_q + NUMBER_W'(distance);
    assign age                 = entry_number[entry] - head_number;
    assign position            = entry_number[entry] - released_q;
    assign live[entry]         = (position < queued) && (age < NUMBER_W'(queue_span))
                                 && !(release_valid_o && (position == '0));
    assign issued[entry]       = frame_requested_q[entry]
                                 + beat_count_t'(rd_valid_q && read_found
                                                 && (read_frame == frame_t'(entry)));

    `TK_FV_ASSERT(QueueEntry_I, live[entry],
                  (queue_base_q[entry] == frame_base_q[entry])
                  && (queue_beats_q[entry] == BEATS_W'(frame_info_q[entry]))
                  && (queue_verdict_done_q[entry] == frame_verdict_q[entry])
                  && (frame_verdict_q[entry] == (age < verdicts_q - head_number))
                  && (queue_read_done_q[entry]
                      == ((age < fetch_number - head_number)
                          && (frame_received_q[entry] == frame_info_q[entry]))))
    `TK_FV_ASSERT(FetchedFrame_I, live[entry] && (age < fetch_number - head_number),
                  issued[entry] == frame_info_q[entry])
    `TK_FV_ASSERT(FetchFrame_I, live[entry] && (entry_number[entry] == fetch_number),
                  (issued[entry] == beat_count_t'(fetch_beat_q))
                  && (fetch_beat_q < BEAT_W'(frame_info_q[entry]) || (fetch_beat_q == '0)))
    `TK_FV_ASSERT(UnfetchedFrame_I, live[entry] && (age > fetch_number - head_number),
                  issued[entry] == '0)
    `TK_FV_ASSERT(ReceivedBounded_I, position < queued,
                  (frame_received_q[entry] <= frame_requested_q[entry])
                  && (frame_requested_q[entry] <= frame_info_q[entry])
                  && (frame_info_q[entry] <= beat_count_t'(MAX_BEATS)))
    `TK_FV_ASSERT(IntakeFrame_I, (position < queued) && (age >= NUMBER_W'(queue_span))
                                 && !(release_valid_o && (position == '0)),
                  (frame_requested_q[entry] == '0) && !frame_verdict_q[entry])
    `TK_FV_ASSERT(FrameProfile_I, (position < queued) && (frame_ingress_q[entry] == ING_OK),
                  (frame_rows_q[entry] != '0) && (frame_rows_q[entry] <= ROWS_W'(CHECK_ROWS))
                  && (frame_dims_q[entry][0] != '0)
                  && ((frame_rows_q[entry] == ROWS_W'(1)) || (frame_dims_q[entry][1] != '0))
                  && ((POSITION_W + 1)'(last_position(frame_rows_q[entry], frame_dims_q[entry]))
                      < (POSITION_W + 1)'(MAX_BEATS * LANES))
                  && (frame_info_q[entry]
                      == stored_beats(1'b1, frame_rows_q[entry], frame_dims_q[entry])))
    `TK_FV_ASSERT(FrameNoData_I, (position < queued) && (frame_ingress_q[entry] != ING_OK),
                  frame_info_q[entry] == '0)

    // The request waiting at the store is the newest one
    `TK_FV_ASSERT(PendingNewest_I, live[entry] && rd_valid_q
                                   && (position > entry_number[read_frame] - released_q),
                  frame_requested_q[entry] == '0)
    `TK_FV_ASSERT(ReleasedFrame_I, release_valid_o && (position == '0),
                  (frame_received_q[entry] == frame_info_q[entry]) && frame_verdict_q[entry])
  end

  `TK_FV_ASSERT(ReadPending_I, rd_valid_q,
                read_found && live[read_frame]
                && (rd_pos_q == frame_base_q[read_frame] + STORE_W'(frame_requested_q[read_frame])))

  // Read tags, one per request not yet answered, oldest at the read pointer
  logic [3:0] outstanding;
  logic [TAG_ENTRIES-1:0][QUEUE_PTR_W-1:0] expected_tag;

  always_comb begin
    logic [3:0]  count;
    frame_t      frame;
    beat_count_t beat;
    count        = '0;
    frame        = '0;
    beat         = '0;
    expected_tag = '0;
    for (int i = 0; i < SLOTS; i++) begin
      frame = oldest + frame_t'(i);
      if (live[frame]) begin
        for (int b = 0; b < MAX_BEATS; b++) begin
          beat = beat_count_t'(b);
          if ((beat >= frame_received_q[frame]) && (beat < issued[frame])) begin
            expected_tag[3'(count)] = {(beat + 1'b1 == frame_info_q[frame]), frame};
            count = count + 1'b1;
          end
        end
      end
    end
    outstanding = count;
  end

  `TK_FV_ASSERT(TagsOutstanding_I, 1'b1,
                (tag_count_q == outstanding) && (tag_wr_ptr_q - tag_rd_ptr == 3'(tag_count_q)))

  for (genvar entry = 0; entry < TAG_ENTRIES; entry++) begin : g_tag
    logic [2:0] offset;

    assign offset = 3'(entry) - tag_rd_ptr;

    `TK_FV_ASSERT(TagEntry_I, 4'(offset) < tag_count_q,
                  tag_mem_q[entry] == expected_tag[offset])
  end

  // Held slots are exactly those of the frames before their slot release
  logic [SLOTS-1:0] window_slots;
  number_t          window;

  assign window = ordered_q - slots_freed_q;

  always_comb begin
    window_slots = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (NUMBER_W'(i) < window) begin
        window_slots[frame_slot_q[frame_t'(slots_freed_q) + frame_t'(i)]] = 1'b1;
      end
    end
  end

  `TK_FV_ASSERT(HeldInWindow_I, 1'b1,
                (held_q == window_slots) && (NUMBER_W'($countones(held_q)) == window))
`endif

`ifndef TK_FV_ORDER
  // ---------------------------------------------------------------------------
  // Data frames
  // ---------------------------------------------------------------------------
  // The beat count includes the header beat, so a header frame sends its data
  // in the beats after its first
  `TK_FV_ASSERT(DataFrameAhead_A, dec_out_tvalid_o, data_count_q != '0)
  `TK_FV_ASSERT(DataBeatCount_A, dec_out_tvalid_o,
                (out_beat_q < head_beats) && (dec_out_tlast_o == (out_beat_q + 1'b1 == head_beats)))
  `TK_FV_ASSERT(DataQueueBounded_A, data_push, data_count_q < data_number_t'(DATA_DEPTH))

  // Header beats
  `TK_FV_ASSERT(HeaderBeatFirst_A, dec_out_tvalid_o,
                dec_out_tuser_o[USER_HEADER] == (head_header && (out_beat_q == '0)))
  // The proofs take the header content in two parts, joined at the packer's
  // input (HeaderWordSent_A here and HeaderWord_A of the packer), and MARK
  // only as kept over a frame (MarkKept_A of the packer), so only the
  // simulator checks them whole
`ifndef FORMAL
  `TK_FV_ASSERT(FrameMark_A, dec_out_tvalid_o, dec_out_tuser_o[USER_MARK] == head_mark)
  `TK_FV_ASSERT(HeaderBeatContent_A, dec_out_tvalid_o && dec_out_tuser_o[USER_HEADER],
                (dec_out_tdata_o == head_word) && (dec_out_tuser_o[LANES-1:0] == '0))
`endif

`ifdef FORMAL
`ifndef TK_FV_COVER_RUN
  // ---------------------------------------------------------------------------
  // Data invariants
  // ---------------------------------------------------------------------------
  // Every beat in the packer is tracked by its data frame and its place in
  // the frame. The header beat of a header frame takes place 0, ahead of the
  // store beats. The invariants hold for one or two rows only, where lane k
  // of a beat belongs to row k mod l, so the simulator leaves them out.
  typedef struct packed {
    data_number_t number;
    beat_count_t  beat;
  } place_t;

  function automatic logic [4:0] row_lanes(input logic [ROWS_W-1:0] rows);
    return (rows == ROWS_W'(1)) ? 5'(LANES) : 5'(LANES / 2);
  endfunction

  // Columns of a row in a number of beats
  function automatic logic [SYMBOLS_W-1:0] beat_columns(input logic [ROWS_W-1:0] rows,
                                                        input beat_count_t beats);
    return (rows == ROWS_W'(1)) ? (SYMBOLS_W'(beats) << LANE_SHIFT)
                                : (SYMBOLS_W'(beats) << (LANE_SHIFT - 1));
  endfunction

  function automatic logic [ROW_W-1:0] lane_row(input logic [ROWS_W-1:0] rows, input int k);
    return (rows == ROWS_W'(2)) ? ROW_W'(k % 2) : '0;
  endfunction

  function automatic logic [4:0] lane_column(input logic [ROWS_W-1:0] rows, input int k);
    return (rows == ROWS_W'(2)) ? 5'(k / 2) : 5'(k);
  endfunction

  // Information symbols held by the store beats before a given one
  function automatic logic [SYMBOLS_W-1:0] kept_before(input logic [ROWS_W-1:0] rows,
                                                       input dims_t dims,
                                                       input beat_count_t beats);
    logic [SYMBOLS_W-1:0] columns;
    logic [SYMBOLS_W-1:0] symbols;
    columns = beat_columns(rows, beats);
    symbols = '0;
    for (int r = 0; r < CHECK_ROWS; r++) begin
      if (ROWS_W'(r) < rows) begin
        symbols = symbols + ((SYMBOLS_W'(dims[r]) < columns) ? SYMBOLS_W'(dims[r]) : columns);
      end
    end
    return symbols;
  endfunction

  function automatic logic [SYMBOLS_W-1:0] kept_in(input logic [ROWS_W-1:0] rows,
                                                   input dims_t dims,
                                                   input beat_count_t beat);
    return kept_before(rows, dims, beat + 1'b1) - kept_before(rows, dims, beat);
  endfunction

  logic         place_valid;
  logic         beat_valid;
  logic         beat_last;
  data_number_t started_q;
  beat_count_t  input_place_q;
  logic         input_done_q;
  place_t       win_place_q;
  place_t       fixed_place_q;
  place_t       compact_place_q;
  data_number_t merged_q;
  beat_count_t  merge_beats_q;
  beat_count_t  merge_written_q;

  assign beat_valid  = pop && consume_emit_q;
  assign place_valid = beat_valid || header_send;
  assign beat_last   = (beats_left_q == BEATS_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= '0;
      input_place_q   <= '0;
      input_done_q    <= 1'b1;
      win_place_q     <= '0;
      fixed_place_q   <= '0;
      compact_place_q <= '0;
      merged_q        <= '0;
      merge_beats_q   <= '0;
      merge_written_q <= '0;
    end else begin
      if (place_valid) begin
        win_place_q <= '{number: started_q - 1'b1, beat: input_place_q};
      end
      if (pack_win_valid_q) begin
        fixed_place_q <= win_place_q;
      end
      if (pack_fixed_valid_q) begin
        compact_place_q <= fixed_place_q;
      end

      if (pack_start) begin
        started_q     <= started_q + 1'b1;
        input_place_q <= '0;
        input_done_q  <= 1'b0;
      end else if (place_valid) begin
        input_place_q <= input_place_q + 1'b1;
        input_done_q  <= beat_valid && beat_last;
      end

      if (pack_compact_valid_q && pack_compact_last_q) begin
        merged_q        <= merged_q + 1'b1;
        merge_beats_q   <= '0;
        merge_written_q <= '0;
      end else if (pack_compact_valid_q) begin
        merge_beats_q   <= merge_beats_q + 1'b1;
        merge_written_q <= merge_written_q + beat_count_t'(pack_write_first)
                           + beat_count_t'(pack_write_second);
      end
    end
  end

  // Profile, stored beats and places of a data frame by its number
  function automatic logic [ROWS_W-1:0] rows_of(input data_number_t number);
    return data_rows_q[DATA_PTR_W'(number)];
  endfunction

  function automatic dims_t dims_of(input data_number_t number);
    return data_dims_q[DATA_PTR_W'(number)];
  endfunction

  function automatic fields_t fields_of(input data_number_t number);
    return data_fields_q[DATA_PTR_W'(number)];
  endfunction

  // Beat counts of every entry, worked out once and looked up by number
  beat_count_t entry_info[DATA_DEPTH];
  beat_count_t entry_places[DATA_DEPTH];
  beat_count_t entry_out[DATA_DEPTH];

  always_comb begin
    for (int e = 0; e < DATA_DEPTH; e++) begin
      entry_info[e]   = stored_beats(1'b1, data_rows_q[e], data_dims_q[e]);
      entry_places[e] = entry_info[e] + beat_count_t'(data_header_q[e]);
      entry_out[e]    = out_beats(data_rows_q[e], data_dims_q[e])
                        + beat_count_t'(data_header_q[e]);
    end
  end

  function automatic beat_count_t info_of(input data_number_t number);
    return entry_info[DATA_PTR_W'(number)];
  endfunction

  function automatic beat_count_t places_of(input data_number_t number);
    return entry_places[DATA_PTR_W'(number)];
  endfunction

  function automatic logic is_header(input place_t place);
    return header_of(place.number) && (place.beat == '0);
  endfunction

  // Store beat of a place after the header
  function automatic beat_count_t store_beat(input place_t place);
    return place.beat - beat_count_t'(header_of(place.number));
  endfunction

  function automatic place_t next_place(input place_t place);
    if (place.beat + 1'b1 == places_of(place.number)) begin
      return '{number: place.number + 1'b1, beat: '0};
    end
    return '{number: place.number, beat: place.beat + 1'b1};
  endfunction

  function automatic logic in_data(input data_number_t number);
    return (number - data_head_q) < data_count_q;
  endfunction

  function automatic logic dims_match(input logic [ROWS_W-1:0] rows,
                                      input logic [MAX_ROWS-1:0][COL_W-1:0] dims,
                                      input data_number_t number);
    logic match;
    match = (rows == rows_of(number));
    for (int r = 0; r < CHECK_ROWS; r++) begin
      if (ROWS_W'(r) < rows) begin
        match = match && (dims[r] == dims_of(number)[r]);
      end
    end
    return match;
  endfunction

  // The profile of a header frame as it enters the packer, K at 0 past l
  function automatic logic profile_match(input profile_t prof, input data_number_t number);
    return dims_match(prof.rows, prof.dim, number) && (profile_fields(prof) == fields_of(number))
           && rows_past_clear(prof);
  endfunction

  function automatic logic stage_matches(input place_t place, input logic last,
                                         input logic [4:0] count);
    return in_data(place.number) && (place.beat < places_of(place.number))
           && (last == (place.beat + 1'b1 == places_of(place.number)))
           && (is_header(place) ? (count == 5'(LANES))
                                : (SYMBOLS_W'(count) == kept_in(rows_of(place.number),
                                                                dims_of(place.number),
                                                                store_beat(place))));
  endfunction

  data_number_t input_frame;
  data_number_t started_span;
  beat_count_t  input_stored;
  place_t       input_next;
  place_t       after_win;
  place_t       after_fixed;
  place_t       after_compact;
  logic         held_data;

  assign input_frame   = started_q - 1'b1;
  assign started_span  = started_q - data_head_q;
  assign input_stored  = input_place_q - beat_count_t'(header_of(input_frame)
                                                       && (input_place_q != '0));
  assign input_next    = input_done_q ? '{number: started_q, beat: '0}
                                      : '{number: input_frame, beat: input_place_q};
  assign after_win     = pack_win_valid_q ? win_place_q : input_next;
  assign after_fixed   = pack_fixed_valid_q ? fixed_place_q : after_win;
  assign after_compact = pack_compact_valid_q ? compact_place_q : after_fixed;
  assign held_data     = held_valid_q && held_emit;

  // Frames of the data queue
  for (genvar entry = 0; entry < DATA_DEPTH; entry++) begin : g_data
    logic [DATA_PTR_W-1:0] distance;

    assign distance = DATA_PTR_W'(entry) - DATA_PTR_W'(data_head_q);

    `TK_FV_ASSERT(DataProfile_I, data_number_t'(distance) < data_count_q,
                  (data_rows_q[entry] != '0) && (data_rows_q[entry] <= ROWS_W'(CHECK_ROWS))
                  && (data_dims_q[entry][0] != '0)
                  && ((data_rows_q[entry] == ROWS_W'(1)) || (data_dims_q[entry][1] != '0))
                  && ((POSITION_W + 1)'(last_position(data_rows_q[entry], data_dims_q[entry]))
                      < (POSITION_W + 1)'(MAX_BEATS * LANES)))
  end

  // Consumer and packer input
  `TK_FV_ASSERT(DataCountBounded_I, 1'b1, data_count_q <= data_number_t'(DATA_DEPTH))
  `TK_FV_ASSERT(DataWindow_I, 1'b1,
                (merged_q - data_head_q <= started_span) && (started_span <= data_count_q))
  `TK_FV_ASSERT(DataPending_I, 1'b1,
                data_count_q - started_span == data_number_t'(held_data))
  `TK_FV_ASSERT(HeldFrame_I, held_data,
                (held_beats != '0) && dims_match(held_prof.rows, held_prof.dim, started_q)
                && (held_beats == BEATS_W'(info_of(started_q)))
                && (held_header == header_of(started_q)))
  `TK_FV_ASSERT(HeldHeader_I, held_data && held_header, profile_match(held_prof, started_q))
  `TK_FV_ASSERT(InputDone_I, 1'b1, input_done_q == !(consume_active_q && consume_emit_q))
  `TK_FV_ASSERT(InputFrame_I, !input_done_q,
                (started_span != '0) && (input_place_q < places_of(input_frame))
                && (beats_left_q == BEATS_W'(info_of(input_frame) - input_stored)))
  `TK_FV_ASSERT(HeaderDue_I, 1'b1,
                header_due_q == (!input_done_q && header_of(input_frame) && (input_place_q == '0)))

  logic pack_lanes_match;

  always_comb begin
    pack_lanes_match = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      pack_lanes_match = pack_lanes_match
                         && (pack_lane_row_q[k] == lane_row(rows_of(input_frame), k));
    end
  end

  `TK_FV_ASSERT(PackFrame_I, started_span != '0,
                dims_match(pack_rows, pack_dims_q, input_frame) && pack_lanes_match
                && (pack_index0_q == COL_W'(beat_columns(pack_rows, input_stored)))
                && (!input_done_q || (input_place_q == places_of(input_frame))))

  // ---------------------------------------------------------------------------
  // Packer input
  // ---------------------------------------------------------------------------
  // What the packer's proof assumes of the egress, under the same names
  // ending in _M, and the header word of the profile given at the packer's
  // last start when the egress sends the header beat
  logic [DATA_W-1:0] pack_word_q;
  logic              pack_after_last_q;
  logic              pack_closed_q;
  logic              pack_clear_q;
  logic              pack_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_word_q       <= '0;
      pack_after_last_q <= 1'b1;
      pack_closed_q     <= 1'b1;
      pack_clear_q      <= 1'b0;
      pack_fresh_q      <= 1'b0;
    end else begin
      if (pack_start) begin
        pack_fresh_q <= 1'b1;
      end else if (beat_valid) begin
        pack_fresh_q <= 1'b0;
      end
      if (pack_start) begin
        pack_word_q  <= header_word(start_prof.rows, start_prof.dim[CHECK_ROWS-1:0],
                                    profile_fields(start_prof));
        pack_clear_q <= rows_past_clear(start_prof);
      end
      if (beat_valid) begin
        pack_after_last_q <= beat_last;
      end
      if (place_valid) begin
        pack_closed_q <= beat_valid && beat_last;
      end
    end
  end

  `TK_FV_ASSERT(PackAfterLast_I, 1'b1,
                pack_after_last_q == (input_done_q || (input_stored == '0)))
  `TK_FV_ASSERT(PackClosed_I, 1'b1, pack_closed_q == (input_done_q || (input_place_q == '0)))
  `TK_FV_ASSERT(PackClear_I, header_due_q, pack_clear_q)
  `TK_FV_ASSERT(PackFresh_I, header_due_q, pack_fresh_q)
  `TK_FV_ASSERT(PackWord_I, (started_span != '0) && header_of(input_frame),
                pack_word_q == word_of(input_frame))

  `TK_FV_ASSERT(StartClosed_A, pack_start, beat_valid ? beat_last : pack_closed_q)
  `TK_FV_ASSERT(HeaderAlone_A, header_send, !pack_start && !beat_valid)
  `TK_FV_ASSERT(HeaderAfterLast_A, header_send, pack_after_last_q)
  `TK_FV_ASSERT(HeaderProfileClear_A, header_send, pack_clear_q)
  `TK_FV_ASSERT(HeaderBeforeBeats_A, header_send, pack_fresh_q)
  `TK_FV_ASSERT(InputWithRoom_A, header_send || beat_valid, pack_ready)
  `TK_FV_ASSERT(HeaderWordSent_A, header_send, pack_word_q == word_of(input_frame))

  // Packer stages, each one beat after the one before
  logic win_lanes_match;

  always_comb begin
    logic [ROWS_W-1:0] rows;
    logic [COL_W:0]    columns;
    rows    = rows_of(win_place_q.number);
    columns = '0;
    if (is_header(win_place_q)) begin
      win_lanes_match = (pack_win_dim_q == '1) && (pack_win_row_q == '0)
                        && (pack_win_index_q == '0);
    end else begin
      win_lanes_match = 1'b1;
      columns         = (COL_W + 1)'(beat_columns(rows, store_beat(win_place_q)));
      for (int k = 0; k < LANES; k++) begin
        win_lanes_match = win_lanes_match
                          && (pack_win_dim_q[k] == dims_of(win_place_q.number)[lane_row(rows, k)])
                          && (pack_win_row_q[k] == lane_row(rows, k))
                          && (pack_win_index_q[k] == columns + (COL_W + 1)'(lane_column(rows, k)));
      end
    end
  end

  `TK_FV_ASSERT(WinStage_I, pack_win_valid_q,
                stage_matches(win_place_q, pack_win_last_q, pack_keep_count) && win_lanes_match
                && (next_place(win_place_q) == input_next)
                && (pack_win_header_q == is_header(win_place_q)))
  `TK_FV_ASSERT(FixedStage_I, pack_fixed_valid_q,
                stage_matches(fixed_place_q, pack_fixed_last_q, pack_fixed_count_q)
                && (next_place(fixed_place_q) == after_win)
                && (pack_fixed_header_q == is_header(fixed_place_q)))
  `TK_FV_ASSERT(CompactStage_I, pack_compact_valid_q,
                stage_matches(compact_place_q, pack_compact_last_q, pack_compact_count_q)
                && (next_place(compact_place_q) == after_fixed)
                && (pack_compact_header_q == is_header(compact_place_q)))
  `TK_FV_ASSERT(CompactRoom_I, 1'b1, pack_compact_room == 5'(LANES) - pack_compact_count_q)

  // Carry merge and output FIFO. The header beat is written alone, so the
  // carry holds the store beats merged after it.
  logic merge_header;

  assign merge_header = header_of(merged_q) && (merge_beats_q != '0);

  `TK_FV_ASSERT(MergePlace_I, 1'b1,
                (after_compact.number == merged_q) && (after_compact.beat == merge_beats_q))
  `TK_FV_ASSERT(MergeEmpty_I, merge_beats_q == '0,
                (pack_carry_count_q == '0) && (merge_written_q == '0))
  `TK_FV_ASSERT(MergeCarry_I, merge_beats_q != '0,
                in_data(merged_q)
                && (merge_written_q >= beat_count_t'(merge_header))
                && (SYMBOLS_W'(pack_carry_count_q)
                    + (SYMBOLS_W'(merge_written_q - beat_count_t'(merge_header)) << LANE_SHIFT)
                    == kept_before(rows_of(merged_q), dims_of(merged_q),
                                   merge_beats_q - beat_count_t'(merge_header))))

  // Wide enough that no set of queued frames wraps the sum
  logic         [7:0] fifo_beats;
  logic         [7:0] fifo_last;
  logic         [7:0] fifo_header;

  always_comb begin
    data_number_t frame;
    beat_count_t  written;
    beat_count_t  waiting;
    logic [7:0]   offset;
    fifo_beats  = '0;
    fifo_last   = '0;
    fifo_header = '0;
    offset      = '0;
    for (int i = 0; i < DATA_DEPTH; i++) begin
      frame   = data_head_q + data_number_t'(i);
      written = '0;
      if (data_number_t'(i) < data_count_q) begin
        if (frame - data_head_q < merged_q - data_head_q) begin
          written = entry_out[DATA_PTR_W'(frame)];
        end else if (frame == merged_q) begin
          written = merge_written_q;
        end
      end
      waiting = (i == 0) ? written - out_beat_q : written;
      if (waiting != '0) begin
        if (frame - data_head_q < merged_q - data_head_q) begin
          offset = fifo_beats + 8'(waiting) - 1'b1;
          fifo_last[3'(offset)] = 1'b1;
        end
        if (header_of(frame) && ((i != 0) || (out_beat_q == '0))) begin
          fifo_header[3'(fifo_beats)] = 1'b1;
        end
      end
      fifo_beats = fifo_beats + 8'(waiting);
    end
  end

  logic [7:0] out_last_rotated;
  logic [7:0] out_header_rotated;

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      out_last_rotated[j]   = pack_out_last[3'(j) + pack_out_rd_ptr_q];
      out_header_rotated[j] = pack_out_header[3'(j) + pack_out_rd_ptr_q];
    end
  end

  `TK_FV_ASSERT(OutBeatWritten_I, data_count_q != '0,
                (data_head_q == merged_q) ? (out_beat_q <= merge_written_q)
                                          : (out_beat_q < head_beats))
  `TK_FV_ASSERT(OutFifoFrames_I, 1'b1,
                (8'(pack_out_count_q) == fifo_beats)
                && (pack_out_wr_ptr_q == pack_out_rd_ptr_q + 3'(pack_out_count_q)))

  for (genvar j = 0; j < 8; j++) begin : g_out
    `TK_FV_ASSERT(OutFifoLast_I, 4'(j) < pack_out_count_q, out_last_rotated[j] == fifo_last[j])
    `TK_FV_ASSERT(OutFifoHeader_I, 4'(j) < pack_out_count_q,
                  out_header_rotated[j] == fifo_header[j])
  end

  `TK_FV_ASSERT(CreditsHeld_I, 1'b1,
                5'(pack_credits_q) + 5'(pack_out_count_q)
                + (pack_win_valid_q ? (pack_win_last_q ? 5'd2 : 5'd1) : 5'd0)
                + (pack_fixed_valid_q ? (pack_fixed_last_q ? 5'd2 : 5'd1) : 5'd0)
                + (pack_compact_valid_q ? (pack_compact_last_q ? 5'd2 : 5'd1) : 5'd0)
                == 5'd8)
`endif
`endif
`endif

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Releases, responses, output beats and reads at the last ring position,
  // counted up to a wrap of the queue, the read tags and the output FIFO, and
  // two of the ring
  localparam int unsigned TURN_W = 4;

  logic [TURN_W-1:0] releases_q;
  logic [TURN_W-1:0] responses_q;
  logic [TURN_W-1:0] beats_out_q;
  logic [       1:0] ring_ends_q;
  logic              ring_end;

  assign ring_end = read_fire && (rd_pos_o == STORE_W'(STORE_BEATS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      releases_q  <= '0;
      responses_q <= '0;
      beats_out_q <= '0;
      ring_ends_q <= '0;
    end else begin
      if (release_valid_o && (releases_q != '1)) begin
        releases_q <= releases_q + 1'b1;
      end
      if (rsp_valid_i && (responses_q != '1)) begin
        responses_q <= responses_q + 1'b1;
      end
      if (out_fire && (beats_out_q != '1)) begin
        beats_out_q <= beats_out_q + 1'b1;
      end
      if (ring_end && (ring_ends_q != '1)) begin
        ring_ends_q <= ring_ends_q + 1'b1;
      end
    end
  end

  `TK_FV_COVER(QueueFull_C, queued == NUMBER_W'(SLOTS))
  `TK_FV_COVER(ShortFrameRecord_C, verdict_take && (frame_ingress_q[verdict_frame] != ING_OK))
  `TK_FV_COVER(RecordWithoutData_C, verdict_take && !sends_data
                                    && (frame_ingress_q[verdict_frame] == ING_OK))
  `TK_FV_COVER(ReleaseBeforeData_C, release_valid_o && (data_count_q != '0))
  `TK_FV_COVER(TwoDataFrames_C, data_pop && (data_count_q == data_number_t'(2)))
  `TK_FV_COVER(StatusFull_C, dec_out_tvalid_o && !dec_out_tready_i
                             && (verdicts_q - records_q == NUMBER_W'(STATUS_DEPTH)))
  `TK_FV_COVER(QueueWrap_C, release_valid_o && (releases_q == TURN_W'(2 * SLOTS - 1)))
  `TK_FV_COVER(TagWrap_C, rsp_valid_i && (responses_q == TURN_W'(7)))
  `TK_FV_COVER(OutputWrap_C, out_fire && (beats_out_q == TURN_W'(7)))
  `TK_FV_COVER(RingSecondTurn_C, ring_end && (ring_ends_q == 2'd1))

  // Header frames. The first beat of a frame leaves straight after the last
  // beat of the frame before.
  logic after_last_q;
  logic after_header_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q   <= 1'b0;
      after_header_q <= 1'b0;
    end else begin
      after_last_q   <= data_pop;
      after_header_q <= head_header;
    end
  end

  `TK_FV_COVER(HeaderBeatOut_C, out_fire && dec_out_tuser_o[USER_HEADER])
  `TK_FV_COVER(HeaderThenCommitted_C, out_fire && after_last_q && after_header_q && !head_header)
  `TK_FV_COVER(CommittedThenHeader_C, out_fire && after_last_q && !after_header_q && head_header)
  `TK_FV_COVER(HeaderWithoutData_C, verdict_take && verdict_i.sd.desc.header && !sends_data
                                    && (frame_ingress_q[verdict_frame] == ING_OK))
  `TK_FV_COVER(HeaderErrorRecord_C, verdict_take && (frame_ingress_q[verdict_frame] == ING_HEADER))

`ifndef FORMAL
  int unsigned frames_seen;
  int unsigned records_seen;
  int unsigned data_seen;
  int unsigned reads_seen;
  int unsigned headers_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_seen  <= 0;
      records_seen <= 0;
      data_seen    <= 0;
      reads_seen   <= 0;
      headers_seen <= 0;
    end else begin
      frames_seen  <= frames_seen + 32'(release_valid_o);
      records_seen <= records_seen + 32'(status_pop);
      data_seen    <= data_seen + 32'(data_pop);
      reads_seen   <= reads_seen + 32'(read_fire);
      headers_seen <= headers_seen + 32'(out_fire && dec_out_tuser_o[USER_HEADER]);
    end
  end

  final begin
    $write("%m: checked %0d frame releases, %0d status records, %0d data frames, ", frames_seen,
           records_seen, data_seen);
    $display("%0d header beats and %0d store reads", headers_seen, reads_seen);
  end
`endif

`ifdef FORMAL
  // Reset in the first clock, then none
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end
`endif

endmodule

`ifdef FORMAL
bind tk_egress tk_egress_fv #(
  .ERASURE_EN(ERASURE_EN)
) u_egress_fv (
  .*,
  .held_emit             (held_start_q.emit),
  .held_beats            (held_start_q.beats),
  .held_header           (held_start_q.header),
  .held_prof             ({held_start_q.dims, held_start_q.policy, held_start_q.erasure_en,
                           held_start_q.cap, held_start_q.length,
                           ROWS_W'(ROWS_W'(held_start_q.last_row) + 1'b1)}),
  .start_prof            ({start.dims, start.policy, start.erasure_en, start.cap, start.length,
                           ROWS_W'(ROWS_W'(start.last_row) + 1'b1)}),
  .pack_rows             (ROWS_W'(u_pack.last_row_q) + 1'b1),
  .pack_dims_q           (u_pack.dims_q),
  .pack_index0_q         (u_pack.index0_q),
  .pack_lane_row_q       (u_pack.lane_row_q),
  .pack_win_valid_q      (u_pack.win_valid_q),
  .pack_win_last_q       (u_pack.win_last_q),
  .pack_win_index_q      (u_pack.win_index_q),
  .pack_win_row_q        (u_pack.win_row_q),
  .pack_win_dim_q        (u_pack.win_dim_q),
  .pack_win_header_q     (u_pack.win_header_q),
  .pack_keep_count       (u_pack.keep_count),
  .pack_fixed_valid_q    (u_pack.fixed_valid_q),
  .pack_fixed_last_q     (u_pack.fixed_last_q),
  .pack_fixed_count_q    (u_pack.fixed_count_q),
  .pack_fixed_header_q   (u_pack.fixed_header_q),
  .pack_compact_valid_q  (u_pack.compact_valid_q),
  .pack_compact_last_q   (u_pack.compact_last_q),
  .pack_compact_count_q  (u_pack.compact_count_q),
  .pack_compact_room     (u_pack.compact_room),
  .pack_compact_header_q (u_pack.compact_header_q),
  .pack_carry_count_q    (u_pack.carry_count_q),
  .pack_write_first      (u_pack.write_first),
  .pack_write_second     (u_pack.write_second),
  .pack_out_last         ({u_pack.out_mem_q[7].last, u_pack.out_mem_q[6].last,
                           u_pack.out_mem_q[5].last, u_pack.out_mem_q[4].last,
                           u_pack.out_mem_q[3].last, u_pack.out_mem_q[2].last,
                           u_pack.out_mem_q[1].last, u_pack.out_mem_q[0].last}),
  .pack_out_header       ({u_pack.out_mem_q[7].user[LANES+1], u_pack.out_mem_q[6].user[LANES+1],
                           u_pack.out_mem_q[5].user[LANES+1], u_pack.out_mem_q[4].user[LANES+1],
                           u_pack.out_mem_q[3].user[LANES+1], u_pack.out_mem_q[2].user[LANES+1],
                           u_pack.out_mem_q[1].user[LANES+1], u_pack.out_mem_q[0].user[LANES+1]}),
  .pack_out_wr_ptr_q     (u_pack.out_wr_ptr_q),
  .pack_out_rd_ptr_q     (u_pack.out_rd_ptr_q),
  .pack_out_count_q      (u_pack.out_count_q),
  .pack_credits_q        (u_pack.credits_q)
);
`else
bind tk_egress tk_egress_fv #(
  .ERASURE_EN(ERASURE_EN)
) u_egress_fv (
  .*
);
`endif
