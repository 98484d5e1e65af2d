module tb_top_irq_masks;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] CtrlWord = 32'h0000_0e03;  // correct, estimate, WLOG 14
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
  //
  // The cycle in which a solved set becomes pending is not specified. It
  // lies from the fifth cycle after the window's last sample is on the ADC
  // ports (the solver busy bit of IQC_STATUS) to 8,192 cycles after that
  // (specification, Solver). So the bench keeps every state that an event
  // in one of those cycles allows, adds one in each cycle of the span, and
  // drops each state that irq_o or an IRQ_STATUS read contradicts. irq_o
  // fails in a cycle where it matches none of them, and a state without
  // the event is dropped after the last cycle of the span.
  typedef struct packed {
    logic [IRQ_BITS-1:0] status;       // IRQ_STATUS in this cycle
    logic [IRQ_BITS-1:0] read_status;  // in the setup cycle of the last IRQ_STATUS read
    logic                irq;          // irq_o in this cycle
    logic                solved;       // the window's set has become pending
    longint unsigned     event_first;  // cycles of that event that lead to this state
    longint unsigned     event_last;
  } outcome_t;

  localparam int unsigned SolveStartDelay = 5;  // interface, IQC_STATUS busy bit
  localparam int unsigned SolveBound = 8192;  // specification, Solver

  outcome_t outcomes[$];
  logic [IRQ_BITS-1:0] model_enable = '0;
  bit active = 1'b0;  // this program runs
  bit armed = 1'b0;
  bit swap_pending = 1'b0;  // a solved set waits for its chirp marker
  logic swap_next = 1'b0;
  logic [7:0] flag_queue[$];  // model flags of the records not yet answered
  longint unsigned line_checked = 0;
  longint unsigned solve_line_checked = 0;  // of them while a set could still become pending
  int unsigned line_failures = 0;
  int unsigned read_failures = 0;
  int unsigned swap_events = 0;

  // window and solve in progress
  longint unsigned window_samples = 0;
  int unsigned windows_ended = 0;
  logic [IRQ_BITS-1:0] window_bits[2];  // bits that each window's set raises
  bit solve_open = 1'b0;
  longint unsigned solve_first = 0;
  longint unsigned solve_last = 0;
  logic [IRQ_BITS-1:0] solve_bits = '0;
  int unsigned solves_resolved = 0;
  longint unsigned resolved_first[2];
  longint unsigned resolved_last[2];
  longint unsigned window_last_sample[2];

  function automatic string outcome_text();
    string text;
    text = "";
    foreach (outcomes[k]) begin
      text = {
        text,
        $sformatf(
            " {irq %0d status %b%s}",
            outcomes[k].irq,
            outcomes[k].status,
            outcomes[k].solved ? $sformatf(
                " set pending in %0d to %0d", outcomes[k].event_first, outcomes[k].event_last
            ) : ""
        )
      };
    end
    return text;
  endfunction

  function automatic void reset_outcomes();
    outcomes.delete();
    outcomes.push_back('{default: '0});
  endfunction

  initial reset_outcomes();

  always @(posedge env.clk) begin
    logic [IRQ_BITS-1:0] events;
    logic [IRQ_BITS-1:0] clear;
    outcome_t kept[$];
    outcome_t next[$];
    if (active && env.in_reset) begin
      reset_outcomes();
      model_enable = '0;
      swap_pending = 1'b0;
      swap_next = 1'b0;
      flag_queue.delete();
      window_samples = 0;
      windows_ended = 0;
      solve_open = 1'b0;
    end else if (active) begin
      // the line of this cycle
      if (armed) begin
        line_checked++;
        if (solve_open) solve_line_checked++;
        kept.delete();
        foreach (outcomes[k]) if (outcomes[k].irq === env.irq) kept.push_back(outcomes[k]);
        if (kept.size() == 0) begin
          line_failures++;
          if (line_failures <= 10) begin
            env.check(1'b0, $sformatf(
                      "irq_o %0d in cycle %0d, expected from status and enable %b before it:%s",
                      env.irq,
                      env.cycle,
                      model_enable,
                      outcome_text()
                      ));
          end
        end else begin
          outcomes = kept;
        end
      end

      // an IRQ_STATUS read ends in this cycle, or starts
      if (env.psel && env.penable && env.pready && !env.pwrite &&
          env.paddr[HK_APB_ADDR_W-1:2] == REG_IRQ_STATUS[HK_APB_ADDR_W-1:2]) begin
        kept.delete();
        foreach (outcomes[k]) begin
          if (outcomes[k].read_status == env.prdata[IRQ_BITS-1:0]) kept.push_back(outcomes[k]);
        end
        if (kept.size() == 0) begin
          read_failures++;
          if (read_failures <= 10) begin
            env.check(1'b0, $sformatf(
                      "IRQ_STATUS read %b in cycle %0d, expected one of the states:%s",
                      env.prdata[IRQ_BITS-1:0],
                      env.cycle,
                      outcome_text()
                      ));
          end
        end else begin
          outcomes = kept;
        end
      end
      if (env.psel && !env.penable && !env.pwrite &&
          env.paddr[HK_APB_ADDR_W-1:2] == REG_IRQ_STATUS[HK_APB_ADDR_W-1:2]) begin
        foreach (outcomes[k]) outcomes[k].read_status = outcomes[k].status;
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

      // writes decided in this cycle, and the set's event in every cycle
      // of its span
      clear = env.write_setup(REG_IRQ_STATUS) ? env.pwdata[IRQ_BITS-1:0] : '0;
      next.delete();
      foreach (outcomes[k]) begin
        outcome_t state;
        state = outcomes[k];
        state.irq = |(state.status & model_enable);
        state.status = (state.status & ~clear) | events;
        if (!(solve_open && env.cycle == solve_last && !state.solved)) next.push_back(state);
        if (solve_open && !outcomes[k].solved && env.cycle >= solve_first &&
            env.cycle <= solve_last) begin
          state.status |= solve_bits;
          state.solved = 1'b1;
          state.event_first = env.cycle;
          state.event_last = env.cycle;
          next.push_back(state);
        end
      end
      if (env.write_setup(REG_IRQ_ENABLE)) model_enable = env.pwdata[IRQ_BITS-1:0];

      // equal states merge
      outcomes.delete();
      foreach (next[k]) begin
        bit merged;
        merged = 1'b0;
        foreach (outcomes[j]) begin
          if (!merged && outcomes[j].status == next[k].status &&
              outcomes[j].read_status == next[k].read_status && outcomes[j].irq == next[k].irq &&
              outcomes[j].solved == next[k].solved) begin
            if (next[k].event_first < outcomes[j].event_first) begin
              outcomes[j].event_first = next[k].event_first;
            end
            if (next[k].event_last > outcomes[j].event_last) begin
              outcomes[j].event_last = next[k].event_last;
            end
            merged = 1'b1;
          end
        end
        if (!merged) outcomes.push_back(next[k]);
      end

      // the set's event known, or its span passed without it
      if (solve_open) begin
        bit all_solved;
        all_solved = 1'b1;
        foreach (outcomes[k]) if (!outcomes[k].solved) all_solved = 1'b0;
        if (all_solved) begin
          resolved_first[solves_resolved] = outcomes[0].event_first;
          resolved_last[solves_resolved] = outcomes[0].event_last;
          foreach (outcomes[k]) begin
            if (outcomes[k].event_first < resolved_first[solves_resolved]) begin
              resolved_first[solves_resolved] = outcomes[k].event_first;
            end
            if (outcomes[k].event_last > resolved_last[solves_resolved]) begin
              resolved_last[solves_resolved] = outcomes[k].event_last;
            end
            outcomes[k].solved = 1'b0;
          end
          solve_open = 1'b0;
          solves_resolved++;
        end
      end

      // the last sample of a window opens its span
      if (env.adc_valid && windows_ended < 2) begin
        window_samples++;
        if (window_samples == longint'(windows_ended + 1) * WindowSamples) begin
          window_last_sample[windows_ended] = env.cycle;
          solve_first = env.cycle + SolveStartDelay;
          solve_last = env.cycle + SolveStartDelay + SolveBound;
          solve_bits = window_bits[windows_ended];
          solve_open = 1'b1;
          windows_ended++;
        end
      end
    end
  end

  // IRQ_STATUS against the expected value, all ten bits
  task automatic expect_status(input logic [IRQ_BITS-1:0] expected, input string what);
    env.reg_expect(REG_IRQ_STATUS, 32'(expected), 32'h0000_03ff, what);
    env.check(outcomes.size() == 1 && outcomes[0].status == expected, $sformatf(
              "%s: the bench's own status agrees with %b:%s", what, expected, outcome_text()));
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

  // One window of the race samples, whose set raises the given bits. While
  // it is solved, reads of IRQ_STATUS alternate with writes of IRQ_ENABLE
  // from the list, until the bench knows the cycle of the set's event and
  // for eight pairs after it. The line is compared in every cycle.
  task automatic window(input int number, input logic [IRQ_BITS-1:0] bits,
                        input logic [IRQ_BITS-1:0] enables[$]);
    logic [31:0] data;
    int unsigned pairs;
    int unsigned after;
    window_bits[number] = bits;
    for (int unsigned k = number * WindowSamples; k < (number + 1) * WindowSamples; k++) begin
      env.replay_race_sample(k, 1'b0);
    end
    env.wait_source_empty();
    pairs = 0;
    after = 0;
    while (after < 8 && env.cycle < solve_last + 16) begin
      env.reg_read(REG_IRQ_STATUS, data);
      env.reg_write(REG_IRQ_ENABLE, 32'(enables[pairs%enables.size()]));
      pairs++;
      if (solves_resolved > number) after++;
    end
    env.check(solves_resolved > number, $sformatf(
              "window %0d: last sample in cycle %0d, set pending in cycle %0d to %0d as irq_o and %0d IRQ_STATUS reads show, within cycles %0d to %0d",
              number,
              window_last_sample[number],
              resolved_first[number],
              resolved_last[number],
              pairs,
              window_last_sample[number] + SolveStartDelay,
              window_last_sample[number] + SolveStartDelay + SolveBound
              ));
    env.reg_expect(REG_IQC_STATUS, 32'h1, 32'h3, $sformatf(
                   "window %0d solved: set pending, solver idle", number));
    env.reg_expect(REG_IQC_REJECT0, env.race_reject_word(number, 0), 32'hffff_ffff, $sformatf(
                   "window %0d: reject reasons of channels 0 to 7 as the model's", number));
    env.reg_expect(REG_IQC_REJECT1, env.race_reject_word(number, 1), 32'hffff_ffff, $sformatf(
                   "window %0d: reject reasons of channels 8 to 15 as the model's", number));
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
    first = Solved | Reject;
    window(0, first, '{Solved, '0, Reject, AllBits, first, AllBits & ~first, Overrun});
    write_enable('0);
    expect_status(first, "first set solved with rejected channels");
    mask_and_clear(Reject, Solved, "IQC_REJECT");
    write_clear(Solved);
    expect_status('0, "IQC_SOLVED cleared");

    // IQC_OVERRUN and IQC_REJECT again, enabled while raised
    second = Solved | Reject | Overrun;
    window(1, second, '{Overrun, Reject, '0, Solved, AllBits, AllBits & ~second, Overrun | Reject});
    write_enable(Overrun | Reject);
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
    env.check(line_failures == 0 && read_failures == 0 && solves_resolved == 2, $sformatf(
              "irq_o against IRQ_STATUS & IRQ_ENABLE in %0d cycles (%0d of them while a set could become pending), %0d different, %0d IRQ_STATUS reads different",
              line_checked,
              solve_line_checked,
              line_failures,
              read_failures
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
