// Top-level testbench at production size, running the program that +test names.
module hk_tb_production;
  hk_tb_env env ();

  // PROGRAMS
  tb_top u_top ();
  tb_top_accept u_top_accept ();
  tb_top_corners u_top_corners ();
  tb_top_stress u_top_stress ();
  tb_iqc_top u_iqc_top ();
  tb_iqc_top_corners u_iqc_top_corners ();
  tb_iqc_top_w18 u_iqc_top_w18 ();

  // PROGRAM CHOICE
  // Each program has an initial block of its own, which waits for good
  // unless +test names the program. Its long body so stays at the top of the
  // block, where Verilator splits it into functions that compile in parallel.
  event never;
  bit   started = 1'b0;

  function automatic bit chosen(input string name);
    string test;
    bit    match;
    match   = $value$plusargs("test=%s", test) != 0 && test == name;
    started = started || match;
    return match;
  endfunction

  initial begin
    if (!chosen("top")) @(never);
    u_top.main();
  end

  initial begin
    if (!chosen("top_accept")) @(never);
    u_top_accept.main();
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

  // a name of no program here fails the run
  initial begin
    string test = "";
    #1;
    if (!started) begin
      void'($value$plusargs("test=%s", test));
      env.check(1'b0, $sformatf("+test=%s names a program of this build", test));
      env.finish();
    end
  end
endmodule
