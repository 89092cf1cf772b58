`ifndef YDM_ASSERT_SVH
`define YDM_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef YDM_NO_ASSERT
`define YDM_ASSERT_ON
`endif
`endif

`ifdef YDM_ASSERT_ON

`define YDM_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m failed");

`define YDM_ASSERT(name, prop) \
  `YDM_ASSERT_CLK(name, prop, clk_i, rst_ni)

`define YDM_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m failed");

`define YDM_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define YDM_ASSERT_KNOWN(name, sig) \
  `YDM_ASSERT_CLK(name, !$isunknown(sig), clk_i, rst_ni)

`define YDM_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) \
    else $fatal(1, "%m failed"); \
  end

`else

`define YDM_ASSERT_CLK(name, prop, clk, rst_n)
`define YDM_ASSERT(name, prop)
`define YDM_ASSUME(name, prop)
`define YDM_COVER(name, prop)
`define YDM_ASSERT_KNOWN(name, sig)
`define YDM_ASSERT_INIT(name, expr)

`endif

`endif
