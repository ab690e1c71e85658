// =============================================================================
// tb_ingress_store.sv : ingress and frame store smoke test
// =============================================================================
module tb_ingress_store
  import tk_pkg::*;
#(
  parameter bit          ERASURE_EN = 1,
  parameter int unsigned FRAMES     = 400,
  parameter int unsigned SEED       = 1
);

  localparam int unsigned MAX_TX = 160;
  localparam int unsigned READ_CHASE = 0;
  localparam int unsigned READ_CLOSED = 1;
  localparam int unsigned READ_SPOT = 2;
  localparam int unsigned SEGMENT = 25;
  localparam int unsigned SEGMENT_KINDS = 4;
  localparam int unsigned SEG_RACE = 0;
  localparam int unsigned SEG_MIX = 1;
  localparam int unsigned SEG_FILL = 2;
  localparam int unsigned SEG_SPOT = 3;
  localparam int unsigned TIMEOUT = 200000;
  localparam int unsigned MAX_LATENCY = 4;
  localparam int unsigned COMMITTED = 12;
  localparam int unsigned ROOM_LIMIT = STORE_BEATS - MAX_BEATS;
  localparam int unsigned BASE_QUEUE = 32;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = !clk;

  logic                           dec_in_tvalid;
  logic                           dec_in_tready;
  logic        [           127:0] dec_in_tdata;
  logic        [            68:0] dec_in_tuser;
  logic                           dec_in_tlast;
  profile_t    [NUM_PROFILES-1:0] profiles;
  logic        [NUM_PROFILES-1:0] profile_valid;
  trial_cfg_t  [NUM_PROFILES-1:0] trials;
  logic                           alloc_valid;
  logic        [      SLOT_W-1:0] alloc_slot;
  logic        [     STORE_W-1:0] alloc_base;
  logic                           alloc_take;
  logic        [     BEATS_W-1:0] alloc_beats;
  logic                           wr_valid;
  logic        [     STORE_W-1:0] wr_pos;
  logic        [      DATA_W-1:0] wr_data;
  logic        [       LANES-1:0] wr_flags;
  logic                           start_ready;
  logic                           start_pair_ready;
  logic                           store_close;
  logic                           beat_valid;
  logic                           beat_first;
  frame_desc_t                    beat_desc;
  logic        [      DATA_W-1:0] beat_data;
  logic        [ LANES*REL_W-1:0] beat_rel;
  logic        [       LANES-1:0] beat_flags;
  lane_t       [       LANES-1:0] beat_lane;
  logic                           close_valid;
  frame_desc_t                    close_desc;
  logic                           frame_event;
  logic                           slot_release_valid;
  logic        [      SLOT_W-1:0] slot_release;
  logic                           release_valid;
  logic                           rd_valid;
  logic                           rd_ready;
  logic        [     STORE_W-1:0] rd_pos;
  logic                           rsp_valid;
  logic        [      DATA_W-1:0] rsp_data;
  logic        [       LANES-1:0] rsp_flags;

  tk_ingress #(
    .ERASURE_EN(ERASURE_EN)
  ) u_ingress (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .dec_in_tvalid_i(dec_in_tvalid),
    .dec_in_tready_o(dec_in_tready),
    .dec_in_tdata_i (dec_in_tdata),
    .dec_in_tuser_i (dec_in_tuser),
    .dec_in_tlast_i (dec_in_tlast),
    .profiles_i     (profiles),
    .profile_valid_i(profile_valid),
    .trials_i       (trials),
    .alloc_valid_i  (alloc_valid),
    .alloc_slot_i   (alloc_slot),
    .alloc_base_i   (alloc_base),
    .alloc_take_o   (alloc_take),
    .alloc_beats_o  (alloc_beats),
    .wr_valid_o     (wr_valid),
    .wr_pos_o       (wr_pos),
    .wr_data_o      (wr_data),
    .wr_flags_o     (wr_flags),
    .store_close_o  (store_close),
    .hdr_cfg_i      ('0),
    .hdr_trial_i    ('0),
    .start_ready_i  (start_ready),
    .start_pair_ready_i(start_pair_ready),
    .beat_valid_o   (beat_valid),
    .beat_first_o   (beat_first),
    .beat_desc_o    (beat_desc),
    .beat_data_o    (beat_data),
    .beat_rel_o     (beat_rel),
    .beat_flags_o   (beat_flags),
    .beat_lane_o    (beat_lane),
    .close_valid_o  (close_valid),
    .close_desc_o   (close_desc),
    .frame_event_o  (frame_event)
  );

  tk_frame_store #(
    .ERASURE_EN(ERASURE_EN)
  ) u_store (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .alloc_valid_o       (alloc_valid),
    .alloc_slot_o        (alloc_slot),
    .alloc_base_o        (alloc_base),
    .alloc_take_i        (alloc_take),
    .alloc_beats_i       (alloc_beats),
    .close_valid_i       (store_close),
    .slot_release_valid_i(slot_release_valid),
    .slot_release_i      (slot_release),
    .release_valid_i     (release_valid),
    .wr_valid_i          (wr_valid),
    .wr_pos_i            (wr_pos),
    .wr_data_i           (wr_data),
    .wr_flags_i          (wr_flags),
    .rd_valid_i          (rd_valid),
    .rd_ready_o          (rd_ready),
    .rd_pos_i            (rd_pos),
    .rsp_valid_o         (rsp_valid),
    .rsp_data_o          (rsp_data),
    .rsp_flags_o         (rsp_flags)
  );

  // ---------------------------------------------------------------------------
  // Frame plan
  // ---------------------------------------------------------------------------
  int unsigned         f_profile  [         FRAMES];
  int unsigned         f_expect   [         FRAMES];
  int unsigned         f_tx       [         FRAMES];
  int unsigned         f_sent     [         FRAMES];
  int unsigned         f_gap      [         FRAMES];
  ingress_e            f_verdict  [         FRAMES];
  int unsigned         f_slot     [         FRAMES];
  int unsigned         f_base     [         FRAMES];
  int unsigned         f_mode     [         FRAMES];
  int unsigned         f_delay    [         FRAMES];
  int unsigned         f_hold     [         FRAMES];
  int unsigned         f_set_hold [         FRAMES];
  logic        [127:0] f_data     [FRAMES * MAX_TX];
  logic        [ 15:0] f_flags    [FRAMES * MAX_TX];
  logic        [ 47:0] f_rel      [FRAMES * MAX_TX];

  int unsigned         errors = 0;

  function automatic int unsigned key(int unsigned frame, int unsigned beat);
    return frame * MAX_TX + beat;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic profile_t make_profile(int unsigned rows, int unsigned length);
    profile_t entry;
    entry            = '0;
    entry.rows       = ROWS_W'(rows);
    entry.length     = COL_W'(length);
    entry.cap        = LEN_W'($urandom_range(16));
    entry.erasure_en = 1'($urandom_range(1));
    entry.policy     = POLICY_RAW;
    for (int row = 0; row < MAX_ROWS; row++) begin
      entry.dim[row] = COL_W'(length - 16);
    end
    return entry;
  endfunction

  // Expected lane label of symbol 16 * beat + lane
  function automatic lane_t lane_label(int unsigned prof, int unsigned beat, int unsigned lane);
    lane_t label;
    int unsigned rows, length, symbol;
    rows   = int'(profiles[prof].rows);
    length = int'(profiles[prof].length);
    symbol = beat * LANES + lane;
    label  = '0;
    if (symbol < rows * length) begin
      label.valid = 1'b1;
      label.row   = ROW_W'(symbol % rows);
      label.col   = COL_W'(length - 1 - symbol / rows);
    end
    return label;
  endfunction

  function automatic logic [15:0] stored_flags(int unsigned frame, int unsigned beat);
    logic [15:0] flags;
    flags = '0;
    if (ERASURE_EN) begin
      for (int lane = 0; lane < LANES; lane++) begin
        flags[lane] = f_flags[key(frame, beat)][lane] &&
            lane_label(f_profile[frame], beat, lane).valid;
      end
    end
    return flags;
  endfunction

  initial begin
    int unsigned pick;
    int unsigned seed;
    int unsigned segment;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    profile_valid = '0;
    profiles[0]   = make_profile(1, 32);
    profiles[1]   = make_profile(1, 33);
    profiles[2]   = make_profile(8, 255);
    profiles[3]   = make_profile(3, 100);
    profiles[4]   = make_profile(5, 77);
    profiles[5]   = make_profile(6, 41);
    profiles[6]   = make_profile(7, 255);
    profiles[7]   = make_profile(2, 200);
    profiles[8]   = make_profile(4, 37);
    profiles[9]   = make_profile(1, 255);
    profiles[10]  = make_profile(7, 32);
    profiles[11]  = make_profile(5, 48);
    for (int prof = COMMITTED; prof < NUM_PROFILES; prof++) begin
      profiles[prof] = make_profile(3, 60);
    end
    profile_valid[COMMITTED-1:0] = '1;
    for (int prof = 0; prof < NUM_PROFILES; prof++) begin
      trials[prof] = trial_cfg_t'({$urandom, $urandom});
    end

    // Segments of 25 frames take turns: reads that race the writes, a mix,
    // large frames behind one late reader that fill the ring, and reads of a
    // single word while the ring wraps, which find the word rewritten
    for (int frame = 0; frame < FRAMES; frame++) begin
      segment = (frame / SEGMENT) % SEGMENT_KINDS;
      pick    = $urandom_range(99);
      if (pick < 10) begin
        f_profile[frame] = COMMITTED + $urandom_range(NUM_PROFILES - COMMITTED - 1);
      end else if (pick < 20) begin
        f_profile[frame] = $urandom_range(1);
      end else if (((segment == SEG_FILL) || (segment == SEG_SPOT)) && (pick < 80)) begin
        f_profile[frame] = ($urandom_range(1) == 0) ? 2 : 6;
      end else begin
        f_profile[frame] = $urandom_range(COMMITTED - 1);
      end
      f_expect[frame] =
          int'(frame_beats(profiles[f_profile[frame]].rows, profiles[f_profile[frame]].length));
      pick = $urandom_range(99);
      if (f_profile[frame] >= COMMITTED) begin
        f_tx[frame]      = 1 + $urandom_range(9);
        f_verdict[frame] = ING_PROFILE;
        f_sent[frame]    = 0;
      end else if (pick < 12) begin
        f_tx[frame]      = 1 + $urandom_range(f_expect[frame] - 2);
        f_verdict[frame] = ING_SHORT;
        f_sent[frame]    = f_tx[frame];
      end else if (pick < 24) begin
        f_tx[frame]      = f_expect[frame] + 1 + $urandom_range(6);
        f_verdict[frame] = ING_LONG;
        f_sent[frame]    = f_expect[frame];
      end else begin
        f_tx[frame]      = f_expect[frame];
        f_verdict[frame] = ING_OK;
        f_sent[frame]    = f_expect[frame];
      end
      pick         = $urandom_range(3);
      f_gap[frame] = (pick < 2) ? 0 : ((pick == 2) ? 10 : 40);

      // Reader start: as the beats are written, or some clocks after the close
      pick         = $urandom_range(99);
      if ((segment == SEG_RACE && pick < 85) || (segment == SEG_MIX && pick < 40)) begin
        f_mode[frame]  = READ_CHASE;
        f_delay[frame] = 0;
      end else if ((segment == SEG_FILL) && (frame % SEGMENT == 0)) begin
        f_mode[frame]  = READ_CLOSED;
        f_delay[frame] = 1200 + $urandom_range(400);
      end else if ((segment == SEG_SPOT) && (frame % SEGMENT != 0)) begin
        f_mode[frame]  = READ_SPOT;
        f_delay[frame] = 4 + $urandom_range(8);
      end else begin
        f_mode[frame]  = READ_CLOSED;
        f_delay[frame] = $urandom_range(12);
      end

      // Clocks from the close to the slot release
      pick = $urandom_range(99);
      if ((segment != SEG_MIX) || (pick < 70)) begin
        f_hold[frame] = $urandom_range(8);
      end else if (pick < 92) begin
        f_hold[frame] = 20 + $urandom_range(40);
      end else begin
        f_hold[frame] = 300 + $urandom_range(600);
      end
      // Clocks from the close to the release of the accumulator set. Long
      // holds fill the delay buffer until it refuses a frame.
      pick = $urandom_range(99);
      if ((segment == SEG_SPOT) && (pick < 30)) begin
        f_set_hold[frame] = 40 + $urandom_range(80);
      end else begin
        f_set_hold[frame] = 3 + $urandom_range(10);
      end
      for (int beat = 0; beat < f_tx[frame]; beat++) begin
        f_data[key(frame, beat)]  = {$urandom, $urandom, $urandom, $urandom};
        f_flags[key(frame, beat)] = 16'($urandom);
        f_rel[key(frame, beat)]   = {16'($urandom), $urandom};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and sequencing
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n && (dec_in_tready || beat_valid || close_valid || rsp_valid)) begin
      fail("activity during reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  int unsigned drv_frame = 0;
  int unsigned drv_beat = 0;
  bit          in_fire = 1'b0;

  initial begin
    dec_in_tvalid = 1'b0;
    dec_in_tdata  = '0;
    dec_in_tuser  = '0;
    dec_in_tlast  = 1'b0;
  end

  always @(posedge clk) begin
    in_fire <= dec_in_tvalid && dec_in_tready;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (in_fire) begin
        drv_beat = drv_beat + 1;
        if (drv_beat == f_tx[drv_frame]) begin
          drv_frame = drv_frame + 1;
          drv_beat  = 0;
        end
      end
      if (dec_in_tvalid && !in_fire) begin
        // hold the offered beat
      end else if ((drv_frame < FRAMES) && ($urandom_range(99) >= f_gap[drv_frame])) begin
        dec_in_tvalid <= 1'b1;
        dec_in_tdata  <= f_data[key(drv_frame, drv_beat)];
        dec_in_tuser  <= {f_rel[key(drv_frame, drv_beat)], 1'b0, 4'(f_profile[drv_frame]),
                          f_flags[key(drv_frame, drv_beat)]};
        dec_in_tlast  <= (drv_beat + 1 == f_tx[drv_frame]);
      end else begin
        dec_in_tvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Syndrome unit accumulator sets
  // ---------------------------------------------------------------------------
  // A first beat takes one of the two sets, which comes back some clocks after
  // the frame's close, in close order. The readies follow the free sets one
  // clock late, as the syndrome unit's do.
  localparam int unsigned SETS = 2;

  int unsigned sets_free = SETS;
  int unsigned set_back_at[$];
  int unsigned set_waits = 0;
  int unsigned set_frame = 0;
  bit          set_held = 1'b0;

  initial begin
    start_ready      = 1'b1;
    start_pair_ready = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (beat_valid && beat_first) begin
        if (sets_free == 0) begin
          fail($sformatf("frame %0d starts without a free accumulator set", set_frame));
        end else begin
          sets_free = sets_free - 1;
        end
        set_held = 1'b1;
      end
      if (close_valid) begin
        if (set_held && (set_frame < FRAMES)) begin
          set_back_at.push_back(cycle + f_set_hold[set_frame]);
        end
        set_held  = 1'b0;
        set_frame = set_frame + 1;
      end
      if ((set_back_at.size() != 0) && (set_back_at[0] <= cycle)) begin
        void'(set_back_at.pop_front());
        sets_free = sets_free + 1;
      end
      if (u_ingress.u_delay.head_valid && u_ingress.u_delay.head.first &&
          u_ingress.u_delay.head.beat && !u_ingress.u_delay.set_ready) begin
        set_waits++;
      end
    end
  end

  always @(negedge clk) begin
    start_ready      <= (sets_free >= 1);
    start_pair_ready <= (sets_free >= 2);
  end

  // ---------------------------------------------------------------------------
  // Store model
  // ---------------------------------------------------------------------------
  // Positions are counted without wrap: written beats, frame bases, the end
  // of the claimed space and the tail. A frame claims its profile's beat
  // count when it is taken and gives back the rest at its close. The
  // allocation of the next clock follows from this clock's claim and tail.
  int unsigned             take_count = 0;
  int unsigned             free_count = 0;
  int unsigned             written = 0;
  int unsigned             claim = 0;
  int unsigned             written_beats       [FRAMES];
  logic        [SLOTS-1:0] tb_busy = '0;
  bit                      expect_alloc = 1'b0;
  int unsigned             max_used = 0;
  int unsigned             room_stalls = 0;
  int unsigned             slot_stalls = 0;

  function automatic int unsigned model_tail();
    if (free_count < take_count) begin
      return f_base[free_count];
    end
    return written;
  endfunction

  initial begin
    for (int frame = 0; frame < FRAMES; frame++) begin
      written_beats[frame] = 0;
    end
  end

  always @(posedge clk) begin
    logic [SLOTS-1:0] busy_next;
    int unsigned tail, written_next, queued_next, claim_next, store_frame, beat;

    if (rst_n) begin
      // A write or a close in the clock of a take belongs to the frame before
      store_frame = take_count - 1;
      if (wr_valid) begin
        beat = written_beats[store_frame];
        if ((take_count == 0) || (beat >= f_sent[store_frame])) begin
          fail($sformatf("store write without a beat to send, frame %0d", store_frame));
        end else if ((int'(wr_pos) != (f_base[store_frame] + beat) % STORE_BEATS) ||
                     (wr_data != f_data[key(store_frame, beat)]) ||
                     (wr_flags != stored_flags(store_frame, beat))) begin
          fail($sformatf("store write wrong, frame %0d beat %0d at %0d", store_frame, beat,
                         wr_pos));
        end
        written_beats[store_frame] = beat + 1;
      end
      if (frame_event != store_close) begin
        fail("frame_event apart from the store close");
      end
      if (store_close) begin
        if ((take_count == 0) || (written_beats[store_frame] != f_sent[store_frame])) begin
          fail($sformatf("store close of frame %0d after %0d writes", store_frame,
                         written_beats[store_frame]));
        end
      end

      if (alloc_valid != expect_alloc) begin
        fail($sformatf("alloc_valid %0d, expected %0d", alloc_valid, expect_alloc));
      end
      if (alloc_valid && (tb_busy[alloc_slot])) begin
        fail($sformatf("alloc_slot %0d is busy", alloc_slot));
      end
      if (!alloc_valid && !(&tb_busy)) begin
        room_stalls++;
      end
      if (&tb_busy) begin
        slot_stalls++;
      end

      tail         = model_tail();
      written_next = written + int'(wr_valid);
      busy_next    = tb_busy;
      claim_next   = store_close ? written_next : claim;

      if (alloc_take) begin
        if (take_count >= FRAMES) begin
          fail("take after the last frame");
        end else begin
          if (tb_busy[alloc_slot]) begin
            fail("slot handed out twice");
          end
          if (int'(alloc_base) != written_next % STORE_BEATS) begin
            fail($sformatf("alloc_base %0d, expected %0d", alloc_base, written_next % STORE_BEATS));
          end
          if (int'(alloc_beats) != ((f_profile[take_count] < COMMITTED) ? f_expect[take_count] : 0))
          begin
            fail($sformatf("alloc_beats %0d for frame %0d", alloc_beats, take_count));
          end
          f_slot[take_count]    = int'(alloc_slot);
          f_base[take_count]    = written_next;
          claim_next            = written_next + int'(alloc_beats);
          take_count            = take_count + 1;
          busy_next[alloc_slot] = 1'b1;
        end
      end
      if (slot_release_valid) begin
        if (!tb_busy[slot_release]) begin
          fail("release of a free slot");
        end
        busy_next[slot_release] = 1'b0;
      end
      if (wr_valid) begin
        if (written - tail >= STORE_BEATS) begin
          fail($sformatf("write over the tail, %0d beats live", written - tail));
        end
        if (written >= claim) begin
          fail($sformatf("write at %0d outside the claim, which ends at %0d", written, claim));
        end
        written = written_next;
      end
      if (written - tail > max_used) begin
        max_used = written - tail;
      end
      if (release_valid) begin
        if (free_count >= take_count) begin
          fail("store release without a frame");
        end else begin
          free_count = free_count + 1;
        end
      end

      // Takes and releases are seen by the room check one clock late, and no
      // allocation follows a take at once
      queued_next  = take_count - free_count;
      expect_alloc = !(&busy_next) && (claim - tail <= ROOM_LIMIT) &&
          (queued_next < BASE_QUEUE) && !alloc_take;
      claim        = claim_next;
      tb_busy <= busy_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat and close monitor
  // ---------------------------------------------------------------------------
  int unsigned mon_frame = 0;
  int unsigned mon_beat = 0;
  int unsigned close_count = 0;
  bit          f_closed        [FRAMES];
  int unsigned f_close_at      [FRAMES];

  initial begin
    for (int frame = 0; frame < FRAMES; frame++) begin
      f_closed[frame] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && beat_valid) begin
      if (mon_frame >= FRAMES || mon_beat >= f_sent[mon_frame]) begin
        fail($sformatf("unexpected beat, frame %0d beat %0d", mon_frame, mon_beat));
      end else begin
        if (beat_first != (mon_beat == 0)) begin
          fail($sformatf("beat_first wrong, frame %0d beat %0d", mon_frame, mon_beat));
        end
        if (beat_first && ((beat_desc.seq != SEQ_W'(mon_frame)) ||
                           (beat_desc.profile_id != PROF_W'(f_profile[mon_frame])) ||
                           (beat_desc.prof != profiles[f_profile[mon_frame]]) ||
                           (int'(beat_desc.slot) != f_slot[mon_frame]) ||
                           (int'(beat_desc.base) != f_base[mon_frame] % STORE_BEATS))) begin
          fail($sformatf("first beat descriptor wrong, frame %0d", mon_frame));
        end
        if (beat_first && (beat_desc.trial != (ERASURE_EN ? trials[f_profile[mon_frame]] : '0))) begin
          fail($sformatf("trial word wrong, frame %0d", mon_frame));
        end
        if (beat_rel != (ERASURE_EN ? f_rel[key(mon_frame, mon_beat)] : '0)) begin
          fail($sformatf("beat REL wrong, frame %0d beat %0d", mon_frame, mon_beat));
        end
        if (beat_data != f_data[key(mon_frame, mon_beat)]) begin
          fail($sformatf("beat data wrong, frame %0d beat %0d", mon_frame, mon_beat));
        end
        if (beat_flags != stored_flags(mon_frame, mon_beat)) begin
          fail($sformatf("beat flags wrong, frame %0d beat %0d", mon_frame, mon_beat));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (beat_lane[lane] != lane_label(f_profile[mon_frame], mon_beat, lane)) begin
            fail($sformatf(
                 "lane %0d label %h, expected %h, frame %0d beat %0d",
                 lane,
                 beat_lane[lane],
                 lane_label(
                     f_profile[mon_frame], mon_beat, lane
                 ),
                 mon_frame,
                 mon_beat
                 ));
          end
        end
        // The beat is in the ring by now, written in this clock at the latest
        if ((written_beats[mon_frame] <= mon_beat) &&
            !(wr_valid && (int'(wr_pos) == (f_base[mon_frame] + mon_beat) % STORE_BEATS))) begin
          fail($sformatf("beat ahead of its store write, frame %0d beat %0d", mon_frame, mon_beat
               ));
        end
      end
      mon_beat = mon_beat + 1;
    end

    if (rst_n && close_valid) begin
      if (mon_frame >= FRAMES) begin
        fail("close after the last frame");
      end else begin
        if ((close_desc.verdict != f_verdict[mon_frame]) ||
            (close_desc.seq != SEQ_W'(mon_frame)) ||
            (int'(close_desc.slot) != f_slot[mon_frame]) ||
            (int'(close_desc.base) != f_base[mon_frame] % STORE_BEATS) ||
            (mon_beat != f_sent[mon_frame])) begin
          fail($sformatf(
               "close wrong, frame %0d verdict %0d expected %0d, beats %0d of %0d",
               mon_frame,
               close_desc.verdict,
               f_verdict[mon_frame],
               mon_beat,
               f_sent[mon_frame]
               ));
        end
        f_closed[mon_frame]   = 1'b1;
        f_close_at[mon_frame] = cycle;
      end
      mon_frame   = mon_frame + 1;
      mon_beat    = 0;
      close_count = close_count + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot release, in close order after a random wait
  // ---------------------------------------------------------------------------
  int unsigned slot_frame = 0;
  bit          f_slot_back    [FRAMES];

  initial begin
    slot_release_valid = 1'b0;
    slot_release       = '0;
    for (int frame = 0; frame < FRAMES; frame++) begin
      f_slot_back[frame] = 1'b0;
    end
  end

  always @(negedge clk) begin
    slot_release_valid <= 1'b0;
    if (rst_n && (slot_frame < FRAMES) && f_closed[slot_frame] &&
        (cycle >= f_close_at[slot_frame] + f_hold[slot_frame])) begin
      slot_release_valid <= 1'b1;
      slot_release       <= SLOT_W'(f_slot[slot_frame]);
      f_slot_back[slot_frame] = 1'b1;
      slot_frame = slot_frame + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reader, frames in order
  // ---------------------------------------------------------------------------
  // The reader moves to the next frame once every beat is requested, so it
  // can read ahead of the slot release, as the egress does
  int unsigned rd_frame = 0;
  int unsigned rd_next = 0;
  int unsigned rd_gap = 0;
  bit          rd_fire = 1'b0;
  int unsigned f_answered        [FRAMES];
  int unsigned f_requested       [FRAMES];
  int unsigned spot_word = 0;
  int unsigned pend_frame_q      [     $];
  int unsigned pend_beat_q       [     $];
  int unsigned pend_at_q         [     $];
  int unsigned ready_low_run = 0;

  function automatic bit readable(int unsigned frame, int unsigned beat);
    if (f_mode[frame] == READ_CHASE) begin
      return written_beats[frame] > beat;
    end
    return f_closed[frame] && (cycle >= f_close_at[frame] + f_delay[frame]);
  endfunction

  initial begin
    rd_valid = 1'b0;
    rd_pos   = '0;
    for (int frame = 0; frame < FRAMES; frame++) begin
      f_answered[frame]  = 0;
      f_requested[frame] = 0;
    end
  end

  always @(posedge clk) begin
    rd_fire <= rd_valid && rd_ready;
    if (rst_n && rd_valid && rd_ready) begin
      f_requested[rd_frame] = f_requested[rd_frame] + 1;
      if (f_mode[rd_frame] != READ_SPOT) begin
        spot_word = int'(rd_pos) / 2;
      end
      pend_frame_q.push_back(rd_frame);
      pend_beat_q.push_back(rd_next);
      pend_at_q.push_back(cycle);
    end
    if (rst_n && rd_valid && !rd_ready) begin
      ready_low_run = ready_low_run + 1;
      if (ready_low_run > 1) begin
        fail("rd_ready low for more than one clock");
      end
    end else begin
      ready_low_run = 0;
    end
    if (rst_n && rsp_valid) begin
      if (pend_frame_q.size() == 0) begin
        fail("response without a request");
      end else begin
        int unsigned frame, beat, at;
        frame = pend_frame_q.pop_front();
        beat  = pend_beat_q.pop_front();
        at    = pend_at_q.pop_front();
        if (cycle - at > MAX_LATENCY) begin
          fail($sformatf("response after %0d clocks", cycle - at));
        end
        if (rsp_data != f_data[key(frame, beat)]) begin
          fail($sformatf(
               "read data wrong, frame %0d beat %0d at %0d",
               frame,
               beat,
               (f_base[frame] + beat) % STORE_BEATS
               ));
        end
        if (rsp_flags != stored_flags(frame, beat)) begin
          fail($sformatf("read flags wrong, frame %0d beat %0d", frame, beat));
        end
        f_answered[frame] = f_answered[frame] + 1;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (rd_fire) begin
        rd_next = rd_next + 1;
      end
      if ((rd_frame < take_count) && (rd_next == f_sent[rd_frame]) && f_closed[rd_frame] &&
          ((f_mode[rd_frame] == READ_CHASE) ||
           (cycle >= f_close_at[rd_frame] + f_delay[rd_frame]))) begin
        rd_frame = rd_frame + 1;
        rd_next  = 0;
        rd_gap   = 0;
        if ((rd_frame < FRAMES) && (f_mode[rd_frame] != READ_CHASE) && ($urandom_range(
                2
            ) == 0)) begin
          rd_gap = 30;
        end
      end
      // Spot frames read only the beats of the word read last before them
      while (!(rd_valid && !rd_fire) && (rd_frame < take_count) &&
             (f_mode[rd_frame] == READ_SPOT) && (rd_next < f_sent[rd_frame]) &&
             readable(
          rd_frame, rd_next
      ) && ((f_base[rd_frame] + rd_next) % STORE_BEATS / 2 != spot_word)) begin
        rd_next = rd_next + 1;
      end
      if (rd_valid && !rd_fire) begin
        // hold the request
      end else if ((rd_frame < take_count) && (rd_next < f_sent[rd_frame]) && readable(
              rd_frame, rd_next
          ) && ($urandom_range(
              99
          ) >= rd_gap)) begin
        rd_valid <= 1'b1;
        rd_pos   <= STORE_W'((f_base[rd_frame] + rd_next) % STORE_BEATS);
      end else begin
        rd_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store release, in order
  // ---------------------------------------------------------------------------
  // A frame's beats go back once they are all answered and its slot is back,
  // as the egress does after the verdict
  int unsigned released = 0;

  initial begin
    release_valid = 1'b0;
  end

  always @(negedge clk) begin
    release_valid <= 1'b0;
    if (rst_n && (released < rd_frame) && (f_answered[released] == f_requested[released]) &&
        f_slot_back[released]) begin
      release_valid <= 1'b1;
      released = released + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage of the read sources and the ring
  // ---------------------------------------------------------------------------
  int unsigned hold_reads = 0;
  int unsigned paired_reads = 0;
  int unsigned word_reads = 0;
  int unsigned buffer_reads = 0;
  int unsigned tag_drops = 0;
  int unsigned bank_beats = 0;
  int unsigned held_writes = 0;
  int unsigned room_refusals = 0;

  always @(posedge clk) begin
    if (rst_n && u_store.req_go) begin
      if (u_store.req_hold_hit) begin
        hold_reads++;
        if (u_store.wr_odd) begin
          paired_reads++;
        end
      end else if (u_store.req_word_hit) begin
        word_reads++;
      end else if (u_store.req_buffer_hit) begin
        buffer_reads++;
      end
    end
    if (rst_n && u_store.buffer_valid_q && !u_store.buffer_valid_d) begin
      tag_drops++;
    end
    if (rst_n && beat_valid && u_ingress.u_delay.from_bank_q) begin
      bank_beats++;
    end
    if (rst_n && (u_ingress.u_delay.hold_valid_q != '0)) begin
      held_writes++;
    end
    if (rst_n && dec_in_tvalid && !dec_in_tready && !u_ingress.delay_room && alloc_valid) begin
      room_refusals++;
    end
  end

  // ---------------------------------------------------------------------------
  // End
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (released == FRAMES) begin
      $display("%0d frames in %0d clocks, %0d beats, %0d wraps, most live %0d", FRAMES, cycle,
               written, written / STORE_BEATS, max_used);
      $display("reads from hold %0d (%0d while paired), word %0d, buffer %0d, tags dropped %0d",
               hold_reads, paired_reads, word_reads, buffer_reads, tag_drops);
      $display("clocks without allocation: %0d for room or queue, %0d for slots", room_stalls,
               slot_stalls);
      $display("delay buffer: %0d beats from the banks, %0d held writes, %0d clocks waiting for",
               bank_beats, held_writes, set_waits);
      $display("a set, %0d first beats refused for room", room_refusals);
      if (written / STORE_BEATS < 3 || max_used <= ROOM_LIMIT || room_stalls == 0 ||
          slot_stalls == 0 || hold_reads == 0 || paired_reads == 0 || word_reads == 0 ||
          buffer_reads == 0 || tag_drops == 0 || bank_beats == 0 || held_writes == 0 ||
          set_waits == 0 || room_refusals == 0) begin
        fail("a ring case was not reached");
      end
      if (errors == 0 && take_count == FRAMES) begin
        $display("TEST ingress_store: PASS");
      end else begin
        $display("TEST ingress_store: FAIL %0d errors", errors);
      end
      $finish;
    end
    if (cycle > TIMEOUT) begin
      $display("TEST ingress_store: FAIL timeout, %0d frames closed, %0d released", close_count,
               released);
      $finish;
    end
  end

endmodule
