module tb_top_axi_order;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RingBase = 32'h9000_0000;
  localparam logic [31:0] WrapRingBase = 32'hffff_ffc0;
  localparam int unsigned Stall = 3_000;  // cycles a channel is held
  localparam int unsigned DrainLimit = 100_000;  // cycles for the records of a step

  int unsigned group[$];  // unflagged catalog requests that share one calibration

  // ---------------------------------------------------------------------------
  // WRITE CHANNEL RULES
  // ---------------------------------------------------------------------------
  // Checked in every cycle out of reset from the ports alone (interface, AXI4
  // manager and Results). The writer has one record in flight, so neither
  // the address nor the data of a record is offered before the write
  // response of the one before it. It offers a record's address and data in
  // the same cycle, and W beats only belong to a record whose address is
  // offered or accepted. Counts start again at every reset.
  bit watch_writes = 1'b0;
  int unsigned aw_done;  // AW handshakes since reset
  int unsigned w_done;  // W bursts ended by WLAST since reset
  int unsigned b_done;  // B handshakes since reset
  int unsigned w_beat;
  bit aw_held;
  bit w_held;
  longint unsigned aw_offer[$];  // first AWVALID cycle of each record since reset
  longint unsigned w_offer[$];  // first WVALID cycle of each record since reset
  int unsigned records_paired;
  int unsigned write_rule_failures = 0;
  int unsigned rule_failures[4] = '{default: 0};
  string rule_names[4] = '{
      "address offered with a record in flight",
      "data offered with a record in flight",
      "data without its address",
      "address and data not offered together"
  };
  longint unsigned write_cycles_checked = 0;
  longint unsigned records_compared = 0;

  function automatic void write_rule(input int unsigned rule, input bit ok, input string what);
    if (ok) return;
    write_rule_failures++;
    rule_failures[rule]++;
    if (rule_failures[rule] <= 3) env.check(1'b0, {rule_names[rule], ": ", what});
  endfunction

  function automatic void clear_write_counts();
    aw_done = 0;
    w_done  = 0;
    b_done  = 0;
    w_beat  = 0;
    aw_held = 1'b0;
    w_held  = 1'b0;
    aw_offer.delete();
    w_offer.delete();
    records_paired = 0;
  endfunction

  initial clear_write_counts();

  always @(posedge env.clk) begin
    if (!watch_writes || env.in_reset) begin
      clear_write_counts();
    end else begin
      write_cycles_checked++;

      // first offers
      if (env.awvalid && !aw_held) aw_offer.push_back(env.cycle);
      if (env.wvalid && !w_held && w_beat == 0) w_offer.push_back(env.cycle);

      // one record in flight
      write_rule(0, !env.awvalid || aw_done == b_done, $sformatf(
                 "AWVALID for record %0d with %0d write responses since reset", aw_done, b_done));
      write_rule(1, !env.wvalid || w_done == b_done, $sformatf(
                 "WVALID for record %0d with %0d write responses since reset", w_done, b_done));

      // data only for an address given
      write_rule(2, !env.wvalid || aw_done > w_done || (env.awvalid && aw_done == w_done),
                 $sformatf(
                 "W beat %0d of record %0d with %0d addresses accepted and AWVALID %0d",
                 w_beat,
                 w_done,
                 aw_done,
                 env.awvalid
                 ));

      // address and data offered together
      while (records_paired < aw_offer.size() && records_paired < w_offer.size()) begin
        write_rule(3, aw_offer[records_paired] == w_offer[records_paired], $sformatf(
                   "record %0d since reset: first AWVALID in cycle %0d, first WVALID in cycle %0d",
                   records_paired,
                   aw_offer[records_paired],
                   w_offer[records_paired]
                   ));
        records_paired++;
        records_compared++;
      end

      // handshakes
      aw_held = env.awvalid && !env.awready;
      w_held  = env.wvalid && !env.wready;
      if (env.awvalid && env.awready) aw_done++;
      if (env.wvalid && env.wready) begin
        if (env.wlast) begin
          w_done++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (env.bvalid && env.bready) b_done++;
    end
  end

  task automatic push_group(input int unsigned count);
    for (int unsigned j = 0; j < count; j++) begin
      env.push_catalog(group[(env.test_row_count+j)%group.size()], env.next_row_addr());
    end
  endtask

  // ---------------------------------------------------------------------------
  // WRITE ORDER CHOSEN BY THE SUBORDINATE
  // ---------------------------------------------------------------------------
  // AXI4 lets a subordinate wait for the whole write data before it takes
  // the address, or for the address before it takes any data, and a
  // manager must wait for neither (interface, AXI4 manager: the write data
  // of a record may be offered before its address is accepted). The ring
  // of four records at 0xffffffc0 wraps to address 0 and back to its base
  // within the six records.
  task automatic write_orders();
    int unsigned first;
    env.fresh_block(9);
    env.setup_ring(WrapRingBase, 2);
    env.select_cal(env.catalog[group[0]].cal);
    env.monitor_consume = 1'b1;

    env.u_mem.aw_after_data = 1'b1;
    first = env.u_mem.write_log.size();
    push_group(3);
    env.wait_all("AWREADY only after the whole record", DrainLimit);
    env.u_mem.aw_after_data = 1'b0;
    for (int unsigned k = first; k < env.u_mem.write_log.size(); k++) begin
      env.check(env.u_mem.write_log[k].wlast_cycle < env.u_mem.write_log[k].aw_cycle, $sformatf(
                "record %0d: WLAST in cycle %0d before AW in cycle %0d",
                k - first,
                env.u_mem.write_log[k].wlast_cycle,
                env.u_mem.write_log[k].aw_cycle
                ));
    end

    env.u_mem.w_after_address = 1'b1;
    first = env.u_mem.write_log.size();
    push_group(3);
    env.wait_all("WREADY only after the address", DrainLimit);
    env.u_mem.w_after_address = 1'b0;
    for (int unsigned k = first; k < env.u_mem.write_log.size(); k++) begin
      env.check(env.u_mem.write_log[k].aw_cycle < env.u_mem.write_log[k].wlast_cycle, $sformatf(
                "record %0d: AW in cycle %0d before WLAST in cycle %0d",
                k - first,
                env.u_mem.write_log[k].aw_cycle,
                env.u_mem.write_log[k].wlast_cycle
                ));
    end
    env.monitor_consume = 1'b0;
    env.check_ring_wr("write orders");
  endtask

  // ---------------------------------------------------------------------------
  // LONG STALLS ON EACH CHANNEL
  // ---------------------------------------------------------------------------
  // Each channel in turn is held for 3000 cycles at the point where the
  // block waits on it. The block must keep its valid and payload (the
  // protocol checker watches that), keep RREADY high with a read
  // outstanding, count no record before its response, and give the
  // model's records once the channel moves.
  task automatic hold_channel(input int unsigned channel);
    string names[5];
    int unsigned wlasts;
    int unsigned reads;
    int unsigned ars;
    int unsigned responses;
    logic [31:0] ring_wr;
    names = '{"AR", "R", "AW", "W", "B"};
    wlasts = env.u_mem.wlast_log.size();
    reads = env.u_mem.read_log.size();
    ars = env.u_mem.ar_log.size();
    responses = env.seen.size();
    case (channel)
      0: env.u_mem.ar_ready_pct = 0;
      1: env.u_mem.r_valid_pct = 0;
      2: env.u_mem.aw_ready_pct = 0;
      3: env.u_mem.w_ready_hold = 1'b1;
      default: env.u_mem.b_valid_pct = 0;
    endcase
    push_group(2);
    case (channel)
      0: while (!env.arvalid) @(posedge env.clk);
      1: while (env.u_mem.ar_log.size() == ars) @(posedge env.clk);
      2: while (!env.awvalid) @(posedge env.clk);
      3: while (!env.wvalid) @(posedge env.clk);
      default: while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
    endcase
    env.cycles(Stall);
    case (channel)
      0:
      env.check(env.arvalid && env.u_mem.read_log.size() == reads, $sformatf(
                "ARREADY held %0d cycles: ARVALID %0d, %0d bursts read",
                Stall,
                env.arvalid,
                env.u_mem.read_log.size() - reads
                ));
      1:
      env.check(env.rready && env.u_mem.read_log.size() == reads, $sformatf(
                "RVALID held %0d cycles: RREADY %0d, %0d bursts read",
                Stall,
                env.rready,
                env.u_mem.read_log.size() - reads
                ));
      2:
      env.check(env.awvalid, $sformatf("AWREADY held %0d cycles: AWVALID %0d", Stall, env.awvalid));
      3:
      env.check(env.wvalid && env.u_mem.wlast_log.size() == wlasts, $sformatf(
                "WREADY held %0d cycles: WVALID %0d", Stall, env.wvalid));
      default: ;
    endcase
    if (channel == 4) begin
      env.reg_read(REG_RING_WR, ring_wr);
      env.check(env.seen.size() == responses && ring_wr[15:0] == 16'(responses), $sformatf(
                "BVALID held %0d cycles: RING_WR %0d, write responses %0d",
                Stall,
                ring_wr[15:0],
                responses
                ));
    end
    env.u_mem.set_backpressure(100);
    env.u_mem.w_ready_hold = 1'b0;
    env.wait_all({names[channel], " channel held"}, DrainLimit);
  endtask

  task automatic long_stalls();
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.monitor_consume = 1'b1;
    for (int unsigned channel = 0; channel < 5; channel++) hold_channel(channel);
    env.monitor_consume = 1'b0;
    env.check_ring_wr("long stalls");
  endtask

  // ---------------------------------------------------------------------------
  // RESET WITH A RECORD'S DATA ACCEPTED AND ITS ADDRESS NOT
  // ---------------------------------------------------------------------------
  // The subordinate holds AWREADY low, so the record's W beats are taken
  // and its address waits. A reset there abandons it, and the block must
  // come back at its reset values and run the next requests bit for bit.
  task automatic reset_address_pending();
    int unsigned wlasts;
    int unsigned dropped;
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.u_mem.aw_ready_pct = 0;
    wlasts = env.u_mem.wlast_log.size();
    push_group(2);
    while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
    env.cycles(20);
    env.check(env.awvalid, "AWVALID held after WLAST with AWREADY low");
    env.reset_assert();
    env.cycles(4);
    env.u_mem.set_backpressure(100);
    env.reset_release();
    while (env.in_reset) @(posedge env.clk);
    dropped = env.drop_expected();
    env.request_epoch();
    env.check(dropped == 2, $sformatf("reset abandoned %0d of 2 expected records", dropped));
    env.reg_expect(REG_STATUS, 32'h0, 32'hffff_ffff, "STATUS after the reset");
    env.reg_expect(REG_RING_WR, 32'h0, 32'hffff_ffff, "RING_WR after the reset");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hffff_ffff, "IRQ_STATUS after the reset");
    env.cycles(300);
    env.check(
        env.u_mem.ar_log.size() == env.ar_base && env.u_mem.write_log.size() == env.write_base,
        "no read or write after the reset");
    env.check(aw_offer.size() == 0 && w_offer.size() == 0, $sformatf(
              "abandoned record not offered again: %0d AW and %0d W offers after the reset",
              aw_offer.size(),
              w_offer.size()
              ));
    env.setup_ring(RingBase, 9);
    env.reg_write(REG_CTRL, 32'h1);
    env.select_cal(env.catalog[group[0]].cal);
    push_group(2);
    env.wait_all("requests after the reset", DrainLimit);
    env.check(env.seen.size() == 2, $sformatf(
              "%0d records after the reset, 2 expected", env.seen.size()));
    env.check_ring_wr("after the reset with an address pending");
  endtask

  // ---------------------------------------------------------------------------
  // FAST MEMORY
  // ---------------------------------------------------------------------------
  // The other tests use a 64-cycle memory. Here the first R beat follows
  // its AR handshake by one cycle and BVALID follows WLAST at once, so row
  // beats arrive while the later bursts of the row are still being
  // requested, first with every channel ready and then with random gaps.
  task automatic fast_memory();
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.u_mem.read_latency = 0;
    env.u_mem.write_latency = 0;
    env.monitor_consume = 1'b1;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        env.u_mem.set_seed(7);
        env.u_mem.set_backpressure(50);
      end
      for (int unsigned j = 0; j < 6; j++) begin
        env.wait_queue(1'b1, 0, 50_000);
        push_group(1);
      end
      env.wait_all(pass ? "fast memory with random gaps" : "fast memory", DrainLimit);
    end
    env.monitor_consume = 1'b0;
    env.u_mem.set_backpressure(100);
    env.u_mem.read_latency  = 64;
    env.u_mem.write_latency = 4;
    env.check_ring_wr("fast memory");
  endtask

  // ---------------------------------------------------------------------------
  // LATENCY WITH LATE WRITE RESPONSES
  // ---------------------------------------------------------------------------
  // The bound holds with the ring not full, the write channel ready and each
  // write response up to 64 cycles after its WLAST (specification, Latency
  // bound). The queue is kept full, so every request waits for the lanes
  // and for a result credit that a late response returns.
  localparam int unsigned LateResponse = 64;
  localparam int unsigned StreamRequests = 16;

  task automatic late_responses();
    int unsigned first;
    longint unsigned slowest;
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.u_mem.write_latency = LateResponse;
    env.monitor_consume = 1'b1;
    first = env.seen_all.size();
    for (int unsigned j = 0; j < StreamRequests; j++) begin
      env.wait_queue(1'b1, 0, 50_000);
      push_group(1);
    end
    env.wait_all("late write responses", DrainLimit);
    env.monitor_consume = 1'b0;
    env.u_mem.write_latency = 4;
    slowest = 0;
    for (int unsigned k = env.write_base; k < env.u_mem.write_log.size(); k++) begin
      longint unsigned wait_cycles;
      wait_cycles = env.u_mem.write_log[k].b_cycle - env.u_mem.write_log[k].wlast_cycle;
      if (wait_cycles > slowest) slowest = wait_cycles;
    end
    env.check(slowest == LateResponse, $sformatf(
              "slowest write response %0d cycles after its WLAST, the bound allows %0d",
              slowest,
              LateResponse
              ));
    env.report_latency("late_responses", first, env.seen_all.size() - first, 0);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic main();
    env.start_catalog(64);
    env.shared_cal_group_checked(group, 3);
    watch_writes = 1'b1;
    write_orders();
    fast_memory();
    long_stalls();
    reset_address_pending();
    late_responses();
    env.check(write_rule_failures == 0 && records_compared == env.seen_all.size() + 1, $sformatf(
              "write channels: %0d cycles, %0d records offered (%0d answered, one abandoned by the reset), failures %0d, %0d, %0d, %0d",
              write_cycles_checked,
              records_compared,
              env.seen_all.size(),
              rule_failures[0],
              rule_failures[1],
              rule_failures[2],
              rule_failures[3]
              ));
    env.finish();
  endtask
endmodule
