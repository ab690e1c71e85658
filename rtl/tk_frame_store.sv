// =============================================================================
// tk_frame_store.sv : frame buffer of eight slots and slot manager
// =============================================================================
`include "tk_assert.svh"

module tk_frame_store
  import tk_pkg::*;
#(
  parameter bit ERASURE_EN = 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  output logic              alloc_valid_o,
  output logic [SLOT_W-1:0] alloc_slot_o,
  input  logic              alloc_take_i,
  input  logic              release_valid_i,
  input  logic [SLOT_W-1:0] release_slot_i,
  input  logic              wr_valid_i,
  input  logic [SLOT_W-1:0] wr_slot_i,
  input  logic [BEAT_W-1:0] wr_beat_i,
  input  logic [DATA_W-1:0] wr_data_i,
  input  logic [ LANES-1:0] wr_flags_i,
  input  logic              rd_valid_i,
  output logic              rd_ready_o,
  input  logic [SLOT_W-1:0] rd_slot_i,
  input  logic [BEAT_W-1:0] rd_beat_i,
  output logic              rsp_valid_o,
  output logic [DATA_W-1:0] rsp_data_o,
  output logic [ LANES-1:0] rsp_flags_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_SLOTS = SLOTS / BANKS;
  localparam int unsigned LOCAL_W = $clog2(BANK_SLOTS);
  localparam int unsigned WORD_W = BEAT_W - 1;
  localparam int unsigned ADDR_W = LOCAL_W + WORD_W;
  localparam int unsigned RAM_DEPTH = 1 << ADDR_W;
  localparam int unsigned WORD_DATA_W = 2 * DATA_W;
  localparam int unsigned WORD_FLAGS_W = 2 * LANES;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    SRC_RAM    = 2'd0,
    SRC_BUFFER = 2'd1,
    SRC_HOLD   = 2'd2
  } source_e;

  function automatic logic bank_of(input logic [SLOT_W-1:0] slot);
    return slot[SLOT_W-1];
  endfunction

  function automatic addr_t addr_of(input logic [LOCAL_W-1:0] local_slot, input word_t word);
    return {local_slot, word};
  endfunction

  // ---------------------------------------------------------------------------
  // Slot manager
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] busy_d, busy_q;
  logic [SLOT_W-1:0] free_slot;

  always_comb begin
    free_slot = '0;
    for (int unsigned slot = SLOTS; slot > 0; slot--) begin
      if (!busy_q[slot-1]) begin
        free_slot = SLOT_W'(slot - 1);
      end
    end
  end

  assign alloc_valid_o = !(&busy_q);
  assign alloc_slot_o  = free_slot;

  always_comb begin
    busy_d = busy_q;
    if (alloc_take_i) begin
      busy_d[free_slot] = 1'b1;
    end
    if (release_valid_i) begin
      busy_d[release_slot_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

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
  // Hold registers, one even beat per slot
  // ---------------------------------------------------------------------------
  // The last even beat of every slot stays here. An odd beat is paired with it
  // into a full word, and a read of the final beat of an odd-length frame is
  // served from here, because writing that half word to the macro could queue
  // up without bound behind back-to-back odd-length frames.
  logic  [SLOTS-1:0]             hold_valid_q;
  word_t [SLOTS-1:0]             hold_word_q;
  logic  [SLOTS-1:0][DATA_W-1:0] hold_data_q;
  logic  [SLOTS-1:0][ LANES-1:0] hold_flags;
  logic                          wr_even;
  logic                          wr_odd;
  word_t                         wr_word;

  assign wr_word = wr_beat_i[BEAT_W-1:1];
  assign wr_even = wr_valid_i && !wr_beat_i[0];
  assign wr_odd  = wr_valid_i && wr_beat_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_word_q  <= '0;
    end else begin
      if (alloc_take_i) begin
        hold_valid_q[free_slot] <= 1'b0;
      end
      if (wr_even) begin
        hold_valid_q[wr_slot_i] <= 1'b1;
        hold_word_q[wr_slot_i]  <= wr_word;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_even) begin
      hold_data_q[wr_slot_i] <= wr_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Write word
  // ---------------------------------------------------------------------------
  logic                    word_valid_q;
  logic                    word_bank_q;
  addr_t                   word_addr_q;
  logic  [     SLOT_W-1:0] word_slot_q;
  logic  [WORD_DATA_W-1:0] word_data_q;
  logic                    word_write;

  assign word_write = word_valid_q && !phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_bank_q  <= 1'b0;
      word_addr_q  <= '0;
      word_slot_q  <= '0;
    end else begin
      if (wr_odd) begin
        word_valid_q <= 1'b1;
        word_bank_q  <= bank_of(wr_slot_i);
        word_addr_q  <= addr_of(wr_slot_i[LOCAL_W-1:0], wr_word);
        word_slot_q  <= wr_slot_i;
      end else if (word_write) begin
        word_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_odd) begin
      word_data_q <= {wr_data_i, hold_data_q[wr_slot_i]};
    end
  end

  // ---------------------------------------------------------------------------
  // Read request stage
  // ---------------------------------------------------------------------------
  logic                 req_valid_q;
  logic    [SLOT_W-1:0] req_slot_q;
  logic    [BEAT_W-1:0] req_beat_q;
  word_t                req_word;
  logic                 req_hold_hit;
  logic                 req_buffer_hit;
  logic                 req_ram;
  logic                 req_go;
  logic                 rd_accept;
  source_e              req_source;

  logic                 buffer_valid_q;
  logic    [SLOT_W-1:0] buffer_slot_q;
  word_t                buffer_word_q;

  assign req_word = req_beat_q[BEAT_W-1:1];
  assign req_hold_hit   = !req_beat_q[0] && hold_valid_q[req_slot_q] &&
                          (hold_word_q[req_slot_q] == req_word);
  assign req_buffer_hit = buffer_valid_q && (buffer_slot_q == req_slot_q) &&
                          (buffer_word_q == req_word);
  assign req_ram = !req_hold_hit && !req_buffer_hit;
  assign req_go = req_valid_q && (!req_ram || phase_q);

  always_comb begin
    if (req_hold_hit) begin
      req_source = SRC_HOLD;
    end else if (req_buffer_hit) begin
      req_source = SRC_BUFFER;
    end else begin
      req_source = SRC_RAM;
    end
  end

  // A request waits at most one clock here for the read phase
  assign rd_ready_o = !req_valid_q || req_go;
  assign rd_accept  = rd_valid_i && rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_slot_q  <= '0;
      req_beat_q  <= '0;
    end else begin
      if (rd_accept) begin
        req_valid_q <= 1'b1;
        req_slot_q  <= rd_slot_i;
        req_beat_q  <= rd_beat_i;
      end else if (req_go) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // Tag of the word last read from a macro, dropped when that word is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= 1'b0;
      buffer_slot_q  <= '0;
      buffer_word_q  <= '0;
    end else begin
      if (req_go && req_ram) begin
        buffer_valid_q <= 1'b1;
        buffer_slot_q  <= req_slot_q;
        buffer_word_q  <= req_word;
      end else if (word_write && (word_slot_q == buffer_slot_q) &&
                   (word_addr_q[WORD_W-1:0] == buffer_word_q)) begin
        buffer_valid_q <= 1'b0;
      end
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
  logic                                ram_read_bank;

  assign ram_read      = req_go && req_ram;
  assign ram_read_bank = bank_of(req_slot_q);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam logic BANK_ID = (bank == 1);

    assign ram_ce[bank] = phase_q ? (ram_read && (ram_read_bank == BANK_ID)) :
        (word_valid_q && (word_bank_q == BANK_ID));
    assign ram_addr[bank] = phase_q ? addr_of(req_slot_q[LOCAL_W-1:0], req_word) : word_addr_q;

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
    logic [       SLOTS-1:0][LANES-1:0] hold_flags_q;
    logic [WORD_FLAGS_W-1:0]            word_flags_q;

    always_ff @(posedge clk_i) begin
      if (wr_even) begin
        hold_flags_q[wr_slot_i] <= wr_flags_i;
      end
      if (wr_odd) begin
        word_flags_q <= {wr_flags_i, hold_flags_q[wr_slot_i]};
      end
    end

    assign hold_flags = hold_flags_q;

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
    assign ram_flags    = '0;
  end

  // ---------------------------------------------------------------------------
  // Data stage
  // ---------------------------------------------------------------------------
  logic                       data_valid_q;
  source_e                    data_source_q;
  logic    [      SLOT_W-1:0] data_slot_q;
  logic                       data_odd_q;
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
      data_slot_q   <= '0;
      data_odd_q    <= 1'b0;
    end else begin
      data_valid_q <= req_go;
      if (req_go) begin
        data_source_q <= req_source;
        data_slot_q   <= req_slot_q;
        data_odd_q    <= req_beat_q[0];
      end
    end
  end

  assign ram_word_data  = ram_data[bank_of(data_slot_q)];
  assign ram_word_flags = ram_flags[bank_of(data_slot_q)];

  always_ff @(posedge clk_i) begin
    if (data_valid_q && (data_source_q == SRC_RAM)) begin
      buffer_data_q  <= ram_word_data;
      buffer_flags_q <= ram_word_flags;
    end
  end

  assign pick_word_data  = (data_source_q == SRC_RAM) ? ram_word_data : buffer_data_q;
  assign pick_word_flags = (data_source_q == SRC_RAM) ? ram_word_flags : buffer_flags_q;

  always_comb begin
    if (data_source_q == SRC_HOLD) begin
      pick_data  = hold_data_q[data_slot_q];
      pick_flags = hold_flags[data_slot_q];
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
  `TK_ASSERT(TakeNeedsFree_A, alloc_take_i |-> alloc_valid_o)
  `TK_ASSERT(ReleaseBusySlot_A, release_valid_i |-> busy_q[release_slot_i])
  `TK_ASSERT(WriteBusySlot_A, wr_valid_i |-> busy_q[wr_slot_i])
  `TK_ASSERT(ReadBusySlot_A, rd_valid_i |-> busy_q[rd_slot_i])
  `TK_ASSERT(OddBeatPairs_A,
             wr_odd |-> hold_valid_q[wr_slot_i] && (hold_word_q[wr_slot_i] == wr_word))
  `TK_ASSERT(WordNeverLost_A, wr_odd && word_valid_q |-> word_write)
  `TK_ASSERT(RequestWaitsOneClock_A, req_valid_q && !req_go |=> req_go)
  `TK_ASSERT_HANDSHAKE(ReadRequest_A, rd_valid_i, rd_ready_o, {rd_slot_i, rd_beat_i})
  `TK_ASSERT_KNOWN(AllocKnown_A, {alloc_valid_o, alloc_slot_o})
  `TK_ASSERT_KNOWN(ReadyKnown_A, rd_ready_o)
  `TK_ASSERT_KNOWN(ResponseKnown_A, rsp_valid_o)
  `TK_ASSERT_KNOWN(ResponseDataKnown_A, rsp_valid_o ? {rsp_data_o, rsp_flags_o} : '0)

endmodule
