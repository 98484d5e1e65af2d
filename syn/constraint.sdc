# 400 MHz, ASAP7 units are picoseconds
set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# The registers on the other side of every port hang on the same clock tree
# as the registers inside. A virtual clock stands for them, delayed by the
# tree's insertion delay, and the same delay is the ideal latency of the
# core clock until the tree is built. Without it a unit layout would time
# its ports against neighbours clocked some 250 to 420 ps before its own
# registers. 350 ps lies between the insertion delays the flow's tree
# reaches in a unit layout at the fast and the slow corner.
set tree_latency 350
create_clock -name port_clock -period $clk_period
set_clock_uncertainty 50 [get_clocks port_clock]
set_clock_latency -source $tree_latency [get_clocks port_clock]
set_clock_latency $tree_latency [get_clocks core_clock]

# Ports see registered logic on the other side. Maximum delays leave 60 %
# of the cycle to the block, minimum delays model a short hold-side path.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {0.4 * $clk_period}] -clock port_clock $inputs
set_input_delay -min 20 -clock port_clock $inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock port_clock [all_outputs]
set_output_delay -min -20 -clock port_clock [all_outputs]

# The reset is released through the synchronizer wrapper, so its input is
# asynchronous and carries no timing.
set_false_path -from [get_ports rst_ni]
