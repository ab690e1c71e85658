// =============================================================================
// tk_enc_plan.sv : encoder beat planner, lane roles per output beat
// =============================================================================
`include "tk_assert.svh"

module tk_enc_plan
  import tk_pkg::*;
  import tk_enc_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      desc_valid_i,
  output logic      desc_ready_o,
  input  enc_desc_t desc_i,
  output logic      plan_valid_o,
  input  logic      plan_ready_i,
  output enc_plan_t plan_o
);

  localparam int unsigned HDR_COUNT_W = $clog2(HDR_BEATS + 1);

  // ---------------------------------------------------------------------------
  // Cursor: the next beat to plan
  // ---------------------------------------------------------------------------
  logic                                     cursor_valid_q;
  enc_desc_t                                cursor_desc_q;
  logic      [ BEATS_W-1:0]                 cursor_beat_q;
  logic      [     COL_W:0]                 cursor_column_q;
  logic      [   ROW_W-1:0]                 cursor_phase_q;
  logic      [MAX_ROWS-1:0][VEC_SLOT_W-1:0] cursor_base_q;
  logic      [HDR_COUNT_W-1:0]              cursor_header_q;

  logic                                     roles_valid_q;
  enc_role_t [   LANES-1:0]                 roles_q;
  logic      [  INFO_W-1:0]                 roles_info_total_q;
  logic      [  PROF_W-1:0]                 roles_profile_id_q;
  logic                                     roles_buffer_q;
  logic                                     roles_first_q;
  logic                                     roles_last_q;
  logic                                     roles_header_q;
  logic                                     roles_header_first_q;
  logic                                     roles_header_ahead_q;
  hdr_info_t                                roles_header_info_q;

  logic                                     plan_valid_q;
  enc_plan_t                                plan_q;

  enc_role_t [   LANES-1:0]                 roles;
  enc_plan_t                                plan;

  logic                                     plan_load;
  logic                                     roles_load;
  logic                                     cursor_step;
  logic                                     cursor_last;
  logic                                     cursor_done;
  logic                                     cursor_in_header;
  logic                                     desc_take;
  logic      [         4:0]                 phase_wrap;
  logic      [  ROWS_W-1:0]                 rows;

  assign plan_load        = !plan_valid_q || plan_ready_i;
  assign roles_load       = !roles_valid_q || plan_load;
  assign cursor_step      = cursor_valid_q && roles_load;
  assign cursor_in_header = cursor_desc_q.header && (cursor_header_q != HDR_COUNT_W'(HDR_BEATS));
  assign cursor_last      = !cursor_in_header && (cursor_beat_q == cursor_desc_q.beats - 1'b1);
  assign cursor_done      = cursor_last || (cursor_desc_q.header_ahead
                                            && (cursor_header_q == HDR_COUNT_W'(HDR_BEATS - 1)));
  assign desc_take        = desc_valid_i && (!cursor_valid_q || (cursor_step && cursor_done));
  assign rows             = cursor_desc_q.prof.rows;
  assign phase_wrap       = 5'(cursor_phase_q) + 5'(LANES);

  assign desc_ready_o = !cursor_valid_q || (cursor_step && cursor_done);

  // ---------------------------------------------------------------------------
  // First vector slot of every row
  // ---------------------------------------------------------------------------
  // Taken from the queued descriptor, so the role stage only selects it.
  logic [MAX_ROWS-1:0][VEC_SLOT_W-1:0] base;

  always_comb begin
    logic [COUNT_W-1:0] depth;
    logic [VEC_SLOT_W-1:0] next_base;
    depth     = row_depth(desc_i.prof.rows);
    next_base = '0;
    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      base[r]   = next_base;
      next_base = next_base + VEC_SLOT_W'(depth);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: row, column position and role of every lane
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [      4:0] offset;
    logic [  COL_W:0] column;
    logic [ROW_W-1:0] row;
    for (int k = 0; k < int'(LANES); k++) begin
      offset             = 5'(cursor_phase_q) + 5'(k);
      row                = mod_rows(rows, offset);
      column             = cursor_column_q + (COL_W + 1)'(div_rows(rows, offset));

      roles[k].row       = row;
      roles[k].index     = LANE_W'(div_rows(rows, 5'(k)));
      roles[k].valid     = (column < (COL_W + 1)'(cursor_desc_q.prof.length));
      roles[k].info      = (column < (COL_W + 1)'(cursor_desc_q.prof.dim[row]));
      roles[k].slot_base = cursor_base_q[row] - 1'b1 - VEC_SLOT_W'(roles[k].index);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: header information symbols
  // ---------------------------------------------------------------------------
  // Rows at and past l carry 0, whatever K the committed entry keeps for them.
  localparam int unsigned HDR_FIELD_W    = 5;
  localparam int unsigned HDR_FIELD_SYMS = MAX_ROWS * HDR_FIELD_W / SYM_W;

  hdr_info_t header_info;

  always_comb begin
    logic [MAX_ROWS*HDR_FIELD_W-1:0] fields;
    fields = '0;
    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      if (ROWS_W'(r) < rows) begin
        fields[r*HDR_FIELD_W+:HDR_FIELD_W] =
            HDR_FIELD_W'(cursor_desc_q.prof.length - cursor_desc_q.prof.dim[r] - 1'b1);
      end
    end
    header_info    = '0;
    header_info[0] = SYM_W'(ROW_W'(rows - 1'b1));
    header_info[1] = cursor_desc_q.prof.length;
    for (int i = 0; i < int'(HDR_FIELD_SYMS); i++) begin
      header_info[2+i] = fields[i*SYM_W+:SYM_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: header beats
  // ---------------------------------------------------------------------------
  // Beat 0 holds u_0 to u_7 and parity coefficients 23 to 16, beat 1 the
  // coefficients 15 to 0.
  hdr_parity_t      header_check;
  sym_t [LANES-1:0] header_data;

  assign header_check = header_parity(roles_header_info_q);

  always_comb begin
    for (int k = 0; k < int'(LANES); k++) begin
      if (!roles_header_first_q) begin
        header_data[k] = header_check[LANES-1-k];
      end else if (k < int'(HDR_INFO)) begin
        header_data[k] = roles_header_info_q[k];
      end else begin
        header_data[k] = header_check[HDR_PARITY-1-(k-int'(HDR_INFO))];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: counts per row, prefix per lane, slot and parity index
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [  LANES-1:0] info;
    logic [  LANES-1:0] below;
    logic [  LANES-1:0] row_info_lanes;
    logic [  LANES-1:0] row_parity_lanes;
    logic [COUNT_W-1:0] row_count;

    plan = '0;

    for (int k = 0; k < int'(LANES); k++) begin
      info[k] = roles_q[k].info;
    end

    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      for (int k = 0; k < int'(LANES); k++) begin
        row_info_lanes[k] = roles_q[k].info && (roles_q[k].row == ROW_W'(r));
        row_parity_lanes[k] = roles_q[k].valid && !roles_q[k].info && (roles_q[k].row == ROW_W'(r));
      end
      plan.row_info[r]   = count_lanes(row_info_lanes);
      plan.row_parity[r] = count_lanes(row_parity_lanes);
    end

    for (int k = 0; k < int'(LANES); k++) begin
      below                = LANES'((1 << k) - 1);
      row_count            = plan.row_info[roles_q[k].row];

      plan.lanes[k].valid  = roles_q[k].valid;
      plan.lanes[k].info   = roles_q[k].info;
      plan.lanes[k].row    = roles_q[k].row;
      plan.lanes[k].index  = roles_q[k].index;
      plan.lanes[k].prefix = LANE_W'(count_lanes(info & below));
      plan.lanes[k].slot   = roles_q[k].slot_base + VEC_SLOT_W'(row_count);
      plan.lanes[k].parity = LANE_W'(COUNT_W'(roles_q[k].index) - row_count);
    end

    plan.info_count = count_lanes(info);
    plan.info_total = roles_info_total_q;
    plan.profile_id = roles_profile_id_q;
    plan.buffer     = roles_buffer_q;
    plan.first      = roles_first_q;
    plan.last       = roles_last_q;

    plan.header       = roles_header_q;
    plan.header_first = roles_header_first_q;
    plan.header_ahead = roles_header_ahead_q;
    plan.header_data  = header_data;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_valid_q     <= 1'b0;
      cursor_desc_q      <= '0;
      cursor_beat_q      <= '0;
      cursor_column_q    <= '0;
      cursor_phase_q     <= '0;
      cursor_base_q      <= '0;
      roles_valid_q      <= 1'b0;
      roles_q            <= '0;
      roles_info_total_q <= '0;
      roles_profile_id_q <= '0;
      roles_buffer_q     <= 1'b0;
      roles_first_q      <= 1'b0;
      roles_last_q       <= 1'b0;
      roles_header_q       <= 1'b0;
      roles_header_first_q <= 1'b0;
      roles_header_ahead_q <= 1'b0;
      roles_header_info_q  <= '0;
      cursor_header_q      <= '0;
      plan_valid_q       <= 1'b0;
      plan_q             <= '0;
    end else begin
      if (plan_load) begin
        plan_valid_q <= roles_valid_q;
        if (roles_valid_q) begin
          plan_q <= plan;
        end
      end

      if (roles_load) begin
        roles_valid_q <= cursor_valid_q;
        if (cursor_valid_q) begin
          roles_q              <= cursor_in_header ? '0 : roles;
          roles_info_total_q   <= cursor_desc_q.info;
          roles_profile_id_q   <= cursor_desc_q.profile_id;
          roles_buffer_q       <= cursor_desc_q.buffer;
          roles_first_q        <= !cursor_in_header && (cursor_beat_q == '0);
          roles_last_q         <= cursor_last;
          roles_header_q       <= cursor_in_header;
          roles_header_first_q <= cursor_in_header && (cursor_header_q == '0);
          roles_header_ahead_q <= cursor_desc_q.header_ahead;
          roles_header_info_q  <= header_info;
        end
      end

      if (desc_take) begin
        cursor_valid_q  <= 1'b1;
        cursor_desc_q   <= desc_i;
        cursor_beat_q   <= '0;
        cursor_column_q <= '0;
        cursor_phase_q  <= '0;
        cursor_base_q   <= base;
        cursor_header_q <= '0;
      end else if (cursor_step) begin
        if (cursor_done) begin
          cursor_valid_q <= 1'b0;
        end else if (cursor_in_header) begin
          cursor_header_q <= cursor_header_q + 1'b1;
        end else begin
          cursor_beat_q   <= cursor_beat_q + 1'b1;
          cursor_column_q <= cursor_column_q + (COL_W + 1)'(div_rows(rows, phase_wrap));
          cursor_phase_q  <= mod_rows(rows, phase_wrap);
        end
      end
    end
  end

  assign plan_valid_o = plan_valid_q;
  assign plan_o       = plan_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] roles_info;

  always_comb begin
    for (int k = 0; k < int'(LANES); k++) begin
      roles_info[k] = roles[k].info;
    end
  end

  `TK_ASSERT_HANDSHAKE(PlanHold_A, plan_valid_o, plan_ready_i, plan_o)
  `TK_ASSERT(BeatInRange_A, cursor_valid_q |-> cursor_beat_q < cursor_desc_q.beats)
  `TK_ASSERT(PhaseInRange_A, cursor_valid_q |-> {1'b0, cursor_phase_q} < rows)
  `TK_ASSERT(RowsInRange_A, cursor_valid_q |-> (rows >= 1) && (rows <= ROWS_W'(MAX_ROWS)))
  `TK_ASSERT(FrameFilled_A,
             cursor_valid_q && cursor_last |-> roles[0].valid && !roles[LANES-1].info)
  `TK_ASSERT(FirstBeatFull_A, cursor_valid_q && (cursor_beat_q == '0) |-> roles_info != '0)
  `TK_ASSERT(HeaderBeatsInRange_A, cursor_header_q <= HDR_COUNT_W'(HDR_BEATS))
  `TK_ASSERT(HeaderAtFrameStart_A, cursor_valid_q && cursor_in_header |-> (cursor_beat_q == '0))
  `TK_ASSERT(HeaderAheadOnly_A, cursor_valid_q && cursor_desc_q.header_ahead |-> cursor_in_header)
  `TK_ASSERT(HeaderPlanEmpty_A,
             roles_valid_q && roles_header_q |-> (plan.info_count == '0) && !plan.first
                                                 && !plan.last && (plan.row_parity == '0))
  `TK_ASSERT(InfoCountInRange_A, roles_valid_q |-> plan.info_count <= COUNT_W'(LANES))

  for (genvar k = 0; k < int'(LANES); k++) begin : g_lane_check
    `TK_ASSERT(InfoSlotInRange_A,
               roles_valid_q && roles_q[k].info |-> plan.lanes[k].slot < VEC_SLOT_W'(VEC_SLOTS))
  end

endmodule
