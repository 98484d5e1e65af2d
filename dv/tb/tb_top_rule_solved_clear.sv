module tb_top_rule_solved_clear;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam int unsigned Windows = 2;
  localparam logic [31:0] EstimateOnly = 32'h0000_0e02;  // estimate, WLOG 14
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound
  localparam int ReadsBefore = 8;  // cycles of IQC_STATUS reads before the last sample
  localparam int Spread = 3;  // first-window clears from this many cycles before to after
  localparam int Edge = 1;  // every event raced from one cycle before to one after
  localparam logic [31:0] EventEnables = 32'h0000_01e0;  // solved, reject, overrun, swap

  localparam logic [31:0] SolvedBits = 32'((1 << IRQ_IQC_SOLVED) | (1 << IRQ_IQC_REJECT));
  localparam logic [31:0] OverrunBits = SolvedBits | 32'(1 << IRQ_IQC_OVERRUN);
  localparam logic [31:0] SwapBits = 32'(1 << IRQ_IQC_SWAP);

  // setup cycles of IRQ_STATUS writes and IQC_STATUS reads, and the cycle of
  // the last chirp-marked channel 0 sample on the ADC ports
  longint unsigned clear_setup_cycle = 0;
  longint unsigned status_setups[$];
  longint unsigned marker_cycle = 0;

  always @(posedge env.clk) begin
    if (env.write_setup(REG_IRQ_STATUS)) clear_setup_cycle = env.cycle;
    if (env.psel && !env.penable && !env.pwrite &&
        env.paddr[HK_APB_ADDR_W-1:2] == REG_IQC_STATUS[HK_APB_ADDR_W-1:2]) begin
      status_setups.push_back(env.cycle);
    end
    if (env.adc_valid && env.adc_chirp && env.adc_channel == '0 && !env.in_reset) begin
      marker_cycle = env.cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOWS FROM RESET
  // ---------------------------------------------------------------------------
  // Every run starts the same way, so each window ends in the same cycle
  // after reset and its set becomes pending the same number of cycles after
  // its last sample. Estimation only, so every beat carries its sample. The
  // first set is still pending when the second is solved, which overruns it.
  task automatic start_windows(input int unsigned windows);
    env.reset_block(4);
    env.clear_race_marks();
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, EventEnables);
    env.reg_write(REG_IQC_CTRL, EstimateOnly);
    env.push_race_samples(0, windows * WindowSamples);
  endtask

  task automatic wait_window_end(input int unsigned window);
    while (env.race_window_end[window] == 0) @(posedge env.clk);
  endtask

  // ---------------------------------------------------------------------------
  // SOLVE CYCLE FROM IQC_STATUS
  // ---------------------------------------------------------------------------
  // The solved, reject and overrun events of a set are in the last cycle
  // whose reads show IQC_STATUS bit 1 set, and a read set up in the next
  // cycle shows bit 1 clear and bit 0 set (interface, Interrupts). Reads
  // back to back have their setup cycles two apart, so two probe runs start
  // them one cycle apart, and together they read every cycle around the
  // solve. Each run gives the last busy and the first idle setup cycle, and
  // irq_o, which rises two cycles after the event, must agree in both.
  int solve_offset[Windows];  // event cycle minus the window's last sample

  // Offsets from the window's last sample, -1 where a read was not seen
  task automatic probe_window(input int unsigned window, input int unsigned shift,
                              output int last_busy, output int first_idle,
                              output logic pending_after);
    bit busy_seen;
    env.irq_rise_cycle = 0;
    status_setups.delete();
    while (env.race_samples_seen + ReadsBefore < (window + 1) * WindowSamples) @(posedge env.clk);
    env.cycles(shift);
    busy_seen = 1'b0;
    last_busy = -1;
    first_idle = -1;
    pending_after = 1'b0;
    forever begin
      logic [31:0] status;
      longint unsigned setup;
      env.reg_read(REG_IQC_STATUS, status);
      setup = status_setups.pop_front();
      if (status[1] && env.race_window_end[window] != 0) begin
        busy_seen = 1'b1;
        last_busy = int'(setup - env.race_window_end[window]);
      end else if (busy_seen) begin
        first_idle = int'(setup - env.race_window_end[window]);
        pending_after = status[0];
        break;
      end
      if (env.race_window_end[window] != 0 &&
          env.cycle - env.race_window_end[window] > SolveLimit + 100) begin
        break;
      end
    end
    env.cycles(4);
  endtask

  task automatic probe_runs();
    int last_busy[Windows][2];
    int first_idle[Windows][2];
    int irq_event[Windows][2];
    logic pending_after[Windows][2];
    for (int unsigned shift = 0; shift < 2; shift++) begin
      start_windows(Windows);
      for (int unsigned window = 0; window < Windows; window++) begin
        probe_window(window, shift, last_busy[window][shift], first_idle[window][shift],
                     pending_after[window][shift]);
        irq_event[window][shift] = (env.irq_rise_cycle > env.race_window_end[window]) ?
            int'(env.irq_rise_cycle - 2 - env.race_window_end[window]) : -1;
        env.reg_write(REG_IRQ_STATUS, 32'h3ff);
      end
      env.wait_source_empty();
    end
    for (int unsigned window = 0; window < Windows; window++) begin
      int event_offset;
      int idle_offset;
      event_offset = (last_busy[window][0] > last_busy[window][1]) ? last_busy[window][0] :
          last_busy[window][1];
      idle_offset = (first_idle[window][0] < first_idle[window][1]) ? first_idle[window][0] :
          first_idle[window][1];
      solve_offset[window] = event_offset;
      env.check(
          last_busy[window][0] >= 0 && last_busy[window][1] >= 0 && idle_offset >= 0 &&
              idle_offset == event_offset + 1 && event_offset <= int'(SolveLimit),
          $sformatf(
          "set %0d: IQC_STATUS bit 1 last read set in L+%0d and first read clear in L+%0d (runs L+%0d/L+%0d and L+%0d/L+%0d)",
          window,
          event_offset,
          idle_offset,
          last_busy[window][0],
          first_idle[window][0],
          last_busy[window][1],
          first_idle[window][1]
          ));
      env.check(pending_after[window][0] && pending_after[window][1], $sformatf(
                "set %0d: the first read with bit 1 clear shows bit 0 set in both runs", window));
      env.check(irq_event[window][0] == event_offset && irq_event[window][1] == event_offset,
                $sformatf(
                "set %0d: irq_o puts the event in L+%0d and L+%0d, IQC_STATUS in L+%0d",
                window,
                irq_event[window][0],
                irq_event[window][1],
                event_offset
                ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // CLEARING WRITE AGAINST AN EVENT
  // ---------------------------------------------------------------------------
  // A status bit stays set exactly when its event is in or after the setup
  // cycle of the write that clears it (interface, Interrupts and Where
  // requests meet). The write is started at the edge that ends the cycle
  // before its setup cycle. irq_o must rise two cycles after the event in
  // every case, because the bit is set for at least one cycle.
  int unsigned outcomes[string][int];

  function automatic void count_outcome(input string name, input int offset);
    if (!outcomes.exists(name) || !outcomes[name].exists(offset)) outcomes[name][offset] = 0;
    outcomes[name][offset]++;
  endfunction

  task automatic race_clear(input string name, input longint unsigned event_cycle,
                            input int offset, input logic [31:0] bits);
    longint unsigned setup;
    logic [31:0] status;
    logic error;
    int unsigned waits;
    logic [31:0] expected;
    setup = longint'(longint'(event_cycle) + offset);
    env.irq_rise_cycle = 0;
    do @(posedge env.clk); while (env.cycle + 1 < setup);
    env.u_apb.write(REG_IRQ_STATUS, bits, error, waits);
    env.check(!error && clear_setup_cycle == setup, $sformatf(
              "%s: IRQ_STATUS write %h set up in cycle %0d, aimed at %0d, PSLVERR %0d",
              name,
              bits,
              clear_setup_cycle,
              setup,
              error
              ));
    while (env.cycle < event_cycle + 8) @(posedge env.clk);
    env.reg_read(REG_IRQ_STATUS, status);
    expected = (offset <= 0) ? bits : 32'h0;
    env.check((status & bits) == expected, $sformatf(
              "%s: clearing write set up %0d cycles after the event: IRQ_STATUS %h under %h, expected %h",
              name,
              offset,
              status & bits,
              bits,
              expected
              ));
    env.check(env.irq_rise_cycle == event_cycle + 2, $sformatf(
              "%s: irq_o rose in cycle %0d, two after the event in %0d",
              name,
              env.irq_rise_cycle,
              event_cycle
              ));
    count_outcome(name, offset);

    // every bit clear again before the next event
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.cycles(4);
    env.check(!env.irq, $sformatf("%s: irq_o low once IRQ_STATUS is cleared", name));
  endtask

  // A chirp-marked frame with the second set pending. The frame is queued
  // between edges on an empty source, so its channel 0 sample is on the ADC
  // ports in the cycle after the next edge, and the swap is the cycle after
  // that (interface, Interrupts).
  task automatic race_swap(input int offset);
    longint unsigned sample_cycle;
    env.wait_source_empty();
    @(negedge env.clk);
    for (int unsigned k = 0; k < HK_CHANNELS; k++) begin
      env.u_adc.push_sample(env.race_channel[k], env.race_i[k], env.race_q[k], k == 0,
                            {env.race_q[k], env.race_i[k]});
    end
    sample_cycle = env.cycle + 1;
    race_clear("IQC_SWAP", sample_cycle + 1, offset, SwapBits);
    env.check(marker_cycle == sample_cycle, $sformatf(
              "chirp-marked channel 0 sample on the ADC ports in cycle %0d, the bench's %0d",
              marker_cycle,
              sample_cycle
              ));
    env.reg_expect(REG_IQC_SWAPS, 32'h1, 32'hffff_ffff, "the marker swapped one set in");
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'h0000_0001, "no set pending after the swap");
  endtask

  // One run from reset. The first set races a write of one to IQC_SOLVED and
  // IQC_REJECT. With both windows the second set races the same bits and
  // IQC_OVERRUN, and its swap races IQC_SWAP, all at the same offset.
  task automatic trial(input int offset, input bit both);
    start_windows(both ? Windows : 1);
    wait_window_end(0);
    race_clear("IQC_SOLVED and IQC_REJECT of the first set",
               env.race_window_end[0] + longint'(solve_offset[0]), offset, SolvedBits);
    if (both) begin
      wait_window_end(1);
      race_clear("IQC_SOLVED, IQC_REJECT and IQC_OVERRUN of the second set",
                 env.race_window_end[1] + longint'(solve_offset[1]), offset, OverrunBits);
      race_swap(offset);
    end
    env.wait_source_empty();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // Two probe runs give each solve's cycle. The first set is then raced from
  // Spread cycles before to after its event, and in the runs from one cycle
  // before to one after, both sets and the swap are raced.
  task automatic main();
    if (!env.load_race_samples() || !env.load_race_sets()) env.finish();
    env.check(env.race_reject_word(0, 0) != 0 && env.race_reject_word(1, 0) != 0, $sformatf(
              "both model sets reject a channel (IQC_REJECT0 %h and %h)",
              env.race_reject_word(
                  0, 0
              ),
              env.race_reject_word(
                  1, 0
              )
              ));
    probe_runs();
    env.note($sformatf("sets pending in L+%0d and L+%0d", solve_offset[0], solve_offset[1]));
    for (int offset = -Spread; offset <= Spread; offset++) begin
      trial(offset, offset >= -Edge && offset <= Edge);
    end
    foreach (outcomes[name]) begin
      env.check_race_offsets(outcomes[name], $sformatf(
                             "%s: clearing writes set up one cycle before, in and one cycle after the event",
                             name
                             ));
    end
    env.check(outcomes.num() == 3, $sformatf("%0d of 3 events raced", outcomes.num()));
    env.finish();
  endtask
endmodule
