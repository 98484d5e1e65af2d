+incdir+rtl
rtl/hk_pkg.sv
rtl/hk_sfu_recip.sv
rtl/hk_sfu_mul.sv
rtl/hk_sfu_round.sv
rtl/hk_sfu_solver.sv
rtl/hk_sfu.sv
dv/tb/tb_sfu.sv
