+define+HK_LAYOUT_LANES=4
+define+HK_LAYOUT_ANGLES=64
+define+TB_CHOL_SUBST_ONLY
+incdir+rtl
+incdir+dv/formal
rtl/hk_pkg.sv
rtl/hk_ram_1r1w.sv
rtl/hk_cfma_lzc.sv
rtl/hk_cfma_real.sv
rtl/hk_cfma_lane.sv
rtl/hk_cfma.sv
rtl/hk_chol_chains.sv
rtl/hk_chol_subst.sv
dv/formal/fv_cfma_check.sv
dv/formal/fv_cfma_bind.sv
dv/tb/tb_chol.sv
dv/tb/tb_chol_subst.sv
