-f rtl/hk_rsp.f
-f dv/tb/top/hk_tb_top.f
dv/tb/tb_top.sv
dv/tb/tb_top_accept.sv
dv/tb/tb_top_axi_order.sv
dv/tb/tb_top_corners.sv
dv/tb/tb_top_stress.sv
dv/tb/tb_top_table_reset.sv
dv/tb/tb_top_steer_read_reset.sv
dv/tb/tb_iqc_top.sv
dv/tb/tb_iqc_top_corners.sv
dv/tb/tb_iqc_top_w18.sv
dv/tb/tb_top_rule_row_wrap.sv
dv/tb/tb_iqc_top_ctrl.sv
dv/tb/tb_top_sfu_share.sv
dv/tb/top/hk_tb_production.sv
