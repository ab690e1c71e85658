// =============================================================================
// tk_egress_pack_fv.sv : header beat content through the egress packer
// =============================================================================
`include "tk_fv.svh"

module tk_egress_pack_fv
  import tk_pkg::*;
#(
  // Output FIFO of the packer
  localparam int unsigned OUT_DEPTH = 8
) (
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input logic                                 start_valid_i,
  input logic [ROW_W-1:0]                     start_last_row_i,
  input logic [COL_W-1:0]                     start_length_i,
  input logic [MAX_ROWS-1:0][COL_W-1:0]       start_dims_i,
  input logic [LEN_W-1:0]                     start_cap_i,
  input policy_e                              start_policy_i,
  input logic                                 start_erasure_en_i,
  input logic                                 header_valid_i,
  input logic                                 beat_ready_o,
  input logic                                 beat_valid_i,
  input logic                                 beat_last_i,
  input logic                                 dec_out_tvalid_o,
  input logic                                 dec_out_tready_i,
  input logic [DATA_W-1:0]                    dec_out_tdata_o,
  input logic [LANES+1:0]                     dec_out_tuser_o,
  input logic                                 dec_out_tlast_o
`ifdef FORMAL
  ,
  // Packer state, for the invariants that close the induction
  input logic [ROW_W-1:0]                     last_row_q,
  input logic [MAX_ROWS-1:0][COL_W-1:0]       dims_q,
  input logic [LEN_W-1:0]                     cap_q,
  input policy_e                              policy_q,
  input logic                                 erasure_en_q,
  input logic [COL_W-1:0]                     index0_q,
  input logic [COL_W-1:0]                     column0_q,
  input logic                                 mark_q,
  input logic                                 win_valid_q,
  input logic                                 win_last_q,
  input logic                                 win_header_q,
  input logic                                 win_mark_q,
  input logic [DATA_W-1:0]                    win_data_q,
  input logic [LANES-1:0]                     win_flags_q,
  input logic [LANES-1:0]                     win_erased_q,
  input logic [LANES-1:0][COL_W-1:0]          win_dim_q,
  input logic [LANES-1:0][ROW_W-1:0]          win_row_q,
  input logic [LANES-1:0][COL_W:0]            win_index_q,
  input logic [LANES-1:0][COL_W:0]            win_column_q,
  input logic                                 fixed_valid_q,
  input logic                                 fixed_last_q,
  input logic                                 fixed_header_q,
  input logic                                 fixed_mark_q,
  input logic [LANES-1:0][SYM_W:0]            fixed_sym_q,
  input logic [LANES-1:0]                     fixed_keep_q,
  input logic [LANES-1:0][$clog2(LANES)-1:0]  fixed_pos_q,
  input logic [$clog2(LANES+1)-1:0]           fixed_count_q,
  input logic                                 compact_valid_q,
  input logic                                 compact_last_q,
  input logic                                 compact_header_q,
  input logic                                 compact_mark_q,
  input logic [LANES-1:0][SYM_W:0]            compact_sym_q,
  input logic [$clog2(LANES+1)-1:0]           compact_count_q,
  input logic [$clog2(LANES+1)-1:0]           compact_room_q,
  input logic [LANES-1:0][SYM_W:0]            carry_q,
  input logic [$clog2(LANES)-1:0]             carry_count_q,
  input logic [OUT_DEPTH-1:0]                 out_last,
  input logic [OUT_DEPTH-1:0]                 out_header,
  input logic [OUT_DEPTH-1:0]                 out_mark,
  input logic [OUT_DEPTH-1:0][LANES-1:0]      out_flags,
  input logic [OUT_DEPTH-1:0][DATA_W-1:0]     out_data,
  input logic [$clog2(OUT_DEPTH)-1:0]         out_wr_ptr_q,
  input logic [$clog2(OUT_DEPTH)-1:0]         out_rd_ptr_q,
  input logic [$clog2(OUT_DEPTH+1)-1:0]       out_count_q,
  input logic [$clog2(OUT_DEPTH+1)-1:0]       credits_q
