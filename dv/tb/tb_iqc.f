+incdir+rtl
rtl/hk_pkg.sv
rtl/hk_ram_1r1w.sv
rtl/hk_iqc_moments.sv
rtl/hk_iqc.sv
dv/tb/tb_iqc.sv
