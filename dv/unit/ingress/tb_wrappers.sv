// =============================================================================
// tb_wrappers.sv : FIFO, reset synchronizer and RAM wrapper test
// =============================================================================
module tb_wrappers;

  localparam int unsigned CLOCKS = 20000;
  localparam int unsigned WIDTH = 8;
  localparam int unsigned DEPTHS = 4;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // FIFOs of depth 1 to 4 against a queue
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < DEPTHS; index++) begin : g_fifo
    localparam int unsigned DEPTH = index + 1;
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic               in_valid;
    logic               in_ready;
    logic [  WIDTH-1:0] in_data;
    logic               out_valid;
    logic               out_ready;
    logic [  WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;
    logic [  WIDTH-1:0] model_q        [$];
    logic               in_fire = 1'b0;

    tk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
    );

    initial begin
      in_valid  = 1'b0;
      in_data   = '0;
      out_ready = 1'b0;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (int'(count) != model_q.size()) begin
          fail($sformatf("fifo %0d count %0d, expected %0d", DEPTH, count, model_q.size()));
        end
        if (in_ready != (model_q.size() < DEPTH)) begin
          fail($sformatf("fifo %0d in_ready wrong", DEPTH));
        end
        if (out_valid != (model_q.size() != 0)) begin
          fail($sformatf("fifo %0d out_valid wrong", DEPTH));
        end
        if (out_valid && (out_data != model_q[0])) begin
          fail($sformatf("fifo %0d data %h, expected %h", DEPTH, out_data, model_q[0]));
        end
        if (out_valid && out_ready) begin
          void'(model_q.pop_front());
        end
        if (in_valid && in_ready) begin
          model_q.push_back(in_data);
        end
      end
      in_fire <= in_valid && in_ready;
    end

    // Valid and data are held until taken, ready is random
    always @(negedge clk) begin
      if (rst_n) begin
        if (!in_valid || in_fire) begin
          in_valid <= ($urandom_range(2) != 0);
          in_data  <= WIDTH'($urandom);
        end
        out_ready <= ($urandom_range(3) != 0) || (cycle % 512 > 400);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------
  logic        sync_rst_n = 1'b0;
  logic        sync_rst_out_n;
  int unsigned edges_high = 0;

  tk_reset_sync u_reset_sync (
    .clk_i (clk),
    .rst_ni(sync_rst_n),
    .rst_no(sync_rst_out_n)
  );

  // Assertion and release land away from clock edges
  initial begin
    #3;
    forever begin
      #($urandom_range(40, 4) * 10 + 3);
      sync_rst_n = !sync_rst_n;
      #1;
      if (!sync_rst_n && sync_rst_out_n) begin
        fail("reset output not asserted at once");
      end
    end
  end

  always @(posedge clk) begin
    if (!sync_rst_n) begin
      edges_high <= 0;
    end else begin
      edges_high <= edges_high + 1;
    end
    #1;
    if (sync_rst_n && (sync_rst_out_n != (edges_high >= 2))) begin
      fail($sformatf("reset release after %0d edges", edges_high));
    end
  end

  // ---------------------------------------------------------------------------
  // RAM wrappers, flop array and macro
  // ---------------------------------------------------------------------------
  for (genvar shape = 0; shape < 2; shape++) begin : g_ram
    localparam int unsigned RAM_DEPTH = (shape == 0) ? 16 : 256;
    localparam int unsigned RAM_WIDTH = (shape == 0) ? 8 : 32;
    localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);

    logic                 ce;
    logic                 we;
    logic [   ADDR_W-1:0] addr;
    logic [RAM_WIDTH-1:0] wdata;
    logic [RAM_WIDTH-1:0] rdata;
    logic [RAM_WIDTH-1:0] model        [RAM_DEPTH];
    logic [RAM_DEPTH-1:0] written = '0;
    logic                 check = 1'b0;
    logic [RAM_WIDTH-1:0] expect_data;

    tk_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
    ) u_ram (
      .clk_i  (clk),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
    );

    initial begin
      ce    = 1'b0;
      we    = 1'b0;
      addr  = '0;
      wdata = '0;
    end

    always @(posedge clk) begin
      if (check && (rdata != expect_data)) begin
        fail($sformatf("ram %0dx%0d read %h, expected %h", RAM_DEPTH, RAM_WIDTH, rdata, expect_data
             ));
      end
      check <= ce && !we && written[addr];
      if (ce && !we) begin
        expect_data <= model[addr];
      end
      if (ce && we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end
    end

    always @(negedge clk) begin
      ce    <= ($urandom_range(3) != 0);
      we    <= ($urandom_range(1) != 0);
      addr  <= ADDR_W'($urandom_range(RAM_DEPTH / 4));
      wdata <= RAM_WIDTH'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // End
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle == CLOCKS) begin
      if (errors == 0) begin
        $display("TEST wrappers: PASS");
      end else begin
        $display("TEST wrappers: FAIL %0d errors", errors);
      end
      $finish;
    end
  end

endmodule
