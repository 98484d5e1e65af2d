`verilator_config
// Package constants serve every unit, and each unit imports the whole
// package while it uses only a subset of them.
lint_off -rule UNUSEDPARAM -file "*/hk_pkg.sv"
// Clocked assertions sample the internal reset as data, which Verilator
// counts as a synchronous use of the asynchronous reset net.
lint_off -rule SYNCASYNCNET -file "*/hk_rst_sync.sv"
// A unit linted as its own top, as make pnr lays it out, takes rst_ni as a
// primary input, which its clocked assertions sample as data. In hk_rsp that
// net is the output of the reset synchronizer, waived above.
lint_off -rule SYNCASYNCNET -file "*/hk_sfu.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_iqc.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_snap.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_ctl.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_spec.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_cfma.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_cov.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_chol_factor.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_chol_subst.sv" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/hk_chol.sv" -match "*'rst_ni'"
