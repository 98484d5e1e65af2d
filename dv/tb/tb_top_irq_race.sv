module tb_top_irq_race;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam int unsigned Trials = 12;
  localparam logic [IRQ_BITS-1:0] ClearBits = 10'((1 << IRQ_DONE) | (1 << IRQ_WRITE_ERR));

  int unsigned normal_entry;
  longint unsigned clear_setup_cycle = 0;

  // setup cycle of the last IRQ_STATUS write, in the cycle count of the
  // memory's logs
  longint unsigned enable_setup_cycle = 0;

  always @(posedge env.clk) begin
    if (env.write_setup(REG_IRQ_STATUS)) clear_setup_cycle = env.cycle;
    if (env.write_setup(REG_IRQ_ENABLE)) enable_setup_cycle = env.cycle;
  end

  // irq_o in every cycle, to time the status bits from the line
  longint unsigned irq_rise_cycle = 0;
  longint unsigned irq_fall_cycle = 0;
  logic            irq_seen = 1'b0;

  always @(posedge env.clk) begin
    if (env.irq && !irq_seen) irq_rise_cycle = env.cycle;
    if (!env.irq && irq_seen) irq_fall_cycle = env.cycle;
    irq_seen = env.irq;
  end

  // A write of one to DONE and WRITE_ERR decided in cycle s clears them in
  // cycle s+1, and a write response in cycle c sets them in cycle c+1, so
  // the bits stay set exactly when c >= s (interface, Registers and Where
  // requests meet). Each trial starts the clearing write a different number
  // of cycles after WLAST, so the response falls before, in and after its
  // setup cycle. Every other trial answers SLVERR.
  task automatic main();
    int unsigned outcomes[int];
    env.start_test(64);
    env.run_script("host_directed", 1'b0);
    normal_entry = 0;
    foreach (env.catalog[k]) begin
      if (env.catalog[k].row >= 0 && env.catalog[k].error_beat == 32'hff && record_flags(
              env.catalog[k].bits
          ) == 8'h00) begin
        normal_entry = k;
        break;
      end
    end
    env.require_entry(env.unflagged_entry(normal_entry), "an unflagged request with a row");
    env.fresh_block(9);
    env.select_cal(env.catalog[normal_entry].cal);
    env.reg_write(REG_IRQ_ENABLE, 32'(ClearBits));
    for (int unsigned trial = 0; trial < Trials; trial++) begin
      int unsigned wlasts;
      int unsigned responses;
      longint unsigned response_cycle;
      int delta;
      logic error;
      int unsigned waits;
      logic [IRQ_BITS-1:0] expected;
      env.reg_write(REG_IRQ_STATUS, 32'h3ff);
      wlasts = env.u_mem.wlast_log.size();
      responses = env.u_mem.write_log.size();
      if (trial % 2 == 1) env.u_mem.write_resp[env.accepted_rows.size()] = RESP_SLVERR;
      env.push_catalog(normal_entry, RowBase + 32'(trial * 256));
      while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
      env.cycles(trial);
      env.u_apb.write(REG_IRQ_STATUS, 32'(ClearBits), error, waits);
      env.check(!error, "IRQ_STATUS write without PSLVERR");
      env.wait_records(env.accepted_rows.size(), 10_000);
      response_cycle = env.u_mem.write_log[responses].b_cycle;
      delta = int'(response_cycle) - int'(clear_setup_cycle);
      expected = (delta >= 0) ? 10'((1 << IRQ_DONE) | ((trial % 2) << IRQ_WRITE_ERR)) : '0;
      if (outcomes.exists(delta)) outcomes[delta]++;
      else outcomes[delta] = 1;
      env.note($sformatf(
               "trial %0d: write response in cycle %0d, clearing write decided in cycle %0d",
               trial,
               response_cycle,
               clear_setup_cycle
               ));
      env.check_irq(expected, ClearBits, ClearBits, $sformatf(
                    "response %0d cycles after the clearing write's setup cycle, BRESP %s",
                    delta,
                    trial % 2 ? "SLVERR" : "OKAY"
                    ));
    end
    // The line alone times both updates. A write response in cycle c sets
    // DONE in cycle c+1 and the registered line rises in cycle c+2, and a
    // clearing write decided in cycle s clears it in cycle s+1 and the line
    // falls in cycle s+2.
    begin
      int unsigned responses;
      logic error;
      int unsigned waits;
      longint unsigned response_cycle;
      env.reg_write(REG_IRQ_STATUS, 32'h3ff);
      env.cycles(10);
      responses = env.u_mem.write_log.size();
      env.push_catalog(normal_entry, RowBase + 32'(Trials * 256));
      env.wait_records(env.accepted_rows.size(), 10_000);
      env.cycles(10);
      response_cycle = env.u_mem.write_log[responses].b_cycle;
      env.check(irq_rise_cycle == response_cycle + 2, $sformatf(
                "write response in cycle %0d, irq_o rises in cycle %0d, expected %0d",
                response_cycle,
                irq_rise_cycle,
                response_cycle + 2
                ));
      env.u_apb.write(REG_IRQ_STATUS, 32'(ClearBits), error, waits);
      env.cycles(10);
      env.check(irq_fall_cycle == clear_setup_cycle + 2, $sformatf(
                "clearing write decided in cycle %0d, irq_o falls in cycle %0d, expected %0d",
                clear_setup_cycle,
                irq_fall_cycle,
                clear_setup_cycle + 2
                ));

      // the same for an enable: DONE set, its enable written
      env.reg_write(REG_IRQ_ENABLE, 32'h0);
      env.push_catalog(normal_entry, RowBase + 32'((Trials + 1) * 256));
      env.wait_records(env.accepted_rows.size(), 10_000);
      env.cycles(10);
      env.check(!env.irq, "irq_o low with DONE set and not enabled");
      env.u_apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_DONE), error, waits);
      env.cycles(10);
      env.check(irq_rise_cycle == enable_setup_cycle + 2, $sformatf(
                "enabling write decided in cycle %0d, irq_o rises in cycle %0d, expected %0d",
                enable_setup_cycle,
                irq_rise_cycle,
                enable_setup_cycle + 2
                ));
    end
    env.check_race_offsets(
        outcomes,
        "trials with the response one cycle before, in and one cycle after the setup cycle");
    env.finish();
  endtask
endmodule
