+define+HK_LAYOUT_CHANNELS=2
+incdir+rtl
+incdir+dv/formal
rtl/hk_pkg.sv
rtl/hk_ram_1r1w.sv
rtl/hk_iqc_moments.sv
rtl/hk_iqc.sv
dv/formal/fv_iqc_check.sv
dv/formal/fv_iqc_bind.sv
dv/tb/tb_iqc.sv
dv/tb/tb_iqc_two.sv
