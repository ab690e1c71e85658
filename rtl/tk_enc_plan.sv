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

  // ---------------------------------------------------------------------------
  // Cursor: the next beat to plan
  // ---------------------------------------------------------------------------
  logic                    cursor_valid_q;
  enc_desc_t               cursor_desc_q;
  logic      [BEATS_W-1:0] cursor_beat_q;
  logic      [    COL_W:0] cursor_column_q;
  logic      [  ROW_W-1:0] cursor_phase_q;

  logic                    plan_valid_q;
  enc_plan_t               plan_q;
  enc_plan_t               plan;

  logic                    plan_load;
  logic                    cursor_step;
  logic                    cursor_last;
  logic                    desc_take;
  logic      [        4:0] phase_wrap;

  assign plan_load = !plan_valid_q || plan_ready_i;
  assign cursor_step = cursor_valid_q && plan_load;
  assign cursor_last = (cursor_beat_q == cursor_desc_q.beats - 1'b1);
  assign desc_take = desc_valid_i && (!cursor_valid_q || (cursor_step && cursor_last));
  assign phase_wrap = 5'(cursor_phase_q) + 5'(LANES);

  assign desc_ready_o = !cursor_valid_q || (cursor_step && cursor_last);

  // ---------------------------------------------------------------------------
  // Lane roles
  // ---------------------------------------------------------------------------
  logic [  ROWS_W-1:0]                 rows;
  logic [ COUNT_W-1:0]                 depth;
  logic [MAX_ROWS-1:0][VEC_SLOT_W-1:0] base;

  assign rows  = cursor_desc_q.prof.rows;
  assign depth = row_depth(rows);

  always_comb begin
    logic [VEC_SLOT_W-1:0] next_base;
    next_base = '0;
    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      base[r]   = next_base;
      next_base = next_base + VEC_SLOT_W'(depth);
    end
  end

  always_comb begin
    logic [        4:0] offset;
    logic [    COL_W:0] column;
    logic [  ROW_W-1:0] row;
    logic [COUNT_W-1:0] info_seen;

    plan = '0;

    // Row, column position and role of every lane
    for (int k = 0; k < int'(LANES); k++) begin
      offset = 5'(cursor_phase_q) + 5'(k);
      row    = mod_rows(rows, offset);
      column = cursor_column_q + (COL_W+1)'(div_rows(rows, offset));

      plan.lanes[k].row   = row;
      plan.lanes[k].index = LANE_W'(div_rows(rows, 5'(k)));
      plan.lanes[k].valid = (column < (COL_W+1)'(cursor_desc_q.prof.length));
      plan.lanes[k].info  = (column < (COL_W+1)'(cursor_desc_q.prof.dim[row]));
    end

    // Counts per row and information prefix per lane
    info_seen = '0;
    for (int k = 0; k < int'(LANES); k++) begin
      plan.lanes[k].prefix = LANE_W'(info_seen);
      if (plan.lanes[k].info) begin
        info_seen = info_seen + 1'b1;
        plan.row_info[plan.lanes[k].row] = plan.row_info[plan.lanes[k].row] + 1'b1;
      end else if (plan.lanes[k].valid) begin
        plan.row_parity[plan.lanes[k].row] = plan.row_parity[plan.lanes[k].row] + 1'b1;
      end
    end
    plan.info_count = info_seen;

    // Vector slot of information lanes, parity index of parity lanes
    for (int k = 0; k < int'(LANES); k++) begin
      row = plan.lanes[k].row;
      plan.lanes[k].slot   = base[row]
                             + VEC_SLOT_W'(plan.row_info[row] - 1'b1 - COUNT_W'(plan.lanes[k].index));
      plan.lanes[k].parity = LANE_W'(COUNT_W'(plan.lanes[k].index) - plan.row_info[row]);
    end

    plan.info_total = cursor_desc_q.info;
    plan.profile_id = cursor_desc_q.profile_id;
    plan.buffer     = cursor_desc_q.buffer;
    plan.first      = (cursor_beat_q == '0);
    plan.last       = cursor_last;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_valid_q  <= 1'b0;
      cursor_desc_q   <= '0;
      cursor_beat_q   <= '0;
      cursor_column_q <= '0;
      cursor_phase_q  <= '0;
      plan_valid_q    <= 1'b0;
      plan_q          <= '0;
    end else begin
      if (plan_load) begin
        plan_valid_q <= cursor_valid_q;
        if (cursor_valid_q) begin
          plan_q <= plan;
        end
      end

      if (desc_take) begin
        cursor_valid_q  <= 1'b1;
        cursor_desc_q   <= desc_i;
        cursor_beat_q   <= '0;
        cursor_column_q <= '0;
        cursor_phase_q  <= '0;
      end else if (cursor_step) begin
        if (cursor_last) begin
          cursor_valid_q <= 1'b0;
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
  `TK_ASSERT_HANDSHAKE(PlanHold_A, plan_valid_o, plan_ready_i, plan_o)
  `TK_ASSERT(BeatInRange_A, cursor_valid_q |-> cursor_beat_q < cursor_desc_q.beats)
  `TK_ASSERT(PhaseInRange_A, cursor_valid_q |-> {1'b0, cursor_phase_q} < rows)
  `TK_ASSERT(RowsInRange_A, cursor_valid_q |-> (rows >= 1) && (rows <= ROWS_W'(MAX_ROWS)))
  `TK_ASSERT(FrameFilled_A,
             cursor_valid_q && cursor_last |-> plan.lanes[0].valid && !plan.lanes[LANES-1].info)
  `TK_ASSERT(FirstBeatFull_A, cursor_valid_q && (cursor_beat_q == '0) |-> plan.info_count != '0)

endmodule
