--timescale 1ps/1ps
+incdir+dv/tb/top
dv/tb/top/hk_tb_pkg.sv
dv/tb/top/hk_tb_apb_host.sv
dv/tb/top/hk_tb_axi_mem.sv
dv/tb/top/hk_tb_axi_check.sv
dv/tb/top/hk_tb_adc_source.sv
dv/tb/top/hk_tb_axis_sink.sv
dv/tb/top/hk_tb_env.sv
