module tb_top_rule_reject_pair;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam int unsigned Windows = 2;
  localparam logic [31:0] EstimateOnly = 32'h0000_0e02;  // estimate, WLOG 14
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound
  localparam int unsigned ReadsBefore = 8;  // cycles of reads before the last sample
  localparam int unsigned ReadsAfter = 12;  // cycles of reads after the solve
  localparam int unsigned Trials = 4;  // read streams shifted by one cycle each

  logic [31:0] set_reject[Windows][2];  // model's reasons

  // setup cycles of the reject register reads
  longint unsigned read_setups[$];

  always @(posedge env.clk) begin
    if (env.psel && !env.penable && !env.pwrite &&
        (env.paddr[HK_APB_ADDR_W-1:2] == REG_IQC_REJECT0[HK_APB_ADDR_W-1:2] ||
         env.paddr[HK_APB_ADDR_W-1:2] == REG_IQC_REJECT1[HK_APB_ADDR_W-1:2])) begin
      read_setups.push_back(env.cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // VECTORS
  // ---------------------------------------------------------------------------
  // Both race windows and their sets. The model solves the first with the
  // even channels accepted and the odd ones rejected and the second the
  // other way round, so every reason field of both registers changes from
  // the first set to the second, and the odd fields from reset to the first.
  function automatic bit load_vectors();
    bit loaded;
    loaded = env.load_race_samples();
    loaded &= env.load_race_sets();
    foreach (set_reject[s, r]) set_reject[s][r] = env.race_reject_word(s, r);
    env.note($sformatf(
             "model sets: IQC_REJECT0/1 %h %h, then %h %h",
             set_reject[0][0],
             set_reject[0][1],
             set_reject[1][0],
             set_reject[1][1]
             ));
    return loaded;
  endfunction

  // ---------------------------------------------------------------------------
  // READS AROUND ONE SOLVE
  // ---------------------------------------------------------------------------
  // The fields of IQC_REJECT0 and IQC_REJECT1 change together when a solved
  // set becomes pending, and a read returns the registers as they were in
  // its setup cycle (interface, Registers). With the set pending in cycle c,
  // a read set up at or before c must return the old value of its register
  // and one set up after c the new value, so software reading the two back
  // to back sees one updated and the other not only when its first read is
  // set up in c-1 or c, and then the first is the old one. The cycle c is
  // taken from irq_o, which rises in c+2 for IQC_SOLVED (interface,
  // Interrupts). The reads alternate the two registers, so each pair of
  // neighbours is a back-to-back read in one order or the other, and the
  // four trials shift the stream by one cycle each, so both registers are
  // read in every cycle from c-1 to c+2 over the trials.
  int unsigned wrong_reads = 0;
  int unsigned torn_pairs = 0;
  int unsigned edge_reads[int];  // by event, register and setup cycle minus c
  int unsigned split_pairs[int];  // by event and register of the first read
  longint unsigned solve_offsets[Windows][$];

  function automatic string solve_relative(input int offset);
    if (offset == 0) return "c";
    return (offset > 0) ? $sformatf("c+%0d", offset) : $sformatf("c-%0d", -offset);
  endfunction

  function automatic int edge_key(input int unsigned event_index, input int unsigned register,
                                  input int offset);
    return 1000 * int'(event_index) + 100 * int'(register) + offset;
  endfunction

  task automatic read_around(input int unsigned trial, input int unsigned event_index,
                             input logic [31:0] old_value[2], input logic [31:0] new_value[2]);
    int unsigned register_of[$];
    logic [31:0] value_of[$];
    longint unsigned setup_of[$];
    longint unsigned solve_cycle;
    longint unsigned window_end;
    int unsigned register;
    int unsigned wrong;
    int unsigned torn;

    env.irq_rise_cycle = 0;
    read_setups.delete();
    while (env.race_samples_seen + ReadsBefore < (event_index + 1) * WindowSamples)
      @(posedge env.clk);
    env.cycles(trial);

    // alternate reads until the set is pending and a few cycles after
    register = trial % 2;
    forever begin
      logic [31:0] data;
      env.reg_read(register == 0 ? REG_IQC_REJECT0 : REG_IQC_REJECT1, data);
      register_of.push_back(register);
      value_of.push_back(data);
      setup_of.push_back(read_setups.pop_front());
      register = 1 - register;
      if (env.irq_rise_cycle != 0 && env.cycle > env.irq_rise_cycle + ReadsAfter) break;
      if (env.race_samples_seen >= (event_index + 1) * WindowSamples &&
          env.cycle - env.race_window_end[event_index] > SolveLimit + 100) begin
        break;
      end
    end

    window_end  = env.race_window_end[event_index];
    solve_cycle = env.irq_rise_cycle - 2;
    env.check(env.irq_rise_cycle > window_end && solve_cycle - window_end <= SolveLimit, $sformatf(
              "trial %0d set %0d: pending %0d cycles after the window's last sample, at most %0d",
              trial,
              event_index,
              env.irq_rise_cycle != 0 ? solve_cycle - window_end : 0,
              SolveLimit
              ));
    solve_offsets[event_index].push_back(solve_cycle - window_end);

    wrong = 0;
    torn  = 0;
    foreach (value_of[k]) begin
      int offset;
      logic [31:0] wanted;
      offset = int'(setup_of[k]) - int'(solve_cycle);
      wanted = (offset >= 1) ? new_value[register_of[k]] : old_value[register_of[k]];
      if (offset >= -2 && offset <= 3) begin
        int key;
        key = edge_key(event_index, register_of[k], offset);
        edge_reads[key] = edge_reads.exists(key) ? edge_reads[key] + 1 : 1;
      end
      if (value_of[k] != wanted) begin
        wrong++;
        env.note($sformatf(
                 "trial %0d set %0d: IQC_REJECT%0d set up in %s read %h, expected %h (old %h, new %h)",
                 trial,
                 event_index,
                 register_of[k],
                 solve_relative(
                     offset
                 ),
                 value_of[k],
                 wanted,
                 old_value[register_of[k]],
                 new_value[register_of[k]]
                 ));
      end

      // a pair of neighbours with one register old and the other new
      if (k > 0) begin
        bit first_new;
        bit second_new;
        first_new  = value_of[k-1] == new_value[register_of[k-1]];
        second_new = value_of[k] == new_value[register_of[k]];
        if (first_new && !second_new) torn++;
        if (!first_new && second_new) begin
          int key;
          key = 10 * int'(event_index) + int'(register_of[k-1]);
          split_pairs[key] = split_pairs.exists(key) ? split_pairs[key] + 1 : 1;
        end
      end
    end
    wrong_reads += wrong;
    torn_pairs += torn;
    env.check(wrong == 0 && torn == 0 && value_of.size() != 0, $sformatf(
              "trial %0d set %0d: %0d back-to-back reads of IQC_REJECT0 and IQC_REJECT1 from %s, %0d against the setup cycle rule, %0d pairs with the later read older",
              trial,
              event_index,
              value_of.size(),
              solve_relative(
                  setup_of.size() != 0 ? int'(setup_of[0]) - int'(solve_cycle) : 0
              ),
              wrong,
              torn
              ));
  endtask

  // One trial from reset: both windows back to back, reads around each solve,
  // and IQC_SOLVED cleared between them so that irq_o rises again.
  task automatic trial(input int unsigned shift);
    logic [31:0] reset_value[2];
    reset_value = '{32'h0, 32'h0};
    env.reset_block(4);
    env.clear_race_marks();
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SOLVED));
    env.reg_write(REG_IQC_CTRL, EstimateOnly);
    env.push_race_samples(0, Windows * WindowSamples);

    read_around(shift, 0, reset_value, set_reject[0]);
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_SOLVED));
    env.cycles(4);
    env.check(!env.irq, $sformatf("trial %0d: irq_o low after IQC_SOLVED is cleared", shift));
    read_around(shift, 1, set_reject[0], set_reject[1]);

    env.wait_source_empty();
    env.reg_expect(REG_IQC_WINDOWS, 32'h2, 32'hffff_ffff, "two sets solved");
    env.reg_expect(REG_IQC_REJECT0, set_reject[1][0], 32'hffff_ffff,
                   "IQC_REJECT0 of the second set");
    env.reg_expect(REG_IQC_REJECT1, set_reject[1][1], 32'hffff_ffff,
                   "IQC_REJECT1 of the second set");
  endtask

  function automatic bit every_field_differs(input logic [31:0] a, input logic [31:0] b);
    for (int unsigned field = 0; field < 8; field++) begin
      if (a[4*field+:4] == b[4*field+:4]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic main();
    if (!load_vectors()) env.finish();
    for (int unsigned register = 0; register < 2; register++) begin
      env.check(set_reject[0][register] != 32'h0 && every_field_differs(
                set_reject[0][register], set_reject[1][register]), $sformatf(
                "IQC_REJECT%0d of the model: %h after the first set, %h after the second",
                register,
                set_reject[0][register],
                set_reject[1][register]
                ));
    end
    for (int unsigned shift = 0; shift < Trials; shift++) trial(shift);

    // every solve in the same cycle of its window, and the stream placed
    // so that both registers were read in c and c+1 of both solves and the
    // reads split across the change in both orders
    for (int unsigned w = 0; w < Windows; w++) begin
      bit same = 1'b1;
      foreach (solve_offsets[w][k]) same &= solve_offsets[w][k] == solve_offsets[w][0];
      env.check(same && solve_offsets[w].size() == Trials, $sformatf(
                "set %0d pending in the same cycle after its window in all %0d trials (c = L+%0d)",
                w,
                solve_offsets[w].size(),
                solve_offsets[w].size() != 0 ? solve_offsets[w][0] : 0
                ));
      for (int unsigned register = 0; register < 2; register++) begin
        for (int offset = -1; offset <= 2; offset++) begin
          env.check(edge_reads.exists(edge_key(w, register, offset)), $sformatf(
                    "set %0d: IQC_REJECT%0d read with its setup in %s",
                    w,
                    register,
                    solve_relative(
                        offset
                    )
                    ));
        end
        env.check(
            split_pairs.exists(10 * w + register), $sformatf(
            "set %0d: a back-to-back pair from IQC_REJECT%0d split across the change", w, register
            ));
      end
    end
    env.check(wrong_reads == 0 && torn_pairs == 0, $sformatf(
              "all trials: %0d reads against the rule, %0d pairs with the later read older",
              wrong_reads,
              torn_pairs
              ));
    env.finish();
  endtask
endmodule
