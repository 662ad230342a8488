`ifndef GCT_ASSERT_SVH
`define GCT_ASSERT_SVH

// concurrent assertions, disabled in synthesis and while reset is asserted
`ifndef SYNTHESIS
`define GCT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");
`define GCT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop));
`define GCT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`define GCT_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: %s", `"name`"); \
  end
`else
`define GCT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define GCT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define GCT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define GCT_ASSERT_INIT(name, expr)
`endif

`endif
