module tb_top_rule_solver_busy;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] EstimateOnly = 32'h0000_0e02;  // estimate, WLOG 14
  localparam int BusyFrom = 5;  // cycles from the last sample to the busy bit (interface)
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound
  localparam int unsigned ReadsBefore = 8;  // cycles of reads before the last sample

  logic            [ 3:0] sample_channel        [WindowSamples];
  logic            [15:0] sample_i              [WindowSamples];
  logic            [15:0] sample_q              [WindowSamples];

  // cycle of the last window sample on the ports, setup cycles of the
  // IQC_STATUS reads, and the last rising edge of irq_o
  longint unsigned        samples_seen = 0;
  longint unsigned        last_sample_cycle = 0;
  longint unsigned        status_setups         [            $];
  longint unsigned        irq_rise_cycle = 0;
  logic                   irq_seen = 1'b0;

  always @(posedge env.clk) begin
    if (env.psel && !env.penable && !env.pwrite &&
        env.paddr[HK_APB_ADDR_W-1:2] == REG_IQC_STATUS[HK_APB_ADDR_W-1:2]) begin
      status_setups.push_back(env.cycle);
    end
    if (env.adc_valid && !env.in_reset) begin
      samples_seen++;
      if (samples_seen == WindowSamples) last_sample_cycle = env.cycle;
    end
    if (env.irq && !irq_seen) irq_rise_cycle = env.cycle;
    irq_seen = env.irq;
  end

  // The first window of iqc_race_samples.txt, whose set the model solves
  // with every reason but the phase.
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

  // ---------------------------------------------------------------------------
  // ONE WINDOW
  // ---------------------------------------------------------------------------
  // IQC_STATUS bit 1 is set from the fifth cycle after a window's last
  // sample is on the ADC ports until its set becomes pending, and a read
  // returns the register as it was in its setup cycle (interface,
  // Registers). So a read with its setup cycle up to L+4 shows neither
  // bit, and every later one exactly one of busy and pending, busy first.
  // The cycle c in which the set becomes pending is taken from irq_o, which
  // rises in c+2 for IQC_SOLVED, and the last busy read must come at or
  // before c and the first pending read after it. Back-to-back reads have
  // their setup cycles two apart, so two trials start one cycle apart.
  int unsigned edge_reads[int];  // reads by setup cycle minus L, both trials
  bit last_busy_at_solve = 1'b0;
  bit first_pending_after_solve = 1'b0;
  longint unsigned solve_cycles[$];

  task automatic trial(input int unsigned shift);
    longint unsigned solve_cycle;
    longint unsigned last_busy;
    longint unsigned first_pending;
    int unsigned wrong;
    int unsigned reads;
    bit pending_seen;

    env.reset_block(4);
    samples_seen = 0;
    last_sample_cycle = 0;
    status_setups.delete();
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SOLVED));
    env.reg_write(REG_IQC_CTRL, EstimateOnly);
    irq_rise_cycle = 0;
    for (int unsigned k = 0; k < WindowSamples; k++) begin
      env.u_adc.push_sample(sample_channel[k], sample_i[k], sample_q[k], 1'b0, {
                            sample_q[k], sample_i[k]});
    end
    while (samples_seen + ReadsBefore < WindowSamples) @(posedge env.clk);
    env.cycles(shift);

    wrong = 0;
    reads = 0;
    pending_seen = 1'b0;
    last_busy = 0;
    first_pending = 0;
    forever begin
      logic [31:0] status;
      longint unsigned setup;
      int offset;
      env.reg_read(REG_IQC_STATUS, status);
      setup = status_setups.pop_front();
      reads++;
      if (last_sample_cycle == 0) continue;
      offset = int'(setup) - int'(last_sample_cycle);
      if (offset >= -4 && offset <= BusyFrom + 4) begin
        edge_reads[offset] = edge_reads.exists(offset) ? edge_reads[offset] + 1 : 1;
      end
      if (offset < BusyFrom) begin
        if (status[1:0] != 2'b00) begin
          wrong++;
          env.note($sformatf("read set up %0d cycles after the last sample: %b", offset, status[1:0]
                   ));
        end
      end else if (status[1:0] != (pending_seen ? 2'b01 : status[0] ? 2'b01 : 2'b10)) begin
        wrong++;
        env.note($sformatf(
                 "read set up %0d cycles after the last sample: %b, pending seen %0d",
                 offset,
                 status[1:0],
                 pending_seen
                 ));
      end
      if (status[1]) last_busy = setup;
      if (status[0] && !pending_seen) first_pending = setup;
      if (status[0]) pending_seen = 1'b1;
      if (pending_seen && int'(setup - first_pending) >= 6) break;
      if (env.cycle - last_sample_cycle > SolveLimit + 400) break;
    end
    env.cycles(4);

    solve_cycle = irq_rise_cycle - 2;
    env.check(wrong == 0 && pending_seen, $sformatf(
              "trial %0d: %0d IQC_STATUS reads from %0d cycles before the last sample, %0d against the busy and pending rule, set pending %0d",
              shift,
              reads,
              ReadsBefore,
              wrong,
              pending_seen
              ));
    env.check(
        irq_rise_cycle > last_sample_cycle && last_busy <= solve_cycle &&
                  last_busy + 1 >= solve_cycle && first_pending > solve_cycle &&
                  first_pending <= solve_cycle + 2,
        $sformatf(
        "trial %0d: set pending in cycle L+%0d from irq_o, last busy read L+%0d, first pending read L+%0d",
        shift,
        solve_cycle - last_sample_cycle,
        last_busy - last_sample_cycle,
        first_pending - last_sample_cycle
        ));
    env.check(solve_cycle - last_sample_cycle <= SolveLimit, $sformatf(
              "trial %0d: set pending %0d cycles after the window's last sample, at most %0d",
              shift,
              solve_cycle - last_sample_cycle,
              SolveLimit
              ));
    if (last_busy == solve_cycle) last_busy_at_solve = 1'b1;
    if (first_pending == solve_cycle + 1) first_pending_after_solve = 1'b1;
    solve_cycles.push_back(solve_cycle - last_sample_cycle);
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, "one set solved");
  endtask

  task automatic main();
    if (!load_samples()) env.finish();
    trial(0);
    trial(1);
    env.check(solve_cycles.size() == 2 && solve_cycles[0] == solve_cycles[1], $sformatf(
              "both trials solve the same window in the same cycles (%0d, %0d)",
              solve_cycles[0],
              solve_cycles[1]
              ));
    env.check(edge_reads.exists(BusyFrom - 1) && edge_reads.exists(BusyFrom), $sformatf(
              "reads set up in cycles L+%0d and L+%0d, around the start of the busy bit",
              BusyFrom - 1,
              BusyFrom
              ));
    env.check(last_busy_at_solve && first_pending_after_solve,
              "reads set up in the cycle of the solve (busy) and the cycle after it (pending)");
    env.finish();
  endtask
endmodule
