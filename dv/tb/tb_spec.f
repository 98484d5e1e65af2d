+incdir+rtl
rtl/hk_pkg.sv
rtl/hk_ram_1p.sv
rtl/hk_fp_round.sv
rtl/hk_ram_regfile.sv
rtl/hk_spec_peaks.sv
rtl/hk_spec.sv
dv/tb/tb_spec.sv
