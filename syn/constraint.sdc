# 400 MHz, ASAP7 units are picoseconds
set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Ports see registered logic on the other side. Maximum delays leave 60 %
# of the cycle to the block, minimum delays model a short hold-side path.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {0.4 * $clk_period}] -clock core_clock $inputs
set_input_delay -min 20 -clock core_clock $inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock core_clock [all_outputs]
set_output_delay -min -20 -clock core_clock [all_outputs]

# The reset is released through the synchronizer wrapper, so its input is
# asynchronous and carries no timing.
set_false_path -from [get_ports rst_ni]
