// =============================================================================
// tk_fv.svh : property macros shared by proofs and simulation
// =============================================================================
`ifndef TK_FV_SVH
`define TK_FV_SVH

`include "tk_assert.svh"

// The proofs read one clocked expression per property, so an implication is
// folded into !(a) || (b) there. The simulator gets the same property as an
// implication, and a neighbour's assumption is checked as an assertion.
`ifdef FORMAL

`define TK_FV_ASSERT(name, cause, effect) \
  name : assert property (@(posedge clk_i) !rst_ni || !(cause) || (effect));

`define TK_FV_ASSUME(name, cause, effect) \
  name : assume property (@(posedge clk_i) !rst_ni || !(cause) || (effect));

`define TK_FV_COVER(name, prop) \
  name : cover property (@(posedge clk_i) rst_ni && (prop));

// Scope of a proof, such as a reduced profile. It binds no neighbour, so the
// simulator leaves it out.
`define TK_FV_RESTRICT(name, cause, effect) \
  name : assume property (@(posedge clk_i) !rst_ni || !(cause) || (effect));

`else

`define TK_FV_ASSERT(name, cause, effect) `TK_ASSERT(name, (cause) |-> (effect))
`define TK_FV_ASSUME(name, cause, effect) `TK_ASSERT(name, (cause) |-> (effect))
`define TK_FV_COVER(name, prop) `TK_COVER(name, prop)
`define TK_FV_RESTRICT(name, cause, effect)

`endif

`endif
