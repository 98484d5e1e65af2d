+incdir+rtl
rtl/hk_pkg.sv
rtl/hk_fp_round.sv
rtl/hk_cov_fadd.sv
rtl/hk_cov_fmul.sv
dv/tb/tb_cov_fp.sv
