// Top-level testbench at the proof size, running the program that +test names.
module hk_tb_proof_size;
  hk_tb_env env ();

  // PROGRAMS
  tb_top_apb u_top_apb ();
  tb_top_arith u_top_arith ();
  tb_top_irq_race u_top_irq_race ();
  tb_top_queue_race u_top_queue_race ();
  tb_top_registers u_top_registers ();
  tb_top_reset u_top_reset ();
  tb_top_ring u_top_ring ();
  tb_top_ring_limits u_top_ring_limits ();
  tb_top_ring_counters u_top_ring_counters ();
  tb_top_ring_rd_race u_top_ring_rd_race ();
  tb_top_irq_masks u_top_irq_masks ();
  tb_top_shared u_top_shared ();
  tb_iqc_top_race u_iqc_top_race ();
  tb_iqc_top_reject u_iqc_top_reject ();
  tb_top_rule_saturation u_top_rule_saturation ();
  tb_top_rule_solved_clear u_top_rule_solved_clear ();
  tb_top_rule_solver_busy u_top_rule_solver_busy ();
  tb_top_rule_window_restart u_top_rule_window_restart ();
  tb_top_rule_peak_ties u_top_rule_peak_ties ();
  tb_top_rule_reject_pair u_top_rule_reject_pair ();

  // PROGRAM CHOICE
  `include "hk_tb_choice.svh"

  initial begin
    if (!chosen("top_apb")) @(never);
    u_top_apb.main();
  end

  initial begin
    if (!chosen("top_arith")) @(never);
    u_top_arith.main();
  end

  initial begin
    if (!chosen("top_irq_race")) @(never);
    u_top_irq_race.main();
  end

  initial begin
    if (!chosen("top_queue_race")) @(never);
    u_top_queue_race.main();
  end

  initial begin
    if (!chosen("top_registers")) @(never);
    u_top_registers.main();
  end

  initial begin
    if (!chosen("top_reset")) @(never);
    u_top_reset.main();
  end

  initial begin
    if (!chosen("top_ring")) @(never);
    u_top_ring.main();
  end

  initial begin
    if (!chosen("top_ring_limits")) @(never);
    u_top_ring_limits.main();
  end

  initial begin
    if (!chosen("top_ring_counters")) @(never);
    u_top_ring_counters.main();
  end

  initial begin
    if (!chosen("top_ring_rd_race")) @(never);
    u_top_ring_rd_race.main();
  end

  initial begin
    if (!chosen("top_irq_masks")) @(never);
    u_top_irq_masks.main();
  end

  initial begin
    if (!chosen("top_shared")) @(never);
    u_top_shared.main();
  end

  initial begin
    if (!chosen("iqc_top_race")) @(never);
    u_iqc_top_race.main();
  end

  initial begin
    if (!chosen("iqc_top_reject")) @(never);
    u_iqc_top_reject.main();
  end

  initial begin
    if (!chosen("top_rule_saturation")) @(never);
    u_top_rule_saturation.main();
  end

  initial begin
    if (!chosen("top_rule_solved_clear")) @(never);
    u_top_rule_solved_clear.main();
  end

  initial begin
    if (!chosen("top_rule_solver_busy")) @(never);
    u_top_rule_solver_busy.main();
  end

  initial begin
    if (!chosen("top_rule_window_restart")) @(never);
    u_top_rule_window_restart.main();
  end

  initial begin
    if (!chosen("top_rule_peak_ties")) @(never);
    u_top_rule_peak_ties.main();
  end

  initial begin
    if (!chosen("top_rule_reject_pair")) @(never);
    u_top_rule_reject_pair.main();
  end
endmodule
