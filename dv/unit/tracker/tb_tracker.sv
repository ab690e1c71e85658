// =============================================================================
// tb_tracker.sv : frame tracker order and dispatch testbench
// =============================================================================
`timescale 1ns/1ps
module tb_tracker;
  import tk_pkg::*;
  parameter int NE = 1;
  parameter int NFRAMES = 3000;

  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;

  logic desc_valid, desc_ready; syn_desc_t desc;
  logic order_valid, order_ready; syn_desc_t order;
  logic ctx_req_valid, ctx_req_ready; logic [SLOT_W-1:0] ctx_req_slot; logic [ROW_W-1:0] ctx_req_row;
  logic ctx_rsp_valid; syn_word_t ctx_rsp_word;
  logic [NE-1:0] load_valid, load_ready; engine_job_t load_job;
  logic [NE-1:0] syn_valid; logic [2:0] syn_row; syn_word_t syn_word;
  logic [NE-1:0] result_valid, result_ready; engine_result_t [NE-1:0] result;
  logic locate_valid, locate_ready; locate_job_t locate;

  tk_frame_tracker #(.NUM_ENGINES(NE)) dut (
    .clk_i(clk), .rst_ni(rst_n),
    .desc_valid_i(desc_valid), .desc_ready_o(desc_ready), .desc_i(desc),
    .order_valid_o(order_valid), .order_ready_i(order_ready), .order_o(order),
    .ctx_req_valid_o(ctx_req_valid), .ctx_req_ready_i(ctx_req_ready), .ctx_req_slot_o(ctx_req_slot), .ctx_req_row_o(ctx_req_row),
    .ctx_rsp_valid_i(ctx_rsp_valid), .ctx_rsp_word_i(ctx_rsp_word),
    .load_valid_o(load_valid), .load_ready_i(load_ready), .load_job_o(load_job),
    .syn_valid_o(syn_valid), .syn_row_o(syn_row), .syn_word_o(syn_word),
    .result_valid_i(result_valid), .result_ready_o(result_ready), .result_i(result),
    .locate_valid_o(locate_valid), .locate_ready_i(locate_ready), .locate_o(locate));

  function automatic syn_word_t word_of(int slot, int row, int gen);
    syn_word_t w;
    for (int i = 0; i < 32; i++) w[i] = 8'(slot * 37 + row * 11 + i + gen * 5);
    return w;
  endfunction

  // Lambda_0 is 1 in every engine result
  function automatic poly_t lambda_of(int slot, int gen);
    poly_t p;
    p[0] = 8'h01;
    for (int i = 1; i < TAPS; i++) p[i] = 8'(slot * 3 + i + gen);
    return p;
  endfunction

  // Result flags that vary with slot and generation
  function automatic logic flag_of(int slot, int gen, int period);
    return ((slot * 7 + gen) % period) == 0;
  endfunction

  int errors = 0;
  int gen_of_slot[SLOTS];
  bit slot_busy[SLOTS];
  syn_desc_t sent_q[$];
  syn_desc_t order_exp[$];
  syn_desc_t locate_exp[$];
  int n_sent = 0, n_order = 0, n_locate = 0, n_decode = 0;

  // descriptor source
  initial begin
    desc_valid = 0; desc = '0;
    wait (rst_n);
    while (n_sent < NFRAMES) begin
      @(posedge clk);
      if (desc_valid && desc_ready) begin desc_valid <= 0; n_sent++; end
      #0;
      if ((!desc_valid || desc_ready) && n_sent < NFRAMES && $urandom_range(0, 3) != 0) begin
        int free_slot; free_slot = -1;
        for (int s = 0; s < SLOTS; s++) if (!slot_busy[s] && free_slot < 0 && $urandom_range(0,1)) free_slot = s;
        if (free_slot >= 0) begin
          syn_desc_t d;
          d = '0;
          d.desc.slot = SLOT_W'(free_slot);
          d.desc.seq = 16'(n_sent + (desc_valid && desc_ready ? 0 : 0));
          d.desc.base = STORE_W'($urandom_range(0, STORE_BEATS - 1));
          d.desc.prof.rows = 4'($urandom_range(1, 8));
          d.desc.prof.length = 8'($urandom_range(40, 255));
          for (int r = 0; r < 8; r++) d.desc.prof.dim[r] = d.desc.prof.length - 8'($urandom_range(1, 32));
          for (int r = 0; r < 8; r++) begin
            if (r < d.desc.prof.rows) begin
              d.erased[r] = 6'($urandom_range(0, int'(d.desc.prof.length - d.desc.prof.dim[r])));
            end
          end
          case ($urandom_range(0, 5))
            0: d.fast = 1;
            1: d.desc.verdict = ING_SHORT;
            2: d.overflow = 1;
            default: ;
          endcase
          slot_busy[free_slot] = 1;
          gen_of_slot[free_slot]++;
          desc <= d; desc_valid <= 1;
          order_exp.push_back(d); locate_exp.push_back(d);
        end
      end
    end
  end

  // order sink
  always @(posedge clk) if (rst_n) begin
    if (order_valid && order_ready) begin
      syn_desc_t e; e = order_exp.pop_front();
      if (order !== e) begin errors++; $display("order mismatch t=%0t got slot %0d seq %0d exp slot %0d seq %0d", $time, order.desc.slot, order.desc.seq, e.desc.slot, e.desc.seq); end
      n_order++;
    end
    order_ready <= $urandom_range(0, 3) != 0;
  end

  // ctx store model: ready random, response 2 clocks later
  logic [1:0] rsp_pipe_v; logic [SLOT_W-1:0] rsp_slot[2]; logic [ROW_W-1:0] rsp_row[2];
  always @(posedge clk) begin
    if (!rst_n) begin rsp_pipe_v <= 0; ctx_rsp_valid <= 0; ctx_req_ready <= 0; end
    else begin
      rsp_pipe_v[0] <= ctx_req_valid && ctx_req_ready;
      rsp_slot[0] <= ctx_req_slot; rsp_row[0] <= ctx_req_row;
      rsp_pipe_v[1] <= rsp_pipe_v[0]; rsp_slot[1] <= rsp_slot[0]; rsp_row[1] <= rsp_row[0];
      ctx_rsp_valid <= rsp_pipe_v[1];
      ctx_rsp_word <= word_of(rsp_slot[1], rsp_row[1], gen_of_slot[rsp_slot[1]]);
      ctx_req_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // engines
  for (genvar e = 0; e < NE; e++) begin : g_eng
    int ctx_busy;      // contexts in use
    bit loading; engine_job_t job; int rows_got;
    engine_job_t pend[$]; int delay[$];
    always @(posedge clk) begin
      if (!rst_n) begin ctx_busy = 0; loading = 0; result_valid[e] <= 0; load_ready[e] <= 0; end
      else begin
        if (result_valid[e] && result_ready[e]) begin result_valid[e] <= 0; ctx_busy--; end
        if (load_valid[e] && load_ready[e]) begin
          loading = 1; job = load_job; rows_got = 0; ctx_busy++;
          // check seq_len
          for (int r = 0; r < 8; r++) begin
            // checked against the descriptor below at locate time
          end
        end
        if (syn_valid[e]) begin
          if (!loading) begin errors++; $display("syn without load"); end
          if (syn_row != 3'(rows_got)) begin errors++; $display("row order"); end
          if (syn_word != word_of(job.slot, rows_got, gen_of_slot[job.slot])) begin errors++; $display("word mismatch"); end
          rows_got++;
          if (rows_got == job.rows) begin loading = 0; pend.push_back(job); delay.push_back($urandom_range(1, 60)); end
        end
        foreach (delay[i]) if (delay[i] > 0) delay[i]--;
        if (!result_valid[e] || result_ready[e]) begin
          int pick; pick = -1;
          foreach (delay[i]) if (delay[i] == 0 && pick < 0) pick = i;
          if (pick >= 0 && !(result_valid[e] && !result_ready[e])) begin
            engine_job_t j; j = pend[pick];
            result[e] <= '0;
            result[e].slot <= j.slot;
            result[e].len <= 6'(j.slot + 3);
            result[e].capacity <= flag_of(j.slot, gen_of_slot[j.slot], 5);
            result[e].ambiguous <= flag_of(j.slot, gen_of_slot[j.slot], 3);
            result[e].lambda <= lambda_of(j.slot, gen_of_slot[j.slot]);
            result_valid[e] <= 1;
            pend.delete(pick); delay.delete(pick);
          end
        end
        load_ready[e] <= (ctx_busy < 2) && !loading && !(load_valid[e] && load_ready[e]);
      end
    end
  end

  // locate sink
  always @(posedge clk) if (rst_n) begin
    if (locate_valid && locate_ready) begin
      syn_desc_t e; bit dec; e = locate_exp.pop_front();
      dec = e.desc.verdict == ING_OK && !e.fast && !e.overflow;
      if (locate.sd !== e) begin errors++; $display("locate sd mismatch"); end
      if (locate.decode != dec) begin errors++; $display("decode flag"); end
      if (dec) begin
        n_decode++;
        if (locate.len != 6'(e.desc.slot + 3)) begin errors++; $display("len t=%0t slot %0d got %0d cap %0d", $time, e.desc.slot, locate.len, locate.capacity); end
        if (locate.lambda != lambda_of(e.desc.slot, gen_of_slot[e.desc.slot])) begin errors++; $display("lambda"); end
        if (locate.capacity != flag_of(e.desc.slot, gen_of_slot[e.desc.slot], 5)) begin errors++; $display("capacity flag"); end
        if (locate.ambiguous != flag_of(e.desc.slot, gen_of_slot[e.desc.slot], 3)) begin errors++; $display("ambiguous flag"); end
      end else if (locate.lambda != '0 || locate.len != 0 || locate.capacity || locate.ambiguous) begin errors++; $display("bypass payload"); end
      slot_busy[e.desc.slot] = 0;
      n_locate++;
    end
    locate_ready <= $urandom_range(0, 4) != 0;
  end

  // seq_len check on load
  always @(posedge clk) if (rst_n) begin
    for (int e = 0; e < NE; e++) if (load_valid[e] && load_ready[e]) begin
      syn_desc_t d;
      int found; found = 0;
      foreach (locate_exp[i]) if (locate_exp[i].desc.slot == load_job.slot) begin d = locate_exp[i]; found = 1; end
      if (!found) begin errors++; $display("load unknown slot"); end
      for (int r = 0; r < 8; r++) begin
        int exp_len; exp_len = (r < d.desc.prof.rows) ? int'(d.desc.prof.length) - int'(d.desc.prof.dim[r]) - int'(d.erased[r]) : 0;
        if (load_job.seq_len[r] != 6'(exp_len)) begin errors++; $display("seq_len r%0d %0d vs %0d", r, load_job.seq_len[r], exp_len); end
      end
      if (load_job.rows != d.desc.prof.rows) begin errors++; $display("rows"); end
    end
  end

  initial begin
    repeat (5) @(posedge clk);
    rst_n = 1;
    fork
      begin wait (n_locate == NFRAMES); end
      begin repeat (400000) @(posedge clk); errors++; $display("timeout sent %0d order %0d locate %0d", n_sent, n_order, n_locate); end
    join_any
    repeat (10) @(posedge clk);
    if (n_order != NFRAMES) errors++;
    if (errors == 0) $display("TEST tracker_ne%0d: PASS (%0d frames, %0d decoded)", NE, n_locate, n_decode);
    else $display("TEST tracker_ne%0d: FAIL %0d errors", NE, errors);
    $finish;
  end
endmodule
