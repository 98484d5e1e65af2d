+define+HK_LAYOUT_LANES=1
-f dv/tb/tb_cfma.f
dv/tb/tb_cfma_one.sv
