// =============================================================================
// tk_frame_store.sv : frame ring, decode slots and store space
// =============================================================================
`include "tk_assert.svh"

module tk_frame_store
  import tk_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 32,
  parameter bit ERASURE_EN = 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  output logic               alloc_valid_o,
  output logic [ SLOT_W-1:0] alloc_slot_o,
  output logic [STORE_W-1:0] alloc_base_o,
  input  logic               alloc_take_i,
  input  logic [BEATS_W-1:0] alloc_beats_i,
  input  logic               close_valid_i,
  input  logic               slot_release_valid_i,
  input  logic [ SLOT_W-1:0] slot_release_i,
  input  logic               release_valid_i,
  input  logic               wr_valid_i,
  input  logic [STORE_W-1:0] wr_pos_i,
  input  logic [ DATA_W-1:0] wr_data_i,
  input  logic [  LANES-1:0] wr_flags_i,
  input  logic               rd_valid_i,
  output logic               rd_ready_o,
  input  logic [STORE_W-1:0] rd_pos_i,
  output logic               rsp_valid_o,
  output logic [ DATA_W-1:0] rsp_data_o,
  output logic [  LANES-1:0] rsp_flags_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned BANKS = 2;
  localparam int unsigned WORD_W = STORE_W - 1;
  localparam int unsigned ADDR_W = WORD_W - 1;
  localparam int unsigned RAM_DEPTH = 1 << ADDR_W;
  localparam int unsigned WORD_DATA_W = 2 * DATA_W;
  localparam int unsigned WORD_FLAGS_W = 2 * LANES;
  localparam int unsigned PTR_W = STORE_W + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned ROOM_LIMIT = STORE_BEATS - MAX_BEATS;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [STORE_W-1:0] pos_t;

  typedef enum logic [1:0] {
    SRC_RAM    = 2'd0,
    SRC_BUFFER = 2'd1,
    SRC_BYPASS = 2'd2
  } source_e;

  // ---------------------------------------------------------------------------
  // Decode slots
  // ---------------------------------------------------------------------------
  logic [ SLOTS-1:0] busy_d;
  logic [ SLOTS-1:0] busy_q;
  logic [ SLOTS-1:0] take_mask;
  logic [ SLOTS-1:0] release_mask;
  logic [SLOT_W-1:0] free_slot;
  logic              slot_free;

  always_comb begin
    take_mask    = '0;
    release_mask = '0;
    if (alloc_take_i) begin
      take_mask[alloc_slot_o] = 1'b1;
    end
    if (slot_release_valid_i) begin
      release_mask[slot_release_i] = 1'b1;
    end
  end

  assign busy_d = (busy_q | take_mask) & ~release_mask;

  always_comb begin
    free_slot = '0;
    for (int unsigned slot = SLOTS; slot > 0; slot--) begin
      if (!busy_d[slot-1]) begin
        free_slot = SLOT_W'(slot - 1);
      end
    end
  end

  assign slot_free = !(&busy_d);

  // ---------------------------------------------------------------------------
  // Write pointer and tail
  // ---------------------------------------------------------------------------
  // Both pointers carry a wrap bit, so a full ring and an empty one differ
  ptr_t wr_ptr_d;
  ptr_t wr_ptr_q;
  ptr_t wr_next_q;
  ptr_t tail_d;
  ptr_t tail_q;
  ptr_t used;

  assign wr_ptr_d     = wr_valid_i ? wr_next_q : wr_ptr_q;
  assign used         = wr_ptr_q - tail_q;

  // Counts a write in the same clock, so the first beat of a frame follows the
  // last beat of the previous one
  assign alloc_base_o = wr_ptr_d[STORE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      wr_next_q <= PTR_W'(1);
    end else if (wr_valid_i) begin
      wr_ptr_q  <= wr_next_q;
      wr_next_q <= wr_next_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Base queue
  // ---------------------------------------------------------------------------
  // One entry per allocated frame in arrival order. A release moves the tail
  // to the base of the next frame, or to the write pointer when none is left.
  pos_t [QUEUE_DEPTH-1:0] base_q;
  logic [    QUEUE_W-1:0] head_q;
  logic [    QUEUE_W-1:0] head_next_q;
  logic [    QUEUE_W-1:0] push_ptr_q;
  logic [      QUEUE_W:0] count_d;
  logic [      QUEUE_W:0] count_q;
  logic                   queue_room;
  pos_t                   next_base;

  assign count_d    = count_q + (QUEUE_W + 1)'(alloc_take_i) - (QUEUE_W + 1)'(release_valid_i);
  assign queue_room = (count_d != (QUEUE_W + 1)'(QUEUE_DEPTH));

  always_comb begin
    next_base = wr_ptr_q[STORE_W-1:0];
    if (count_q > (QUEUE_W + 1)'(1)) begin
      next_base = base_q[head_next_q];
    end else if (alloc_take_i) begin
      next_base = alloc_base_o;
    end
  end

  // The tail only moves forward, so it wraps when the new base is below it
  always_comb begin
    tail_d = tail_q;
    if (release_valid_i) begin
      tail_d = {tail_q[STORE_W] ^ (next_base < tail_q[STORE_W-1:0]), next_base};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      head_next_q <= QUEUE_W'(1);
      push_ptr_q  <= '0;
      count_q     <= '0;
      tail_q      <= '0;
    end else begin
      count_q <= count_d;
      tail_q  <= tail_d;
      if (alloc_take_i) begin
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (release_valid_i) begin
        head_q      <= head_next_q;
        head_next_q <= head_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take_i) begin
      base_q[push_ptr_q] <= alloc_base_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Claimed space
  // ---------------------------------------------------------------------------
  // A frame claims its whole beat count when it is taken, so the beats still
  // between the ingress and the store lie inside the claim. The close gives
  // back what a short frame did not write. A take in the same clock belongs
  // to the next frame and wins.
  ptr_t claim_d;
  ptr_t claim_q;
  ptr_t claimed;

  always_comb begin
    claim_d = claim_q;
    if (close_valid_i) begin
      claim_d = wr_ptr_d;
    end
    if (alloc_take_i) begin
      claim_d = wr_ptr_d + PTR_W'(alloc_beats_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else begin
      claim_q <= claim_d;
    end
  end

  assign claimed = claim_q - tail_q;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // Registered from the claim and the tail of this clock, so a take and a
  // release count one clock late. No allocation is offered on the clock after
  // a take, which the claim does not hold yet.
  logic              alloc_valid_q;
  logic [SLOT_W-1:0] alloc_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      alloc_valid_q <= 1'b0;
      alloc_slot_q  <= '0;
    end else begin
      busy_q        <= busy_d;
      alloc_valid_q <= slot_free && (claimed <= PTR_W'(ROOM_LIMIT)) && queue_room && !alloc_take_i;
      alloc_slot_q  <= free_slot;
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_slot_o  = alloc_slot_q;

  // ---------------------------------------------------------------------------
  // Macro phase
  // ---------------------------------------------------------------------------
  // Every macro writes while phase_q is low and reads while it is high
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Hold register and write word
  // ---------------------------------------------------------------------------
  // Writes arrive at consecutive positions, so the hold register holds the
  // even beat at wr_ptr - 1 exactly when the write pointer is odd
  logic                     wr_even;
  logic                     wr_odd;
  word_t                    wr_word;
  logic                     hold_valid;
  logic  [      DATA_W-1:0] hold_data_q;
  logic  [       LANES-1:0] hold_flags;

  logic                     word_valid_q;
  word_t                    word_q;
  logic  [ WORD_DATA_W-1:0] word_data_q;
  logic  [WORD_FLAGS_W-1:0] word_flags;
  logic                     word_write;

  assign wr_word    = wr_pos_i[STORE_W-1:1];
  assign wr_even    = wr_valid_i && !wr_pos_i[0];
  assign wr_odd     = wr_valid_i && wr_pos_i[0];
  assign hold_valid = wr_ptr_q[0];
  assign word_write = word_valid_q && !phase_q;

  always_ff @(posedge clk_i) begin
    if (wr_even) begin
      hold_data_q <= wr_data_i;
    end
    if (wr_odd) begin
      word_data_q <= {wr_data_i, hold_data_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_q       <= '0;
    end else begin
      if (wr_odd) begin
        word_valid_q <= 1'b1;
        word_q       <= wr_word;
      end else if (word_write) begin
        word_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read request stage
  // ---------------------------------------------------------------------------
  // Beats still in the hold or the write word are latched here, because
  // either can be replaced before the data stage
  logic                 req_valid_q;
  pos_t                 req_pos_q;
  word_t                req_word;
  logic                 req_bank;
  addr_t                req_addr;
  logic                 req_hold_hit;
  logic                 req_word_hit;
  logic                 req_buffer_hit;
  logic                 req_bypass;
  logic                 req_ram;
  logic                 req_go;
  logic                 rd_accept;
  source_e              req_source;
  logic    [DATA_W-1:0] req_bypass_data;
  logic    [ LANES-1:0] req_bypass_flags;

  logic                 buffer_valid_d;
  logic                 buffer_valid_q;
  word_t                buffer_word_d;
  word_t                buffer_word_q;

  // Ring position p is half p[0] of word p[9:1], and the word's top bit
  // selects the macro
  assign req_word       = req_pos_q[STORE_W-1:1];
  assign req_bank       = req_word[WORD_W-1];
  assign req_addr       = req_word[ADDR_W-1:0];
  assign req_hold_hit   = hold_valid && !req_pos_q[0] && (req_word == wr_ptr_q[STORE_W-1:1]);
  assign req_word_hit   = word_valid_q && (req_word == word_q);
  assign req_buffer_hit = buffer_valid_q && (req_word == buffer_word_q);
  assign req_bypass     = req_hold_hit || req_word_hit;
  assign req_ram        = !req_bypass && !req_buffer_hit;
  assign req_go         = req_valid_q && (!req_ram || phase_q);

  always_comb begin
    if (req_bypass) begin
      req_source = SRC_BYPASS;
    end else if (req_buffer_hit) begin
      req_source = SRC_BUFFER;
    end else begin
      req_source = SRC_RAM;
    end
  end

  always_comb begin
    if (req_hold_hit) begin
      req_bypass_data  = hold_data_q;
      req_bypass_flags = hold_flags;
    end else if (req_pos_q[0]) begin
      req_bypass_data  = word_data_q[WORD_DATA_W-1:DATA_W];
      req_bypass_flags = word_flags[WORD_FLAGS_W-1:LANES];
    end else begin
      req_bypass_data  = word_data_q[DATA_W-1:0];
      req_bypass_flags = word_flags[LANES-1:0];
    end
  end

  // A request waits at most one clock here for the read phase
  assign rd_ready_o = !req_valid_q || req_go;
  assign rd_accept  = rd_valid_i && rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_pos_q   <= '0;
    end else begin
      if (rd_accept) begin
        req_valid_q <= 1'b1;
        req_pos_q   <= rd_pos_i;
      end else if (req_go) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // Tag of the word last read from a macro. It is dropped when the word is
  // paired again after the ring wraps, which happens before the macro write.
  always_comb begin
    buffer_valid_d = buffer_valid_q;
    buffer_word_d  = buffer_word_q;
    if (req_go && req_ram) begin
      buffer_valid_d = 1'b1;
      buffer_word_d  = req_word;
    end
    if (wr_odd && (wr_word == buffer_word_d)) begin
      buffer_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= 1'b0;
      buffer_word_q  <= '0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      buffer_word_q  <= buffer_word_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  logic  [BANKS-1:0]                   ram_ce;
  addr_t [BANKS-1:0]                   ram_addr;
  logic  [BANKS-1:0][ WORD_DATA_W-1:0] ram_data;
  logic  [BANKS-1:0][WORD_FLAGS_W-1:0] ram_flags;
  logic                                ram_read;

  assign ram_read = req_go && req_ram;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam logic BANK_ID = (bank == 1);

    assign ram_ce[bank] = phase_q ? (ram_read && (req_bank == BANK_ID)) :
        (word_valid_q && (word_q[WORD_W-1] == BANK_ID));
    assign ram_addr[bank] = phase_q ? req_addr : word_q[ADDR_W-1:0];

    tk_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_DATA_W)
    ) u_data_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce[bank]),
      .we_i   (!phase_q),
      .addr_i (ram_addr[bank]),
      .wdata_i(word_data_q),
      .rdata_o(ram_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Erasure flags
  // ---------------------------------------------------------------------------
  // Flags follow the data through the same hold, word and macro addresses
  if (ERASURE_EN) begin : g_flags
    logic [       LANES-1:0] hold_flags_q;
    logic [WORD_FLAGS_W-1:0] word_flags_q;

    always_ff @(posedge clk_i) begin
      if (wr_even) begin
        hold_flags_q <= wr_flags_i;
      end
      if (wr_odd) begin
        word_flags_q <= {wr_flags_i, hold_flags_q};
      end
    end

    assign hold_flags = hold_flags_q;
    assign word_flags = word_flags_q;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_flag_bank
      tk_ram_1p #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WORD_FLAGS_W)
      ) u_flag_ram (
        .clk_i  (clk_i),
        .ce_i   (ram_ce[bank]),
        .we_i   (!phase_q),
        .addr_i (ram_addr[bank]),
        .wdata_i(word_flags_q),
        .rdata_o(ram_flags[bank])
      );
    end
  end else begin : g_no_flags
    logic unused_flags;

    assign unused_flags = ^wr_flags_i;
    assign hold_flags   = '0;
    assign word_flags   = '0;
    assign ram_flags    = '0;
  end

  // ---------------------------------------------------------------------------
  // Data stage
  // ---------------------------------------------------------------------------
  logic                       data_valid_q;
  source_e                    data_source_q;
  logic                       data_bank_q;
  logic                       data_odd_q;
  logic    [      DATA_W-1:0] bypass_data_q;
  logic    [       LANES-1:0] bypass_flags_q;
  logic    [ WORD_DATA_W-1:0] ram_word_data;
  logic    [WORD_FLAGS_W-1:0] ram_word_flags;
  logic    [ WORD_DATA_W-1:0] buffer_data_q;
  logic    [WORD_FLAGS_W-1:0] buffer_flags_q;
  logic    [ WORD_DATA_W-1:0] pick_word_data;
  logic    [WORD_FLAGS_W-1:0] pick_word_flags;
  logic    [      DATA_W-1:0] pick_data;
  logic    [       LANES-1:0] pick_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q  <= 1'b0;
      data_source_q <= SRC_RAM;
      data_bank_q   <= 1'b0;
      data_odd_q    <= 1'b0;
    end else begin
      data_valid_q <= req_go;
      if (req_go) begin
        data_source_q <= req_source;
        data_bank_q   <= req_bank;
        data_odd_q    <= req_pos_q[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_go && req_bypass) begin
      bypass_data_q  <= req_bypass_data;
      bypass_flags_q <= req_bypass_flags;
    end
  end

  assign ram_word_data  = ram_data[data_bank_q];
  assign ram_word_flags = ram_flags[data_bank_q];

  always_ff @(posedge clk_i) begin
    if (data_valid_q && (data_source_q == SRC_RAM)) begin
      buffer_data_q  <= ram_word_data;
      buffer_flags_q <= ram_word_flags;
    end
  end

  assign pick_word_data  = (data_source_q == SRC_RAM) ? ram_word_data : buffer_data_q;
  assign pick_word_flags = (data_source_q == SRC_RAM) ? ram_word_flags : buffer_flags_q;

  always_comb begin
    if (data_source_q == SRC_BYPASS) begin
      pick_data  = bypass_data_q;
      pick_flags = bypass_flags_q;
    end else if (data_odd_q) begin
      pick_data  = pick_word_data[WORD_DATA_W-1:DATA_W];
      pick_flags = pick_word_flags[WORD_FLAGS_W-1:LANES];
    end else begin
      pick_data  = pick_word_data[DATA_W-1:0];
      pick_flags = pick_word_flags[LANES-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic              rsp_valid_q;
  logic [DATA_W-1:0] rsp_data_q;
  logic [ LANES-1:0] rsp_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= data_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      rsp_data_q  <= pick_data;
      rsp_flags_q <= pick_flags;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_data_o  = rsp_data_q;
  assign rsp_flags_o = ERASURE_EN ? rsp_flags_q : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  pos_t rd_offset;
  pos_t req_offset;

  assign rd_offset  = rd_pos_i - tail_q[STORE_W-1:0];
  assign req_offset = req_pos_q - tail_q[STORE_W-1:0];

  `TK_ASSERT(TakeNeedsAlloc_A, alloc_take_i |-> $past(alloc_valid_o))
  `TK_ASSERT(TakeFreeSlot_A, alloc_take_i |-> !busy_q[alloc_slot_o])
  `TK_ASSERT(SlotReleaseTaken_A, slot_release_valid_i |-> busy_q[slot_release_i])
  `TK_ASSERT(SlotTakeReleaseApart_A,
             alloc_take_i && slot_release_valid_i |-> alloc_slot_o != slot_release_i)
  `TK_ASSERT(ReleaseNeedsBase_A, release_valid_i |-> count_q != '0)
  `TK_ASSERT(BaseQueueNoOverflow_A, alloc_take_i |-> count_q != (QUEUE_W + 1)'(QUEUE_DEPTH))
  `TK_ASSERT(TailAtOldestBase_A, count_q != '0 |-> tail_q[STORE_W-1:0] == base_q[head_q])
  `TK_ASSERT(WriteAtPointer_A, wr_valid_i |-> wr_pos_i == wr_ptr_q[STORE_W-1:0])
  `TK_ASSERT(WriteNeedsFrame_A, wr_valid_i |-> count_q != '0)
  `TK_ASSERT(ReleaseAfterWrites_A,
             release_valid_i && (count_q == (QUEUE_W + 1)'(1)) |-> !wr_valid_i)
  `TK_ASSERT(WriteNoOverrun_A, wr_valid_i |-> used < PTR_W'(STORE_BEATS))
  `TK_ASSERT(WriteInsideClaim_A, wr_valid_i |-> used < claimed)
  `TK_ASSERT(ClaimCoversWrites_A, used <= claimed)
  `TK_ASSERT(ClaimInRing_A, claimed <= PTR_W'(STORE_BEATS))
  `TK_ASSERT(ClaimAtMostFrame_A, alloc_take_i |-> alloc_beats_i <= BEATS_W'(MAX_BEATS))
  `TK_ASSERT(UsedInRing_A, used <= PTR_W'(STORE_BEATS))
  `TK_ASSERT(ReadInLiveRegion_A, rd_valid_i |-> PTR_W'(rd_offset) < used)
  `TK_ASSERT(RequestInLiveRegion_A, req_valid_q |-> PTR_W'(req_offset) < used)
  `TK_ASSERT(WordNeverLost_A, wr_odd && word_valid_q |-> word_write)
  `TK_ASSERT(RequestWaitsOneClock_A, req_valid_q && !req_go |=> req_go)
  `TK_ASSERT_HANDSHAKE(ReadRequest_A, rd_valid_i, rd_ready_o, rd_pos_i)
  `TK_ASSERT_KNOWN(AllocKnown_A, {alloc_valid_o, alloc_slot_o, alloc_base_o})
  `TK_ASSERT_KNOWN(ControlKnown_A, {alloc_take_i, close_valid_i, slot_release_valid_i,
                                    release_valid_i, wr_valid_i, rd_valid_i})
  `TK_ASSERT_KNOWN(ClaimKnown_A, alloc_take_i ? alloc_beats_i : '0)
  `TK_ASSERT_KNOWN(WritePosKnown_A, wr_valid_i ? wr_pos_i : '0)
  `TK_ASSERT_KNOWN(ReadPosKnown_A, rd_valid_i ? rd_pos_i : '0)
  `TK_ASSERT_KNOWN(ReadyKnown_A, rd_ready_o)
  `TK_ASSERT_KNOWN(ResponseKnown_A, rsp_valid_o)
  `TK_ASSERT_KNOWN(ResponseDataKnown_A, rsp_valid_o ? {rsp_data_o, rsp_flags_o} : '0)
  `TK_COVER(FullRing_C, used == PTR_W'(STORE_BEATS))
  `TK_COVER(ShortClaimReturned_C, close_valid_i && !alloc_take_i && (claim_q != wr_ptr_d))
  `TK_COVER(ReadFromHold_C, req_go && req_hold_hit)
  `TK_COVER(ReadFromWord_C, req_go && req_word_hit && !req_hold_hit)
  `TK_COVER(ReadFromBuffer_C, req_go && req_buffer_hit && !req_bypass)
  `TK_COVER(HoldPairedWhileRead_C, req_go && req_hold_hit && wr_odd)

endmodule
