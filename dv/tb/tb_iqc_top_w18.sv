module tb_iqc_top_w18;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  // A window of 2^18 frames with tones near full scale, channel 0 at
  // amplitude ratio 1.528 and 30 degrees, a WLOG write while the window is
  // solved, the swap and the corrected output, all against the model.
  // Channels 1 to 15 reach 2^128 in vI*vQ without the 2^-2W scaling of the
  // solver, and channel 0 stays below it.
  localparam longint unsigned WindowSamples = longint'(HK_CHANNELS) << 18;
  localparam int unsigned SolveBound = 8192;  // specification, Solver
  localparam int unsigned BusyDelay = 5;  // interface, IQC_STATUS
  localparam logic [31:0] SolvedBit = 32'(1 << IRQ_IQC_SOLVED);
  localparam logic [31:0] SwapBit = 32'(1 << IRQ_IQC_SWAP);

  bit watched = 1'b0;

  // The WLOG write of the stream must land after the last sample of the
  // window and before its set becomes pending, which reads of IQC_STATUS
  // and IRQ_STATUS right after the write show. The set must then become
  // pending within the solver's bound and before any swap.
  task automatic watch_solve();
    longint unsigned samples;
    longint unsigned last_sample;
    longint unsigned write_setup;
    longint unsigned busy_read;
    longint unsigned solved_read;
    logic [31:0] word;
    logic [31:0] value;

    // samples of the window up to the write of the next W
    samples = 0;
    last_sample = 0;
    forever begin
      @(posedge env.clk);
      if (env.adc_valid) begin
        samples++;
        last_sample = env.cycle;
      end
      if (env.write_setup(REG_IQC_CTRL) && env.pwdata[12:8] == 5'd14) break;
    end
    write_setup = env.cycle;
    word = env.pwdata;
    env.check(samples == WindowSamples && last_sample < write_setup, $sformatf(
              "W = 14 written in cycle %0d after %0d samples, the last in cycle %0d; the window has %0d",
              write_setup,
              samples,
              last_sample,
              WindowSamples
              ));
    while (env.u_apb.busy) @(posedge env.clk);

    // the write has landed and the solve is still running
    env.reg_expect(REG_IQC_CTRL, word, 32'hffff_ffff, "IQC_CTRL after the write during the solve");
    env.reg_expect(REG_IQC_STATUS, 32'h2, 32'h3,
                   "IQC_STATUS after the write, solver busy and no set pending");
    env.reg_read(REG_IRQ_STATUS, value);
    busy_read = env.cycle;
    env.check((value & (SolvedBit | SwapBit)) == 0, $sformatf(
              "IRQ_STATUS %h in cycle %0d after the W write: IQC_SOLVED and IQC_SWAP clear",
              value,
              busy_read
              ));

    // the set becomes pending within the solver's bound
    forever begin
      env.reg_read(REG_IRQ_STATUS, value);
      if ((value & SolvedBit) != 0) break;
      if (env.cycle - last_sample > SolveBound + BusyDelay + 16) break;
    end
    solved_read = env.cycle;
    env.check((value & SolvedBit) != 0 && (value & SwapBit) == 0 &&
                  solved_read - last_sample <= SolveBound + BusyDelay + 16, $sformatf(
              "IRQ_STATUS %h: IQC_SOLVED read %0d cycles after the last sample, bound %0d, no swap",
              value,
              solved_read - last_sample,
              SolveBound + BusyDelay + 16
              ));
    env.reg_expect(REG_IQC_STATUS, 32'h1, 32'h3, "IQC_STATUS once solved, set pending, not busy");
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, "IQC_WINDOWS once solved");
    env.reg_expect(REG_IQC_SWAPS, 32'h0, 32'hffff_ffff, "IQC_SWAPS once solved");
    $display("MEASURED iqc_w18 last sample %0d, W write setup %0d, busy read %0d, solved read %0d",
             last_sample, write_setup, busy_read, solved_read);
    watched = 1'b1;
  endtask

  task automatic main();
    env.reset_block(4);
    fork
      env.run_stream("iqc_w18", 0, 1'b0);
      watch_solve();
    join
    env.check(watched, "the W write during the solve was watched");
    env.finish();
  endtask
endmodule
