module tb_top_reset;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RingBase = 32'h9000_0000;
  localparam int unsigned Points = 5;

  int unsigned group[$];  // unflagged catalog requests that share one calibration
  logic [31:0] sample_state = 32'h2545_f491;

  function automatic logic [31:0] draw();
    sample_state = xorshift32(sample_state);
    return sample_state;
  endfunction

  // ADC samples in channel order, every cycle. Correction is off after
  // reset, so each beat carries its sample unchanged.
  task automatic queue_samples(input int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      logic [31:0] value;
      value = draw();
      env.u_adc.push_sample(4'(k % HK_CHANNELS), value[15:0], value[31:16], 1'b0, value);
    end
  endtask

  // ---------------------------------------------------------------------------
  // ONE RESET IN MID-REQUEST
  // ---------------------------------------------------------------------------
  // Two requests are pushed and rst_n falls at the chosen point, with ADC
  // samples arriving throughout. rst_n rises between the edges E0 and E1
  // and the block leaves reset at E2. The first APB transfer after the
  // reset starts after edge E<start>, so with start 1 its access phase is
  // the first cycle out of reset (one wait state, its setup phase having
  // fallen in reset) and with start 2 its setup phase is (no wait state).
  task automatic reset_at(input int unsigned point, input int unsigned start);
    string names[Points];
    int unsigned hits_before;
    int unsigned dropped;
    int unsigned wlasts;
    longint unsigned ars;
    logic [31:0] staged_addr;
    logic error;
    int unsigned waits;
    bit sample_first_cycle;
    names = '{
        "right after the push",
        "during the row reads",
        "during the lane work",
        "with a record offered and WREADY low",
        "between WLAST and the write response"
    };
    env.note($sformatf("reset %s, first transfer after edge E%0d", names[point], start));
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    if (point == 3) env.u_mem.w_ready_hold = 1'b1;
    if (point == 4) env.u_mem.write_latency = 400;
    wlasts = env.u_mem.wlast_log.size();
    for (int unsigned j = 0; j < 2; j++)
      env.push_catalog(group[j%group.size()], env.next_row_addr());
    case (point)
      0: ;
      1: while (env.u_mem.ar_log.size() <= env.ar_base) @(posedge env.clk);
      2: begin
        while (env.u_mem.read_log.size() < env.read_base + HK_ROW_BURSTS) @(posedge env.clk);
        env.cycles(100);
      end
      3: while (!env.wvalid) @(posedge env.clk);
      default: while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
    endcase

    queue_samples(80);
    env.cycles(9);
    hits_before = env.reset_mid_request_hits;
    env.reset_assert();
    env.cycles(3);
    env.u_mem.w_ready_hold = 1'b0;
    env.u_mem.write_latency = 4;
    staged_addr = env.next_row_addr();
    fork
      begin
        @(negedge env.clk);
        env.rst_n = 1'b1;
      end
      begin
        repeat (start) @(posedge env.clk);
        env.u_apb.write(REG_REQ_ADDR, staged_addr, error, waits);
      end
      begin
        // edge E3 samples the ports of the first cycle out of reset
        repeat (3) @(posedge env.clk);
        sample_first_cycle = env.adc_valid;
      end
    join
    env.check(!error && waits == (start == 1 ? 1 : 0), $sformatf(
              "reset %s: REQ_ADDR write started after E%0d, PSLVERR %0d with %0d wait states, expected %0d",
              names[point],
              start,
              error,
              waits,
              start == 1 ? 1 : 0
              ));
    env.check(sample_first_cycle, "an ADC sample on the ports in the first cycle out of reset");
    env.check(env.reset_mid_request_hits == hits_before + 1, $sformatf(
              "reset %s fell with a request between its push and its record (%0d hits before, %0d after)",
              names[point],
              hits_before,
              env.reset_mid_request_hits
              ));
    dropped = env.drop_expected();
    env.request_epoch();
    env.check(dropped == 2, $sformatf(
              "reset %s abandoned %0d of 2 expected records", names[point], dropped));

    // reset values, with the address written right after the reset staged
    env.reg_expect(REG_REQ_ADDR, staged_addr, 32'hffff_ffff, "REQ_ADDR written right after reset");
    env.reg_expect(REG_STATUS, 32'(1 << STATUS_STAGED), 32'hffff_ffff,
                   "STATUS: nothing queued or in flight, the address staged");
    env.reg_expect(REG_REQ_TAG, 32'h0, 32'hffff_ffff, "REQ_TAG after reset");
    env.reg_expect(REG_RING_WR, 32'h0, 32'hffff_ffff, "RING_WR after reset");
    env.reg_expect(REG_CTRL, 32'h0, 32'hffff_ffff, "CTRL after reset");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hffff_ffff, "IRQ_STATUS after reset");
    ars = env.u_mem.ar_log.size();
    env.cycles(300);
    env.check(env.u_mem.ar_log.size() == ars && env.u_mem.write_log.size() == env.write_base,
              $sformatf("reset %s: no read or write after the reset", names[point]));
    env.reg_expect(REG_IQC_SEQ_ERRORS, 32'h0, 32'hffff_ffff,
                   "no sequence error, the first sample after reset sets the channel");

    // a normal request from the staged address, steering table kept
    env.setup_ring(RingBase, 9);
    env.reg_write(REG_CTRL, 32'h1);
    env.select_cal(env.catalog[group[2%group.size()]].cal);
    env.place_row(staged_addr, env.catalog[group[2%group.size()]].row, 32'hff);
    env.push_catalog_staged(group[2%group.size()], staged_addr);
    env.wait_records(env.accepted_rows.size(), 50_000);
    env.check(env.expect_queue.size() == 0 && env.seen.size() == 1, $sformatf(
              "reset %s: the request after it wrote %0d record, %0d still expected",
              names[point],
              env.seen.size(),
              env.expect_queue.size()
              ));
    env.check_ring_wr({"after the reset ", names[point]});
  endtask

  // ---------------------------------------------------------------------------
  // CORRECTED FRAMES AND ACTIVE SETS
  // ---------------------------------------------------------------------------
  // Race samples from first on, chirp-marked at first, each expected
  // corrected with the model's set
  task automatic push_marked_frames(input int unsigned set, input int unsigned first,
                                    input int unsigned frames);
    for (int unsigned k = first; k < first + frames * HK_CHANNELS; k++) begin
      logic [ 3:0] channel;
      logic [31:0] beat;
      channel = env.race_channel[k];
      beat = env.corrected_beat(env.race_set_ciq(set, channel), env.race_set_cqq(set, channel),
                                env.race_set_dc(set, channel), env.race_i[k], env.race_q[k]);
      env.u_adc.push_sample(channel, env.race_i[k], env.race_q[k], k == first, beat);
    end
  endtask

  task automatic expect_active_set(input int unsigned set, input string what);
    int unsigned wrong;
    wrong = 0;
    for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
      logic [31:0] ciq, cqq, dc;
      logic [31:0] want_ciq, want_cqq, want_dc;
      want_ciq = env.race_set_ciq(set, channel);
      want_cqq = env.race_set_cqq(set, channel);
      want_dc  = env.race_set_dc(set, channel);
      env.reg_write(REG_IQC_COEF_SEL, 32'(channel));
      env.reg_read(REG_IQC_CIQ, ciq);
      env.reg_read(REG_IQC_CQQ, cqq);
      env.reg_read(REG_IQC_DC, dc);
      if (ciq != want_ciq || cqq != want_cqq || dc != want_dc) begin
        wrong++;
        env.note($sformatf("channel %0d: IQC_CIQ %h IQC_CQQ %h IQC_DC %h, set %0d gives %h %h %h",
                           channel, ciq, cqq, dc, set, want_ciq, want_cqq, want_dc));
      end
    end
    env.check(wrong == 0, $sformatf("%s: active coefficients of set %0d on %0d of %0d channels",
                                    what, set, HK_CHANNELS - wrong, HK_CHANNELS));
  endtask

  // ---------------------------------------------------------------------------
  // A WINDOW FROM THE FIRST CYCLE OUT OF RESET
  // ---------------------------------------------------------------------------
  // An IQC_CTRL write applies from the sample on the ADC ports in its setup
  // cycle (interface, Registers), and the first window after reset starts
  // at a channel 0 sample (specification, Moment windows). The write that
  // turns estimation on has its setup phase in the first cycle out of
  // reset, and the first sample of iqc_race_samples.txt, on channel 0, is
  // on the ports in that cycle. The window must give the model's set 0,
  // which then swaps in at a chirp marker. Correction is on with the reset
  // coefficients during the window, so every beat carries its sample.
  localparam logic [31:0] CtrlWord = 32'h0000_0e03;  // correct, estimate, WLOG 14
  localparam int unsigned SolveWait = 8_192 + 64;  // the model's solver guard and margin

  localparam int BusyFrom = 5;  // cycles from the last sample to the busy bit (interface)
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound

  string iqc_dir = "build/vectors/model";

  // setup cycles of the IQC_STATUS reads, and cycles with irq_o high while
  // it is watched
  longint unsigned status_setups[$];
  bit irq_watch = 1'b0;
  longint unsigned irq_high_cycles = 0;

  always @(posedge env.clk) begin
    if (env.psel && !env.penable && !env.pwrite &&
        env.paddr[HK_APB_ADDR_W-1:2] == REG_IQC_STATUS[HK_APB_ADDR_W-1:2]) begin
      status_setups.push_back(env.cycle);
    end
    if (irq_watch && env.irq) irq_high_cycles++;
  end

  initial begin
    string dir;
    if ($value$plusargs("iqc_vectors=%s", dir)) iqc_dir = dir;
  end

  task automatic window_after_reset(output int busy_offset);
    logic error;
    int unsigned waits;
    bit write_in_first_cycle;
    bit sample_in_first_cycle;
    env.check(env.load_race_samples(iqc_dir) && env.load_race_sets(iqc_dir),
              "race samples and sets loaded");
    env.check(env.race_channel[0] == 0, "the first race window starts on channel 0");
    env.wait_source_empty();
    env.clear_race_marks();
    env.reset_assert();
    env.cycles(3);
    fork
      begin
        @(negedge env.clk);
        env.rst_n = 1'b1;
      end
      begin
        repeat (2) @(posedge env.clk);
        env.u_apb.write(REG_IQC_CTRL, CtrlWord, error, waits);
      end
      begin
        // the source takes the first sample at E2 and holds it until E3
        @(posedge env.clk);
        @(negedge env.clk);
        env.push_race_samples(0, env.RaceWindowSamples);
      end
      begin
        // edge E3 samples the ports of the first cycle out of reset
        repeat (3) @(posedge env.clk);
        write_in_first_cycle = env.write_setup(REG_IQC_CTRL) && !env.in_reset;
        sample_in_first_cycle = env.adc_valid && env.adc_channel == 0 &&
            env.adc_i == env.race_i[0] && env.adc_q == env.race_q[0];
      end
    join
    env.drop_expected();
    env.request_epoch();
    env.check(!error && waits == 0, $sformatf(
              "IQC_CTRL write in the first cycle out of reset: PSLVERR %0d with %0d wait states",
              error,
              waits
              ));
    env.check(write_in_first_cycle && sample_in_first_cycle, $sformatf(
              "IQC_CTRL setup phase %0d and channel 0 sample %0d in the first cycle out of reset",
              write_in_first_cycle,
              sample_in_first_cycle
              ));

    // IQC_STATUS read back to back until the set is pending, which gives
    // the last setup cycle seen with the solver busy
    while (env.race_window_end[0] == 0) @(posedge env.clk);
    status_setups.delete();
    busy_offset = -1;
    forever begin
      logic [31:0] status;
      longint unsigned setup;
      env.reg_read(REG_IQC_STATUS, status);
      setup = status_setups.pop_front();
      if (status[1]) busy_offset = int'(setup - env.race_window_end[0]);
      if (status[0] || env.cycle - env.race_window_end[0] > SolveLimit + 100) break;
    end
    env.check(busy_offset >= BusyFrom && busy_offset <= int'(SolveLimit), $sformatf(
              "window from reset: IQC_STATUS last read busy in L+%0d", busy_offset));
    while (env.cycle < env.race_window_end[0] + SolveWait) @(posedge env.clk);
    env.reg_expect(REG_IQC_CTRL, CtrlWord, 32'hffff_ffff, "IQC_CTRL as written after reset");
    env.reg_expect(REG_IQC_SEQ_ERRORS, 32'h0, 32'hffff_ffff,
                   "window from reset: no sequence error");
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, "window from reset: one set solved");
    env.reg_expect(REG_IQC_STATUS, 32'h1, 32'h0000_0003,
                   "window from reset: set pending, solver idle");
    env.reg_expect(REG_IQC_REJECT0, env.race_reject_word(0, 0), 32'hffff_ffff,
                   "window from reset: IQC_REJECT0 of the model's set 0");
    env.reg_expect(REG_IQC_REJECT1, env.race_reject_word(0, 1), 32'hffff_ffff,
                   "window from reset: IQC_REJECT1 of the model's set 0");

    // a chirp-marked frame swaps the set in, and its own samples use it
    push_marked_frames(0, 0, 1);
    env.wait_source_empty();
    env.cycles(10);
    env.reg_expect(REG_IQC_SWAPS, 32'h1, 32'hffff_ffff, "window from reset: one swap");
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'h0000_0001, "window from reset: nothing pending");
    expect_active_set(0, "window from reset");
  endtask

  // ---------------------------------------------------------------------------
  // A RESET WHILE A SET IS SOLVED
  // ---------------------------------------------------------------------------
  // Reset abandons every window in flight (specification, Reset), so a reset
  // while IQC_STATUS bit 1 is set must leave nothing of that window. The
  // first race window is sent again, IQC_STATUS is read back to back from
  // its last sample, and rst_n falls after the first read set up at or past
  // half the busy span that the run above measured, which must still show
  // the solver busy and no set pending, with irq_o low under every enable.
  // After the reset the corrector registers must read their reset values.
  // The second race window then follows. irq_o, again under every enable,
  // must stay low past the solver bound of the old window and until the new
  // set is solved, which must be the model's set 1 with its own events
  // only, and a chirp-marked frame must swap it in and be corrected with it.
  localparam int unsigned AfterFrames = 2;  // frames corrected from the marker on

  task automatic reset_in_solve(input int busy_offset);
    int reset_offset;
    logic [31:0] status;
    longint unsigned old_end;
    longint unsigned reset_cycle;
    longint unsigned new_end;
    longint unsigned irq_high_at_busy;
    int unsigned busy_reads;
    int unsigned wrong;
    reset_offset = busy_offset / 2;
    env.check(reset_offset >= BusyFrom, $sformatf(
              "reset in the solve aimed at L+%0d, at or after the busy bit from L+%0d",
              reset_offset,
              BusyFrom
              ));
    env.wait_source_empty();
    env.reset_block(4);
    env.clear_race_marks();
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, 32'h3ff);
    env.reg_write(REG_IQC_CTRL, CtrlWord);
    env.push_race_samples(0, env.RaceWindowSamples);

    // reads from the last sample until half the busy span
    irq_high_cycles = 0;
    irq_watch = 1'b1;
    while (env.race_window_end[0] == 0) @(posedge env.clk);
    old_end = env.race_window_end[0];
    status_setups.delete();
    forever begin
      longint unsigned setup;
      env.reg_read(REG_IQC_STATUS, status);
      setup = status_setups.pop_front();
      if (setup >= old_end + longint'(reset_offset)) begin
        env.check(status[1:0] == 2'b10, $sformatf(
                  "reset in the solve: IQC_STATUS read set up in L+%0d shows %b, solver busy and nothing pending",
                  setup - old_end,
                  status[1:0]
                  ));
        break;
      end
    end
    env.reset_assert();
    reset_cycle = env.cycle;
    irq_watch = 1'b0;
    env.check(irq_high_cycles == 0, $sformatf(
              "reset in the solve: irq_o low under every enable from the last sample to the reset in L+%0d (%0d cycles high)",
              reset_cycle - old_end,
              irq_high_cycles
              ));
    env.cycles(3);
    env.reset_release();
    while (env.in_reset) @(posedge env.clk);

    // reset values
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'hffff_ffff, "after a reset in the solve: IQC_STATUS");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hffff_ffff, "after a reset in the solve: IRQ_STATUS");
    env.reg_expect(REG_IRQ_ENABLE, 32'h0, 32'hffff_ffff, "after a reset in the solve: IRQ_ENABLE");
    env.reg_expect(REG_IQC_CTRL, 32'h0000_0e00, 32'hffff_ffff,
                   "after a reset in the solve: IQC_CTRL");
    env.reg_expect(REG_IQC_REJECT0, 32'h0, 32'hffff_ffff, "after a reset in the solve: IQC_REJECT0");
    env.reg_expect(REG_IQC_REJECT1, 32'h0, 32'hffff_ffff, "after a reset in the solve: IQC_REJECT1");
    env.reg_expect(REG_IQC_DISCARDS, 32'h0, 32'hffff_ffff,
                   "after a reset in the solve: IQC_DISCARDS");
    env.reg_expect(REG_IQC_SEQ_ERRORS, 32'h0, 32'hffff_ffff,
                   "after a reset in the solve: IQC_SEQ_ERRORS");
    env.reg_expect(REG_IQC_WINDOWS, 32'h0, 32'hffff_ffff, "after a reset in the solve: IQC_WINDOWS");
    env.reg_expect(REG_IQC_SWAPS, 32'h0, 32'hffff_ffff, "after a reset in the solve: IQC_SWAPS");
    wrong = 0;
    for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
      logic [31:0] ciq, cqq, dc;
      env.reg_write(REG_IQC_COEF_SEL, 32'(channel));
      env.reg_read(REG_IQC_CIQ, ciq);
      env.reg_read(REG_IQC_CQQ, cqq);
      env.reg_read(REG_IQC_DC, dc);
      if (ciq != 32'h0 || cqq != IQC_CQQ_RESET || dc != 32'h0) begin
        wrong++;
        env.note($sformatf(
                 "after a reset in the solve: channel %0d IQC_CIQ %h IQC_CQQ %h IQC_DC %h",
                 channel,
                 ciq,
                 cqq,
                 dc
                 ));
      end
    end
    env.check(wrong == 0, $sformatf(
              "after a reset in the solve: reset coefficients on %0d of %0d channels",
              HK_CHANNELS - wrong,
              HK_CHANNELS
              ));

    // the next full window, with the old solve's bound passed on the way
    env.clear_race_marks();
    env.reg_write(REG_IRQ_ENABLE, 32'h3ff);
    env.reg_write(REG_IQC_CTRL, CtrlWord);
    irq_high_cycles = 0;
    irq_watch = 1'b1;
    env.push_race_samples(env.RaceWindowSamples, env.RaceWindowSamples);
    while (env.cycle < old_end + SolveLimit + 64) @(posedge env.clk);
    env.check(env.race_window_end[0] == 0, "the old solve's bound passes before the new window ends");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hffff_ffff,
                   "past the old window's solver bound: IRQ_STATUS");
    env.reg_expect(REG_IQC_WINDOWS, 32'h0, 32'hffff_ffff,
                   "past the old window's solver bound: IQC_WINDOWS");
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'hffff_ffff,
                   "past the old window's solver bound: IQC_STATUS");
    env.reg_expect(REG_IQC_REJECT0, 32'h0, 32'hffff_ffff,
                   "past the old window's solver bound: IQC_REJECT0");

    // the new set solved
    while (env.race_window_end[0] == 0) @(posedge env.clk);
    new_end = env.race_window_end[0];
    // irq_o rises two cycles after the solve, so it is still low when a read
    // that shows the solver busy completes
    irq_high_at_busy = 0;
    busy_reads = 0;
    forever begin
      env.reg_read(REG_IQC_STATUS, status);
      if (status[1]) begin
        busy_reads++;
        irq_high_at_busy = irq_high_cycles;
      end
      if (status[0] || env.cycle - new_end > SolveLimit + 100) break;
    end
    irq_watch = 1'b0;
    env.check(status[1:0] == 2'b01 && env.cycle - new_end <= SolveLimit + 100, $sformatf(
              "next window: set pending %0d cycles after its last sample", env.cycle - new_end));
    env.check(busy_reads != 0 && irq_high_at_busy == 0, $sformatf(
              "irq_o low under every enable from the reset values to the last of %0d reads with the new window's solver busy (%0d cycles high)",
              busy_reads,
              irq_high_at_busy
              ));
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, "next window: one set solved");
    env.reg_expect(REG_IRQ_STATUS, 32'((1 << IRQ_IQC_SOLVED) | (1 << IRQ_IQC_REJECT)), 32'hffff_ffff,
                   "next window: IQC_SOLVED and IQC_REJECT only");
    env.reg_expect(REG_IQC_REJECT0, env.race_reject_word(1, 0), 32'hffff_ffff,
                   "next window: IQC_REJECT0 of the model's set 1");
    env.reg_expect(REG_IQC_REJECT1, env.race_reject_word(1, 1), 32'hffff_ffff,
                   "next window: IQC_REJECT1 of the model's set 1");

    // a chirp-marked frame and the next one, corrected with the new set
    push_marked_frames(1, env.RaceWindowSamples, AfterFrames);
    env.wait_source_empty();
    env.cycles(10);
    env.reg_expect(REG_IQC_SWAPS, 32'h1, 32'hffff_ffff, "next window: one swap");
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'h0000_0003, "next window: nothing pending");
    expect_active_set(1, "next window");
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic main();
    int unsigned matched_before;
    int busy_offset;
    env.start_catalog(64);
    env.shared_cal_group_checked(group, 3);
    matched_before = env.records_matched;
    for (int unsigned point = 0; point < Points; point++) begin
      reset_at(point, 1 + point % 2);
      reset_at(point, 2 - point % 2);
    end
    env.check(env.records_matched == matched_before + 2 * Points, $sformatf(
              "%0d requests after the resets matched the model bit for bit, %0d expected",
              env.records_matched - matched_before,
              2 * Points
              ));
    window_after_reset(busy_offset);
    reset_in_solve(busy_offset);
    env.finish();
  endtask
endmodule
