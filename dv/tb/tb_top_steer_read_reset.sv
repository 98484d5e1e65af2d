module tb_top_steer_read_reset;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned ResetLead = 30;  // picoseconds from rst_n falling to the clock edge
  localparam int unsigned ReportLimit = 10;
  localparam int unsigned ReadWaitLimit = 20_000;  // cycles from the push to the chosen read
  localparam logic [31:0] RingBase = 32'h9000_0000;

  // Every chain reads its steering word once per row, and a read takes one
  // address of every bank at once, so a request has HK_STEER_DEPTH read
  // cycles (specification, Forward substitution, and microarchitecture,
  // Steering reads).
  localparam int unsigned Points = 3;
  localparam int unsigned ReadCycles[Points] = '{1, 200, HK_STEER_DEPTH};

  int unsigned group[$];  // unflagged catalog requests that share one calibration
  logic [31:0] sample_state = 32'h3c6e_f372;

  `include "hk_tb_steer_pins.svh"

  // ---------------------------------------------------------------------------
  // STEERING TABLE
  // ---------------------------------------------------------------------------
  task automatic load_steering();
    env.reg_write(REG_TAB_ADDR, 32'h0001_0000);
    for (int unsigned k = 0; k < HK_STEER_WORDS; k++) begin
      steer_copy[k] = draw();
      env.reg_write(REG_TAB_DATA, steer_copy[k]);
    end
    env.reg_expect(REG_TAB_ADDR, 32'h0001_0000 | 32'(HK_STEER_WORDS), 32'hffff_ffff,
                   "TAB_ADDR after the steering table load");
  endtask

  // ---------------------------------------------------------------------------
  // RESET IN A STEERING READ OF THE SUBSTITUTION
  // ---------------------------------------------------------------------------
  // A fresh block with a random steering table runs one catalog request.
  // Cycles with a steering bank enabled for a read are counted from the
  // push, 1 ps after each rising edge. In the chosen one rst_n falls
  // ResetLead ps before the edge that ends it and rises three cycles
  // later. The request is abandoned and its record never written.
  task automatic cut_read(input int unsigned point, input int unsigned read_cycle);
    string what;
    longint unsigned push_cycle;
    longint unsigned edge_time;
    int unsigned reads;
    int unsigned hits_before;
    int unsigned dropped;
    logic [HK_LANES-1:0] read_banks;
    bit reached;
    what = $sformatf("reset in read cycle %0d of the substitution", read_cycle);
    env.note(what);

    env.reset_block(4);
    env.request_epoch();
    env.u_mem.clear_errors();
    load_steering();
    env.select_cal(env.catalog[group[point%group.size()]].cal);
    env.setup_ring(RingBase, 9);
    env.reg_write(REG_CTRL, 32'h1);
    env.push_catalog(group[point%group.size()], env.next_row_addr());
    push_cycle = env.cycle;

    // chosen read cycle
    reads = 0;
    reached = 1'b0;
    while (env.cycle - push_cycle < ReadWaitLimit) begin
      @(posedge env.clk);
      edge_time = $time + 2 * env.HalfPeriod;
      #1;
      if ((ram_en & ~ram_we) != '0) reads++;
      if (reads == read_cycle) begin
        reached = 1'b1;
        break;
      end
    end
    env.check(
        reached, $sformatf(
        "%s: %0d steering read cycles within %0d cycles of the push", what, reads, ReadWaitLimit));
    if (!reached) env.finish();
    env.note($sformatf(
             "%s: %0d cycles after the push, en_i %b we_i %b",
             what,
             env.cycle - push_cycle,
             ram_en,
             ram_we
             ));
    #(2 * env.HalfPeriod - ResetLead - 2);

    // the read on the pins, one picosecond before rst_n falls
    read_banks = ram_en & ~ram_we;
    env.check(read_banks != '0 && (ram_en & ram_we) == '0, $sformatf(
              "%s: steering banks enabled for a read %b, for a write %b, expected some and none",
              what,
              read_banks,
              ram_en & ram_we
              ));

    hits_before = env.reset_mid_request_hits;
    watch_done  = 1'b0;
    fork
      watch_pins(edge_time, what);
    join_none
    #1;
    env.rst_n = 1'b0;
    wait (watch_done);
    env.check(watch_faulted == '0, $sformatf(
              "%s: steering RAM pins from rst_n falling %0d ps before the edge to it (%0d events): addresses and data held, enables never rose, faulted banks %b",
              what,
              ResetLead,
              watch_events,
              watch_faulted
              ));
    env.cycles(3);
    @(negedge env.clk);
    env.rst_n = 1'b1;
    while (env.in_reset) @(posedge env.clk);
    env.check(env.reset_mid_request_hits == hits_before + 1, $sformatf(
              "%s fell with the request between its push and its record", what));
    dropped = env.drop_expected();
    env.request_epoch();
    env.check(dropped == 1, $sformatf("%s abandoned %0d of 1 expected record", what, dropped));

    read_steering(1'b0, 0, '0, what);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic main();
    env.watchdog_limit = 400_000;
    env.check($bits(env.u_dut.u_spec.g_bank[0].u_ram.wdata_i) == 32 && $bits(
              env.u_dut.u_spec.g_bank[0].u_ram.addr_i
              ) == HK_STEER_AW && HK_LANES * HK_STEER_DEPTH == HK_STEER_WORDS, $sformatf(
              "%0d steering banks of %0d words, 32-bit words", HK_LANES, HK_STEER_DEPTH));
    env.start_catalog(64);
    env.shared_cal_group_checked(group, 1);
    for (int unsigned point = 0; point < Points; point++) begin
      cut_read(point, ReadCycles[point]);
    end
    env.finish();
  endtask
endmodule
