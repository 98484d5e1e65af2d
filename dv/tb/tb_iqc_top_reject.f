+define+HK_PROOF_SIZE
-f rtl/hk_rsp.f
-f dv/tb/top/hk_tb_top.f
dv/tb/tb_iqc_top_reject.sv
