module tb_iqc_top_race;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam int unsigned Samples = 2 * WindowSamples;
  localparam logic [31:0] CtrlWord = 32'h0000_0e03;  // correct, estimate, WLOG 14

  // setup cycle of the last IQC_WINDOWS read
  longint unsigned windows_setup_cycle = 0;

  always @(posedge env.clk) begin
    if (env.psel && !env.penable && !env.pwrite &&
        env.paddr[HK_APB_ADDR_W-1:2] == REG_IQC_WINDOWS[HK_APB_ADDR_W-1:2]) begin
      windows_setup_cycle = env.cycle;
    end
  end

  task automatic wait_irq(input longint unsigned after, input string what);
    longint unsigned start;
    start = env.cycle;
    while (env.irq_rise_cycle <= after && env.cycle - start < 20_000) @(posedge env.clk);
    env.check(env.irq_rise_cycle > after, $sformatf("IQC_SOLVED raised irq_o %s", what));
  endtask

  // Reset, the first window solved with its interrupt cleared, and every
  // sample of the second window queued.
  task automatic two_windows();
    longint unsigned start;
    env.reset_block(4);
    start = env.cycle;
    env.clear_race_marks();
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SOLVED));
    env.reg_write(REG_IQC_CTRL, CtrlWord);
    for (int unsigned k = 0; k < WindowSamples; k++) env.replay_race_sample(k, 1'b0);
    wait_irq(start, "for the first window");
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_SOLVED));
    env.cycles(4);
    for (int unsigned k = WindowSamples; k < Samples; k++) env.replay_race_sample(k, 1'b0);
  endtask

  // Two windows from reset: the first set is pending when the second one is
  // solved. With probe set no chirp marker follows and the cycles from the
  // last sample to the solve of the second set are returned. Otherwise a
  // chirp-marked channel 0 sample is in the input register offset cycles
  // after that solve (interface, Where requests meet).
  task automatic run(input bit probe, input int delta, input int offset, output int solve_delta);
    two_windows();
    if (probe) begin
      while (env.u_adc.pending() != 0) @(posedge env.clk);
      env.cycles(2);
      wait_irq(env.race_window_end[1], "for the second window");
      // the set becomes pending in cycle c, its status bit is set in c+1 and
      // the registered line rises in c+2
      solve_delta = int'(env.irq_rise_cycle - 2 - env.race_window_end[1]);
    end else begin
      // the sample on the ports in cycle t is in the input register in t+1
      for (int k = 0; k < delta + offset - 2; k++) begin
        env.u_adc.push_replay(1'b0, '0, '0, '0, 1'b0, 1'b1, 0);
      end
      for (int unsigned k = 0; k < HK_CHANNELS; k++) env.replay_race_sample(k, k == 0);
      solve_delta = delta;
    end
    while (env.u_adc.pending() != 0) @(posedge env.clk);
    env.cycles(9000);
  endtask

  // The cycle in which the second set is solved, from IQC_WINDOWS: a read
  // returns the count of its setup cycle, so the first setup cycle that
  // shows two windows is the cycle after the solve. Back-to-back reads have
  // their setup cycles two apart, so two runs start them one cycle apart.
  task automatic count_probe(input int delta, input int shift, output longint unsigned first_two);
    two_windows();
    while (env.u_adc.pending() != 0) @(posedge env.clk);
    env.cycles(2);
    while (env.cycle + 8 - shift < env.race_window_end[1] + longint'(delta)) @(posedge env.clk);
    first_two = 0;
    for (int k = 0; k < 10; k++) begin
      logic [31:0] windows;
      env.reg_read(REG_IQC_WINDOWS, windows);
      if (windows == 2 && first_two == 0) first_two = windows_setup_cycle - env.race_window_end[1];
    end
    env.cycles(9000);
  endtask

  // Active coefficients against a set, or the identity where that set
  // rejected the channel.
  task automatic active_set(input int number, output int unsigned wrong);
    wrong = 0;
    for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
      logic [31:0] ciq, cqq, dc;
      logic [31:0] want_ciq, want_cqq, want_dc;
      want_ciq = env.race_set_ciq(number, channel);
      want_cqq = env.race_set_cqq(number, channel);
      want_dc  = env.race_set_dc(number, channel);
      env.reg_write(REG_IQC_COEF_SEL, 32'(channel));
      env.reg_read(REG_IQC_CIQ, ciq);
      env.reg_read(REG_IQC_CQQ, cqq);
      env.reg_read(REG_IQC_DC, dc);
      if (ciq != want_ciq || cqq != want_cqq || dc != want_dc) wrong++;
    end
  endtask

  task automatic main();
    int delta;
    int unused;
    int first_late;
    bit early_seen;
    bit late_seen;
    bit ordered;
    env.replay_ready_select = 1'b0;
    env.check(env.load_race_samples() && env.load_race_sets(), "race samples and sets loaded");

    // without a marker the second set replaces the first with an overrun
    run(1'b1, 0, 0, delta);
    begin
      logic [31:0] status;
      env.reg_read(REG_IRQ_STATUS, status);
      env.check(status[IRQ_IQC_OVERRUN], "second set solved while the first is pending: overrun");
    end
    env.note($sformatf("irq_o puts the second solve %0d cycles after its last sample", delta));
    begin
      longint unsigned even_first, odd_first, first;
      count_probe(delta, 0, even_first);
      count_probe(delta, 1, odd_first);
      first = (even_first != 0 && (odd_first == 0 || even_first < odd_first)) ? even_first :
          odd_first;
      env.check(first != 0 && int'(first) - 1 == delta, $sformatf(
                "IQC_WINDOWS first shows the second set in setup cycle %0d after the last sample (runs %0d and %0d), so the solve is in cycle %0d, irq_o puts it in %0d",
                first,
                even_first,
                odd_first,
                int'(first) - 1,
                delta
                ));
    end

    first_late = 99;
    early_seen = 1'b0;
    late_seen = 1'b0;
    ordered = 1'b1;
    for (int offset = -1; offset <= 2; offset++) begin
      logic [31:0] pending, irq_status, swaps, windows;
      int unsigned wrong_first, wrong_second;
      bit early, late;
      run(1'b0, delta, offset, unused);
      env.reg_read(REG_IQC_STATUS, pending);
      env.reg_read(REG_IRQ_STATUS, irq_status);
      env.reg_read(REG_IQC_SWAPS, swaps);
      env.reg_read(REG_IQC_WINDOWS, windows);
      active_set(0, wrong_first);
      active_set(1, wrong_second);
      // the marker before the solve swaps the first set and the second stays
      // pending, the marker after it swaps the second, which replaced the
      // first with an overrun
      early = pending[0] && !irq_status[IRQ_IQC_OVERRUN] && wrong_first == 0;
      late  = !pending[0] && irq_status[IRQ_IQC_OVERRUN] && wrong_second == 0;
      env.check(swaps == 1 && windows == 2 && irq_status[IRQ_IQC_SWAP] && (early || late),
                $sformatf(
                "marker %0d cycles after the solve: pending %0d, overrun %0d, %0d swaps, %0d windows, %0d channels off the first set, %0d off the second",
                offset,
                pending[0],
                irq_status[IRQ_IQC_OVERRUN],
                swaps,
                windows,
                wrong_first,
                wrong_second
                ));
      if (late && first_late == 99) first_late = offset;
      if (early && late_seen) ordered = 1'b0;
      early_seen |= early;
      late_seen |= late;
      if (offset == 0) begin
        env.check(early,
                  "marker in the cycle of the solve: the first set swaps in and the second stays pending without overrun");
      end
    end
    env.check(early_seen && late_seen && ordered, $sformatf(
              "markers before the solve swap the first set and after it the second, first late offset %0d",
              first_late
              ));
    env.finish();
  endtask
endmodule
