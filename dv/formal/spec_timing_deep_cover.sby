[options]
mode cover
depth 370
# Every cover here can be reached at step 363 or later (the second record
# comes first at step 363, and the next burst can come later when the first
# burst is later), so the steps before it are only unrolled and not checked.
# Each reached cover's trace is written by simulation of its witness, which
# is far quicker than reading every signal from the solver.
skip 363
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -DHK_FORMAL -DHK_PROOF_SIZE -DFV_DEEP_COVER hk_pkg.sv hk_ram_1p.sv hk_fp_round.sv hk_ram_regfile.sv hk_spec_peaks.sv hk_spec.sv fv_spec_check.sv fv_spec.sv --top fv_spec
prep -top fv_spec

[files]
rtl/hk_pkg.sv
rtl/hk_assert.svh
rtl/hk_ram_1p.sv
rtl/hk_fp_round.sv
rtl/hk_ram_regfile.sv
rtl/hk_spec_peaks.sv
rtl/hk_spec.sv
dv/formal/fv_env.svh
dv/formal/fv_spec_check.sv
dv/formal/fv_spec.sv
