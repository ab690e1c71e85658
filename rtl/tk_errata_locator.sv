// =============================================================================
// tk_errata_locator.sv : per-row errata locator and Omega
// =============================================================================
`include "tk_assert.svh"

module tk_errata_locator
  import tk_pkg::*;
  import tk_gf_pkg::*;
#(
  parameter int unsigned PLACE_W = $clog2(MAX_PARITY)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic      eval_valid_i,
  output logic      eval_ready_o,
  input  eval_job_t eval_i,

  output logic                   ctx_req_valid_o,
  input  logic                   ctx_req_ready_i,
  output logic      [SLOT_W-1:0] ctx_req_slot_o,
  output logic      [ ROW_W-1:0] ctx_req_row_o,
  output ctx_kind_e              ctx_req_kind_o,
  input  logic                   ctx_rsp_valid_i,
  input  syn_word_t              ctx_rsp_word_i,

  output logic                               row_valid_o,
  input  logic                               row_ready_i,
  output errata_row_t                        row_o,
  output eval_job_t                          frame_o,
  output logic [MAX_PARITY-1:0][PLACE_W-1:0] located_place_o,
  output logic [MAX_PARITY-1:0][PLACE_W-1:0] trial_place_o
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned FRAMES = 2;
  localparam int unsigned CREDITS = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned PAIRS = MAX_PARITY / 4;
  localparam int unsigned FACTOR_PAIRS = MAX_PARITY / 2;
  localparam int unsigned QUADS = MAX_PARITY / 4;
  localparam int unsigned QUADS_W = 4;
  localparam int unsigned COUNT_W = LEN_W + 1;

  // Coefficients of x to x^4 of four erasure factors
  typedef sym_t [3:0] quad_t;

  // Row content carried down the pipeline
  typedef struct packed {
    col_t [MAX_PARITY-1:0] erased;
    logic [MAX_PARITY-1:0] located_erased;
    syn_word_t             syn;
    logic [LEN_W-1:0]      parity;
    logic [LEN_W-1:0]      count;
    logic [ROW_W-1:0]      row;
    logic                  skip;
    logic                  last;
    logic                  first;
    logic                  frame;
  } row_meta_t;

  typedef struct packed {
    sym_t [PAIRS-1:0] high;
    sym_t [PAIRS-1:0] low;
  } omega_half_t;

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_ITER,
    BUILD_PHASE0,
    BUILD_PHASE1
  } build_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic frame_skip(input logic decode, input cause_e cause);
    return !decode || (cause != CAUSE_NONE);
  endfunction

  // e_k of the frame's last pass, 0 for pass 0. Pass 0 reads a zero entry
  // below the list, so the index never leaves the array.
  function automatic logic [LEN_W-1:0] trial_erase(
      input logic [TRIAL_W-1:0] pass, input logic [MAX_TRIALS-1:0][LEN_W-1:0] taken);
    logic [MAX_TRIALS:0][LEN_W-1:0] erase;
    erase = {taken, LEN_W'(0)};
    return erase[pass];
  endfunction

  // Multiply by four factors, one multiply and a five-input sum per tap
  function automatic poly_t gamma_step(input poly_t gamma, input quad_t quad);
    poly_t result;
    for (int i = 0; i < TAPS; i++) begin
      result[i] = gamma[i];
      for (int m = 1; m <= 4; m++) begin
        if (i >= m) begin
          result[i] = result[i] ^ gf_mul(quad[m-1], gamma[i-m]);
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame registers
  // ---------------------------------------------------------------------------
  eval_job_t   [FRAMES-1:0] frame_q;
  logic        [FRAMES-1:0] frame_valid_q;
  logic        [FRAMES-1:0] request_pending_q;
  logic        [FRAMES-1:0] split_pending_q;
  logic                     accept_ptr_q;
  logic                     accept;
  logic                     row_take;
  errata_row_t              item_q;
  logic                     item_valid_q;

  assign eval_ready_o = !frame_valid_q[accept_ptr_q];
  assign accept       = eval_valid_i && eval_ready_o;
  assign row_take     = row_valid_o && row_ready_i;

  // Erased entries of every row as a mask, so the split stage selects one
  // instead of comparing the row's erasure count in its critical path
  logic [FRAMES-1:0][MAX_ROWS-1:0][MAX_PARITY-1:0] erased_mask_q;

  // Trial columns of each frame, and the place of every located and trial
  // column in the column list. A frame without trial columns keeps the
  // located columns in their own order.
  logic [FRAMES-1:0][LEN_W-1:0]                   trial_count_q;
  col_t [FRAMES-1:0][MAX_PARITY-1:0]              trial_col_q;
  logic [FRAMES-1:0][MAX_PARITY-1:0][PLACE_W-1:0] located_place_q;
  logic [FRAMES-1:0][MAX_PARITY-1:0][PLACE_W-1:0] trial_place_q;
  logic                                           pack_write_q;
  logic                                           pack_busy_q;
  logic                                           pack_frame;
  col_t [MAX_PARITY-1:0]                          pack_col_d;
  logic [MAX_PARITY-1:0][PLACE_W-1:0]             located_place_d;
  logic [MAX_PARITY-1:0][PLACE_W-1:0]             trial_place_d;
  logic                                           pack_load;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      frame_q[accept_ptr_q]       <= eval_i;
      trial_count_q[accept_ptr_q] <= trial_erase(eval_i.pass, eval_i.sd.taken);
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int k = 0; k < MAX_PARITY; k++) begin
          erased_mask_q[accept_ptr_q][r][k] <= (LEN_W'(k) < eval_i.sd.erased[r]);
        end
      end
    end
    if (pack_write_q) begin
      trial_col_q[pack_frame] <= pack_col_d;
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (accept && (accept_ptr_q == 1'(f))) begin
        for (int k = 0; k < MAX_PARITY; k++) begin
          located_place_q[f][k] <= PLACE_W'(k);
          trial_place_q[f][k]   <= PLACE_W'(k);
        end
      end else if (pack_busy_q && (pack_frame == 1'(f))) begin
        located_place_q[f] <= located_place_d;
        trial_place_q[f]   <= trial_place_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context requests, syndromes then erased columns of each row
  // ---------------------------------------------------------------------------
  logic                           request_frame_q;
  logic [  ROWS_W-1:0]            request_row_q;
  logic                           request_erased_q;
  logic [CREDIT_W-1:0]            inflight_q;
  logic                           request_skip;
  logic [  SLOT_W-1:0]            request_slot;
  logic [  ROWS_W-1:0]            request_rows;
  logic [MAX_ROWS-1:0][LEN_W-1:0] request_erased;
  logic                           request_active;
  logic                           request_fire;
  logic                           request_row_done;
  logic                           request_frame_done;
  logic [   LEN_W-1:0]            request_erasures;
  logic [CREDIT_W-1:0]            pop_count;
  logic                           request_listed_q;
  logic                           request_word_q;
  logic                           request_trial;

  assign request_slot = frame_q[request_frame_q].sd.desc.slot;
  assign request_rows = frame_q[request_frame_q].sd.desc.prof.rows;
  assign request_erased = frame_q[request_frame_q].sd.erased;
  assign request_skip = frame_skip(frame_q[request_frame_q].decode, frame_q[request_frame_q].cause);
  assign request_active = request_pending_q[request_frame_q];
  assign request_erasures = request_erased[request_row_q[ROW_W-1:0]];
  assign request_trial = (frame_q[request_frame_q].pass != '0) && !request_listed_q;

  // A request is sent only when its response has a FIFO entry, because the
  // store returns words without backpressure.
  assign ctx_req_valid_o = request_active && !request_skip && (inflight_q < CREDIT_W'(CREDITS));
  assign ctx_req_slot_o = request_slot;
  assign ctx_req_row_o = request_trial ? ROW_W'(request_word_q) : request_row_q[ROW_W-1:0];
  assign ctx_req_kind_o = request_trial ? CTX_TRIAL : request_erased_q ? CTX_ERASED : CTX_SYN;
  assign request_fire = ctx_req_valid_o && ctx_req_ready_i;

  // Both trial list words come ahead of the rows of a trial frame
  assign request_row_done = request_fire && !request_trial
                         && (request_erased_q || (request_erasures == '0));
  assign request_frame_done = (request_active && request_skip)
                           || (request_row_done
                               && (request_row_q == request_rows - ROWS_W'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_frame_q  <= 1'b0;
      request_row_q    <= '0;
      request_erased_q <= 1'b0;
      request_listed_q <= 1'b0;
      request_word_q   <= 1'b0;
      inflight_q       <= '0;
    end else begin
      if (request_frame_done) begin
        request_frame_q  <= !request_frame_q;
        request_row_q    <= '0;
        request_erased_q <= 1'b0;
        request_listed_q <= 1'b0;
        request_word_q   <= 1'b0;
      end else if (request_fire && request_trial) begin
        request_listed_q <= request_word_q;
        request_word_q   <= !request_word_q;
      end else if (request_row_done) begin
        request_row_q    <= request_row_q + ROWS_W'(1);
        request_erased_q <= 1'b0;
      end else if (request_fire) begin
        request_erased_q <= 1'b1;
      end
      inflight_q <= inflight_q + CREDIT_W'(request_fire) - pop_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Response FIFO
  // ---------------------------------------------------------------------------
  // The head sits in entry 0 and a pop shifts the entries down, so the split
  // stage reads both of its words straight from flops.
  syn_word_t [ CREDITS-1:0] fifo_d;
  syn_word_t [ CREDITS-1:0] fifo_q;
  logic      [CREDIT_W-1:0] fifo_count_q;
  logic      [CREDIT_W-1:0] fifo_remain;
  syn_word_t                fifo_first;
  syn_word_t                fifo_second;

  assign fifo_first  = fifo_q[0];
  assign fifo_second = fifo_q[1];
  assign fifo_remain = fifo_count_q - pop_count;

  always_comb begin
    for (int i = 0; i < CREDITS; i++) begin
      fifo_d[i] = fifo_q[i];
      if ((pop_count == CREDIT_W'(2)) && (i + 2 < CREDITS)) begin
        fifo_d[i] = fifo_q[i+2];
      end else if ((pop_count == CREDIT_W'(1)) && (i + 1 < CREDITS)) begin
        fifo_d[i] = fifo_q[i+1];
      end
      if (ctx_rsp_valid_i && (fifo_remain == CREDIT_W'(i))) begin
        fifo_d[i] = ctx_rsp_word_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + CREDIT_W'(ctx_rsp_valid_i) - pop_count;
    end
  end

  always_ff @(posedge clk_i) begin
    fifo_q <= fifo_d;
  end

  // ---------------------------------------------------------------------------
  // Split: erased columns against located columns
  // ---------------------------------------------------------------------------
  logic                                  split_frame_q;
  logic      [    ROWS_W-1:0]            split_row_q;
  logic      [  MAX_ROWS-1:0][COL_W-1:0] split_dim;
  logic      [     COL_W-1:0]            split_length;
  logic      [    ROWS_W-1:0]            split_rows;
  logic      [  MAX_ROWS-1:0][LEN_W-1:0] split_erased;
  col_t      [MAX_PARITY-1:0]            split_cols;
  logic      [     LEN_W-1:0]            split_found;
  logic                                  split_active;
  logic                                  split_skip;
  logic      [     LEN_W-1:0]            split_erasures;
  logic      [MAX_PARITY-1:0]            split_mask;
  logic      [  CREDIT_W-1:0]            split_words;
  logic                                  split_load;
  logic                                  split_last;
  logic      [   TRIAL_W-1:0]            split_pass;
  logic                                  split_trial;
  logic      [     LEN_W-1:0]            split_trial_count;
  logic                                  split_rows_ready;

  logic                                  split_valid_q;
  row_meta_t                             split_meta_d;
  row_meta_t                             split_meta_q;
  sym_t      [MAX_PARITY-1:0]            root_d;
  sym_t      [MAX_PARITY-1:0]            root_q;
  logic                                  pair_advance;
  logic                                  split_bypass;
  logic                                  split_drain;

  assign split_dim = frame_q[split_frame_q].sd.desc.prof.dim;
  assign split_length = frame_q[split_frame_q].sd.desc.prof.length;
  assign split_rows = frame_q[split_frame_q].sd.desc.prof.rows;
  assign split_erased = frame_q[split_frame_q].sd.erased;
  assign split_cols = frame_q[split_frame_q].cols;
  assign split_found = frame_q[split_frame_q].found;
  assign split_pass = frame_q[split_frame_q].pass;
  assign split_trial = (split_pass != '0);
  assign split_trial_count = trial_count_q[split_frame_q];
  assign split_active = split_pending_q[split_frame_q];
  assign split_skip = frame_skip(frame_q[split_frame_q].decode, frame_q[split_frame_q].cause);
  assign split_erasures = split_erased[split_row_q[ROW_W-1:0]];
  assign split_mask = erased_mask_q[split_frame_q][split_row_q[ROW_W-1:0]];
  assign split_words = split_mask[0] ? CREDIT_W'(2) : CREDIT_W'(1);
  assign split_last = split_skip || (split_row_q == split_rows - ROWS_W'(1));
  assign split_load     = split_active && split_rows_ready
                       && (split_skip || (fifo_count_q >= split_words))
                       && (!split_valid_q || split_drain);
  assign pop_count = pack_load                  ? CREDIT_W'(2)
                   : (split_load && !split_skip) ? split_words
                                                 : '0;

  // ---------------------------------------------------------------------------
  // Trial list of a trial frame, ahead of its rows
  // ---------------------------------------------------------------------------
  // The two CTX_TRIAL words reach the head of the FIFO first. The load clock
  // pops both, marks the entries of levels 1 to k and counts the marked
  // entries ahead of each one. The write clock packs the columns, and the
  // clock after compares them with the located columns for the roots and the
  // places in the column list.
  logic                               pack_done_q;
  col_t [MAX_PARITY-1:0]              pack_list_q;
  logic [MAX_PARITY-1:0]              pack_taken_q;
  logic [MAX_PARITY-1:0][PLACE_W-1:0] pack_placed_q;
  logic [MAX_PARITY-1:0]              trial_located_q;
  sym_t [MAX_PARITY-1:0]              trial_root_q;
  logic [MAX_PARITY-1:0]              trial_located_d;
  sym_t [MAX_PARITY-1:0]              trial_root_d;
  col_t [MAX_PARITY-1:0]              pack_col;
  logic [MAX_PARITY-1:0]              pack_taken;
  logic [MAX_PARITY-1:0][PLACE_W-1:0] pack_placed_d;

  assign pack_frame       = split_frame_q;
  assign pack_col         = trial_col_q[pack_frame];
  assign split_rows_ready = !split_trial || split_skip || pack_done_q;
  assign pack_load        = split_active && split_trial && !split_skip && !pack_done_q
                         && !pack_write_q && !pack_busy_q && (fifo_count_q >= CREDIT_W'(2));

  // Level mask and prefix counts, one tree per entry
  always_comb begin
    logic [MAX_PARITY-1:0][TRIAL_W-1:0] list_level;

    list_level = fifo_second[MAX_PARITY*TRIAL_W/SYM_W-1:0];
    for (int i = 0; i < MAX_PARITY; i++) begin
      pack_taken[i] = (list_level[i] != '0) && (list_level[i] <= split_pass);
    end
    for (int i = 0; i < MAX_PARITY; i++) begin
      pack_placed_d[i] = PLACE_W'($countones(pack_taken & ((MAX_PARITY'(1) << i)
                                                           - MAX_PARITY'(1))));
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_load) begin
      pack_list_q   <= fifo_first;
      pack_taken_q  <= pack_taken;
      pack_placed_q <= pack_placed_d;
    end
  end

  // Packed columns
  always_comb begin
    for (int k = 0; k < MAX_PARITY; k++) begin
      pack_col_d[k] = '0;
      for (int i = k; i < MAX_PARITY; i++) begin
        if (pack_taken_q[i] && (pack_placed_q[i] == PLACE_W'(k))
            && (LEN_W'(k) < split_trial_count)) begin
          pack_col_d[k] = pack_col_d[k] | pack_list_q[i];
        end
      end
    end
  end

  // Operands of the compare, taken in the write clock. The frame select of
  // the located columns and of the written trial columns fanned out to every
  // comparator ahead of the place counts.
  col_t [MAX_PARITY-1:0] place_located_q;
  col_t [MAX_PARITY-1:0] place_trial_q;
  logic [MAX_PARITY-1:0] place_located_valid_q;
  logic [MAX_PARITY-1:0] place_trial_valid_q;

  always_ff @(posedge clk_i) begin
    if (pack_write_q) begin
      place_located_q <= split_cols;
      place_trial_q   <= pack_col_d;
      for (int k = 0; k < MAX_PARITY; k++) begin
        place_located_valid_q[k] <= (LEN_W'(k) < split_found);
        place_trial_valid_q[k]   <= (LEN_W'(k) < split_trial_count);
      end
    end
  end

  // Both lists are in descending order, so a column's place is its index
  // plus the columns of the other list above it
  always_comb begin
    logic [MAX_PARITY-1:0]                 located_valid;
    logic [MAX_PARITY-1:0]                 trial_valid;
    logic [MAX_PARITY-1:0][MAX_PARITY-1:0] same;
    logic [MAX_PARITY-1:0][MAX_PARITY-1:0] trial_above;
    logic [MAX_PARITY-1:0][MAX_PARITY-1:0] located_above;
    logic [MAX_PARITY-1:0]                 trial_is_located;

    located_valid = place_located_valid_q;
    trial_valid   = place_trial_valid_q;
    // One magnitude comparator per pair serves both lists
    for (int j = 0; j < MAX_PARITY; j++) begin
      for (int i = 0; i < MAX_PARITY; i++) begin
        same[j][i]          = located_valid[j] && trial_valid[i]
                           && (place_located_q[j] == place_trial_q[i]);
        trial_above[j][i]   = located_valid[j] && trial_valid[i]
                           && (place_trial_q[i] > place_located_q[j]);
        located_above[i][j] = located_valid[j] && trial_valid[i] && !same[j][i]
                           && !trial_above[j][i];
      end
    end
    for (int i = 0; i < MAX_PARITY; i++) begin
      trial_is_located[i] = 1'b0;
      for (int j = 0; j < MAX_PARITY; j++) begin
        trial_is_located[i] = trial_is_located[i] | same[j][i];
      end
    end
    for (int k = 0; k < MAX_PARITY; k++) begin
      trial_located_d[k] = |same[k];
      trial_root_d[k]    = (trial_valid[k] && !trial_is_located[k]) ? ANTILOG[place_trial_q[k]]
                                                                      : '0;
      located_place_d[k] = PLACE_W'(k) + PLACE_W'($countones(trial_above[k]));
      trial_place_d[k]   = PLACE_W'(k) + PLACE_W'($countones(located_above[k]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_write_q <= 1'b0;
      pack_busy_q  <= 1'b0;
      pack_done_q  <= 1'b0;
    end else begin
      pack_write_q <= pack_load;
      pack_busy_q  <= pack_write_q;
      if (split_load && split_last) begin
        pack_done_q <= 1'b0;
      end else if (pack_busy_q) begin
        pack_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_busy_q) begin
      trial_located_q <= trial_located_d;
      trial_root_q    <= trial_root_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Row split
  // ---------------------------------------------------------------------------
  // Row r erases its f_r flags and then the trial columns, in positions f_r
  // and up. Flags and trial columns never share a column.
  always_comb begin
    logic [MAX_PARITY-1:0]                 entry_valid;
    logic [MAX_PARITY-1:0]                 column_valid;
    logic [MAX_PARITY-1:0][MAX_PARITY-1:0] match;
    logic [MAX_PARITY-1:0]                 erased_located;
    logic [     LEN_W-1:0]                 trial_index;
    logic                                  trial_entry;
    col_t                                  column;

    for (int k = 0; k < MAX_PARITY; k++) begin
      entry_valid[k]  = split_mask[k];
      column_valid[k] = (LEN_W'(k) < split_found);
    end

    // Compare matrix
    for (int j = 0; j < MAX_PARITY; j++) begin
      for (int k = 0; k < MAX_PARITY; k++) begin
        match[j][k] = column_valid[j] && entry_valid[k] && (split_cols[j] == fifo_second[k]);
      end
    end
    for (int j = 0; j < MAX_PARITY; j++) begin
      split_meta_d.located_erased[j] = (|match[j]) || (split_trial && trial_located_q[j]);
    end
    for (int k = 0; k < MAX_PARITY; k++) begin
      erased_located[k] = 1'b0;
      for (int j = 0; j < MAX_PARITY; j++) begin
        erased_located[k] = erased_located[k] | match[j][k];
      end
    end

    // Factor roots, 0 for a located or unused entry
    for (int k = 0; k < MAX_PARITY; k++) begin
      trial_index = LEN_W'(k) - split_erasures;
      trial_entry = split_trial && (LEN_W'(k) >= split_erasures)
                 && (trial_index < split_trial_count);
      if (entry_valid[k]) begin
        column    = fifo_second[k];
        root_d[k] = erased_located[k] ? '0 : ANTILOG[column];
      end else if (trial_entry) begin
        column    = pack_col[trial_index[PLACE_W-1:0]];
        root_d[k] = trial_root_q[trial_index[PLACE_W-1:0]];
      end else begin
        column    = '0;
        root_d[k] = '0;
      end
      split_meta_d.erased[k] = column;
    end

    split_meta_d.syn    = fifo_first;
    split_meta_d.parity = LEN_W'(split_length
                        - split_dim[split_row_q[ROW_W-1:0]]);
    split_meta_d.count  = split_skip ? '0 : split_erasures + split_trial_count;
    split_meta_d.row    = split_row_q[ROW_W-1:0];
    split_meta_d.skip   = split_skip;
    split_meta_d.last   = split_last;
    split_meta_d.first  = (split_row_q == '0);
    split_meta_d.frame  = split_frame_q;
  end

  `TK_ASSERT(SplitMaskMatchesCount_A,
             split_active |-> split_mask == MAX_PARITY'((64'(1) << split_erasures) - 1))
  `TK_ASSERT(TrialFitsRow_A,
             (split_load && !split_skip)
             |-> ((COUNT_W'(split_erasures) + COUNT_W'(split_trial_count)) <= COUNT_W'(MAX_PARITY)))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_frame_q <= 1'b0;
      split_row_q   <= '0;
      split_valid_q <= 1'b0;
    end else begin
      if (split_load && split_last) begin
        split_frame_q <= !split_frame_q;
        split_row_q   <= '0;
      end else if (split_load) begin
        split_row_q <= split_row_q + ROWS_W'(1);
      end
      if (split_load) begin
        split_valid_q <= 1'b1;
      end else if (split_drain) begin
        split_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_load) begin
      split_meta_q <= split_meta_d;
      root_q       <= root_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Factor pairs, row counts and the errata check
  // ---------------------------------------------------------------------------
  logic                         pair_valid_q;
  row_meta_t                    pair_meta_q;
  sym_t      [FACTOR_PAIRS-1:0] pair_sum_q;
  sym_t      [FACTOR_PAIRS-1:0] pair_product_q;
  logic                         pair_errata_d;
  logic                         pair_errata_q;
  logic      [     COUNT_W-1:0] pair_degree_d;
  logic      [     COUNT_W-1:0] pair_degree_q;
  logic                         quad_advance;

  assign pair_advance = split_valid_q && !split_bypass && (!pair_valid_q || quad_advance);
  assign split_drain  = pair_advance || split_bypass;

  // Errata of the row: its erasures plus located columns not erased in it
  always_comb begin
    logic [COUNT_W-1:0] shared;
    logic [COUNT_W-1:0] errata;
    shared = COUNT_W'($countones(split_meta_q.located_erased));
    errata = COUNT_W'(split_meta_q.count) + COUNT_W'(frame_q[split_meta_q.frame].found) - shared;
    pair_degree_d = COUNT_W'(frame_q[split_meta_q.frame].len) + COUNT_W'(split_meta_q.count)
                  - shared;
    pair_errata_d = !split_meta_q.skip && (errata > COUNT_W'(split_meta_q.parity));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else if (pair_advance) begin
      pair_valid_q <= 1'b1;
    end else if (quad_advance) begin
      pair_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_advance) begin
      pair_meta_q   <= split_meta_q;
      pair_errata_q <= pair_errata_d;
      pair_degree_q <= pair_degree_d;
      for (int i = 0; i < FACTOR_PAIRS; i++) begin
        pair_sum_q[i]     <= root_q[2*i] ^ root_q[2*i+1];
        pair_product_q[i] <= gf_mul(root_q[2*i], root_q[2*i+1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Factor quads
  // ---------------------------------------------------------------------------
  logic                    quad_valid_q;
  row_meta_t               quad_meta_q;
  quad_t     [  QUADS-1:0] quad_d;
  quad_t     [  QUADS-1:0] quad_q;
  logic                    quad_errata_q;
  logic      [COUNT_W-1:0] quad_degree_q;
  logic                    build_take;

  assign quad_advance = pair_valid_q && (!quad_valid_q || build_take);

  always_comb begin
    sym_t low_sum;
    sym_t low_product;
    sym_t high_sum;
    sym_t high_product;
    for (int g = 0; g < QUADS; g++) begin
      low_sum      = pair_sum_q[2*g];
      low_product  = pair_product_q[2*g];
      high_sum     = pair_sum_q[2*g+1];
      high_product = pair_product_q[2*g+1];
      quad_d[g][0] = low_sum ^ high_sum;
      quad_d[g][1] = low_product ^ high_product ^ gf_mul(low_sum, high_sum);
      quad_d[g][2] = gf_mul(low_sum, high_product) ^ gf_mul(low_product, high_sum);
      quad_d[g][3] = gf_mul(low_product, high_product);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_q <= 1'b0;
    end else if (quad_advance) begin
      quad_valid_q <= 1'b1;
    end else if (build_take) begin
      quad_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (quad_advance) begin
      quad_meta_q   <= pair_meta_q;
      quad_q        <= quad_d;
      quad_errata_q <= pair_errata_q;
      quad_degree_q <= pair_degree_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Gamma = Lambda times the factors, four per clock
  // ---------------------------------------------------------------------------
  build_e                  build_state_d;
  build_e                  build_state_q;
  row_meta_t               build_meta_q;
  quad_t     [  QUADS-1:0] build_quad_q;
  logic                    build_errata_q;
  logic      [COUNT_W-1:0] build_degree_q;
  logic      [QUADS_W-1:0] build_group_q;
  logic      [QUADS_W-1:0] build_groups_q;
  logic      [QUADS_W-1:0] take_groups;
  row_meta_t               take_meta;
  logic                    take_errata;
  logic      [COUNT_W-1:0] take_degree;
  logic                    take_early;
  poly_t                   take_lambda;
  poly_t                   gamma_d;
  poly_t                   gamma_q;
  logic                    item_free;
  logic                    build_free;
  logic                    item_load;

  assign item_free = !item_valid_q || row_take;
  assign build_free  = (build_state_q == BUILD_IDLE)
                    || ((build_state_q == BUILD_PHASE1) && item_free);
  assign item_load = (build_state_q == BUILD_PHASE1) && item_free;

  // A row without factors skips the pair and quad stages when both are empty
  assign split_bypass = split_valid_q && (split_meta_q.count == '0) && !pair_valid_q
                     && !quad_valid_q && build_free;
  assign build_take = (quad_valid_q && build_free) || split_bypass;
  assign take_meta = quad_valid_q ? quad_meta_q : split_meta_q;
  assign take_errata = quad_valid_q ? quad_errata_q : pair_errata_d;
  assign take_degree = quad_valid_q ? quad_degree_q : pair_degree_d;
  assign take_groups = QUADS_W'((take_meta.count + LEN_W'(3)) >> 2);
  assign take_lambda = frame_q[take_meta.frame].lambda;

  // Phase 0 of Omega runs on the take clock when Gamma is Lambda and the
  // array is free
  assign take_early   = build_take && (build_state_q == BUILD_IDLE) && (take_groups == '0)
                     && !take_meta.skip;

  always_comb begin
    if (build_take) begin
      gamma_d = take_lambda;
      if (take_groups != '0) begin
        gamma_d = gamma_step(gamma_d, quad_q[0]);
      end
    end else begin
      gamma_d = gamma_step(gamma_q, build_quad_q[build_group_q[QUADS_W-2:0]]);
    end
  end

  always_comb begin
    build_state_d = build_state_q;
    unique case (build_state_q)
      BUILD_IDLE: begin
      end
      BUILD_ITER: begin
        if (build_group_q == build_groups_q - QUADS_W'(1)) begin
          build_state_d = BUILD_PHASE0;
        end
      end
      BUILD_PHASE0: begin
        build_state_d = BUILD_PHASE1;
      end
      BUILD_PHASE1: begin
        if (item_free) begin
          build_state_d = BUILD_IDLE;
        end
      end
      default: begin
        build_state_d = BUILD_IDLE;
      end
    endcase
    if (build_take) begin
      if (take_meta.skip || take_early) begin
        build_state_d = BUILD_PHASE1;
      end else if (take_groups <= QUADS_W'(1)) begin
        build_state_d = BUILD_PHASE0;
      end else begin
        build_state_d = BUILD_ITER;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_state_q <= BUILD_IDLE;
      build_group_q <= '0;
    end else begin
      build_state_q <= build_state_d;
      if (build_take) begin
        build_group_q <= QUADS_W'(1);
      end else if (build_state_q == BUILD_ITER) begin
        build_group_q <= build_group_q + QUADS_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (build_take) begin
      build_meta_q   <= take_meta;
      build_quad_q   <= quad_q;
      build_errata_q <= take_errata;
      build_degree_q <= take_degree;
      build_groups_q <= take_groups;
    end
    if (build_take || (build_state_q == BUILD_ITER)) begin
      gamma_q <= gamma_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Omega = S * Gamma, coefficients 0 to 31, two clocks per row
  // ---------------------------------------------------------------------------
  // Phase h pairs coefficient k = 2p + h with 31 - k, so each pair takes
  // exactly 33 products and one array of 8 x 33 multipliers serves both
  // phases.
  omega_half_t omega_half_d;
  omega_half_t omega_half_q;

  // The operand selects are registered a clock ahead from the next builder
  // state and the next take row, to keep the frame of the take row off the
  // multiplier inputs. An early take only happens while the builder is idle,
  // and the row ready of the values unit then reaches the load enable but not
  // the multipliers.
  logic        take_frame_d;
  logic        quad_valid_d;
  logic [1:0]  lambda_select_d;
  logic [1:0]  lambda_select_q;
  logic        split_select_d;
  logic        split_select_q;
  logic        quad_select_d;
  logic        quad_select_q;
  logic        build_select_q;
  syn_word_t   omega_d;

  // Next take row
  always_comb begin
    logic quad_frame;
    logic split_frame;
    logic take_idle_next;
    quad_valid_d   = quad_advance || (quad_valid_q && !build_take);
    quad_frame     = quad_advance ? pair_meta_q.frame : quad_meta_q.frame;
    split_frame    = split_load ? split_frame_q : split_meta_q.frame;
    take_frame_d   = quad_valid_d ? quad_frame : split_frame;
    take_idle_next = (build_state_d == BUILD_IDLE);

    lambda_select_d[0] = take_idle_next && !take_frame_d;
    lambda_select_d[1] = take_idle_next && take_frame_d;
    quad_select_d      = take_idle_next && quad_valid_d;
    split_select_d     = take_idle_next && !quad_valid_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lambda_select_q <= 2'b01;
      quad_select_q   <= 1'b0;
      split_select_q  <= 1'b1;
      build_select_q  <= 1'b0;
    end else begin
      lambda_select_q <= lambda_select_d;
      quad_select_q   <= quad_select_d;
      split_select_q  <= split_select_d;
      build_select_q  <= (build_state_d != BUILD_IDLE);
    end
  end

  `TK_ASSERT(OperandOneHot_A, $onehot({lambda_select_q, build_select_q})
                             && $onehot({quad_select_q, split_select_q, build_select_q}))
  `TK_ASSERT(OperandBuild_A, build_select_q == (build_state_q != BUILD_IDLE))
  `TK_ASSERT(OperandQuad_A, quad_select_q |-> quad_valid_q)
  `TK_ASSERT(OperandSplit_A, split_select_q |-> !quad_valid_q)
  `TK_ASSERT(OperandFrame_A,
             ((quad_valid_q || split_valid_q) && (build_state_q == BUILD_IDLE))
             |-> (lambda_select_q == (take_meta.frame ? 2'b10 : 2'b01)))

  always_comb begin
    logic      odd;
    sym_t      middle;
    syn_word_t syn;
    poly_t     gamma;
    odd = (build_state_q == BUILD_PHASE1);
    for (int k = 0; k < MAX_PARITY; k++) begin
      syn[k] = ({SYM_W{quad_select_q}} & quad_meta_q.syn[k])
             | ({SYM_W{split_select_q}} & split_meta_q.syn[k])
             | ({SYM_W{build_select_q}} & build_meta_q.syn[k]);
    end
    for (int k = 0; k < TAPS; k++) begin
      gamma[k] = ({SYM_W{lambda_select_q[0]}} & frame_q[0].lambda[k])
               | ({SYM_W{lambda_select_q[1]}} & frame_q[1].lambda[k])
               | ({SYM_W{build_select_q}} & gamma_q[k]);
    end
    for (int p = 0; p < PAIRS; p++) begin
      omega_half_d.low[p]  = '0;
      omega_half_d.high[p] = '0;

      // Terms of coefficient k
      for (int m = 0; m <= 2 * p; m++) begin
        omega_half_d.low[p] = omega_half_d.low[p] ^
            gf_mul(syn[m], odd ? gamma[2*p+1-m] : gamma[2*p-m]);
      end

      // Middle tap, low in the odd phase and high in the even one
      middle = gf_mul(odd ? syn[2*p+1] : syn[0], odd ? gamma[0] : gamma[TAPS-2-2*p]);
      if (odd) begin
        omega_half_d.low[p] = omega_half_d.low[p] ^ middle;
      end else begin
        omega_half_d.high[p] = omega_half_d.high[p] ^ middle;
      end

      // Terms of coefficient 31 - k
      for (int m = 2 * p + 2; m < TAPS; m++) begin
        omega_half_d.high[p] = omega_half_d.high[p] ^
            gf_mul(odd ? syn[m-2*p-2] : syn[m-2*p-1], gamma[TAPS-1-m]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      omega_d[2*p]              = omega_half_q.low[p];
      omega_d[MAX_PARITY-1-2*p] = omega_half_q.high[p];
      omega_d[2*p+1]            = omega_half_d.low[p];
      omega_d[MAX_PARITY-2-2*p] = omega_half_d.high[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if ((build_state_q == BUILD_PHASE0) || take_early) begin
      omega_half_q <= omega_half_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Row item
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
    end else if (item_load) begin
      item_valid_q <= 1'b1;
    end else if (row_take) begin
      item_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_load) begin
      item_q.erased         <= build_meta_q.erased;
      item_q.located_erased <= build_meta_q.located_erased;
      for (int m = 0; m < MAX_PARITY / 2; m++) begin
        item_q.gamma_odd[m] <= gamma_q[2*m+1];
      end
      item_q.omega  <= omega_d;
      item_q.degree <= build_degree_q;
      item_q.parity <= build_meta_q.parity;
      item_q.count  <= build_meta_q.count;
      item_q.errata <= build_errata_q;
      item_q.row    <= build_meta_q.row;
      item_q.skip   <= build_meta_q.skip;
      item_q.last   <= build_meta_q.last;
      item_q.first  <= build_meta_q.first;
      item_q.frame  <= build_meta_q.frame;
    end
  end

  assign row_valid_o = item_valid_q;
  assign row_o       = item_q;
  assign frame_o     = frame_q[item_q.frame];

  assign located_place_o = located_place_q[item_q.frame];
  assign trial_place_o   = trial_place_q[item_q.frame];

  // ---------------------------------------------------------------------------
  // Frame bookkeeping
  // ---------------------------------------------------------------------------
  // A frame register is kept until the value unit takes the last row, and the
  // value unit copies the frame with its first row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q     <= '0;
      request_pending_q <= '0;
      split_pending_q   <= '0;
      accept_ptr_q      <= 1'b0;
    end else begin
      if (row_take && item_q.last) begin
        frame_valid_q[item_q.frame] <= 1'b0;
      end
      if (request_frame_done) begin
        request_pending_q[request_frame_q] <= 1'b0;
      end
      if (split_load && split_last) begin
        split_pending_q[split_frame_q] <= 1'b0;
      end
      if (accept) begin
        frame_valid_q[accept_ptr_q]     <= 1'b1;
        request_pending_q[accept_ptr_q] <= 1'b1;
        split_pending_q[accept_ptr_q]   <= 1'b1;
        accept_ptr_q                    <= !accept_ptr_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `TK_ASSERT_KNOWN(EvalReadyKnown_A, eval_ready_o)
  `TK_ASSERT_KNOWN(ReqValidKnown_A, ctx_req_valid_o)
  `TK_ASSERT_KNOWN(RowValidKnown_A, row_valid_o)
  `TK_ASSERT_KNOWN(RspValidKnown_A, ctx_rsp_valid_i)
  `TK_ASSERT_HANDSHAKE(EvalOffer_A, eval_valid_i, eval_ready_o, eval_i)
  `TK_ASSERT_HANDSHAKE(ReqOffer_A, ctx_req_valid_o, ctx_req_ready_i, {
                       ctx_req_slot_o, ctx_req_row_o, ctx_req_kind_o})
  `TK_ASSERT_HANDSHAKE(RowOffer_A, row_valid_o, row_ready_i, {row_o, frame_o})
  `TK_ASSERT(RspExpected_A, ctx_rsp_valid_i |-> (inflight_q > fifo_count_q))
  `TK_ASSERT(FifoNoOverflow_A, ctx_rsp_valid_i |-> (fifo_count_q < CREDIT_W'(CREDITS)))
  `TK_ASSERT(FifoNoUnderflow_A, (pop_count != '0) |-> (fifo_count_q >= pop_count))
  `TK_ASSERT(RequestOwnsFrame_A, request_active |-> frame_valid_q[request_frame_q])
  `TK_ASSERT(SplitOwnsFrame_A, split_active |-> frame_valid_q[split_frame_q])
  `TK_ASSERT(RowOwnsFrame_A, row_valid_o |-> frame_valid_q[row_o.frame])
  `TK_ASSERT(
      SplitFollowsRequest_A,
      (split_load && !split_skip) |-> (!request_active || (request_frame_q != split_frame_q) || (request_row_q > split_row_q)))
  `TK_ASSERT(
      GammaWithinTaps_A,
      (row_valid_o && !row_o.skip && !row_o.errata) |-> (row_o.degree <= COUNT_W'(row_o.parity)))
  `TK_ASSERT(
      DecodeNeedsSyndromes_A,
      (accept && eval_i.decode) |-> ((eval_i.sd.desc.verdict == ING_OK) && !eval_i.sd.fast && !eval_i.sd.overflow))
  `TK_ASSERT(TrialWordsFirst_A, pack_load |-> (split_row_q == '0))
  `TK_ASSERT(TrialColumnsTaken_A,
             pack_load |-> ($countones(pack_taken) == 32'(split_trial_count)))
  `TK_COVER(TwoFramesHeld_C, frame_valid_q == '1)
  `TK_COVER(TrialRowOut_C, row_take && (frame_o.pass != '0) && !row_o.skip)
  `TK_COVER(ErasedRowOut_C, row_take && (row_o.count != '0) && !row_o.skip)

endmodule
