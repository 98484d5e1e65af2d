`verilator_config
// Package constants serve every unit, and each unit imports the whole
// package while it uses only a subset of them.
lint_off -rule UNUSEDPARAM -file "*/hk_pkg.sv"
