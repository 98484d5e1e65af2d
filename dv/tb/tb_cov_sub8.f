+define+HK_LAYOUT_SUB_LEN=8
-f dv/tb/tb_cov.f
dv/tb/tb_cov_sub8.sv
