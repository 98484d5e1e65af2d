+define+HK_PROOF_SIZE
-f rtl/hk_rsp.f
-f dv/tb/top/hk_tb_top.f
dv/tb/tb_top_apb.sv
dv/tb/tb_top_arith.sv
dv/tb/tb_top_irq_race.sv
dv/tb/tb_top_queue_race.sv
dv/tb/tb_top_registers.sv
dv/tb/tb_top_reset.sv
dv/tb/tb_top_ring.sv
dv/tb/tb_top_ring_limits.sv
dv/tb/tb_top_ring_counters.sv
dv/tb/tb_top_ring_rd_race.sv
dv/tb/tb_top_irq_masks.sv
dv/tb/tb_top_shared.sv
dv/tb/tb_iqc_top_race.sv
dv/tb/tb_iqc_top_reject.sv
dv/tb/tb_top_rule_saturation.sv
dv/tb/tb_top_rule_solved_clear.sv
dv/tb/tb_top_rule_solver_busy.sv
dv/tb/tb_top_rule_window_restart.sv
dv/tb/tb_top_rule_peak_ties.sv
dv/tb/tb_top_rule_reject_pair.sv
dv/tb/top/hk_tb_proof_size.sv
