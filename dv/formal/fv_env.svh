// Environment rules shared by the property modules.
`ifndef FV_ENV_SVH
`define FV_ENV_SVH

// A rule on the unit's neighbours. The proofs assume it in every cycle, the
// reset cycle included, and simulation asserts it outside reset on the
// testbench that drives the unit.
`ifdef HK_FORMAL
`define FV_ENV(label, expr) \
  label: assume property (@(posedge clk_i) (expr));
`else
`define FV_ENV(label, expr) \
  label: assert property (@(posedge clk_i) (!rst_ni || (expr))) \
    else $error("environment rule %s broken in %m", `"label`");
`endif

`endif
