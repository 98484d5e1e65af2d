+define+HK_LAYOUT_SUB_LEN=8
-f dv/tb/tb_chol.f
dv/tb/tb_chol_sub8.sv
