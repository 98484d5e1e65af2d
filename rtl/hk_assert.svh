// Assertion macros shared by every module.
`ifndef HK_ASSERT_SVH
`define HK_ASSERT_SVH

// Concurrent assertion on clk_i, disabled while rst_ni is low. Simulation
// and formal runs see it, synthesis and the elaboration check do not.
`ifndef SYNTHESIS
`define HK_ASSERT(label, prop) \
  label: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"label`");
`define HK_ASSERT_CLK(label, clk, rst_n, prop) \
  label: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed in %m", `"label`");
`define HK_COVER(label, prop) \
  label: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define HK_ASSERT(label, prop)
`define HK_ASSERT_CLK(label, clk, rst_n, prop)
`define HK_COVER(label, prop)
`endif

// One-expression form that the formal front end accepts. Under HK_FORMAL it
// is the proof obligation, in simulation it runs as a plain assertion.
`ifndef SYNTHESIS
`define HK_PROVE(label, expr) \
  label: assert property (@(posedge clk_i) (!rst_ni || (expr)));
`else
`define HK_PROVE(label, expr)
`endif

`endif
