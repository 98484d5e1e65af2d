module tb_top_rule_solved_clear;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] EstimateOnly = 32'h0000_0e02;  // estimate, WLOG 14
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound
  localparam int Spread = 3;  // clearing writes from this many cycles before to after

  // setup cycle of the last IRQ_STATUS write
  longint unsigned clear_setup_cycle = 0;

  always @(posedge env.clk) begin
    if (env.write_setup(REG_IRQ_STATUS)) clear_setup_cycle = env.cycle;
  end

  // One window from reset with IQC_SOLVED enabled. With delay < 0 no write
  // follows, and the cycles from the last sample to the solve are returned.
  // Otherwise a write of one to IQC_SOLVED starts delay cycles after the
  // last sample, and its setup cycle and the solve cycle are returned. The
  // set becomes pending in cycle c, the status bit is set in c+1 and the
  // registered line rises in c+2 (interface, Registers and Interrupts).
  task automatic window(input int delay, output longint unsigned solve_cycle,
                        output longint unsigned setup_cycle, output logic [31:0] status);
    env.reset_block(4);
    env.clear_race_marks();
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SOLVED));
    env.reg_write(REG_IQC_CTRL, EstimateOnly);
    env.push_race_samples(0, WindowSamples);
    while (env.race_window_end[0] == 0) @(posedge env.clk);
    setup_cycle = 0;
    if (delay >= 0) begin
      logic error;
      int unsigned waits;
      env.cycles(delay);
      env.u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_SOLVED), error, waits);
      env.check(!error, "IRQ_STATUS write without PSLVERR");
      setup_cycle = clear_setup_cycle;
    end
    while (env.irq_rise_cycle == 0 && env.cycle - env.race_window_end[0] < SolveLimit + 100) begin
      @(posedge env.clk);
    end
    env.cycles(8);
    solve_cycle = env.irq_rise_cycle - 2;
    env.check(env.irq_rise_cycle != 0 && solve_cycle - env.race_window_end[0] <= SolveLimit,
              $sformatf(
              "IQC_SOLVED raised irq_o %0d cycles after the last sample",
              env.irq_rise_cycle - env.race_window_end[0]
              ));
    env.reg_read(REG_IRQ_STATUS, status);
  endtask

  // An event in the setup cycle of the clearing write wins (interface,
  // Interrupts and Where requests meet), so IQC_SOLVED stays set exactly
  // when the set becomes pending in or after the setup cycle of the write
  // that clears it. A first window measures the solve from irq_o, and the
  // following ones place the setup cycle from three cycles before to three
  // after it. irq_o times the solve again in every window.
  task automatic main();
    longint unsigned solve_cycle;
    longint unsigned setup_cycle;
    logic [31:0] status;
    int solve_delta;
    int unsigned outcomes[int];
    if (!env.load_race_samples()) env.finish();

    window(-1, solve_cycle, setup_cycle, status);
    solve_delta = int'(solve_cycle - env.race_window_end[0]);
    env.note($sformatf("set pending %0d cycles after the last sample", solve_delta));
    env.check(status[IRQ_IQC_SOLVED], "IQC_SOLVED set without a clearing write");

    for (int offset = -Spread; offset <= Spread; offset++) begin
      int delta;
      bit expected;
      // the write's setup cycle comes two cycles after it starts
      window(solve_delta + offset - 2, solve_cycle, setup_cycle, status);
      delta = int'(solve_cycle) - int'(setup_cycle);
      expected = delta >= 0;
      outcomes[delta] = outcomes.exists(delta) ? outcomes[delta] + 1 : 1;
      env.check(status[IRQ_IQC_SOLVED] == expected, $sformatf(
                "set pending %0d cycles after the setup cycle of the clearing write: IQC_SOLVED %0d, expected %0d",
                delta,
                status[IRQ_IQC_SOLVED],
                expected
                ));
    end
    env.check_race_offsets(
        outcomes, "clearing writes set up one cycle after, in and one cycle before the solve");
    env.finish();
  endtask
endmodule
