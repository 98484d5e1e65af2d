module tb_top_rule_solved_clear;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] EstimateOnly = 32'h0000_0e02;  // estimate, WLOG 14
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound
  localparam int Spread = 3;  // clearing writes from this many cycles before to after

  logic            [ 3:0] sample_channel        [WindowSamples];
  logic            [15:0] sample_i              [WindowSamples];
  logic            [15:0] sample_q              [WindowSamples];

  // cycle of the last window sample on the ports, setup cycle of the last
  // IRQ_STATUS write, and the last rising edge of irq_o
  longint unsigned        samples_seen = 0;
  longint unsigned        last_sample_cycle = 0;
  longint unsigned        clear_setup_cycle = 0;
  longint unsigned        irq_rise_cycle = 0;
  logic                   irq_seen = 1'b0;

  always @(posedge env.clk) begin
    if (env.write_setup(REG_IRQ_STATUS)) clear_setup_cycle = env.cycle;
    if (env.adc_valid && !env.in_reset) begin
      samples_seen++;
      if (samples_seen == WindowSamples) last_sample_cycle = env.cycle;
    end
    if (env.irq && !irq_seen) irq_rise_cycle = env.cycle;
    irq_seen = env.irq;
  end

  function automatic bit load_samples();
    int fd;
    string line;
    int unsigned count;
    int unsigned unparsed;
    fd = env.open_vector("iqc_race_samples.txt");
    if (fd == 0) return 1'b0;
    count = 0;
    unparsed = 0;
    while ($fgets(
        line, fd
    ) != 0 && count < WindowSamples) begin
      int unsigned channel, value_i, value_q;
      if ($sscanf(line, "%h %h %h", channel, value_i, value_q) != 3) begin
        unparsed++;
      end else begin
        sample_channel[count] = channel[3:0];
        sample_i[count] = value_i[15:0];
        sample_q[count] = value_q[15:0];
        count++;
      end
    end
    $fclose(fd);
    env.check(count == WindowSamples && unparsed == 0, $sformatf(
              "race vectors: %0d samples of %0d, %0d unparsed lines", count, WindowSamples, unparsed
              ));
    return count == WindowSamples && unparsed == 0;
  endfunction

  // One window from reset with IQC_SOLVED enabled. With delay < 0 no write
  // follows, and the cycles from the last sample to the solve are returned.
  // Otherwise a write of one to IQC_SOLVED starts delay cycles after the
  // last sample, and its setup cycle and the solve cycle are returned. The
  // set becomes pending in cycle c, the status bit is set in c+1 and the
  // registered line rises in c+2 (interface, Registers and Interrupts).
  task automatic window(input int delay, output longint unsigned solve_cycle,
                        output longint unsigned setup_cycle, output logic [31:0] status);
    env.reset_block(4);
    samples_seen = 0;
    last_sample_cycle = 0;
    irq_rise_cycle = 0;
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SOLVED));
    env.reg_write(REG_IQC_CTRL, EstimateOnly);
    for (int unsigned k = 0; k < WindowSamples; k++) begin
      env.u_adc.push_sample(sample_channel[k], sample_i[k], sample_q[k], 1'b0, {
                            sample_q[k], sample_i[k]});
    end
    while (last_sample_cycle == 0) @(posedge env.clk);
    setup_cycle = 0;
    if (delay >= 0) begin
      logic error;
      int unsigned waits;
      env.cycles(delay);
      env.u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_SOLVED), error, waits);
      env.check(!error, "IRQ_STATUS write without PSLVERR");
      setup_cycle = clear_setup_cycle;
    end
    while (irq_rise_cycle == 0 && env.cycle - last_sample_cycle < SolveLimit + 100) begin
      @(posedge env.clk);
    end
    env.cycles(8);
    solve_cycle = irq_rise_cycle - 2;
    env.check(irq_rise_cycle != 0 && solve_cycle - last_sample_cycle <= SolveLimit, $sformatf(
              "IQC_SOLVED raised irq_o %0d cycles after the last sample",
              irq_rise_cycle - last_sample_cycle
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
    if (!load_samples()) env.finish();

    window(-1, solve_cycle, setup_cycle, status);
    solve_delta = int'(solve_cycle - last_sample_cycle);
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
    env.check(outcomes.exists(-1) && outcomes.exists(0) && outcomes.exists(1), $sformatf(
              "clearing writes set up one cycle after, in and one cycle before the solve: %0d, %0d, %0d",
              outcomes.exists(
                  -1
              ) ? outcomes[-1] : 0,
              outcomes.exists(
                  0
              ) ? outcomes[0] : 0,
              outcomes.exists(
                  1
              ) ? outcomes[1] : 0
              ));
    env.finish();
  endtask
endmodule
