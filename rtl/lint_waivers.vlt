`verilator_config
// Package constants serve every unit, and each unit imports the whole
// package while it uses only a subset of them.
lint_off -rule UNUSEDPARAM -file "*/hk_pkg.sv"
// Clocked assertions sample the internal reset as data, which Verilator
// counts as a synchronous use of the asynchronous reset net.
lint_off -rule SYNCASYNCNET -file "*/hk_rst_sync.sv"
