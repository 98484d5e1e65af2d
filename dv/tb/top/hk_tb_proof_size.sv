// Top-level testbench at the proof size, running the program that +test names.
module hk_tb_proof_size;
  hk_tb_env env ();

  // PROGRAMS
  tb_top_apb u_top_apb ();
  tb_top_arith u_top_arith ();
  tb_top_irq_race u_top_irq_race ();
  tb_top_queue_race u_top_queue_race ();
  tb_top_reset u_top_reset ();
  tb_top_ring u_top_ring ();
  tb_top_shared u_top_shared ();
  tb_iqc_top_race u_iqc_top_race ();
  tb_iqc_top_reject u_iqc_top_reject ();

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
    if (!chosen("top_reset")) @(never);
    u_top_reset.main();
  end

  initial begin
    if (!chosen("top_ring")) @(never);
    u_top_ring.main();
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
