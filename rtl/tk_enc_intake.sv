// =============================================================================
// tk_enc_intake.sv : encoder input, profile capture, length check
// =============================================================================
`include "tk_assert.svh"

module tk_enc_intake
  import tk_pkg::*;
  import tk_enc_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  profile_t  [NUM_PROFILES-1:0]      profiles_i,
  input  logic      [NUM_PROFILES-1:0]      profile_valid_i,
  input  logic      [NUM_PROFILES-1:0]      gen_bank_i,
  input  logic                              in_valid_i,
  output logic                              in_ready_o,
  input  logic      [      DATA_W-1:0]      in_data_i,
  input  logic      [        PROF_W:0]      in_user_i,
  input  logic                              in_last_i,
  input  logic                              derive_idle_i,
  output logic                              derive_valid_o,
  output profile_t                          derive_prof_o,
  output logic      [      PROF_W-1:0]      derive_profile_id_o,
  output logic                              derive_bank_o,
  output logic                              derive_buffer_o,
  output logic      [NUM_PROFILES-1:0][1:0] busy_o,
  input  logic                              release_valid_i,
  input  logic                              release_buffer_i,
  output logic                              desc_valid_o,
  input  logic                              desc_ready_i,
  output enc_desc_t                         desc_o,
  output logic                              beat_valid_o,
  input  logic                              beat_ready_i,
  output logic      [      DATA_W-1:0]      beat_data_o,
  output logic                              beat_end_o,
  output logic                              len_err_o
);

  localparam logic [REF_W-1:0] REF_MAX = '1;

  logic              in_header;
  logic [PROF_W-1:0] in_profile_id;

  assign in_header     = in_user_i[PROF_W];
  assign in_profile_id = in_user_i[PROF_W-1:0];

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                      run_q;
  logic                                      expect_first_q;

  logic                                      hold_valid_q;
  logic                                      hold_first_q;
  logic                                      hold_last_q;
  logic       [      DATA_W-1:0]             hold_data_q;

  profile_t                                  frame_prof_q;
  logic       [      PROF_W-1:0]             frame_profile_id_q;
  logic                                      frame_header_q;
  logic                                      frame_committed_q;
  logic                                      frame_bank_q;
  logic                                      admitted_q;
  logic                                      frame_buffer_q;
  logic                                      discard_q;
  logic       [     BEATS_W-1:0]             count_q;
  logic       [     BEATS_W-1:0]             count_d;

  logic       [ VEC_BUFFERS-1:0]             tag_valid_q;
  logic       [ VEC_BUFFERS-1:0][PROF_W-1:0] tag_profile_q;
  logic       [ VEC_BUFFERS-1:0]             tag_bank_q;
  enc_shape_t [ VEC_BUFFERS-1:0]             tag_shape_q;
  logic       [ VEC_BUFFERS-1:0][ REF_W-1:0] refs_q;
  logic                                      victim_q;
  logic       [NUM_PROFILES-1:0]             bank_seen_q;
  logic       [NUM_PROFILES-1:0]             valid_seen_q;

  logic                                      len_err_q;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  logic                                      accept;
  logic                                      accept_first;
  logic                                      hold_drain;
  logic       [NUM_PROFILES-1:0]             entry_changed;
  logic       [ VEC_BUFFERS-1:0]             tag_live;
  logic       [ VEC_BUFFERS-1:0]             tag_hit;
  logic                                      hit;
  logic                                      unused_buffer;
  logic                                      free_buffer;
  logic                                      admit_pending;
  logic                                      admit;
  logic                                      admit_buffer;
  logic                                      frame_buffer;
  enc_shape_t                                frame_shape;

  assign frame_shape.dim    = frame_prof_q.dim;
  assign frame_shape.length = frame_prof_q.length;
  assign frame_shape.rows   = frame_prof_q.rows;

  assign entry_changed      = (gen_bank_i ^ bank_seen_q) | (profile_valid_i ^ valid_seen_q);

  // A tag dies in the clock after its entry changes, which keeps the
  // generator banks off the admission path. A hit in the clock of the change
  // is still right: the frame compares the bank and shape it captured, and
  // the entry cannot return to the tag's bank before another expansion.
  always_comb begin
    for (int b = 0; b < int'(VEC_BUFFERS); b++) begin
      tag_live[b] = tag_valid_q[b] && !entry_changed[tag_profile_q[b]];
      tag_hit[b]  = tag_valid_q[b] && (tag_profile_q[b] == frame_profile_id_q)
                    && (tag_bank_q[b] == frame_bank_q) && (tag_shape_q[b] == frame_shape);
    end
  end

  // A frame is admitted from the holding register: on a tag hit at once, else
  // when the lookahead unit is idle and a buffer is unused, into that buffer.
  // The first beat is held while the frame waits, so its header beats can be
  // queued behind the frame ahead before the frame two back frees a buffer.
  assign hit           = |tag_hit;
  assign unused_buffer = (refs_q[0] == '0) || (refs_q[1] == '0);
  assign free_buffer   = ((refs_q[0] == '0) && (refs_q[1] == '0)) ? victim_q : (refs_q[0] != '0);
  assign admit_pending = hold_valid_q && hold_first_q && frame_committed_q && !admitted_q;
  assign admit         = admit_pending && (hit || (derive_idle_i && unused_buffer));
  assign admit_buffer  = hit ? tag_hit[1] : free_buffer;
  assign frame_buffer  = admitted_q ? frame_buffer_q : admit_buffer;

  assign in_ready_o = run_q && (!hold_valid_q || hold_drain);
  assign accept = in_valid_i && in_ready_o;
  assign accept_first = accept && expect_first_q;

  assign derive_valid_o = admit && !hit;
  assign derive_prof_o = frame_prof_q;
  assign derive_profile_id_o = frame_profile_id_q;
  assign derive_bank_o = frame_bank_q;
  assign derive_buffer_o = admit_buffer;

  // The bank of a frame that waits for admission is in use
  always_comb begin
    busy_o = '0;
    if (admit_pending) begin
      busy_o[frame_profile_id_q][frame_bank_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Length check of the held beat
  // ---------------------------------------------------------------------------
  logic [ INFO_W-1:0] info_total;
  logic [BEATS_W-1:0] expected;
  logic [BEATS_W-1:0] position;
  logic               dropping;
  logic               at_expected;
  logic               frame_short;
  logic               frame_long;
  logic               push_beat;
  logic               push_desc;
  logic               beat_go;
  logic               desc_go;
  logic               header_go;
  logic               beat_done;
  logic               desc_done;
  logic               beat_sent_q;
  logic               desc_sent_q;
  logic               header_ahead_q;
  logic               header_sent_q;

  // Balanced sum of the row dimensions, because a chained sum misses the clock
  always_comb begin
    logic [MAX_ROWS-1:0][INFO_W-1:0]   row_info;
    logic [MAX_ROWS/2-1:0][INFO_W-1:0] pair_info;
    logic [MAX_ROWS/4-1:0][INFO_W-1:0] quad_info;
    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      row_info[r] = (r < int'(frame_prof_q.rows)) ? INFO_W'(frame_prof_q.dim[r]) : '0;
    end
    for (int p = 0; p < int'(MAX_ROWS / 2); p++) begin
      pair_info[p] = row_info[2*p] + row_info[2*p+1];
    end
    for (int q = 0; q < int'(MAX_ROWS / 4); q++) begin
      quad_info[q] = pair_info[2*q] + pair_info[2*q+1];
    end
    info_total = quad_info[0] + quad_info[1];
  end

  assign expected = BEATS_W'((info_total + INFO_W'(15)) >> 4);
  assign position = hold_first_q ? BEATS_W'(1) : count_q + 1'b1;
  assign dropping = hold_first_q ? !frame_committed_q : discard_q;
  assign at_expected = (position == expected);
  assign frame_short = !dropping && hold_last_q && !at_expected;
  assign frame_long = !dropping && !hold_last_q && at_expected;

  assign push_beat = hold_valid_q && !dropping;
  assign push_desc = hold_valid_q && hold_first_q && frame_committed_q;
  // The descriptor leaves as soon as the frame is admitted, ahead of its
  // first beat, so the planner has it before the window takes that beat.
  assign beat_go    = push_beat && !beat_sent_q && (!push_desc || admitted_q || admit);
  assign desc_go    = push_desc && !desc_sent_q && (admitted_q || admit)
                      && (!header_ahead_q || header_sent_q);
  assign beat_done  = !push_beat || beat_sent_q || (beat_go && beat_ready_i);
  assign desc_done  = !push_desc || desc_sent_q || (desc_go && desc_ready_i);
  assign hold_drain = hold_valid_q && beat_done && desc_done;

  // A header frame that is not admitted in its first clock waits for the
  // lookahead unit or for a buffer, so a frame ahead is still to be output.
  // Its header beats go ahead as a descriptor of their own and leave behind
  // that frame without vectors, and the frame's descriptor follows at
  // admission. The header descriptor names buffer 0, because no buffer is
  // chosen yet.
  assign header_go  = push_desc && frame_header_q && !header_sent_q
                      && (header_ahead_q || !(admitted_q || admit));

  assign beat_valid_o = beat_go;
  assign beat_data_o = hold_data_q;
  assign beat_end_o = hold_last_q || at_expected;

  assign desc_valid_o = header_go || desc_go;
  assign desc_o.header = header_go || (frame_header_q && !header_ahead_q);
  assign desc_o.header_ahead = header_go;
  assign desc_o.prof = frame_prof_q;
  assign desc_o.profile_id = frame_profile_id_q;
  assign desc_o.buffer = frame_buffer && !header_go;
  assign desc_o.info = info_total;
  assign desc_o.beats = frame_beats(frame_prof_q.rows, frame_prof_q.length);

  always_comb begin
    count_d = count_q;
    if (hold_drain) begin
      count_d = hold_last_q ? '0 : position;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q          <= 1'b0;
      expect_first_q <= 1'b1;
      hold_valid_q   <= 1'b0;
      hold_first_q   <= 1'b0;
      hold_last_q    <= 1'b0;
      beat_sent_q    <= 1'b0;
      desc_sent_q    <= 1'b0;
      header_ahead_q <= 1'b0;
      header_sent_q  <= 1'b0;
      discard_q      <= 1'b0;
      count_q        <= '0;
      len_err_q      <= 1'b0;
    end else begin
      run_q <= 1'b1;
      count_q <= count_d;
      len_err_q <= hold_drain && ((hold_first_q && !frame_committed_q) || frame_short
                                  || frame_long);

      if (accept) begin
        expect_first_q <= in_last_i;
      end

      if (accept) begin
        beat_sent_q    <= 1'b0;
        desc_sent_q    <= 1'b0;
        header_ahead_q <= 1'b0;
        header_sent_q  <= 1'b0;
      end else begin
        beat_sent_q    <= beat_sent_q || (beat_go && beat_ready_i);
        desc_sent_q    <= desc_sent_q || (desc_go && desc_ready_i);
        header_ahead_q <= header_ahead_q || header_go;
        header_sent_q  <= header_sent_q || (header_go && desc_ready_i);
      end

      if (accept) begin
        hold_valid_q <= 1'b1;
        hold_first_q <= expect_first_q;
        hold_last_q  <= in_last_i;
      end else if (hold_drain) begin
        hold_valid_q <= 1'b0;
      end

      if (hold_drain) begin
        if (hold_last_q) begin
          discard_q <= 1'b0;
        end else if (hold_first_q && !frame_committed_q) begin
          discard_q <= 1'b1;
        end else if (frame_long) begin
          discard_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_data_q        <= '0;
      frame_prof_q       <= '0;
      frame_profile_id_q <= '0;
      frame_header_q     <= 1'b0;
      frame_committed_q  <= 1'b0;
      frame_bank_q       <= 1'b0;
      frame_buffer_q     <= 1'b0;
      admitted_q         <= 1'b0;
    end else begin
      if (accept) begin
        hold_data_q <= in_data_i;
      end
      if (accept_first) begin
        frame_prof_q       <= profiles_i[in_profile_id];
        frame_profile_id_q <= in_profile_id;
        frame_header_q     <= in_header;
        frame_committed_q  <= profile_valid_i[in_profile_id];
        frame_bank_q       <= gen_bank_i[in_profile_id];
      end
      if (admit) begin
        frame_buffer_q <= admit_buffer;
      end
      if (accept_first) begin
        admitted_q <= 1'b0;
      end else if (admit) begin
        admitted_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vector buffer tags and references
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q   <= '0;
      tag_profile_q <= '0;
      tag_bank_q    <= '0;
      tag_shape_q   <= '0;
      refs_q        <= '0;
      victim_q      <= 1'b0;
      bank_seen_q   <= '0;
      valid_seen_q  <= '0;
    end else begin
      bank_seen_q  <= gen_bank_i;
      valid_seen_q <= profile_valid_i;
      tag_valid_q  <= tag_live;

      if (derive_valid_o) begin
        tag_valid_q[admit_buffer]   <= 1'b1;
        tag_profile_q[admit_buffer] <= frame_profile_id_q;
        tag_bank_q[admit_buffer]    <= frame_bank_q;
        tag_shape_q[admit_buffer]   <= frame_shape;
      end
      if (admit) begin
        victim_q <= !admit_buffer;
      end

      for (int b = 0; b < int'(VEC_BUFFERS); b++) begin
        case ({
          admit && (admit_buffer == 1'(b)), release_valid_i && (release_buffer_i == 1'(b))
        })
          2'b10:   refs_q[b] <= refs_q[b] + 1'b1;
          2'b01:   refs_q[b] <= refs_q[b] - 1'b1;
          default: refs_q[b] <= refs_q[b];
        endcase
      end
    end
  end

  assign len_err_o = len_err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(InReadyKnown_A, in_ready_o)
  `TK_ASSERT(NoReadyBeforeRun_A, !run_q |-> !in_ready_o)
  `TK_ASSERT_HANDSHAKE(BeatHold_A, beat_valid_o, beat_ready_i, {beat_data_o, beat_end_o})
  `TK_ASSERT_HANDSHAKE(DescHold_A, desc_valid_o, desc_ready_i, desc_o)
  `TK_ASSERT(PositionInRange_A, hold_valid_q && !dropping |-> position <= expected)
  `TK_ASSERT(ExpectedInRange_A, hold_valid_q && frame_committed_q |-> expected != '0)
  `TK_ASSERT(DeriveWhenIdle_A, derive_valid_o |-> derive_idle_i)
  `TK_ASSERT(VictimFree_A, derive_valid_o |-> refs_q[derive_buffer_o] == '0)
  `TK_ASSERT(RefsNoOverflow_A, admit |-> refs_q[admit_buffer] != REF_MAX)
  `TK_ASSERT(FreeBufferOnMiss_A, admit && !hit |-> refs_q[admit_buffer] == '0)
  `TK_ASSERT(RefsNoUnderflow_A, release_valid_i |-> refs_q[release_buffer_i] != '0)
  `TK_ASSERT(SingleHit_A, !(&tag_hit))
  `TK_ASSERT(AdmitBeforePush_A, desc_go || (beat_valid_o && hold_first_q) |-> admitted_q || admit)
  `TK_ASSERT(HeaderAheadBehindFrame_A,
             header_go && !header_ahead_q |-> !derive_idle_i || !unused_buffer)
  `TK_ASSERT(HeaderAheadOnce_A, !(header_go && desc_go))
  `TK_ASSERT(HeaderAheadFirst_A, desc_go && header_ahead_q |-> header_sent_q && !desc_o.header)

endmodule
