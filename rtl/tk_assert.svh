// =============================================================================
// tk_assert.svh : assertion macros
// =============================================================================
`ifndef TK_ASSERT_SVH
`define TK_ASSERT_SVH

// Concurrent assertions are left out of synthesis and of formal reads
`ifndef SYNTHESIS
`ifndef TK_NO_SVA
`define TK_SVA_ON
`endif
`endif

`ifdef TK_SVA_ON

`define TK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define TK_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define TK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Payload held while valid waits for ready
`define TK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

// No value unknown outside reset
`define TK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");

`else

`define TK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define TK_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define TK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`endif

`endif
