+define+TB_COV_REAL_LANES
+incdir+rtl
+incdir+dv/formal
rtl/hk_pkg.sv
rtl/hk_cfma_lzc.sv
rtl/hk_cfma_real.sv
rtl/hk_cfma_lane.sv
rtl/hk_cfma.sv
rtl/hk_fp_round.sv
rtl/hk_cov_fadd.sv
rtl/hk_cov_fmul.sv
rtl/hk_cov_fb.sv
rtl/hk_ram_regfile.sv
rtl/hk_cov.sv
dv/formal/fv_cfma_check.sv
dv/formal/fv_cov_check.sv
dv/formal/fv_cfma_bind.sv
dv/formal/fv_cov_bind.sv
dv/tb/tb_cov.sv
dv/tb/tb_cov_lanes.sv
