module tb_top_rule_solver_busy;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] EstimateOnly = 32'h0000_0e02;  // estimate, WLOG 14
  localparam int BusyFrom = 5;  // cycles from the last sample to the busy bit (interface)
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound
  localparam int unsigned ReadsBefore = 8;  // cycles of reads before the last sample

  // setup cycles of the IQC_STATUS reads
  longint unsigned status_setups[$];

  always @(posedge env.clk) begin
    if (env.psel && !env.penable && !env.pwrite &&
        env.paddr[HK_APB_ADDR_W-1:2] == REG_IQC_STATUS[HK_APB_ADDR_W-1:2]) begin
      status_setups.push_back(env.cycle);
    end
  end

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
    env.clear_race_marks();
    status_setups.delete();
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SOLVED));
    env.reg_write(REG_IQC_CTRL, EstimateOnly);
    env.push_race_samples(0, WindowSamples);
    while (env.race_samples_seen + ReadsBefore < WindowSamples) @(posedge env.clk);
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
      if (env.race_window_end[0] == 0) continue;
      offset = int'(setup) - int'(env.race_window_end[0]);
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
      if (env.cycle - env.race_window_end[0] > SolveLimit + 400) break;
    end
    env.cycles(4);

    solve_cycle = env.irq_rise_cycle - 2;
    env.check(wrong == 0 && pending_seen, $sformatf(
              "trial %0d: %0d IQC_STATUS reads from %0d cycles before the last sample, %0d against the busy and pending rule, set pending %0d",
              shift,
              reads,
              ReadsBefore,
              wrong,
              pending_seen
              ));
    env.check(
        env.irq_rise_cycle > env.race_window_end[0] && last_busy <= solve_cycle &&
                  last_busy + 1 >= solve_cycle && first_pending > solve_cycle &&
                  first_pending <= solve_cycle + 2,
        $sformatf(
        "trial %0d: set pending in cycle L+%0d from irq_o, last busy read L+%0d, first pending read L+%0d",
        shift,
        solve_cycle - env.race_window_end[0],
        last_busy - env.race_window_end[0],
        first_pending - env.race_window_end[0]
        ));
    env.check(solve_cycle - env.race_window_end[0] <= SolveLimit, $sformatf(
              "trial %0d: set pending %0d cycles after the window's last sample, at most %0d",
              shift,
              solve_cycle - env.race_window_end[0],
              SolveLimit
              ));
    if (last_busy == solve_cycle) last_busy_at_solve = 1'b1;
    if (first_pending == solve_cycle + 1) first_pending_after_solve = 1'b1;
    solve_cycles.push_back(solve_cycle - env.race_window_end[0]);
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, "one set solved");
  endtask

  // The first race window, whose set the model solves with every reason
  // but the phase.
  task automatic main();
    if (!env.load_race_samples()) env.finish();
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
