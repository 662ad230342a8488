`ifndef GCT_FORMAL_SVH
`define GCT_FORMAL_SVH

`include "gct_assert.svh"

// Yosys proves a clocked property of one expression only and drops any other form without a
// message, so the formal build writes each property in that form and simulation runs its
// concurrent twin.
`ifdef FORMAL
`define GCT_FORMAL_ASSERT(name, cond, prop) \
  name: assert property (@(posedge clk_i) !rst_ni || !(cond) || (prop));
`define GCT_FORMAL_ASSUME(name, cond, prop) \
  name: assume property (@(posedge clk_i) !rst_ni || !(cond) || (prop));
`define GCT_FORMAL_COVER(name, prop) \
  name: cover property (@(posedge clk_i) rst_ni && (prop));
`else
`define GCT_FORMAL_ASSERT(name, cond, prop) `GCT_ASSERT(name, (cond) |-> (prop))
`define GCT_FORMAL_ASSUME(name, cond, prop) `GCT_ASSUME(name, (cond) |-> (prop))
`define GCT_FORMAL_COVER(name, prop) `GCT_COVER(name, prop)
`endif

`endif
