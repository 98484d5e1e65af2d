module tb_top_rule_solver_busy;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] EstimateOnly = 32'h0000_0e02;  // estimate, WLOG 14
  localparam int BusyFrom = 5;  // cycles from the last sample to the busy bit (interface)
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound
  localparam int unsigned ReadsBefore = 8;  // cycles of reads before the last sample

  // setup cycle of the last read, and the rising edges of irq_o
  longint unsigned read_setup_cycle = 0;
  int unsigned irq_rises = 0;
  logic irq_before = 1'b0;

  always @(posedge env.clk) begin
    if (env.psel && !env.penable && !env.pwrite) read_setup_cycle = env.cycle;
    if (env.irq && !irq_before) irq_rises++;
    irq_before = env.irq;
  end

  // ---------------------------------------------------------------------------
  // ONE WINDOW
  // ---------------------------------------------------------------------------
  // IQC_STATUS bit 1 is set from the fifth cycle after a window's last
  // sample L is on the ADC ports until its set becomes pending, and a read
  // returns the register as it was in its setup cycle (interface,
  // Registers). The set becomes pending in cycle E, the last cycle whose
  // reads show bit 1 set. A read set up in E+1 or later shows bit 1 clear,
  // bit 0 set, the new reject reasons and IQC_SOLVED, and irq_o, with only
  // IQC_SOLVED enabled, rises in E+2 (interface, Interrupts). Reads go back
  // to back, so their setup cycles are two apart, and the window is sent
  // from reset in every trial, so the trials repeat cycle for cycle. Two
  // trials one cycle apart read only IQC_STATUS and give E. Each later
  // trial reads another register in planned cycles around E and IQC_STATUS
  // in the others.
  typedef struct {
    int unsigned trial;
    logic [11:0] addr;
    int          offset;  // setup cycle minus L
    logic [31:0] value;
  } read_t;

  read_t reads[$];
  int irq_offsets[$];  // irq_o rise minus L, by trial
  int unsigned trials = 0;

  task automatic trial(input int unsigned shift, input logic [11:0] plan[int]);
    int last_planned;
    bit pending_seen;
    int first_pending;
    longint unsigned window_end;
    int unsigned planned_done;

    last_planned = 0;
    foreach (plan[offset]) if (offset > last_planned) last_planned = offset;
    env.reset_block(4);
    env.clear_race_marks();
    irq_rises = 0;
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SOLVED));
    env.reg_write(REG_IQC_CTRL, EstimateOnly);
    env.push_race_samples(0, WindowSamples);
    while (env.race_samples_seen + ReadsBefore < WindowSamples) @(posedge env.clk);
    env.cycles(shift);

    pending_seen  = 1'b0;
    first_pending = 0;
    planned_done  = 0;
    forever begin
      logic [11:0] addr;
      logic [31:0] value;
      int offset;
      // the next read is set up two cycles after the last one
      addr = REG_IQC_STATUS;
      window_end = env.race_window_end[0];
      if (window_end != 0) begin
        offset = int'(read_setup_cycle + 2) - int'(window_end);
        if (plan.exists(offset)) addr = plan[offset];
      end
      env.reg_read(addr, value);
      window_end = env.race_window_end[0];
      if (window_end == 0) continue;
      offset = int'(read_setup_cycle) - int'(window_end);
      reads.push_back('{trial: trials, addr: addr, offset: offset, value: value});
      if (addr != REG_IQC_STATUS) begin
        planned_done++;
        env.check(plan.exists(offset) && plan[offset] == addr, $sformatf(
                  "trial %0d: read of %03h set up in L+%0d as planned", trials, addr, offset));
      end
      if (addr == REG_IQC_STATUS && value[0] && !pending_seen) begin
        pending_seen  = 1'b1;
        first_pending = offset;
      end
      if (pending_seen && offset >= first_pending + 6 && offset >= last_planned + 2) break;
      if (env.cycle - window_end > SolveLimit + 400) break;
    end
    env.cycles(4);

    env.check(pending_seen && planned_done == plan.num(), $sformatf(
              "trial %0d: set pending %0d, %0d of %0d planned reads",
              trials,
              pending_seen,
              planned_done,
              plan.num()
              ));
    env.check(irq_rises == 1, $sformatf("trial %0d: irq_o rose %0d times", trials, irq_rises));
    irq_offsets.push_back(int'(env.irq_rise_cycle) - int'(env.race_window_end[0]));
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, $sformatf(
                   "trial %0d: one set solved", trials));
    trials++;
  endtask

  // Value that a read set up offset cycles after L must show
  function automatic logic [31:0] expected_value(input logic [11:0] addr, input int offset,
                                                 input int pending_at);
    logic [31:0] solved_bits;
    solved_bits = 32'(1 << IRQ_IQC_SOLVED);
    if (env.race_reject_word(0, 0) != 0 || env.race_reject_word(0, 1) != 0) begin
      solved_bits |= 32'(1 << IRQ_IQC_REJECT);
    end
    case (addr)
      REG_IQC_STATUS: return (offset < BusyFrom) ? 32'h0 : (offset <= pending_at) ? 32'h2 : 32'h1;
      REG_IRQ_STATUS: return (offset <= pending_at) ? 32'h0 : solved_bits;
      REG_IQC_REJECT0: return (offset <= pending_at) ? 32'h0 : env.race_reject_word(0, 0);
      REG_IQC_REJECT1: return (offset <= pending_at) ? 32'h0 : env.race_reject_word(0, 1);
      default: return 32'hx;
    endcase
  endfunction

  function automatic string register_name(input logic [11:0] addr);
    case (addr)
      REG_IQC_STATUS:  return "IQC_STATUS";
      REG_IRQ_STATUS:  return "IRQ_STATUS";
      REG_IQC_REJECT0: return "IQC_REJECT0";
      REG_IQC_REJECT1: return "IQC_REJECT1";
      default:         return "?";
    endcase
  endfunction

  // Planned trials: the three registers in turn, from E or from E-1 on
  localparam int unsigned PlanCount = 6;
  localparam logic [11:0] PlanRegisters[3] = '{REG_IRQ_STATUS, REG_IQC_REJECT0, REG_IQC_REJECT1};

  // The first race window, whose set the model solves with every reason
  // but the phase.
  task automatic main();
    logic [11:0] plan[int];
    int pending_at;
    int parity;
    int unsigned wrong;
    int unsigned edge_reads[int];
    int unsigned solve_reads[2];
    bit loaded;
    loaded = env.load_race_samples();
    loaded &= env.load_race_sets();
    if (!loaded) env.finish();
    env.check(env.race_reject_word(0, 0) != 0 && env.race_reject_word(0, 1) != 0,
              "race set 0 rejects a channel in each reject register");

    // E from IQC_STATUS alone, as the last setup cycle that shows bit 1
    plan.delete();
    trial(0, plan);
    parity = ((reads[0].offset % 2) + 2) % 2;  // of the setup cycles with no shift
    trial(1, plan);
    pending_at = -1;
    foreach (reads[k])
      if (reads[k].value[1] && reads[k].offset > pending_at) pending_at = reads[k].offset;
    solve_reads = '{0, 0};
    foreach (reads[k])
      if (reads[k].offset - pending_at inside {0, 1}) solve_reads[reads[k].offset-pending_at]++;
    env.note($sformatf("set pending in cycle L+%0d", pending_at));
    env.check(
        pending_at >= BusyFrom && pending_at <= int'(SolveLimit) && solve_reads[0] != 0 &&
                  solve_reads[1] != 0,
        $sformatf(
        "set pending in cycle L+%0d, busy from L+%0d and within %0d cycles, IQC_STATUS read in E and E+1",
        pending_at,
        BusyFrom,
        SolveLimit
        ));
    if (pending_at < BusyFrom) env.finish();

    // Each register read in E-1 to E+4 over the six trials
    for (int unsigned number = 0; number < PlanCount; number++) begin
      int first;
      first = (number < 3) ? 0 : -1;
      plan.delete();
      for (int unsigned k = 0; k < 3; k++) begin
        plan[pending_at+first+2*int'(k)] = PlanRegisters[(number+k)%3];
      end
      trial((((pending_at + first - parity) % 2) + 2) % 2, plan);
    end

    // every read against E
    wrong = 0;
    foreach (reads[k]) begin
      logic [31:0] expected;
      int offset;
      offset   = reads[k].offset;
      expected = expected_value(reads[k].addr, offset, pending_at);
      if (offset >= BusyFrom - 1 && offset <= BusyFrom && reads[k].addr == REG_IQC_STATUS) begin
        edge_reads[offset] = edge_reads.exists(offset) ? edge_reads[offset] + 1 : 1;
      end
      if (offset >= pending_at - 1 && offset <= pending_at + 1 || reads[k].addr != REG_IQC_STATUS) begin
        env.check(reads[k].value === expected, $sformatf(
                  "trial %0d: %s set up in E%s%0d is %h, expected %h",
                  reads[k].trial,
                  register_name(
                      reads[k].addr
                  ),
                  offset >= pending_at ? "+" : "-",
                  offset >= pending_at ? offset - pending_at : pending_at - offset,
                  reads[k].value,
                  expected
                  ));
      end else if (reads[k].value !== expected) begin
        wrong++;
        if (wrong <= 10) begin
          env.note($sformatf(
                   "trial %0d: IQC_STATUS set up in L+%0d is %h, expected %h",
                   reads[k].trial,
                   offset,
                   reads[k].value,
                   expected
                   ));
        end
      end
    end
    env.check(wrong == 0, $sformatf(
              "%0d reads in %0d trials from %0d cycles before the last sample, %0d other IQC_STATUS reads against the busy and pending rule",
              reads.size(),
              trials,
              ReadsBefore,
              wrong
              ));
    env.check(edge_reads.exists(BusyFrom - 1) && edge_reads.exists(BusyFrom), $sformatf(
              "reads set up in cycles L+%0d and L+%0d, around the start of the busy bit",
              BusyFrom - 1,
              BusyFrom
              ));
    foreach (irq_offsets[t]) begin
      env.check(
          irq_offsets[t] == pending_at + 2, $sformatf(
          "trial %0d: irq_o rises in L+%0d, expected E+2 = L+%0d", t, irq_offsets[t], pending_at + 2
          ));
    end
    env.finish();
  endtask
endmodule
