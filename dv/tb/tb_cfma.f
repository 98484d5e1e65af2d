+incdir+rtl
+incdir+dv/formal
rtl/hk_pkg.sv
rtl/hk_cfma_lzc.sv
rtl/hk_cfma_real.sv
rtl/hk_cfma_lane.sv
rtl/hk_cfma.sv
dv/formal/fv_cfma_check.sv
dv/formal/fv_cfma_bind.sv
dv/tb/tb_cfma.sv
