// Top-level testbench at production size, running the program that +test names.
module hk_tb_production;
  hk_tb_env env ();

  // PROGRAMS
  tb_top u_top ();
  tb_top_accept u_top_accept ();
  tb_top_axi_order u_top_axi_order ();
  tb_top_corners u_top_corners ();
  tb_top_stress u_top_stress ();
  tb_top_table_reset u_top_table_reset ();
  tb_top_steer_read_reset u_top_steer_read_reset ();
  tb_iqc_top u_iqc_top ();
  tb_iqc_top_corners u_iqc_top_corners ();
  tb_iqc_top_w18 u_iqc_top_w18 ();
  tb_top_rule_row_wrap u_top_rule_row_wrap ();
  tb_iqc_top_ctrl u_iqc_top_ctrl ();
  tb_top_sfu_share u_top_sfu_share ();

  // PROGRAM CHOICE
  `include "hk_tb_choice.svh"

  initial begin
    if (!chosen("top")) @(never);
    u_top.main();
  end

  initial begin
    if (!chosen("top_accept")) @(never);
    u_top_accept.main();
  end

  initial begin
    if (!chosen("top_axi_order")) @(never);
    u_top_axi_order.main();
  end

  initial begin
    if (!chosen("top_corners")) @(never);
    u_top_corners.main();
  end

  initial begin
    if (!chosen("top_stress")) @(never);
    u_top_stress.main();
  end

  initial begin
    if (!chosen("top_table_reset")) @(never);
    u_top_table_reset.main();
  end

  initial begin
    if (!chosen("top_steer_read_reset")) @(never);
    u_top_steer_read_reset.main();
  end

  initial begin
    if (!chosen("iqc_top")) @(never);
    u_iqc_top.main();
  end

  initial begin
    if (!chosen("iqc_top_corners")) @(never);
    u_iqc_top_corners.main();
  end

  initial begin
    if (!chosen("iqc_top_w18")) @(never);
    u_iqc_top_w18.main();
  end

  initial begin
    if (!chosen("top_rule_row_wrap")) @(never);
    u_top_rule_row_wrap.main();
  end

  initial begin
    if (!chosen("iqc_top_ctrl")) @(never);
    u_iqc_top_ctrl.main();
  end

  initial begin
    if (!chosen("top_sfu_share")) @(never);
    u_top_sfu_share.main();
  end
endmodule
