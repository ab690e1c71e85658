// =============================================================================
// tb_tracker.sv : frame tracker order, dispatch and trial testbench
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
  ctx_kind_e ctx_req_kind;
  logic ctx_rsp_valid; syn_word_t ctx_rsp_word;
  logic [NE-1:0] load_valid, load_ready; engine_job_t load_job;
  logic [NE-1:0] syn_valid; logic [2:0] syn_row; syn_word_t syn_word;
  logic [NE-1:0] result_valid, result_ready; engine_result_t [NE-1:0] result;
  logic locate_valid, locate_ready; locate_job_t locate;
  logic outcome_valid, outcome_ready; search_outcome_t outcome;
  logic trial_row_valid, trial_row_ready; trial_row_t trial_row;
  logic trial_done_valid; logic [SLOT_W-1:0] trial_done_slot;
  logic eval_valid, eval_ready; eval_job_t eval;

  tk_frame_tracker #(.NUM_ENGINES(NE)) dut (
    .clk_i(clk), .rst_ni(rst_n),
    .desc_valid_i(desc_valid), .desc_ready_o(desc_ready), .desc_i(desc),
    .order_valid_o(order_valid), .order_ready_i(order_ready), .order_o(order),
    .ctx_req_valid_o(ctx_req_valid), .ctx_req_ready_i(ctx_req_ready), .ctx_req_slot_o(ctx_req_slot),
    .ctx_req_row_o(ctx_req_row), .ctx_req_kind_o(ctx_req_kind),
    .ctx_rsp_valid_i(ctx_rsp_valid), .ctx_rsp_word_i(ctx_rsp_word),
    .load_valid_o(load_valid), .load_ready_i(load_ready), .load_job_o(load_job),
    .syn_valid_o(syn_valid), .syn_row_o(syn_row), .syn_word_o(syn_word),
    .result_valid_i(result_valid), .result_ready_o(result_ready), .result_i(result),
    .locate_valid_o(locate_valid), .locate_ready_i(locate_ready), .locate_o(locate),
    .outcome_valid_i(outcome_valid), .outcome_ready_o(outcome_ready), .outcome_i(outcome),
    .trial_row_valid_o(trial_row_valid), .trial_row_ready_i(trial_row_ready), .trial_row_o(trial_row),
    .trial_done_valid_i(trial_done_valid), .trial_done_slot_i(trial_done_slot),
    .eval_valid_o(eval_valid), .eval_ready_i(eval_ready), .eval_o(eval));

  // ---------------------------------------------------------------------------
  // Contents, all functions of slot, generation and pass
  // ---------------------------------------------------------------------------
  function automatic syn_word_t word_of(int slot, int row, int gen, int pass);
    syn_word_t w;
    for (int i = 0; i < 32; i++) w[i] = 8'(slot * 37 + row * 11 + i + gen * 5 + pass * 71);
    return w;
  endfunction

  function automatic syn_word_t raw_of(int slot, int row, int gen);
    syn_word_t w;
    for (int i = 0; i < 32; i++) w[i] = 8'(slot * 13 + row * 29 + i * 3 + gen * 7 + 1);
    return w;
  endfunction

  // Flag list: f_r entries, and junk above them that the tracker must not use
  function automatic syn_word_t flags_of(int slot, int row, int gen);
    syn_word_t w;
    for (int i = 0; i < 32; i++) w[i] = 8'(slot * 5 + row * 17 + i * 7 + gen * 3 + 2);
    return w;
  endfunction

  // Lambda_0 is 1 in every engine result
  function automatic poly_t lambda_of(int slot, int gen, int pass);
    poly_t p;
    p[0] = 8'h01;
    for (int i = 1; i < TAPS; i++) p[i] = 8'(slot * 3 + i + gen + pass * 9);
    return p;
  endfunction

  function automatic logic flag_of(int slot, int gen, int pass, int period);
    return ((slot * 7 + gen + pass * 3) % period) == 0;
  endfunction

  function automatic int len_of(int slot, int pass);
    return (slot + 3 + pass * 5) % 33;
  endfunction

  function automatic logic [MAX_PARITY*COL_W-1:0] cols_of(int slot, int gen, int pass);
    logic [MAX_PARITY*COL_W-1:0] c;
    for (int i = 0; i < 32; i++) c[8*i+:8] = 8'(255 - i * 7 - slot - gen - pass);
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame plans
  // ---------------------------------------------------------------------------
  int errors = 0;
  int gen_of_slot[SLOTS];
  bit slot_busy[SLOTS];
  cause_e cause_plan[SLOTS][4];
  int last_pass[SLOTS];
  syn_word_t list_word[SLOTS][2];
  col_t trial_cols[SLOTS][4][$];
  int passes_run[SLOTS];
  int mod_pass[SLOTS];
  syn_desc_t order_exp[$];
  syn_desc_t eval_exp[$];
  int n_sent = 0, n_order = 0, n_eval = 0, n_decode = 0, n_trials = 0, n_rows = 0;
  int n_final_pass[4];
  // Fastest trial job from its first list read to its last row, per l
  int cycle = 0;
  int trial_start[SLOTS];
  int trial_fastest[9];
  always @(posedge clk) cycle <= cycle + 1;

  function automatic cause_e random_cause();
    cause_e starts[7] = '{CAUSE_CAPACITY, CAUSE_RADIUS, CAUSE_EQUATION, CAUSE_AMBIGUOUS,
                          CAUSE_DEGREE, CAUSE_BEYOND, CAUSE_ROOTS};
    if ($urandom_range(0, 9) < 3) return CAUSE_NONE;
    return starts[$urandom_range(0, 6)];
  endfunction

  // Trial word, list and flags of a new frame in a slot
  function automatic void plan_trials(inout syn_desc_t d, input int slot);
    int count, e_prev, erase[3], levels[32], used;
    int parity_min;
    parity_min = 32;
    for (int r = 0; r < d.desc.prof.rows; r++) begin
      int p; p = int'(d.desc.prof.length - d.desc.prof.dim[r]);
      if (p < parity_min) parity_min = p;
    end
    count = $urandom_range(0, 3);
    e_prev = 0;
    for (int k = 0; k < 3; k++) begin
      erase[k] = e_prev + $urandom_range(1, 8);
      if (erase[k] > 32) erase[k] = 32;
      e_prev = erase[k];
      d.desc.trial.erase[k] = 6'(erase[k]);
      d.desc.trial.cap[k] = 6'($urandom_range(0, 16));
    end
    d.desc.trial.count = 2'(count);
    // Levels: e_k - e_(k-1) entries of level k, spread over the list
    used = 0;
    for (int i = 0; i < 32; i++) levels[i] = 0;
    for (int k = 0; k < 3; k++) begin
      int want; want = erase[k] - (k > 0 ? erase[k-1] : 0);
      while (want > 0 && used < 32) begin
        int i; i = $urandom_range(0, 31);
        if (levels[i] == 0) begin levels[i] = k + 1; want--; used++; end
      end
    end
    list_word[slot][0] = '0;
    for (int k = 0; k < 4; k++) trial_cols[slot][k].delete();
    begin
      logic [255:0] cols_bits, level_bits;
      cols_bits = '0; level_bits = '0;
      for (int i = 0; i < 32; i++) begin
        col_t c; c = col_t'(250 - i * 3 - slot);
        if (levels[i] != 0) cols_bits[8*i+:8] = c;
        level_bits[2*i+:2] = 2'(levels[i]);
        for (int k = 1; k <= 3; k++) if (levels[i] != 0 && levels[i] <= k) trial_cols[slot][k].push_back(c);
      end
      for (int k = 0; k < 3; k++) begin
        d.taken[k] = 6'(trial_cols[slot][k+1].size());
        // Fewer candidates than e_k now and then
        if ($urandom_range(0, 9) == 0 && d.taken[k] > 0) d.taken[k] = d.taken[k] - 6'd1;
        level_bits[64+6*k+:6] = d.taken[k];
      end
      list_word[slot][0] = syn_word_t'(cols_bits);
      list_word[slot][1] = syn_word_t'(level_bits);
    end
  endfunction

  function automatic bit fits(syn_desc_t d, int k);
    if (k > int'(d.desc.trial.count)) return 0;
    if (d.taken[k-1] != d.desc.trial.erase[k-1]) return 0;
    for (int r = 0; r < d.desc.prof.rows; r++) begin
      if (int'(d.erased[r]) + int'(d.desc.trial.erase[k-1])
          > int'(d.desc.prof.length) - int'(d.desc.prof.dim[r])) return 0;
    end
    return 1;
  endfunction

  function automatic int erase_of(syn_desc_t d, int pass);
    return pass == 0 ? 0 : int'(d.desc.trial.erase[pass-1]);
  endfunction

  syn_desc_t desc_of_slot[SLOTS];

  // ---------------------------------------------------------------------------
  // Descriptor source
  // ---------------------------------------------------------------------------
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
          int k;
          d = '0;
          d.desc.slot = SLOT_W'(free_slot);
          d.desc.seq = 16'(n_sent);
          d.desc.base = STORE_W'($urandom_range(0, STORE_BEATS - 1));
          d.desc.prof.rows = 4'($urandom_range(1, 8));
          d.desc.prof.length = 8'($urandom_range(40, 255));
          d.desc.prof.cap = 6'($urandom_range(1, 16));
          for (int r = 0; r < 8; r++) d.desc.prof.dim[r] = d.desc.prof.length - 8'($urandom_range(1, 32));
          for (int r = 0; r < 8; r++) begin
            if (r < d.desc.prof.rows) begin
              int p; p = int'(d.desc.prof.length - d.desc.prof.dim[r]);
              d.erased[r] = ($urandom_range(0, 2) == 0) ? 6'($urandom_range(0, p)) : '0;
            end
          end
          case ($urandom_range(0, 7))
            0: d.fast = 1;
            1: d.desc.verdict = ING_SHORT;
            2: d.overflow = 1;
            default: ;
          endcase
          plan_trials(d, free_slot);
          for (int p = 0; p < 4; p++) cause_plan[free_slot][p] = random_cause();
          k = 0;
          if (d.desc.verdict == ING_OK && !d.fast && !d.overflow) begin
            while (cause_plan[free_slot][k] != CAUSE_NONE && k < 3 && fits(d, k + 1)) k++;
          end
          last_pass[free_slot] = k;
          passes_run[free_slot] = 0;
          mod_pass[free_slot] = 0;
          slot_busy[free_slot] = 1;
          gen_of_slot[free_slot]++;
          desc_of_slot[free_slot] = d;
          desc <= d; desc_valid <= 1;
          order_exp.push_back(d); eval_exp.push_back(d);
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

  // ---------------------------------------------------------------------------
  // Context store: ready random, response 2 clocks later
  // ---------------------------------------------------------------------------
  logic [1:0] rsp_pipe_v; logic [SLOT_W-1:0] rsp_slot[2]; logic [ROW_W-1:0] rsp_row[2];
  ctx_kind_e rsp_kind[2];
  always @(posedge clk) begin
    if (!rst_n) begin rsp_pipe_v <= 0; ctx_rsp_valid <= 0; ctx_req_ready <= 0; end
    else begin
      if (ctx_req_valid && ctx_req_ready) begin
        int s, r; s = ctx_req_slot; r = ctx_req_row;
        if (ctx_req_kind == CTX_ERASED && desc_of_slot[s].erased[r] == 0) begin
          errors++; $display("CTX_ERASED read of slot %0d row %0d without flags", s, r);
        end
        if (ctx_req_kind == CTX_TRIAL && r > 1) begin errors++; $display("CTX_TRIAL row %0d", r); end
        if (ctx_req_kind == CTX_TRIAL && r == 0) trial_start[s] = cycle;
      end
      rsp_pipe_v[0] <= ctx_req_valid && ctx_req_ready;
      rsp_slot[0] <= ctx_req_slot; rsp_row[0] <= ctx_req_row; rsp_kind[0] <= ctx_req_kind;
      rsp_pipe_v[1] <= rsp_pipe_v[0]; rsp_slot[1] <= rsp_slot[0]; rsp_row[1] <= rsp_row[0];
      rsp_kind[1] <= rsp_kind[0];
      ctx_rsp_valid <= rsp_pipe_v[1];
      case (rsp_kind[1])
        CTX_MOD:    ctx_rsp_word <= word_of(rsp_slot[1], rsp_row[1], gen_of_slot[rsp_slot[1]], mod_pass[rsp_slot[1]]);
        CTX_SYN:    ctx_rsp_word <= raw_of(rsp_slot[1], rsp_row[1], gen_of_slot[rsp_slot[1]]);
        CTX_ERASED: ctx_rsp_word <= flags_of(rsp_slot[1], rsp_row[1], gen_of_slot[rsp_slot[1]]);
        default:    ctx_rsp_word <= list_word[rsp_slot[1]][rsp_row[1][0]];
      endcase
      ctx_req_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  // Sequence lengths N - K_r - f_r - e_k
  function automatic void check_load(engine_job_t job, int p);
    syn_desc_t d; int s;
    s = job.slot; d = desc_of_slot[s];
    if (!slot_busy[s]) begin errors++; $display("load of a free slot"); end
    for (int r = 0; r < 8; r++) begin
      int exp_len;
      exp_len = (r < d.desc.prof.rows) ? int'(d.desc.prof.length) - int'(d.desc.prof.dim[r])
                                         - int'(d.erased[r]) - erase_of(d, p) : 0;
      if (job.seq_len[r] != 6'(exp_len)) begin
        errors++; $display("seq_len slot %0d pass %0d r%0d %0d vs %0d", s, p, r, job.seq_len[r], exp_len);
      end
    end
    if (job.rows != d.desc.prof.rows) begin errors++; $display("rows"); end
    if (p > last_pass[s]) begin errors++; $display("slot %0d loads pass %0d past its last %0d", s, p, last_pass[s]); end
  endfunction

  for (genvar e = 0; e < NE; e++) begin : g_eng
    int ctx_busy;
    bit loading; engine_job_t job; int rows_got; int job_pass;
    engine_job_t pend[$]; int pend_pass[$]; int delay[$];
    always @(posedge clk) begin
      if (!rst_n) begin ctx_busy = 0; loading = 0; result_valid[e] <= 0; load_ready[e] <= 0; end
      else begin
        if (result_valid[e] && result_ready[e]) begin result_valid[e] <= 0; ctx_busy--; end
        if (load_valid[e] && load_ready[e]) begin
          loading = 1; job = load_job; rows_got = 0; ctx_busy++;
          job_pass = passes_run[load_job.slot];
          check_load(load_job, job_pass);
          passes_run[load_job.slot]++;
        end
        if (syn_valid[e]) begin
          if (!loading) begin errors++; $display("syn without load"); end
          if (syn_row != 3'(rows_got)) begin errors++; $display("row order"); end
          if (syn_word != word_of(job.slot, rows_got, gen_of_slot[job.slot], job_pass)) begin
            errors++; $display("word mismatch slot %0d pass %0d row %0d", job.slot, job_pass, rows_got);
          end
          rows_got++;
          if (rows_got == job.rows) begin
            loading = 0; pend.push_back(job); pend_pass.push_back(job_pass);
            delay.push_back($urandom_range(1, 60));
          end
        end
        foreach (delay[i]) if (delay[i] > 0) delay[i]--;
        if (!result_valid[e] || result_ready[e]) begin
          int pick; pick = -1;
          foreach (delay[i]) if (delay[i] == 0 && pick < 0) pick = i;
          if (pick >= 0 && !(result_valid[e] && !result_ready[e])) begin
            engine_job_t j; int p; j = pend[pick]; p = pend_pass[pick];
            result[e] <= '0;
            result[e].slot <= j.slot;
            result[e].len <= 6'(len_of(j.slot, p));
            result[e].capacity <= flag_of(j.slot, gen_of_slot[j.slot], p, 5);
            result[e].ambiguous <= flag_of(j.slot, gen_of_slot[j.slot], p, 3);
            result[e].lambda <= lambda_of(j.slot, gen_of_slot[j.slot], p);
            result_valid[e] <= 1;
            pend.delete(pick); pend_pass.delete(pick); delay.delete(pick);
          end
        end
        load_ready[e] <= (ctx_busy < 2) && !loading && !(load_valid[e] && load_ready[e]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Root search: completion order in, outcomes out of order
  // ---------------------------------------------------------------------------
  search_outcome_t search_pend[$]; int search_delay[$];
  always @(posedge clk) begin
    if (!rst_n) begin outcome_valid <= 0; locate_ready <= 0; end
    else begin
      if (locate_valid && locate_ready) begin
        syn_desc_t d; int s, p; search_outcome_t o;
        s = locate.sd.desc.slot; d = desc_of_slot[s]; p = passes_run[s] - 1;
        if (locate.sd !== d) begin errors++; $display("locate sd slot %0d", s); end
        if (!locate.decode) begin errors++; $display("locate of a bypass frame"); end
        if (locate.pass != 2'(p)) begin errors++; $display("locate pass %0d, expected %0d", locate.pass, p); end
        if (locate.cap != (p == 0 ? d.desc.prof.cap : d.desc.trial.cap[p-1])) begin errors++; $display("locate cap"); end
        if (locate.erase != 6'(erase_of(d, p))) begin errors++; $display("locate erase"); end
        if (locate.len != 6'(len_of(s, p))) begin errors++; $display("locate len"); end
        if (locate.lambda != lambda_of(s, gen_of_slot[s], p)) begin errors++; $display("locate lambda"); end
        if (locate.capacity != flag_of(s, gen_of_slot[s], p, 5)) begin errors++; $display("capacity flag"); end
        if (locate.ambiguous != flag_of(s, gen_of_slot[s], p, 3)) begin errors++; $display("ambiguous flag"); end
        o = '0;
        o.slot = SLOT_W'(s);
        o.pass = 2'(p);
        o.cause = cause_plan[s][p];
        o.found = 6'(len_of(s, p));
        if (o.cause == CAUSE_NONE) o.cols = cols_of(s, gen_of_slot[s], p);
        search_pend.push_back(o); search_delay.push_back($urandom_range(2, 40));
      end
      if (outcome_valid && outcome_ready) outcome_valid <= 0;
      foreach (search_delay[i]) if (search_delay[i] > 0) search_delay[i]--;
      if (!outcome_valid || outcome_ready) begin
        int pick; pick = -1;
        foreach (search_delay[i]) if (search_delay[i] == 0 && pick < 0) pick = i;
        if (pick >= 0) begin
          outcome <= search_pend[pick]; outcome_valid <= 1;
          search_pend.delete(pick); search_delay.delete(pick);
        end
      end
      locate_ready <= $urandom_range(0, 4) != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Erasure unit: trial rows, then the done pulse after the last
  // ---------------------------------------------------------------------------
  int done_delay[$]; int done_slot[$];
  int next_row[SLOTS];
  always @(posedge clk) begin
    if (!rst_n) begin trial_row_ready <= 0; trial_done_valid <= 0; end
    else begin
      trial_done_valid <= 0;
      if (trial_row_valid && trial_row_ready) begin
        int s, r, k, f; syn_desc_t d; trial_row_t x;
        s = trial_row.slot; r = trial_row.row; d = desc_of_slot[s]; k = passes_run[s];
        f = d.erased[r];
        x = '0;
        x.slot = SLOT_W'(s); x.row = 3'(r);
        x.last = (r == d.desc.prof.rows - 1);
        x.parity = 6'(int'(d.desc.prof.length) - int'(d.desc.prof.dim[r]));
        x.count = 6'(f + erase_of(d, k));
        x.syndromes = raw_of(s, r, gen_of_slot[s]);
        for (int i = 0; i < f; i++) x.columns[i] = flags_of(s, r, gen_of_slot[s])[i];
        foreach (trial_cols[s][k][i]) if (f + i < 32) x.columns[f + i] = trial_cols[s][k][i];
        if (r != next_row[s]) begin errors++; $display("trial row %0d of slot %0d, expected %0d", r, s, next_row[s]); end
        if (trial_row !== x) begin
          errors++; $display("trial row slot %0d row %0d trial %0d differs (count %0d/%0d)", s, r, k, trial_row.count, x.count);
        end
        n_rows++;
        next_row[s] = x.last ? 0 : r + 1;
        if (x.last) begin
          int l, took;
          l = d.desc.prof.rows; took = cycle - trial_start[s];
          if (trial_fastest[l] == 0 || took < trial_fastest[l]) trial_fastest[l] = took;
          done_slot.push_back(s); done_delay.push_back($urandom_range(1, 12));
        end
      end
      foreach (done_delay[i]) if (done_delay[i] > 0) done_delay[i]--;
      if (done_delay.size() > 0 && done_delay[0] == 0) begin
        trial_done_valid <= 1; trial_done_slot <= SLOT_W'(done_slot[0]);
        mod_pass[done_slot[0]] = passes_run[done_slot[0]];
        n_trials++;
        done_slot.delete(0); done_delay.delete(0);
      end
      trial_row_ready <= $urandom_range(0, 2) != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Evaluator: arrival order, once final
  // ---------------------------------------------------------------------------
  always @(posedge clk) if (rst_n) begin
    if (eval_valid && eval_ready) begin
      syn_desc_t e; bit dec; int s, p;
      e = eval_exp.pop_front();
      s = e.desc.slot; p = last_pass[s];
      dec = e.desc.verdict == ING_OK && !e.fast && !e.overflow;
      if (eval.sd !== e) begin errors++; $display("eval sd mismatch, seq %0d for %0d", eval.sd.desc.seq, e.desc.seq); end
      if (eval.decode != dec) begin errors++; $display("decode flag"); end
      if (dec) begin
        n_decode++;
        n_final_pass[p]++;
        if (passes_run[s] != p + 1) begin errors++; $display("slot %0d ran %0d passes, expected %0d", s, passes_run[s], p + 1); end
        if (eval.pass != 2'(p)) begin errors++; $display("eval pass %0d, expected %0d", eval.pass, p); end
        if (eval.cause != cause_plan[s][p]) begin errors++; $display("eval cause"); end
        if (eval.len != 6'(len_of(s, p))) begin errors++; $display("eval len"); end
        if (eval.found != 6'(len_of(s, p))) begin errors++; $display("eval found"); end
        if (eval.lambda != lambda_of(s, gen_of_slot[s], p)) begin errors++; $display("eval lambda"); end
        if (eval.cause == CAUSE_NONE && eval.cols != cols_of(s, gen_of_slot[s], p)) begin errors++; $display("eval cols"); end
      end else if (eval.lambda != '0 || eval.len != 0 || eval.pass != 0 || eval.cause != CAUSE_NONE) begin
        errors++; $display("bypass payload");
      end
      slot_busy[s] = 0;
      n_eval++;
    end
    eval_ready <= $urandom_range(0, 4) != 0;
  end

  initial begin
    repeat (5) @(posedge clk);
    rst_n = 1;
    fork
      begin wait (n_eval == NFRAMES); end
      begin repeat (600000) @(posedge clk); errors++; $display("timeout sent %0d order %0d eval %0d", n_sent, n_order, n_eval); end
    join_any
    repeat (10) @(posedge clk);
    if (n_order != NFRAMES) errors++;
    if (n_final_pass[1] == 0 || n_final_pass[2] == 0 || n_final_pass[3] == 0) begin
      errors++; $display("not every trial was the last pass of a frame");
    end
    $display("tracker_ne%0d: %0d decoded, last pass 0..3: %0d %0d %0d %0d, %0d trials, %0d trial rows",
             NE, n_decode, n_final_pass[0], n_final_pass[1], n_final_pass[2], n_final_pass[3],
             n_trials, n_rows);
    for (int l = 1; l <= 8; l++) $display("tracker_ne%0d: fastest trial job at l = %0d, %0d clocks to its last row", NE, l, trial_fastest[l]);
    if (errors == 0) $display("TEST tracker_ne%0d: PASS (%0d frames, %0d decoded)", NE, n_eval, n_decode);
    else $display("TEST tracker_ne%0d: FAIL %0d errors", NE, errors);
    $finish;
  end
endmodule
