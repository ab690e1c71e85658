// =============================================================================
// tb_egress.sv : smoke testbench for the decoder egress
// =============================================================================
module tb_egress;
  import tk_pkg::*;

  localparam int unsigned MAX_FRAMES  = 256;
  localparam int unsigned MAX_OUT     = 16384;
  localparam int unsigned TIMEOUT     = 400000;
  localparam int unsigned RSP_SLOTS   = 16;
  localparam int unsigned MAX_LATENCY = 4;
  localparam int unsigned FIRST_BASE  = STORE_BEATS - 8;

  // Frame record fields, as written by gen_vectors.py
  localparam int unsigned F_ROWS       = 0;
  localparam int unsigned F_LENGTH     = 4;
  localparam int unsigned F_POLICY     = 12;
  localparam int unsigned F_INGRESS    = 14;
  localparam int unsigned F_SEQ        = 16;
  localparam int unsigned F_PROFILE    = 32;
  localparam int unsigned F_FAST       = 36;
  localparam int unsigned F_OVERFLOW   = 37;
  localparam int unsigned F_ERASURES   = 38;
  localparam int unsigned F_OUTCOME    = 47;
  localparam int unsigned F_CAUSE      = 50;
  localparam int unsigned F_T          = 54;
  localparam int unsigned F_CORRECTED  = 60;
  localparam int unsigned F_COUNT      = 69;
  localparam int unsigned F_INFO_BEATS = 75;
  localparam int unsigned F_OUT_BEATS  = 91;
  localparam int unsigned F_FULL_RATE  = 100;
  localparam int unsigned F_CAP        = 101;
  localparam int unsigned F_ERASURE_EN = 107;
  localparam int unsigned F_STALL_STS  = 108;
  localparam int unsigned F_WRITTEN    = 109;
  localparam int unsigned F_RING_FILL  = 117;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic              clk;
  logic              rst_n;
  logic               order_valid;
  logic               order_ready;
  syn_desc_t          order;
  logic               verdict_valid;
  logic               verdict_ready;
  verdict_t           verdict;
  logic               rd_valid;
  logic               rd_ready;
  logic [STORE_W-1:0] rd_pos;
  logic               rsp_valid;
  logic [DATA_W-1:0]  rsp_data;
  logic [LANES-1:0]   rsp_flags;
  logic               release_valid;
  logic               slot_release_valid;
  logic [SLOT_W-1:0]  slot_release;
  logic               out_valid;
  logic               out_ready;
  logic [DATA_W-1:0]  out_data;
  logic [LANES:0]     out_user;
  logic               out_header;
  logic               out_last;
  logic               sts_valid;
  logic               sts_ready;
  logic [63:0]        sts_data;
  logic               event_valid;
  status_t            event_record;

  tk_egress dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .order_valid_i       (order_valid),
    .order_ready_o       (order_ready),
    .order_i             (order),
    .verdict_valid_i     (verdict_valid),
    .verdict_ready_o     (verdict_ready),
    .verdict_i           (verdict),
    .rd_valid_o          (rd_valid),
    .rd_ready_i          (rd_ready),
    .rd_pos_o            (rd_pos),
    .rsp_valid_i         (rsp_valid),
    .rsp_data_i          (rsp_data),
    .rsp_flags_i         (rsp_flags),
    .release_valid_o     (release_valid),
    .slot_release_valid_o(slot_release_valid),
    .slot_release_o      (slot_release),
    .dec_out_tvalid_o    (out_valid),
    .dec_out_tready_i    (out_ready),
    .dec_out_tdata_o     (out_data),
    .dec_out_tuser_o     ({out_header, out_user}),
    .dec_out_tlast_o     (out_last),
    .sts_tvalid_o        (sts_valid),
    .sts_tready_i        (sts_ready),
    .sts_tdata_o         (sts_data),
    .event_valid_o       (event_valid),
    .event_o             (event_record)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic [127:0] info_mem[MAX_FRAMES];
  logic [63:0]  dims_mem[MAX_FRAMES];
  logic [63:0]  status_mem[MAX_FRAMES];
  logic [39:0]  trial_mem[MAX_FRAMES];
  logic [71:0]  fix_mem[MAX_FRAMES*MAX_PARITY];
  logic [255:0] erasure_mem[MAX_FRAMES*MAX_ROWS];
  logic [143:0] store_mem[MAX_FRAMES*MAX_BEATS];
  logic [145:0] out_mem[MAX_OUT];
  logic [31:0]  count_mem[2];

  int frames;
  int out_total;
  int out_frame[MAX_OUT];
  int out_first[MAX_FRAMES];
  int full_frames;
  int full_out;

  function automatic int field(int f, int lsb, int width);
    return int'((info_mem[f] >> lsb) & ((128'd1 << width) - 1));
  endfunction

  function automatic syn_desc_t make_desc(int f, logic [SLOT_W-1:0] slot,
                                          logic [STORE_W-1:0] base);
    syn_desc_t sd;
    sd                      = '0;
    sd.erasures             = CNT9_W'(field(f, F_ERASURES, 9));
    sd.overflow             = 1'(field(f, F_OVERFLOW, 1));
    sd.fast                 = 1'(field(f, F_FAST, 1));
    sd.desc.slot            = slot;
    sd.desc.base            = base;
    sd.desc.verdict         = ingress_e'(field(f, F_INGRESS, 2));
    sd.desc.seq             = SEQ_W'(field(f, F_SEQ, 16));
    sd.desc.profile_id      = PROF_W'(field(f, F_PROFILE, 4));
    sd.desc.prof.rows       = ROWS_W'(field(f, F_ROWS, 4));
    sd.desc.prof.length     = COL_W'(field(f, F_LENGTH, 8));
    sd.desc.prof.cap        = LEN_W'(field(f, F_CAP, 6));
    sd.desc.prof.erasure_en = 1'(field(f, F_ERASURE_EN, 1));
    sd.desc.prof.policy     = policy_e'(field(f, F_POLICY, 2));
    sd.desc.prof.dim        = dims_mem[f];
    sd.desc.trial           = trial_cfg_t'(trial_mem[f][39:2]);
    return sd;
  endfunction

  function automatic verdict_t make_verdict(int f, logic [SLOT_W-1:0] slot,
                                            logic [STORE_W-1:0] base);
    verdict_t v;
    v           = '0;
    v.sd        = make_desc(f, slot, base);
    v.outcome   = outcome_e'(field(f, F_OUTCOME, 3));
    v.cause     = cause_e'(field(f, F_CAUSE, 4));
    v.t         = LEN_W'(field(f, F_T, 6));
    v.corrected = CNT9_W'(field(f, F_CORRECTED, 9));
    v.count     = LEN_W'(field(f, F_COUNT, 6));
    v.pass      = trial_mem[f][1:0];
    for (int i = 0; i < MAX_PARITY; i++) begin
      v.fixes[i] = fix_t'(fix_mem[f*MAX_PARITY+i]);
    end
    for (int r = 0; r < MAX_ROWS; r++) begin
      v.erasure_values[r] = erasure_mem[f*MAX_ROWS+r];
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  int unsigned rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state % range;
  endfunction

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  int cycle;
  int errors;
  bit done;
  bit full_phase;

  int next_order;
  int order_gap;
  int order_time[MAX_FRAMES];
  int last_order_time;
  int frame_slot[MAX_FRAMES];
  bit slot_busy[SLOTS];

  // Store ring: the frames' written beats at consecutive positions
  logic [143:0] ring[STORE_BEATS];
  int frame_base[MAX_FRAMES];
  int write_pos;
  int ring_used;
  int ring_waits;
  int wrap_frames;
  int fetch_frame;

  int next_verdict;
  int verdict_delay[MAX_FRAMES];
  bit verdict_taken[MAX_FRAMES];

  int requested[MAX_FRAMES];
  int responded[MAX_FRAMES];
  int rsp_due[RSP_SLOTS];
  int rsp_frame[RSP_SLOTS];
  int rsp_pos[RSP_SLOTS];
  int rsp_head;
  int rsp_tail;
  int last_due;

  int releases;
  int verdict_cycle[MAX_FRAMES];
  int last_response[MAX_FRAMES];
  bit slot_release_due;
  int slot_release_expected;
  int slot_releases;
  int queue_full_cycles;

  int out_index;
  int sts_index;
  int event_index;
  int last_accept;
  int frame_gap_max;
  int status_full_cycles;
  int out_stall;
  int sts_stall;
  bit status_stalled;
  int status_hold;

  function automatic void fail_check(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------
  initial begin
    string dir;
    int    seed;
    int    beat;
    if (!$value$plusargs("vectors=%s", dir)) begin
      dir = ".";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'h9e3779b9 ^ seed;
    write_pos = int'(FIRST_BASE);
    for (int p = 0; p < int'(STORE_BEATS); p++) begin
      ring[p] = {rnd(65536), rnd(32'hffffffff), rnd(32'hffffffff), rnd(32'hffffffff),
                 rnd(32'hffffffff)};
    end
    $readmemh({dir, "/info.hex"}, info_mem);
    $readmemh({dir, "/dims.hex"}, dims_mem);
    $readmemh({dir, "/status.hex"}, status_mem);
    $readmemh({dir, "/trial.hex"}, trial_mem);
    $readmemh({dir, "/fixes.hex"}, fix_mem);
    $readmemh({dir, "/erasure_values.hex"}, erasure_mem);
    $readmemh({dir, "/store.hex"}, store_mem);
    $readmemh({dir, "/out.hex"}, out_mem);
    $readmemh({dir, "/counts.hex"}, count_mem);
    frames      = int'(count_mem[0]);
    out_total   = int'(count_mem[1]);
    beat        = 0;
    full_frames = 0;
    full_out    = 0;
    for (int f = 0; f < frames; f++) begin
      out_first[f] = beat;
      for (int b = 0; b < field(f, F_OUT_BEATS, 9); b++) begin
        out_frame[beat] = f;
        beat++;
      end
      if (field(f, F_FULL_RATE, 1) != 0) begin
        full_frames++;
        full_out = beat;
      end
      if (field(f, F_FULL_RATE, 1) != 0) begin
        verdict_delay[f] = 20;
      end else if (field(f, F_STALL_STS, 1) != 0) begin
        verdict_delay[f] = 2;
      end else if (field(f, F_RING_FILL, 1) != 0) begin
        verdict_delay[f] = 400;
      end else begin
        verdict_delay[f] = int'(rnd(60));
      end
    end
    if ((frames == 0) || (beat != out_total)) begin
      $display("TEST egress_smoke: FAIL vectors missing or inconsistent");
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and idle inputs
  // ---------------------------------------------------------------------------
  initial begin
    rst_n         = 1'b0;
    order_valid   = 1'b0;
    order         = '0;
    verdict_valid = 1'b0;
    verdict       = '0;
    rd_ready      = 1'b0;
    rsp_valid     = 1'b0;
    rsp_data      = '0;
    rsp_flags     = '0;
    out_ready     = 1'b0;
    sts_ready     = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Sources, sinks and checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;

    if (!rst_n) begin
      if (out_valid || sts_valid || rd_valid || release_valid || slot_release_valid
          || event_valid) begin
        fail_check("output valid during reset");
      end
    end else if (!done) begin
      full_phase = (sts_index < full_frames) || (out_index < full_out);

      // Events and status records
      if (event_valid) begin
        if (event_index >= frames) begin
          fail_check("extra status event");
        end else if (event_record != status_t'(status_mem[event_index])) begin
          fail_check($sformatf("event %0d: %h, expected %h", event_index, event_record,
                               status_mem[event_index]));
        end
        event_index++;
      end
      if (event_index - sts_index >= int'(STATUS_DEPTH)) begin
        status_full_cycles++;
      end
      if (sts_valid && sts_ready) begin
        if (sts_index >= frames) begin
          fail_check("extra status record");
        end else if (sts_data != status_mem[sts_index]) begin
          fail_check($sformatf("status %0d: %h, expected %h", sts_index, sts_data,
                               status_mem[sts_index]));
        end
        sts_index++;
      end

      // Egress data
      if (out_valid) begin
        if (out_index >= out_total) begin
          fail_check("extra egress beat");
        end else if ((out_first[out_frame[out_index]] == out_index)
                     && (event_index <= out_frame[out_index])) begin
          fail_check($sformatf("frame %0d data before its status record",
                               out_frame[out_index]));
        end
      end
      if (out_valid && out_ready && (out_index < out_total)) begin
        if ({out_last, out_user, out_data} != out_mem[out_index]) begin
          fail_check($sformatf("beat %0d of frame %0d: %h, expected %h", out_index,
                               out_frame[out_index], {out_last, out_user, out_data},
                               out_mem[out_index]));
        end
        if (field(out_frame[out_index], F_FULL_RATE, 1) != 0) begin
          if (out_first[out_frame[out_index]] != out_index) begin
            if (cycle - last_accept != 1) begin
              fail_check($sformatf("gap of %0d clocks inside frame %0d",
                                   cycle - last_accept - 1, out_frame[out_index]));
            end
          end else if (out_index != 0) begin
            if (cycle - last_accept - 1 > frame_gap_max) begin
              frame_gap_max = cycle - last_accept - 1;
            end
          end
        end
        last_accept = cycle;
        out_index++;
      end

      // Store releases, one per frame in arrival order
      if (release_valid) begin
        int f;
        f = releases;
        if (f >= next_order) begin
          fail_check($sformatf("release %0d with %0d frames ordered", f, next_order));
        end else if (!verdict_taken[f] || (verdict_cycle[f] >= cycle)) begin
          fail_check($sformatf("release of frame %0d before its verdict", f));
        end else if ((responded[f] != field(f, F_INFO_BEATS, 8))
                     || (last_response[f] >= cycle)) begin
          fail_check($sformatf("release of frame %0d after %0d of %0d reads", f, responded[f],
                               field(f, F_INFO_BEATS, 8)));
        end else begin
          // Overwrite the freed beats so a late read returns garbage
          for (int b = 0; b < field(f, F_WRITTEN, 8); b++) begin
            ring[(frame_base[f]+b)%STORE_BEATS] = {rnd(65536), rnd(32'hffffffff),
                                                  rnd(32'hffffffff), rnd(32'hffffffff),
                                                  rnd(32'hffffffff)};
          end
          ring_used -= field(f, F_WRITTEN, 8);
        end
        releases++;
      end

      // Slot releases, one clock after each verdict
      if (slot_release_valid != slot_release_due) begin
        fail_check($sformatf("slot release %0b, expected %0b", slot_release_valid,
                             slot_release_due));
      end else if (slot_release_valid) begin
        if (int'(slot_release) != slot_release_expected) begin
          fail_check($sformatf("slot %0d released, expected %0d", slot_release,
                               slot_release_expected));
        end
        slot_busy[slot_release] = 1'b0;
        slot_releases++;
      end
      slot_release_due = 1'b0;

      // Read requests, in ring order of the frames with info beats
      if (rd_valid && rd_ready) begin
        int due;
        while ((fetch_frame < next_order)
               && (requested[fetch_frame] >= field(fetch_frame, F_INFO_BEATS, 8))) begin
          fetch_frame++;
        end
        if (fetch_frame >= next_order) begin
          fail_check($sformatf("read of position %0d with no frame to read", rd_pos));
        end else if (int'(rd_pos) != (frame_base[fetch_frame] + requested[fetch_frame])
                                     % int'(STORE_BEATS)) begin
          fail_check($sformatf("frame %0d read position %0d, expected %0d (beat %0d)",
                               fetch_frame, rd_pos, (frame_base[fetch_frame]
                               + requested[fetch_frame]) % int'(STORE_BEATS),
                               requested[fetch_frame]));
        end else begin
          due = cycle + 1 + int'(rnd(MAX_LATENCY));
          if (due <= last_due) begin
            due = last_due + 1;
          end
          last_due            = due;
          rsp_due[rsp_tail]   = due;
          rsp_frame[rsp_tail] = fetch_frame;
          rsp_pos[rsp_tail]   = int'(rd_pos);
          rsp_tail            = (rsp_tail + 1) % RSP_SLOTS;
          requested[fetch_frame]++;
        end
      end

      // Read responses from the ring, sampled by the DUT on their due edge
      if ((rsp_head != rsp_tail) && (rsp_due[rsp_head] == cycle + 1)) begin
        logic [143:0] word;
        word = ring[rsp_pos[rsp_head]];
        rsp_valid <= 1'b1;
        rsp_data  <= word[DATA_W-1:0];
        rsp_flags <= word[143:DATA_W];
        responded[rsp_frame[rsp_head]]++;
        last_response[rsp_frame[rsp_head]] = cycle + 1;
        rsp_head = (rsp_head + 1) % RSP_SLOTS;
      end else begin
        rsp_valid <= 1'b0;
        rsp_data  <= 'x;
        rsp_flags <= 'x;
      end

      // Verdicts
      if (verdict_valid && verdict_ready) begin
        verdict_taken[next_verdict] = 1'b1;
        verdict_cycle[next_verdict] = cycle;
        slot_release_due            = 1'b1;
        slot_release_expected       = frame_slot[next_verdict];
        next_verdict++;
        verdict_valid <= 1'b0;
      end
      if ((!verdict_valid || verdict_ready) && (next_verdict < next_order)
          && (cycle >= order_time[next_verdict] + verdict_delay[next_verdict])) begin
        verdict_valid <= 1'b1;
        verdict       <= make_verdict(next_verdict, SLOT_W'(frame_slot[next_verdict]),
                                      STORE_W'(frame_base[next_verdict]));
      end

      // Orders
      if (order_valid && !order_ready) begin
        queue_full_cycles++;
      end
      if (order_valid && order_ready) begin
        order_time[next_order] = cycle;
        last_order_time        = cycle;
        if ((field(next_order, F_STALL_STS, 1) != 0) && !status_stalled) begin
          status_stalled = 1'b1;
          status_hold    = 3000;
        end
        next_order++;
        order_valid <= 1'b0;
        if ((next_order < frames) && ((field(next_order, F_FULL_RATE, 1) != 0)
                                      || (field(next_order, F_STALL_STS, 1) != 0)
                                      || (field(next_order, F_RING_FILL, 1) != 0))) begin
          order_gap = 0;
        end else begin
          order_gap = int'(rnd(24));
        end
      end else if (!order_valid && (next_order < frames)) begin
        int slot;
        int written;
        bit send;
        slot = -1;
        for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
          if (!slot_busy[s]) begin
            slot = s;
          end
        end
        written = field(next_order, F_WRITTEN, 8);
        send    = (slot >= 0) && (cycle >= last_order_time + order_gap);
        if ((field(next_order, F_FULL_RATE, 1) == 0) && full_phase) begin
          send = 1'b0;
        end
        if (send && (ring_used + written > int'(STORE_BEATS))) begin
          ring_waits++;
          send = 1'b0;
        end
        if (send) begin
          // The ingress writes the frame's beats from the next free position
          slot_busy[slot]        = 1'b1;
          frame_slot[next_order] = slot;
          frame_base[next_order] = write_pos;
          for (int b = 0; b < written; b++) begin
            ring[(write_pos+b)%STORE_BEATS] = store_mem[next_order*MAX_BEATS+b];
          end
          if (frame_base[next_order] + field(next_order, F_INFO_BEATS, 8)
              > int'(STORE_BEATS)) begin
            wrap_frames++;
          end
          write_pos = (write_pos + written) % int'(STORE_BEATS);
          ring_used += written;
          order_valid <= 1'b1;
          order       <= make_desc(next_order, SLOT_W'(slot), STORE_W'(frame_base[next_order]));
        end
      end

      // Backpressure
      if (full_phase) begin
        out_ready <= 1'b1;
        sts_ready <= 1'b1;
        rd_ready  <= 1'b1;
      end else if (status_hold > 0) begin
        // Hold the status stream until the FIFO has been full for a while
        status_hold = (status_full_cycles >= 50) ? 0 : status_hold - 1;
        out_stall   = 0;
        sts_stall   = 0;
        out_ready <= 1'b1;
        sts_ready <= 1'b0;
        rd_ready  <= (rnd(5) != 0);
      end else begin
        if (out_stall > 0) begin
          out_stall--;
        end else if (rnd(300) == 0) begin
          out_stall = 50 + int'(rnd(350));
        end
        if (sts_stall > 0) begin
          sts_stall--;
        end else if (rnd(250) == 0) begin
          sts_stall = 100 + int'(rnd(400));
        end
        out_ready <= (out_stall == 0) && (rnd(4) != 0);
        sts_ready <= (sts_stall == 0) && (rnd(3) != 0);
        rd_ready  <= (rnd(5) != 0);
      end

      // End of run
      if ((releases == frames) && (slot_releases == frames) && (out_index == out_total)
          && (sts_index == frames) && (event_index == frames)) begin
        done = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict line
  // ---------------------------------------------------------------------------
  initial begin
    wait (cycle > 0);
    while (!done && (cycle < int'(TIMEOUT))) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (out_valid || sts_valid || rd_valid || release_valid || slot_release_valid
        || event_valid) begin
      fail_check("activity after the last frame");
    end
    if (done && (ring_used != 0)) begin
      fail_check($sformatf("%0d ring beats never released", ring_used));
    end
    $display("frames %0d, egress beats %0d, cycles %0d", frames, out_total, cycle);
    $display("status FIFO full for %0d clocks, largest gap between full-rate frames %0d",
             status_full_cycles, frame_gap_max);
    $display("frames read across the ring end %0d, orders held by a full queue %0d clocks",
             wrap_frames, queue_full_cycles);
    $display("orders held for ring space %0d clocks", ring_waits);
    if (!done) begin
      $display("stopped with %0d of %0d frames released, %0d slots, beat %0d of %0d, record %0d",
               releases, frames, slot_releases, out_index, out_total, sts_index);
      $display("TEST egress_smoke: FAIL timeout");
      $fatal(1);
    end else if (errors != 0) begin
      $display("TEST egress_smoke: FAIL %0d mismatches", errors);
      $fatal(1);
    end else if (frame_gap_max != 0) begin
      $display("TEST egress_smoke: FAIL gap between back-to-back full-rate frames");
      $fatal(1);
    end else if (status_full_cycles == 0) begin
      $display("TEST egress_smoke: FAIL status FIFO never filled");
      $fatal(1);
    end else if (wrap_frames == 0) begin
      $display("TEST egress_smoke: FAIL no frame read across the ring end");
      $fatal(1);
    end else if ((ring_waits == 0) || (queue_full_cycles == 0)) begin
      $display("TEST egress_smoke: FAIL ring or frame queue never filled");
      $fatal(1);
    end
    $display("TEST egress_smoke: PASS");
    $finish;
  end

endmodule
