// =============================================================================
// tk_ingress_delay.sv : syndrome-path delay buffer and lane positions
// =============================================================================
`include "tk_assert.svh"

module tk_ingress_delay
  import tk_pkg::*;
#(
  parameter bit          ERASURE_EN = 1,
  parameter int unsigned SPARE      = 2 * (HDR_LATENCY + 2)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic reserve_i,
  output logic room_o,

  input logic                     push_valid_i,
  input logic                     push_first_i,
  input logic                     push_beat_i,
  input logic                     push_last_i,
  input ingress_e                 push_verdict_i,
  input logic        [DATA_W-1:0] push_data_i,
  input logic        [ LANES-1:0] push_flags_i,
  input logic        [LANES*REL_W-1:0] push_rel_i,
  input frame_desc_t              push_desc_i,
  input logic                     push_header_i,
  input logic                     push_decoded_i,

  input logic                         result_valid_i,
  input hdr_cause_e                   result_cause_i,
  input profile_t                     result_prof_i,
  input logic       [HDR_FIXED_W-1:0] result_fixed_i,
  input logic                         result_trial_ok_i,

  input logic start_ready_i,
  input logic start_pair_ready_i,

  output logic                     beat_valid_o,
  output logic                     beat_first_o,
  output frame_desc_t              beat_desc_o,
  output logic        [DATA_W-1:0] beat_data_o,
  output logic   [LANES*REL_W-1:0] beat_rel_o,
  output logic        [ LANES-1:0] beat_flags_o,
  output lane_t       [ LANES-1:0] beat_lane_o,
  output logic                     close_valid_o,
  output frame_desc_t              close_desc_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // A frame is taken only while the buffer has room for all it can push,
  // MAX_BEATS beats and a close, and for the last entry of the frame ahead.
  // SPARE entries come on top. Twice the beats that wait for a header result
  // are kept, so back-to-back header frames are not refused. DEPTH is even, so
  // the entries take the two data banks in turn across the wrap. A frame holds
  // a place in the frame buffer for about HDR_LATENCY + 4 clocks, and the
  // shortest header frames come every HDR_GAP clocks, so they need six of the
  // eight.
  localparam int unsigned FRAME_ENTRIES = MAX_BEATS + 1;
  localparam int unsigned DEPTH         = 2 * ((FRAME_ENTRIES + SPARE + 2) / 2);
  localparam int unsigned ROOM_LIMIT    = DEPTH - FRAME_ENTRIES - 1;
  localparam int unsigned PTR_W         = $clog2(DEPTH);
  localparam int unsigned COUNT_W       = $clog2(DEPTH + 1);
  localparam int unsigned FRAME_DEPTH   = (SLOTS < 8) ? SLOTS : 8;
  localparam int unsigned FRAME_PTR_W   = (FRAME_DEPTH > 1) ? $clog2(FRAME_DEPTH) : 1;
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAME_DEPTH + 1);
  localparam int unsigned BANKS         = 2;
  localparam int unsigned BANK_WORDS    = 256;
  localparam int unsigned BANK_ADDR_W   = $clog2(BANK_WORDS);
  localparam int unsigned POS_COL_W     = COL_W + 1;
  localparam int unsigned DROP_W        = 5;
  localparam int unsigned END_W         = DROP_W + 1;
  localparam int unsigned ROW_SUM_W     = ROW_W + 1;
  localparam int unsigned REL_BITS      = LANES * REL_W;

  typedef struct packed {
    logic [LANES-1:0]  flags;
    ingress_e          verdict;
    logic              last;
    logic              beat;
    logic              first;
  } entry_t;

  typedef struct packed {
    logic        decoded;
    logic        header;
    frame_desc_t desc;
  } frame_t;

  typedef struct packed {
    logic                   trial_ok;
    logic [BEATS_W-1:0]     beats;
    logic [HDR_FIXED_W-1:0] fixed;
    profile_t               prof;
    hdr_cause_e             cause;
  } result_t;

  typedef struct packed {
    logic [ROW_W-1:0]     row;
    logic [POS_COL_W-1:0] col;
  } pos_t;

  // ---------------------------------------------------------------------------
  // Lane tables
  // ---------------------------------------------------------------------------
  logic [MAX_ROWS-1:0][ LANES-1:0][ ROW_W-1:0] first_row_tab;
  logic [MAX_ROWS-1:0][ LANES-1:0][ END_W-1:0] first_end_tab;
  logic [MAX_ROWS-1:0][ LANES-1:0][ ROW_W-1:0] second_row_tab;
  logic [MAX_ROWS-1:0][ LANES-1:0][ END_W-1:0] second_end_tab;
  logic [MAX_ROWS-1:0][ ROW_W-1:0]             stride_row_tab;
  logic [MAX_ROWS-1:0][DROP_W-1:0]             stride_drop_tab;

  for (genvar depth = 1; depth <= MAX_ROWS; depth++) begin : g_depth
    assign stride_row_tab[depth-1]  = ROW_W'(LANES % depth);
    assign stride_drop_tab[depth-1] = DROP_W'(LANES / depth);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign first_row_tab[depth-1][lane]  = ROW_W'(lane % depth);
      assign first_end_tab[depth-1][lane]  = END_W'(lane / depth + 1);
      assign second_row_tab[depth-1][lane] = ROW_W'((lane + LANES) % depth);
      assign second_end_tab[depth-1][lane] = END_W'((lane + LANES) / depth + 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Header results
  // ---------------------------------------------------------------------------
  result_t result_in;
  result_t result;
  logic    result_ready;
  logic    result_pop;
  logic    result_in_ready;
  logic [FRAME_COUNT_W-1:0] result_count;

  assign result_in.trial_ok = result_trial_ok_i;
  assign result_in.beats    = frame_beats(result_prof_i.rows, result_prof_i.length);
  assign result_in.fixed    = result_fixed_i;
  assign result_in.prof     = result_prof_i;
  assign result_in.cause    = result_cause_i;

  tk_fifo #(
    .WIDTH($bits(result_t)),
    .DEPTH(FRAME_DEPTH)
  ) u_result_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (result_valid_i),
    .in_ready_o (result_in_ready),
    .in_data_i  (result_in),
    .out_valid_o(result_ready),
    .out_ready_i(result_pop),
    .out_data_o (result),
    .count_o    (result_count)
  );

  // ---------------------------------------------------------------------------
  // Beat and frame buffers
  // ---------------------------------------------------------------------------
  // Both fall through when empty, so a committed-profile frame behind an empty
  // buffer reaches the syndrome unit in the clock it would without it. Beat
  // data is kept in the data banks, and the flags and control of an entry in
  // flops, 3,784 bits at the shipped size.
  entry_t                     entry_in;
  entry_t                     entry_mem_q   [DEPTH];
  logic   [        PTR_W-1:0] entry_wr_q;
  logic   [        PTR_W-1:0] entry_rd_q;
  logic   [        PTR_W-1:0] entry_rd_index;
  logic   [      COUNT_W-1:0] entry_count_q;
  frame_t                     frame_in;
  frame_t                     frame_mem_q   [FRAME_DEPTH];
  logic   [  FRAME_PTR_W-1:0] frame_wr_q;
  logic   [  FRAME_PTR_W-1:0] frame_rd_q;
  logic   [FRAME_COUNT_W-1:0] frame_count_q;
  logic   [FRAME_COUNT_W-1:0] reserved_q;

  logic   head_valid;
  entry_t head;
  frame_t head_frame;
  logic   set_ready;
  logic   head_ready;
  logic   pop;
  logic   bypass;
  logic   entry_write;
  logic   frame_write;
  logic   frame_pop;
  logic   beat_first_q;

  assign entry_in.flags   = push_flags_i;
  assign entry_in.verdict = push_verdict_i;
  assign entry_in.last    = push_last_i;
  assign entry_in.beat    = push_beat_i;
  assign entry_in.first   = push_first_i;
  assign frame_in.decoded = push_decoded_i;
  assign frame_in.header  = push_header_i;
  assign frame_in.desc    = push_desc_i;

  assign head_valid = (entry_count_q != '0) || push_valid_i;
  // Pointer values past the last entry are never reached. Reading entry 0 for
  // them keeps every read inside the array, so no netlist reads an undefined
  // word.
  assign entry_rd_index = (32'(entry_rd_q) < DEPTH) ? entry_rd_q : '0;
  assign head       = (entry_count_q != '0) ? entry_mem_q[entry_rd_index] : entry_in;
  assign head_frame = (frame_count_q != '0) ? frame_mem_q[frame_rd_q] : frame_in;

  // A first entry waits for its header's result, and a first beat for an
  // accumulator set. A start in the output register holds one of the two
  // sets, which the syndrome unit counts from the next clock on.
  assign set_ready   = beat_first_q ? start_pair_ready_i : start_ready_i;
  assign head_ready  = !head.first || ((!head_frame.decoded || result_ready)
                                       && (!head.beat || set_ready));
  assign pop         = head_valid && head_ready;
  assign bypass      = pop && (entry_count_q == '0);
  assign entry_write = push_valid_i && !bypass;
  assign frame_pop   = pop && head.first;
  assign frame_write = push_valid_i && push_first_i && !(bypass && (frame_count_q == '0));
  assign result_pop  = frame_pop && head_frame.decoded;

  // Counts step by one at most, so the late pop only selects between
  // values worked out ahead of it
  logic entry_read;
  logic frame_read;
  logic [      COUNT_W-1:0] entry_count_up;
  logic [      COUNT_W-1:0] entry_count_down;
  logic [FRAME_COUNT_W-1:0] frame_count_up;
  logic [FRAME_COUNT_W-1:0] frame_count_down;

  assign entry_read       = pop && !bypass;
  assign frame_read       = frame_pop && (frame_count_q != '0);
  assign entry_count_up   = entry_count_q + 1'b1;
  assign entry_count_down = entry_count_q - 1'b1;
  assign frame_count_up   = frame_count_q + 1'b1;
  assign frame_count_down = frame_count_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_wr_q    <= '0;
      entry_rd_q    <= '0;
      entry_count_q <= '0;
      frame_wr_q    <= '0;
      frame_rd_q    <= '0;
      frame_count_q <= '0;
    end else begin
      if (entry_write) begin
        entry_wr_q <= (entry_wr_q == PTR_W'(DEPTH - 1)) ? '0 : entry_wr_q + 1'b1;
      end
      if (entry_read) begin
        entry_rd_q <= (entry_rd_q == PTR_W'(DEPTH - 1)) ? '0 : entry_rd_q + 1'b1;
      end
      if (entry_write && !entry_read) begin
        entry_count_q <= entry_count_up;
      end else if (entry_read && !entry_write) begin
        entry_count_q <= entry_count_down;
      end
      if (frame_write) begin
        frame_wr_q <= (frame_wr_q == FRAME_PTR_W'(FRAME_DEPTH - 1)) ? '0 : frame_wr_q + 1'b1;
      end
      if (frame_read) begin
        frame_rd_q <= (frame_rd_q == FRAME_PTR_W'(FRAME_DEPTH - 1)) ? '0 : frame_rd_q + 1'b1;
      end
      if (frame_write && !frame_read) begin
        frame_count_q <= frame_count_up;
      end else if (frame_read && !frame_write) begin
        frame_count_q <= frame_count_down;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_write) begin
      entry_mem_q[entry_wr_q] <= entry_in;
    end
    if (frame_write) begin
      frame_mem_q[frame_wr_q] <= frame_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Room for the next frame
  // ---------------------------------------------------------------------------
  // A frame holds its place from its first accepted beat until its first
  // entry leaves, so the frame buffer cannot overflow. The entry count is
  // checked against the most one frame can push.
  logic [FRAME_COUNT_W-1:0] reserved_up;
  logic [FRAME_COUNT_W-1:0] reserved_down;

  assign reserved_up   = reserved_q + 1'b1;
  assign reserved_down = reserved_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (reserve_i && !frame_pop) begin
      reserved_q <= reserved_up;
    end else if (frame_pop && !reserve_i) begin
      reserved_q <= reserved_down;
    end
  end

  assign room_o = (entry_count_q <= COUNT_W'(ROOM_LIMIT))
                  && (reserved_q < FRAME_COUNT_W'(FRAME_DEPTH));

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  logic                   header_q;
  hdr_cause_e             cause_q;
  logic     [BEATS_W-1:0] beats_q;
  logic     [BEATS_W-1:0] count_q;
  logic                   discard_q;
  frame_desc_t            desc_q;
  pos_t     [  LANES-1:0] pos_q;

  logic                   frame_header;
  hdr_cause_e             frame_cause;
  logic     [BEATS_W-1:0] frame_total;
  logic     [BEATS_W-1:0] frame_count;
  logic                   frame_discard;
  logic                   send;
  logic                   close;
  logic                   pop_send;
  logic                   expected_last;
  logic                   discard_d;
  frame_desc_t            desc_d;

  always_comb begin
    if (head.first) begin
      frame_header     = head_frame.header;
      frame_cause      = head_frame.decoded ? result.cause : HDR_CAUSE_NONE;
      frame_total      = result.beats;
      frame_count      = '0;
      frame_discard    = 1'b0;
    end else begin
      frame_header     = header_q;
      frame_cause      = cause_q;
      frame_total      = beats_q;
      frame_count      = count_q;
      frame_discard    = discard_q;
    end
  end

  assign expected_last = (frame_count + 1'b1 == frame_total);

  // The frame registers load only on a pop, so their next values are
  // worked out as if the head leaves, and the pop stays off these paths
  always_comb begin
    desc_d    = desc_q;
    discard_d = frame_discard;
    pop_send  = 1'b0;

    if (head.first) begin
      desc_d = head_frame.desc;
      if (head_frame.decoded) begin
        desc_d.prof      = result.prof;
        desc_d.hdr_cause = result.cause;
        desc_d.hdr_fixed = result.fixed;
        if (!result.trial_ok) begin
          desc_d.trial = '0;
        end
      end
    end

    if (!frame_header) begin
      pop_send = head.beat;
      if (head.last) begin
        desc_d.verdict = head.verdict;
      end
    end else if (head.verdict != ING_OK) begin
      desc_d.verdict = head.verdict;
    end else if (frame_cause != HDR_CAUSE_NONE) begin
      desc_d.verdict = ING_HEADER;
    end else if (!frame_discard) begin
      pop_send = 1'b1;
      if (head.last) begin
        desc_d.verdict = expected_last ? ING_OK : ING_SHORT;
      end else if (expected_last) begin
        desc_d.verdict = ING_LONG;
        discard_d      = 1'b1;
      end
    end
  end

  assign send  = pop && pop_send;
  assign close = pop && head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q  <= 1'b0;
      cause_q   <= HDR_CAUSE_NONE;
      beats_q   <= '0;
      count_q   <= '0;
      discard_q <= 1'b0;
      desc_q    <= '0;
    end else if (pop) begin
      header_q  <= frame_header;
      cause_q   <= frame_cause;
      beats_q   <= frame_total;
      count_q   <= pop_send ? frame_count + 1'b1 : frame_count;
      discard_q <= discard_d;
      desc_q    <= desc_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane positions
  // ---------------------------------------------------------------------------
  // The next positions of a running frame and those of a starting one are
  // both built, and the late head.first only picks one of them.
  logic [ ROWS_W-1:0] start_rows;
  logic [  COL_W-1:0] start_length;
  logic [  ROW_W-1:0] start_index;
  logic [  ROW_W-1:0] depth_index;
  pos_t  [  LANES-1:0] pos_d;
  lane_t [  LANES-1:0] lanes;

  assign start_rows   = head_frame.header ? result.prof.rows : head_frame.desc.prof.rows;
  assign start_length = head_frame.header ? result.prof.length : head_frame.desc.prof.length;
  assign start_index  = ROW_W'(start_rows - 1'b1);
  assign depth_index  = ROW_W'(desc_q.prof.rows - 1'b1);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pos
    logic [ROW_SUM_W-1:0] row_sum;
    logic                 wrap;
    pos_t                 run_next;
    pos_t                 start_pos;
    pos_t                 start_next;
    lane_t                run_lane;
    lane_t                start_lane;

    assign row_sum = ROW_SUM_W'(pos_q[lane].row) + ROW_SUM_W'(stride_row_tab[depth_index]);
    assign wrap    = (row_sum >= desc_q.prof.rows);

    assign run_next.row   = wrap ? ROW_W'(row_sum - desc_q.prof.rows) : ROW_W'(row_sum);
    assign run_next.col   = pos_q[lane].col - POS_COL_W'(stride_drop_tab[depth_index]) -
                            POS_COL_W'(wrap);
    assign start_pos.row  = first_row_tab[start_index][lane];
    assign start_pos.col  = POS_COL_W'(start_length) - POS_COL_W'(first_end_tab[start_index][lane]);
    assign start_next.row = second_row_tab[start_index][lane];
    assign start_next.col = POS_COL_W'(start_length)
                            - POS_COL_W'(second_end_tab[start_index][lane]);

    // Lane outputs, a negative column is past the frame
    assign run_lane.valid   = !pos_q[lane].col[POS_COL_W-1];
    assign run_lane.row     = run_lane.valid ? pos_q[lane].row : '0;
    assign run_lane.col     = run_lane.valid ? pos_q[lane].col[COL_W-1:0] : '0;
    assign start_lane.valid = !start_pos.col[POS_COL_W-1];
    assign start_lane.row   = start_lane.valid ? start_pos.row : '0;
    assign start_lane.col   = start_lane.valid ? start_pos.col[COL_W-1:0] : '0;

    assign pos_d[lane]      = head.first ? start_next : run_next;
    assign lanes[lane]      = head.first ? start_lane : run_lane;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (send) begin
      pos_q <= pos_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Data banks
  // ---------------------------------------------------------------------------
  // Even entries are kept in bank 0 and odd ones in bank 1. A popped entry is
  // read in the clock of its pop, and a push that meets a read of its own bank
  // is written from a hold register on the next clock. Pops and pushes both
  // step through the banks in turn, so the bank is free on that clock and the
  // held entry is not the next one read. REL has a macro of its own beside
  // each data bank, with the same enables and addresses.
  logic [BANKS-1:0]                  bank_read;
  logic [BANKS-1:0]                  bank_push;
  logic [BANKS-1:0]                  bank_write;
  logic [BANKS-1:0]                  hold_valid_q;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] hold_addr_q;
  logic [BANKS-1:0][     DATA_W-1:0] hold_data_q;
  logic [BANKS-1:0][     DATA_W-1:0] bank_data;
  logic [BANKS-1:0][   REL_BITS-1:0] bank_rel;
  logic [BANK_ADDR_W-1:0]            read_addr;
  logic [BANK_ADDR_W-1:0]            push_addr;
  logic                              ram_pop;

  assign ram_pop   = pop && !bypass;
  assign read_addr = BANK_ADDR_W'(entry_rd_q[PTR_W-1:1]);
  assign push_addr = BANK_ADDR_W'(entry_wr_q[PTR_W-1:1]);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [BANK_ADDR_W-1:0] bank_addr;
    logic [     DATA_W-1:0] bank_wdata;

    assign bank_read[bank]  = ram_pop && (entry_rd_q[0] == 1'(bank));
    assign bank_push[bank]  = entry_write && (entry_wr_q[0] == 1'(bank));
    assign bank_write[bank] = hold_valid_q[bank] || (bank_push[bank] && !bank_read[bank]);
    assign bank_addr        = bank_read[bank] ? read_addr
                              : (hold_valid_q[bank] ? hold_addr_q[bank] : push_addr);
    assign bank_wdata       = hold_valid_q[bank] ? hold_data_q[bank] : push_data_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[bank] <= 1'b0;
      end else begin
        hold_valid_q[bank] <= bank_push[bank] && bank_read[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (bank_push[bank] && bank_read[bank]) begin
        hold_addr_q[bank] <= push_addr;
        hold_data_q[bank] <= push_data_i;
      end
    end

    tk_ram_1p #(
      .DEPTH(BANK_WORDS),
      .WIDTH(DATA_W)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (bank_read[bank] || bank_write[bank]),
      .we_i   (bank_write[bank]),
      .addr_i (bank_addr),
      .wdata_i(bank_wdata),
      .rdata_o(bank_data[bank])
    );

    if (ERASURE_EN) begin : g_rel
      logic [REL_BITS-1:0] hold_rel_q;
      logic [  DATA_W-1:0] rel_wdata;
      logic [  DATA_W-1:0] rel_rdata;

      always_ff @(posedge clk_i) begin
        if (bank_push[bank] && bank_read[bank]) begin
          hold_rel_q <= push_rel_i;
        end
      end

      assign rel_wdata = DATA_W'(hold_valid_q[bank] ? hold_rel_q : push_rel_i);

      tk_ram_1p #(
        .DEPTH(BANK_WORDS),
        .WIDTH(DATA_W)
      ) u_rel_ram (
        .clk_i  (clk_i),
        .ce_i   (bank_read[bank] || bank_write[bank]),
        .we_i   (bank_write[bank]),
        .addr_i (bank_addr),
        .wdata_i(rel_wdata),
        .rdata_o(rel_rdata)
      );

      assign bank_rel[bank] = rel_rdata[REL_BITS-1:0];

      logic unused_rel_bits;
      assign unused_rel_bits = ^rel_rdata[DATA_W-1:REL_BITS];
    end else begin : g_no_rel
      assign bank_rel[bank] = '0;
    end

    `TK_ASSERT(HoldDrains_A, hold_valid_q[bank] |-> !bank_read[bank] && !bank_push[bank])
  end

  // ---------------------------------------------------------------------------
  // Beat outputs
  // ---------------------------------------------------------------------------
  logic                 beat_valid_q;
  logic                 close_valid_q;
  logic                 from_bank_q;
  logic                 read_bank_q;
  logic  [DATA_W-1:0]   data_q;
  logic  [REL_BITS-1:0] rel_q;
  logic  [ LANES-1:0]   flags_q;
  lane_t [ LANES-1:0]   lane_q;
  logic  [ LANES-1:0]   flags;

  if (ERASURE_EN) begin : g_flags
    logic [LANES-1:0] lane_valid;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_valid
      assign lane_valid[lane] = lanes[lane].valid;
    end

    assign flags = head.flags & lane_valid;
  end else begin : g_no_flags
    logic unused_flags;

    assign unused_flags = ^head.flags;
    assign flags        = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_first_q  <= 1'b0;
      close_valid_q <= 1'b0;
      from_bank_q   <= 1'b0;
      read_bank_q   <= 1'b0;
      flags_q       <= '0;
      lane_q        <= '0;
    end else begin
      beat_valid_q  <= send;
      beat_first_q  <= send && head.first;
      close_valid_q <= close;
      if (send) begin
        from_bank_q <= !bypass;
        read_bank_q <= entry_rd_q[0];
        flags_q     <= flags;
        lane_q      <= lanes;
      end
    end
  end

  // A beat that passed the empty buffer is taken from the push
  always_ff @(posedge clk_i) begin
    if (send && bypass) begin
      data_q <= push_data_i;
      rel_q  <= push_rel_i;
    end
  end

  assign beat_valid_o  = beat_valid_q;
  assign beat_first_o  = beat_first_q;
  assign beat_desc_o   = desc_q;
  assign beat_data_o   = from_bank_q ? bank_data[read_bank_q] : data_q;
  assign beat_rel_o    = from_bank_q ? bank_rel[read_bank_q] : rel_q;
  assign beat_flags_o  = flags_q;
  assign beat_lane_o   = lane_q;
  assign close_valid_o = close_valid_q;
  assign close_desc_o  = desc_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT(EntryPointersInRange_A, (32'(entry_rd_q) < DEPTH) && (32'(entry_wr_q) < DEPTH))
  `TK_ASSERT(EntryNoOverflow_A, entry_write |-> entry_count_q != COUNT_W'(DEPTH))
  `TK_ASSERT(FrameNoOverflow_A, frame_write |-> frame_count_q != FRAME_COUNT_W'(FRAME_DEPTH))
  `TK_ASSERT(FramesReserved_A, frame_count_q <= reserved_q)
  `TK_ASSERT(ReserveBounded_A, reserve_i |-> reserved_q < FRAME_COUNT_W'(FRAME_DEPTH))
  `TK_ASSERT(ReserveWithRoom_A, reserve_i |-> entry_count_q <= COUNT_W'(ROOM_LIMIT))
  `TK_ASSERT(StartWithSet_A, send && head.first |-> set_ready)
  `TK_ASSERT(ResultNoOverflow_A, result_valid_i |-> result_in_ready)
  `TK_ASSERT(FrameWithFirst_A, pop && head.first |-> (frame_count_q != '0) || push_valid_i)
  `TK_ASSERT(HeaderFirstIsBeatOrClose_A, pop && head.first && head_frame.header
                                         |-> head.beat || head.last)
  `TK_ASSERT(HeaderProfileSane_A,
             send && head.first && frame_header |-> (start_rows != '0)
                                                    && (start_length >= COL_W'(MIN_LENGTH)))
  `TK_ASSERT(BeatsInsideMax_A, send |-> frame_count < BEATS_W'(MAX_BEATS))
  `TK_ASSERT(HeaderTrialChecked_A, send && head.first && frame_header
                                   |-> trial_rules_ok(desc_d.trial, desc_d.prof))
  `TK_ASSERT_KNOWN(ControlKnown_A, {beat_valid_o, beat_first_o, close_valid_o, room_o})
  `TK_ASSERT(HeadKnown_A, head_valid |-> !$isunknown({head.first, head.beat, head.last}))
  `TK_ASSERT(ResultCountSane_A, 32'(result_count) <= FRAME_DEPTH)
  `TK_COVER(HeaderWaits_C, head_valid && !head_ready)
  `TK_COVER(BufferDeep_C, entry_count_q >= COUNT_W'(HDR_LATENCY))
  `TK_COVER(WaitForSet_C, head_valid && head.first && head.beat && !set_ready)
  `TK_COVER(NoRoom_C, !room_o)
  `TK_COVER(HoldWrite_C, hold_valid_q != '0)

endmodule