`endif
);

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
  // Header beats that can wait in the stages and the FIFO, each ahead of a
  // data beat of its frame, rounded up to a power of two
  localparam int unsigned WORDS  = 8;
  localparam int unsigned WORD_W = $clog2(WORDS);

  typedef logic [WORD_W-1:0] word_ptr_t;

  // The header beat of a profile, with K at 0 for the rows at and past l.
  // The packer takes the profile as l - 1, N, K per row, cap, policy and
  // erasure enable.
  function automatic logic [DATA_W-1:0] header_word(input logic [ROW_W-1:0]               last_row,
                                                    input logic [COL_W-1:0]               length,
                                                    input logic [MAX_ROWS-1:0][COL_W-1:0] dims,
                                                    input logic [LEN_W-1:0]               cap,
                                                    input policy_e                        policy,
                                                    input logic                           erasure_en);
    logic [DATA_W-1:0] word;
    logic [ROWS_W-1:0] rows;
    rows                                  = ROWS_W'(last_row) + 1'b1;
    word                                  = '0;
    word[CFG_ROWS_LSB+:ROWS_W]            = rows;
    word[CFG_LENGTH_LSB+:COL_W]           = length;
    word[CFG_CAP_LSB+:LEN_W]              = cap;
    word[CFG_ERASURE_BIT]                 = erasure_en;
    word[CFG_POLICY_LSB+:$bits(policy_e)] = policy;
    word[CFG_VALID_BIT]                   = 1'b1;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) < rows) begin
        word[DIM_LSB+r*COL_W+:COL_W] = dims[r];
      end
    end
    return word;
  endfunction

  function automatic logic rows_past_clear(input logic [ROW_W-1:0]               last_row,
                                           input logic [MAX_ROWS-1:0][COL_W-1:0] dims);
    logic clear;
    clear = 1'b1;
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (ROWS_W'(r) > ROWS_W'(last_row)) begin
        clear = clear && (dims[r] == '0);
      end
    end
    return clear;
  endfunction

  logic out_fire;
  logic header_out;

  assign out_fire   = dec_out_tvalid_o && dec_out_tready_i;
  assign header_out = dec_out_tvalid_o && dec_out_tuser_o[USER_HEADER];

  // ---------------------------------------------------------------------------
  // Frame input
  // ---------------------------------------------------------------------------
  // Header word of the frame last started, whether the beat taken last was
  // the last of its frame, whether the beat or header taken last was, and
  // whether no beat was taken since the last start
  logic [DATA_W-1:0] start_word_q;
  logic              start_clear_q;
  logic              after_last_q;
  logic              closed_q;
  logic              fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_word_q  <= '0;
      start_clear_q <= 1'b0;
      after_last_q  <= 1'b1;
      closed_q      <= 1'b1;
      fresh_q       <= 1'b0;
    end else begin
      if (start_valid_i) begin
        start_word_q  <= header_word(start_last_row_i, start_length_i, start_dims_i, start_cap_i,
                                     start_policy_i, start_erasure_en_i);
        start_clear_q <= rows_past_clear(start_last_row_i, start_dims_i);
      end
      if (start_valid_i) begin
        fresh_q <= 1'b1;
      end else if (beat_valid_i) begin
        fresh_q <= 1'b0;
      end
      if (beat_valid_i) begin
        after_last_q <= beat_last_i;
      end
      if (beat_valid_i || header_valid_i) begin
        closed_q <= beat_valid_i && beat_last_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress behaviour
  // ---------------------------------------------------------------------------
  // The egress starts a frame only after the last beat of the one before. It
  // sends a header beat alone, between the last beat of one frame and the
  // first of the next, after the start of a frame whose profile has K = 0
  // past l and before the first beat of that frame, and only with room at
  // the output.
  `TK_FV_ASSUME(StartClosed_M, start_valid_i, beat_valid_i ? beat_last_i : closed_q)
  `TK_FV_ASSUME(HeaderAlone_M, header_valid_i, !start_valid_i && !beat_valid_i)
  `TK_FV_ASSUME(HeaderAfterLast_M, header_valid_i, after_last_q)
  `TK_FV_ASSUME(HeaderProfileClear_M, header_valid_i, start_clear_q)
  `TK_FV_ASSUME(HeaderBeforeBeats_M, header_valid_i, fresh_q)
  `TK_FV_ASSUME(InputWithRoom_M, header_valid_i || beat_valid_i, beat_ready_o)

  // ---------------------------------------------------------------------------
  // Header words in order
  // ---------------------------------------------------------------------------
  // One word per header beat taken and not yet sent
  logic [WORDS-1:0][DATA_W-1:0] words_q;
  word_ptr_t                    words_head_q;
  logic [WORD_W:0]              words_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q       <= '0;
      words_head_q  <= '0;
      words_count_q <= '0;
    end else begin
      if (header_valid_i) begin
        words_q[words_head_q+word_ptr_t'(words_count_q)] <= start_word_q;
      end
      if (header_out && dec_out_tready_i) begin
        words_head_q <= words_head_q + 1'b1;
      end
      words_count_q <= words_count_q + (WORD_W + 1)'(header_valid_i)
                       - (WORD_W + 1)'(header_out && dec_out_tready_i);
    end
  end

  `TK_FV_ASSERT(HeaderWord_A, header_out,
                (words_count_q != '0) && (dec_out_tdata_o == words_q[words_head_q])
                && (dec_out_tuser_o[LANES-1:0] == '0) && !dec_out_tlast_o)

  // ---------------------------------------------------------------------------
  // MARK over a frame
  // ---------------------------------------------------------------------------
  // The beats after a beat without tlast carry its MARK, so the header beat
  // has the MARK of the data beats behind it
  logic out_open_q;
  logic out_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
      out_mark_q <= 1'b0;
    end else if (out_fire) begin
      out_open_q <= !dec_out_tlast_o;
      out_mark_q <= dec_out_tuser_o[USER_MARK];
    end
  end

  `TK_FV_ASSERT(MarkKept_A, dec_out_tvalid_o && out_open_q,
                dec_out_tuser_o[USER_MARK] == out_mark_q)

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // Every header beat in the stages and the FIFO holds the word of its place
  // in the order, the carry is empty when a header beat reaches the merge,
  // and the beats of an open frame share its MARK. The cover run leaves them
  // out (TK_FV_COVER_RUN).
`ifdef FORMAL
`ifndef TK_FV_COVER_RUN
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [LANES-1:0][SYM_W:0] lane_syms_t;

  function automatic lane_syms_t header_lanes(input logic [DATA_W-1:0] word);
    lane_syms_t lanes;
    for (int k = 0; k < LANES; k++) begin
      lanes[k] = {1'b0, word[k*SYM_W+:SYM_W]};
    end
    return lanes;
  endfunction

  // No beat has merged since the last beat of a frame, so the carry is empty
  logic flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= 1'b1;
    end else if (compact_valid_q && !compact_header_q) begin
      flushed_q <= compact_last_q;
    end
  end

  // Whether the newest data beat at or past a stage was the last of its frame
  logic after_compact;
  logic after_fixed;
  logic after_win;
  logic win_header;
  logic fixed_header;
  logic compact_header;

  assign win_header     = win_valid_q && win_header_q;
  assign fixed_header   = fixed_valid_q && fixed_header_q;
  assign compact_header = compact_valid_q && compact_header_q;
  assign after_compact  = (compact_valid_q && !compact_header_q) ? compact_last_q : flushed_q;
  assign after_fixed    = (fixed_valid_q && !fixed_header_q) ? fixed_last_q : after_compact;
  assign after_win      = (win_valid_q && !win_header_q) ? win_last_q : after_fixed;

  // Header beats in the FIFO before each offset
  logic [OUT_DEPTH-1:0]         fifo_header;
  logic [OUT_DEPTH:0][WORD_W:0] headers_before;

  always_comb begin
    headers_before[0] = '0;
    for (int j = 0; j < OUT_DEPTH; j++) begin
      fifo_header[j]      = (OUT_CNT_W'(j) < out_count_q)
                            && out_header[OUT_PTR_W'(j)+out_rd_ptr_q];
      headers_before[j+1] = headers_before[j] + (WORD_W + 1)'(fifo_header[j]);
    end
  end

  word_ptr_t compact_word;
  word_ptr_t fixed_word;
  word_ptr_t win_word;

  assign compact_word = words_head_q + word_ptr_t'(headers_before[OUT_DEPTH]);
  assign fixed_word   = compact_word + word_ptr_t'(compact_header);
  assign win_word     = fixed_word + word_ptr_t'(fixed_header);

  logic lanes_in_place;

  always_comb begin
    lanes_in_place = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      lanes_in_place = lanes_in_place && (fixed_pos_q[k] == ($clog2(LANES))'(k));
    end
  end

  // Input, stages and carry
  // The frame state keeps l - 1, K, cap, policy and erasure enable as
  // started, and N - 1 as the sum of the first column and column 0
  `TK_FV_ASSERT(StartWord_I, start_clear_q,
                (start_word_q == header_word(last_row_q, index0_q + column0_q + 1'b1, dims_q, cap_q,
                                             policy_q, erasure_en_q))
                && rows_past_clear(last_row_q, dims_q))
  `TK_FV_ASSERT(Fresh_I, fresh_q, index0_q == '0)
  `TK_FV_ASSERT(AfterLast_I, 1'b1, after_last_q == after_win)
  `TK_FV_ASSERT(Flushed_I, flushed_q, (carry_count_q == '0) && (carry_q == '0))
  `TK_FV_ASSERT(WordsCounted_I, 1'b1,
                (words_count_q <= (WORD_W + 1)'(WORDS))
                && (words_count_q == headers_before[OUT_DEPTH] + (WORD_W + 1)'(compact_header)
                                     + (WORD_W + 1)'(fixed_header) + (WORD_W + 1)'(win_header)))
  `TK_FV_ASSERT(WinHeader_I, win_header,
                !win_last_q && after_fixed && (win_data_q == words_q[win_word])
                && (win_flags_q == '0) && (win_erased_q == '0) && (win_dim_q == '1)
                && (win_row_q == '0) && (win_index_q == '0) && (win_column_q == '1))
  `TK_FV_ASSERT(FixedHeader_I, fixed_header,
                !fixed_last_q && after_compact
                && (fixed_sym_q == header_lanes(words_q[fixed_word]))
                && (fixed_keep_q == '1) && lanes_in_place
                && (fixed_count_q == ($clog2(LANES + 1))'(LANES)))
  `TK_FV_ASSERT(CompactHeader_I, compact_header,
                !compact_last_q && flushed_q
                && (compact_sym_q == header_lanes(words_q[compact_word]))
                && (compact_count_q == ($clog2(LANES + 1))'(LANES)))
  `TK_FV_ASSERT(CompactRoom_I, 1'b1,
                compact_room_q == ($clog2(LANES + 1))'(LANES) - compact_count_q)

  // MARK along the beats in flight, oldest first. A frame left open by the
  // beat ahead hands its MARK on to the next beat. A beat that merges into
  // the carry writes no FIFO entry, so the beat merged last is kept apart.
  typedef struct packed {
    logic open;
    logic mark;
  } tail_t;

  tail_t [OUT_DEPTH:0] fifo_tail;
  tail_t               merge_tail_q;
  tail_t               compact_tail;
  tail_t               fixed_tail;
  tail_t               win_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_tail_q <= '0;
    end else if (compact_valid_q) begin
      merge_tail_q <= '{open: !compact_last_q, mark: compact_mark_q};
    end
  end

  always_comb begin
    fifo_tail[0] = '{open: out_open_q, mark: out_mark_q};
    for (int j = 0; j < OUT_DEPTH; j++) begin
      fifo_tail[j+1] = fifo_tail[j];
      if (OUT_CNT_W'(j) < out_count_q) begin
        fifo_tail[j+1] = '{open: !out_last[OUT_PTR_W'(j)+out_rd_ptr_q],
                           mark: out_mark[OUT_PTR_W'(j)+out_rd_ptr_q]};
      end
    end
  end

  assign compact_tail = compact_valid_q ? '{open: !compact_last_q, mark: compact_mark_q}
                                        : merge_tail_q;
  assign fixed_tail   = fixed_valid_q ? '{open: !fixed_last_q, mark: fixed_mark_q} : compact_tail;
  assign win_tail     = win_valid_q ? '{open: !win_last_q, mark: win_mark_q} : fixed_tail;

  `TK_FV_ASSERT(InputClosed_I, 1'b1, closed_q == !win_tail.open)
  `TK_FV_ASSERT(InputMark_I, win_tail.open, mark_q == win_tail.mark)
  `TK_FV_ASSERT(WinMark_I, win_valid_q && fixed_tail.open, win_mark_q == fixed_tail.mark)
  `TK_FV_ASSERT(FixedMark_I, fixed_valid_q && compact_tail.open,
                fixed_mark_q == compact_tail.mark)
  `TK_FV_ASSERT(CompactMark_I, compact_valid_q && merge_tail_q.open,
                compact_mark_q == merge_tail_q.mark)
  `TK_FV_ASSERT(MergeMark_I, fifo_tail[OUT_DEPTH].open,
                merge_tail_q.open && (merge_tail_q.mark == fifo_tail[OUT_DEPTH].mark))

  for (genvar j = 0; j < OUT_DEPTH; j++) begin : g_mark
    `TK_FV_ASSERT(FifoMark_I, (OUT_CNT_W'(j) < out_count_q) && fifo_tail[j].open,
                  out_mark[OUT_PTR_W'(j)+out_rd_ptr_q] == fifo_tail[j].mark)
  end

  // Output FIFO and credits
  `TK_FV_ASSERT(OutFifoPointers_I, 1'b1,
                (out_count_q <= OUT_CNT_W'(OUT_DEPTH))
                && (out_wr_ptr_q == out_rd_ptr_q + OUT_PTR_W'(out_count_q)))
  `TK_FV_ASSERT(CreditsHeld_I, 1'b1,
                5'(credits_q) + 5'(out_count_q)
                + (win_valid_q ? (win_last_q ? 5'd2 : 5'd1) : 5'd0)
                + (fixed_valid_q ? (fixed_last_q ? 5'd2 : 5'd1) : 5'd0)
                + (compact_valid_q ? (compact_last_q ? 5'd2 : 5'd1) : 5'd0)
                == 5'(OUT_DEPTH))

  for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_out
    logic [OUT_PTR_W-1:0] offset;

    assign offset = OUT_PTR_W'(entry) - out_rd_ptr_q;

    `TK_FV_ASSERT(OutHeader_I, fifo_header[offset],
                  !out_last[entry] && (out_flags[entry] == '0)
                  && (out_data[entry] == words_q[words_head_q
                                                 + word_ptr_t'(headers_before[offset])]))
  end
`endif
`endif

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic spilled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spilled_q <= 1'b0;
    end else begin
      spilled_q <= out_fire && dec_out_tlast_o;
    end
  end

  `TK_FV_COVER(HeaderWordOut_C, header_out && dec_out_tready_i)
  `TK_FV_COVER(HeaderAfterLast_C, header_out && dec_out_tready_i && spilled_q)
  `TK_FV_COVER(TwoHeadersWaiting_C, words_count_q == (WORD_W + 1)'(2))

`ifndef FORMAL
  int unsigned headers_seen;
  int unsigned beats_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headers_seen <= 0;
      beats_seen   <= 0;
    end else begin
      headers_seen <= headers_seen + 32'(header_out && dec_out_tready_i);
      beats_seen   <= beats_seen + 32'(out_fire);
    end
  end

  final begin
    $display("%m: checked %0d header beats among %0d output beats", headers_seen, beats_seen);
  end

  // Read by the proof only
  logic unused_proof;
  assign unused_proof = ^OUT_DEPTH;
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
bind tk_egress_pack tk_egress_pack_fv u_egress_pack_fv (
  .*,
  .mark_q         (mark),
  .win_erased_q   (u_erasure.win_erased_q),
  .fixed_pos_q    (fixed_pos),
  .compact_room_q (compact_room),
  .out_last  ({out_mem_q[7].last, out_mem_q[6].last, out_mem_q[5].last, out_mem_q[4].last,
               out_mem_q[3].last, out_mem_q[2].last, out_mem_q[1].last, out_mem_q[0].last}),
  .out_header({out_mem_q[7].user[LANES+1], out_mem_q[6].user[LANES+1],
               out_mem_q[5].user[LANES+1], out_mem_q[4].user[LANES+1],
               out_mem_q[3].user[LANES+1], out_mem_q[2].user[LANES+1],
               out_mem_q[1].user[LANES+1], out_mem_q[0].user[LANES+1]}),
  .out_mark  ({out_mem_q[7].user[LANES], out_mem_q[6].user[LANES], out_mem_q[5].user[LANES],
               out_mem_q[4].user[LANES], out_mem_q[3].user[LANES], out_mem_q[2].user[LANES],
               out_mem_q[1].user[LANES], out_mem_q[0].user[LANES]}),
  .out_flags ({out_mem_q[7].user[LANES-1:0], out_mem_q[6].user[LANES-1:0],
               out_mem_q[5].user[LANES-1:0], out_mem_q[4].user[LANES-1:0],
               out_mem_q[3].user[LANES-1:0], out_mem_q[2].user[LANES-1:0],
               out_mem_q[1].user[LANES-1:0], out_mem_q[0].user[LANES-1:0]}),
  .out_data  ({out_mem_q[7].data, out_mem_q[6].data, out_mem_q[5].data, out_mem_q[4].data,
               out_mem_q[3].data, out_mem_q[2].data, out_mem_q[1].data, out_mem_q[0].data})
);
`else
bind tk_egress_pack tk_egress_pack_fv u_egress_pack_fv (.*);
`endif
