+define+HK_PROOF_SIZE
+incdir+rtl
+incdir+dv/formal
rtl/hk_pkg.sv
rtl/hk_fp_round.sv
rtl/hk_cov_fadd.sv
rtl/hk_cov_fmul.sv
rtl/hk_cov_fb.sv
rtl/hk_ram_regfile.sv
rtl/hk_cov.sv
dv/formal/fv_cov_check.sv
dv/formal/fv_cov_bind.sv
dv/tb/tb_cov.sv
dv/tb/tb_cov_proof.sv
