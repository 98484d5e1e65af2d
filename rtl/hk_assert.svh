// Assertion macros shared by every module.
`ifndef HK_ASSERT_SVH
`define HK_ASSERT_SVH

// Concurrent assertions on clk_i, disabled while rst_ni is low. Simulation
// sees them. Synthesis, the elaboration check and formal runs do not,
// because the formal front end takes only one-expression properties.
`ifdef HK_FORMAL
`define HK_ASSERT(label, prop)
`define HK_ASSERT_CLK(label, clk, rst_n, prop)
`define HK_COVER(label, prop)
`elsif SYNTHESIS
`define HK_ASSERT(label, prop)
`define HK_ASSERT_CLK(label, clk, rst_n, prop)
`define HK_COVER(label, prop)
`else
`define HK_ASSERT(label, prop) \
  label: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"label`");
`define HK_ASSERT_CLK(label, clk, rst_n, prop) \
  label: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed in %m", `"label`");
`define HK_COVER(label, prop) \
  label: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

// One-expression form for the SymbiYosys proofs. Formal runs and
// simulation check it, synthesis drops it.
`ifdef HK_FORMAL
`define HK_PROVE(label, expr) \
  label: assert property (@(posedge clk_i) (!rst_ni || (expr)));
`elsif SYNTHESIS
`define HK_PROVE(label, expr)
`else
`define HK_PROVE(label, expr) \
  label: assert property (@(posedge clk_i) (!rst_ni || (expr)));
`endif

`endif
