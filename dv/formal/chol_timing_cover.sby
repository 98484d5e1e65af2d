[options]
mode cover
depth 345
# Every cover here can be reached at step 338 or later (the last denominator
# comes first at step 338, and the earlier events can come later when the
# first lane start is later), so the steps before it are only unrolled and
# not checked. Each reached cover's trace is written by simulation of its
# witness, which is far quicker than reading every signal from the solver.
skip 338
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -DHK_FORMAL -DHK_PROOF_SIZE hk_pkg.sv hk_ram_1r1w.sv hk_chol_factor.sv hk_chol_chains.sv hk_chol_subst.sv hk_chol.sv fv_chol_check.sv fv_chol.sv --top fv_chol
prep -top fv_chol
# The solver takes the factor store and Z files far quicker as registers than
# as array terms; the mapping keeps their behaviour, unwritten words included.
memory_map
opt_clean

[files]
rtl/hk_pkg.sv
rtl/hk_assert.svh
rtl/hk_ram_1r1w.sv
rtl/hk_chol_factor.sv
rtl/hk_chol_chains.sv
rtl/hk_chol_subst.sv
rtl/hk_chol.sv
dv/formal/fv_env.svh
dv/formal/fv_chol_check.sv
dv/formal/fv_chol.sv
