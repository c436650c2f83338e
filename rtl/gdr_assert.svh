`ifndef GDR_ASSERT_SVH
`define GDR_ASSERT_SVH

// concurrent assertions are compiled for simulation only, so synthesis and
// the gate-level run see plain RTL
`ifndef SYNTHESIS
`define GDR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define GDR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed: %s unknown", `"name`", `"sig`");

`define GDR_ASSERT_HOLD(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("assertion %s failed: payload changed while stalled", `"name`");

`define GDR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// for modules without a clock, checked after the inputs settle in each time step
`define GDR_ASSERT_COMB(name, prop) \
  name : assert final (prop) \
    else $error("assertion %s failed", `"name`");
`else
`define GDR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define GDR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define GDR_ASSERT_HOLD(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define GDR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define GDR_ASSERT_COMB(name, prop)
`endif

`endif
