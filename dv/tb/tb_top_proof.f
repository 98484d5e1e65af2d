+define+HK_PROOF_SIZE
-f rtl/hk_rsp.f
-f dv/tb/top/hk_tb_top.f
dv/formal/fv_top_check.sv
dv/formal/fv_top_bind.sv
dv/tb/tb_top_proof.sv
