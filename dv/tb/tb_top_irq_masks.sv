module tb_top_irq_masks;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] CtrlWord = 32'h0000_0e03;  // correct, estimate, WLOG 14
  localparam int unsigned SolveWait = 9_000;  // past the solver's 8,192-cycle limit
  localparam logic [IRQ_BITS-1:0] AllBits = '1;

  localparam logic [IRQ_BITS-1:0] Done = 10'(1 << IRQ_DONE);
  localparam logic [IRQ_BITS-1:0] WriteErr = 10'(1 << IRQ_WRITE_ERR);
  localparam logic [IRQ_BITS-1:0] Flagged = 10'(1 << IRQ_REQ_FLAGGED);
  localparam logic [IRQ_BITS-1:0] Solved = 10'(1 << IRQ_IQC_SOLVED);
  localparam logic [IRQ_BITS-1:0] Reject = 10'(1 << IRQ_IQC_REJECT);
  localparam logic [IRQ_BITS-1:0] Overrun = 10'(1 << IRQ_IQC_OVERRUN);
  localparam logic [IRQ_BITS-1:0] Swap = 10'(1 << IRQ_IQC_SWAP);

  int unsigned group[$];
  int flagged_entry;

  // ---------------------------------------------------------------------------
  // EXPECTED STATUS AND LINE, CYCLE BY CYCLE
  // ---------------------------------------------------------------------------
  // The bench keeps IRQ_STATUS and IRQ_ENABLE as the interface defines them.
  // An event in cycle t sets its bit from t+1, a write decided in setup
  // cycle t takes effect in t+1, an event in the setup cycle of a clearing
  // write wins, and irq_o in cycle t+1 is the OR of status and enable in
  // cycle t. Record events come from the B channel with the model's flags
  // of the record, and a swap from a chirp-marked channel 0 sample on the
  // ADC ports in cycle t, which is in the input register and swaps in t+1.
  // Solves are left out, so the line is compared only while armed, which
  // the test clears while a window is solved.
  logic [IRQ_BITS-1:0] model_status = '0;
  logic [IRQ_BITS-1:0] model_enable = '0;
  logic model_irq = 1'b0;
  bit active = 1'b0;  // this program runs
  bit armed = 1'b0;
  bit swap_pending = 1'b0;  // a solved set waits for its chirp marker
  logic swap_next = 1'b0;
  logic [7:0] flag_queue[$];  // model flags of the records not yet answered
  longint unsigned line_checked = 0;
  int unsigned line_failures = 0;
  int unsigned swap_events = 0;

  always @(posedge env.clk) begin
    logic [IRQ_BITS-1:0] events;
    logic [IRQ_BITS-1:0] clear;
    if (active && env.in_reset) begin
      model_status = '0;
      model_enable = '0;
      model_irq = 1'b0;
      swap_pending = 1'b0;
      swap_next = 1'b0;
      flag_queue.delete();
    end else if (active) begin
      if (armed) begin
        line_checked++;
        if (env.irq !== model_irq) begin
          line_failures++;
          if (line_failures <= 10) begin
            env.check(1'b0, $sformatf(
                      "irq_o %0d in cycle %0d, expected %0d from status %b and enable %b before it",
                      env.irq,
                      env.cycle,
                      model_irq,
                      model_status,
                      model_enable
                      ));
          end
        end
      end

      // events of this cycle
      events = '0;
      if (env.bvalid && env.bready) begin
        events |= Done;
        if (env.bresp != RESP_OKAY) events |= WriteErr;
        if (flag_queue.size() == 0) begin
          env.check(1'b0, "write response without a record expected");
        end else if (flag_queue.pop_front() != 8'h00) begin
          events |= Flagged;
        end
      end
      if (swap_next) begin
        events |= Swap;
        swap_events++;
      end
      swap_next = 1'b0;
      if (swap_pending && env.adc_valid && env.adc_channel == 0 && env.adc_chirp) begin
        swap_next = 1'b1;
        swap_pending = 1'b0;
      end

      // writes decided in this cycle
      clear = env.write_setup(REG_IRQ_STATUS) ? env.pwdata[IRQ_BITS-1:0] : '0;
      model_irq = |(model_status & model_enable);
      model_status = (model_status & ~clear) | events;
      if (env.write_setup(REG_IRQ_ENABLE)) model_enable = env.pwdata[IRQ_BITS-1:0];
    end
  end

  // IRQ_STATUS against the expected value, all ten bits
  task automatic expect_status(input logic [IRQ_BITS-1:0] expected, input string what);
    env.reg_expect(REG_IRQ_STATUS, 32'(expected), 32'h0000_03ff, what);
    env.check(model_status == expected, $sformatf(
              "%s: the bench's own status %b agrees with %b", what, model_status, expected));
  endtask

  task automatic write_enable(input logic [IRQ_BITS-1:0] bits);
    env.reg_write(REG_IRQ_ENABLE, 32'(bits));
    env.cycles(3);
  endtask

  task automatic write_clear(input logic [IRQ_BITS-1:0] bits);
    env.reg_write(REG_IRQ_STATUS, 32'(bits));
    env.cycles(3);
  endtask

  // One status bit that is set with others around it: masked, enabled
  // alone, kept through writes of one to every other bit and through writes
  // of zero, masked again under the other bits' enables, and cleared by a
  // write of one to it alone. The line is compared in every cycle.
  task automatic mask_and_clear(input logic [IRQ_BITS-1:0] bit_under_test,
                                input logic [IRQ_BITS-1:0] others, input string name);
    write_enable('0);
    expect_status(bit_under_test | others, {name, " set, all masked"});
    env.check(!env.irq, {name, " set and masked: irq_o low"});
    write_enable(bit_under_test);
    env.check(env.irq, {name, " enabled alone: irq_o high"});
    write_clear('0);
    write_clear(AllBits & ~bit_under_test);
    expect_status(bit_under_test, {name, " kept through a write of one to every other bit"});
    env.check(env.irq, {name, " alone, enabled: irq_o high"});
    write_enable(AllBits & ~bit_under_test);
    env.check(!env.irq, {name, " alone, every other bit enabled: irq_o low"});
    write_enable(AllBits);
    env.check(env.irq, {name, " alone, all enabled: irq_o high"});
    write_clear(bit_under_test);
    expect_status('0, {name, " cleared by a write of one"});
    env.check(!env.irq, {name, " cleared: irq_o low"});
    write_clear(bit_under_test);
    expect_status('0, {name, " written one again while clear"});
    write_enable('0);
  endtask

  // ---------------------------------------------------------------------------
  // RECORD BITS WITHOUT DONE
  // ---------------------------------------------------------------------------
  task automatic push_entry(input int unsigned k, input logic [1:0] resp);
    flag_queue.push_back(record_flags(env.catalog[k].bits));
    if (resp != RESP_OKAY) env.u_mem.write_resp[env.accepted_rows.size()] = resp;
    env.push_catalog(k, env.next_row_addr());
    env.wait_records(env.accepted_rows.size(), 20_000);
    env.cycles(5);
  endtask

  task automatic record_bits();
    env.fresh_block(9);
    armed = 1'b1;
    write_enable('0);

    // REQ_FLAGGED, masked and then enabled before the response
    env.select_cal(env.catalog[flagged_entry].cal);
    push_entry(flagged_entry, RESP_OKAY);
    expect_status(Done | Flagged, "flagged record answered OKAY");
    write_clear(Done);
    expect_status(Flagged, "DONE cleared, REQ_FLAGGED kept");
    env.check(!env.irq, "REQ_FLAGGED set and masked: irq_o low");
    write_enable(Done);
    env.check(!env.irq, "REQ_FLAGGED without DONE, DONE enabled: irq_o low");
    write_enable('0);
    mask_and_clear(Flagged, '0, "REQ_FLAGGED");
    write_enable(Flagged);
    push_entry(flagged_entry, RESP_OKAY);
    expect_status(Done | Flagged, "flagged record with REQ_FLAGGED enabled");
    write_clear(Done);
    env.check(env.irq, "REQ_FLAGGED enabled alone, DONE cleared: irq_o high");
    write_clear(Flagged);
    expect_status('0, "REQ_FLAGGED cleared");

    // WRITE_ERR
    env.select_cal(env.catalog[group[0]].cal);
    push_entry(group[0], RESP_SLVERR);
    expect_status(Done | WriteErr, "unflagged record answered SLVERR");
    write_clear(Done);
    expect_status(WriteErr, "DONE cleared, WRITE_ERR kept");
    write_enable(Done);
    env.check(!env.irq, "WRITE_ERR without DONE, DONE enabled: irq_o low");
    write_enable('0);
    mask_and_clear(WriteErr, '0, "WRITE_ERR");
    write_enable(WriteErr);
    push_entry(group[0], RESP_SLVERR);
    write_clear(Done);
    expect_status(WriteErr, "WRITE_ERR enabled before the response, DONE cleared");
    env.check(env.irq, "WRITE_ERR enabled alone, DONE cleared: irq_o high");
    write_clear(WriteErr);
    expect_status('0, "WRITE_ERR cleared");

    // both on one record, each cleared alone
    env.select_cal(env.catalog[flagged_entry].cal);
    write_enable(WriteErr | Flagged);
    push_entry(flagged_entry, RESP_SLVERR);
    expect_status(Done | WriteErr | Flagged, "flagged record answered SLVERR");
    write_clear(Done | WriteErr);
    expect_status(Flagged, "DONE and WRITE_ERR cleared, REQ_FLAGGED kept");
    env.check(env.irq, "REQ_FLAGGED left under its enable: irq_o high");
    write_enable(WriteErr);
    env.check(!env.irq, "REQ_FLAGGED left, only WRITE_ERR enabled: irq_o low");
    write_clear(Flagged);
    expect_status('0, "both cleared");
    env.wait_all("record bits", 20_000);
    armed = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // CORRECTOR BITS
  // ---------------------------------------------------------------------------
  // The requests come from the proof-size vectors and the corrector samples
  // from the production ones, which the corrector shares at both sizes.
  string iqc_dir = "build/vectors/model";

  initial begin
    string dir;
    if ($value$plusargs("iqc_vectors=%s", dir)) iqc_dir = dir;
  end

  function automatic bit set_rejects(input int number);
    for (int unsigned k = 0; k < HK_CHANNELS; k++) if (env.race_reason[number][k] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // One window of the race samples, then past the solver's limit. The line
  // is not compared while the set is solved, since the bench does not know
  // the cycle of the solve.
  task automatic window(input int number);
    armed = 1'b0;
    for (int unsigned k = number * WindowSamples; k < (number + 1) * WindowSamples; k++) begin
      env.replay_race_sample(k, 1'b0);
    end
    env.wait_source_empty();
    env.cycles(SolveWait);
    env.reg_expect(REG_IQC_STATUS, 32'h1, 32'h3, $sformatf(
                   "window %0d solved: set pending, solver idle", number));
    env.reg_expect(REG_IQC_REJECT0, env.race_reject_word(number, 0), 32'hffff_ffff, $sformatf(
                   "window %0d: reject reasons of channels 0 to 7 as the model's", number));
    env.reg_expect(REG_IQC_REJECT1, env.race_reject_word(number, 1), 32'hffff_ffff, $sformatf(
                   "window %0d: reject reasons of channels 8 to 15 as the model's", number));
  endtask

  // Arm the line comparison with the status that the interface gives for
  // the events so far. The model is set between edges, away from its own
  // update, and the task returns at a rising edge, where the APB host
  // expects its next transfer to be started.
  task automatic arm(input logic [IRQ_BITS-1:0] expected);
    @(negedge env.clk);
    model_status = expected;
    model_irq = |(expected & model_enable);
    armed = 1'b1;
    @(posedge env.clk);
  endtask

  task automatic corrector_bits();
    logic [IRQ_BITS-1:0] first;
    logic [IRQ_BITS-1:0] second;
    longint unsigned marker_cycle;
    env.require_entry(set_rejects(0) && set_rejects(1),
                      "race sets that each reject a channel (model's reasons)");
    env.reset_block(4);
    env.request_epoch();
    armed = 1'b1;
    write_enable('0);
    env.write_iqc_ctrl(CtrlWord, 1'b0, "estimation on, WLOG 14");

    // IQC_REJECT, masked while raised
    window(0);
    first = Solved | Reject;
    arm(first);
    expect_status(first, "first set solved with rejected channels");
    mask_and_clear(Reject, Solved, "IQC_REJECT");
    write_clear(Solved);
    expect_status('0, "IQC_SOLVED cleared");

    // IQC_OVERRUN and IQC_REJECT again, enabled while raised
    write_enable(Overrun | Reject);
    window(1);
    second = Solved | Reject | Overrun;
    arm(second);
    expect_status(second, "second set solved while the first is pending");
    env.check(env.irq, "IQC_OVERRUN and IQC_REJECT raised under their enables: irq_o high");
    write_clear(Reject);
    expect_status(Solved | Overrun, "IQC_REJECT cleared alone");
    env.check(env.irq, "IQC_OVERRUN left under its enable: irq_o high");
    write_enable(Reject);
    env.check(!env.irq, "IQC_REJECT enabled after its clear: irq_o low");
    mask_and_clear(Overrun, Solved, "IQC_OVERRUN");
    write_clear(Solved);
    expect_status('0, "IQC_SOLVED cleared again");

    // IQC_SWAP, enabled before the chirp marker: the line rises in the
    // third cycle after the marked sample is on the ports
    write_enable(Swap);
    swap_pending = 1'b1;
    for (int unsigned k = 0; k < HK_CHANNELS; k++) begin
      env.u_adc.push_replay(1'b1, env.race_channel[k], env.race_i[k], env.race_q[k], k == 0, 1'b1,
                            k);
    end
    while (!(env.adc_valid && env.adc_chirp)) @(posedge env.clk);
    marker_cycle = env.cycle;
    env.wait_source_empty();
    env.cycles(10);
    env.check(swap_events == 1 && env.irq, $sformatf(
              "chirp marker on the ports in cycle %0d with a set pending: %0d swap events, irq_o %0d",
              marker_cycle,
              swap_events,
              env.irq
              ));
    expect_status(Swap, "pending set swapped in");
    env.reg_expect(REG_IQC_SWAPS, 32'h1, 32'hffff_ffff, "one swap counted");
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'h1, "no set pending after the swap");
    mask_and_clear(Swap, '0, "IQC_SWAP");
    env.check(line_failures == 0, $sformatf(
              "irq_o against IRQ_STATUS & IRQ_ENABLE in %0d cycles, %0d different",
              line_checked,
              line_failures
              ));
    armed = 1'b0;
  endtask

  task automatic main();
    active = 1'b1;
    env.replay_ready_select = 1'b0;
    env.check(env.load_race_samples(iqc_dir) && env.load_race_sets(iqc_dir),
              "race samples and sets loaded");
    env.start_catalog(16);
    env.shared_cal_group_checked(group, 1);
    flagged_entry = env.read_error_entry();
    env.require_entry(flagged_entry >= 0, "a flagged request");
    record_bits();
    corrector_bits();
    env.finish();
  endtask
endmodule
