module tb_top_ring_counters;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam logic [31:0] RingBase = 32'h8000_0000;
  localparam int unsigned RingLog = 15;  // largest ring
  localparam int unsigned RingSize = 1 << RingLog;
  localparam int unsigned CountWrap = 1 << 16;  // RING_WR, RING_RD and tags are 16 bits
  localparam int unsigned Waiting = 5_000;  // cycles that must pass with no record written
  localparam longint unsigned RunLimit = 64'd20_000_000;  // cycles to reach a ring stop

  int unsigned group[$];
  int unsigned wlasts_before;

  function automatic logic [31:0] status_word(input int unsigned queued,
                                              input int unsigned in_flight);
    return 32'((in_flight << 8) | queued);
  endfunction

  function automatic logic [31:0] ring_address(input int unsigned n);
    return RingBase + 32'(HK_RECORD_BYTES * (n % RingSize));
  endfunction

  // Pushes until the given number of requests since reset, each as soon as
  // the queue has room. Each catalog request keeps a row address of its
  // own, so a queued row is never overwritten.
  task automatic push_until(input int unsigned total);
    while (env.accepted_rows.size() < total) begin
      int unsigned k;
      env.wait_queue(1'b1, 0, 50_000);
      k = env.accepted_rows.size() % group.size();
      env.push_catalog(group[k], RowBase + 32'(k * 256));
    end
  endtask

  // Record n as written: address and tag against the ring rule and the tag
  // count (interface, Results; specification, Queue and fetch).
  task automatic record_at(input int unsigned n, input string what);
    if (n >= env.seen.size()) begin
      env.check(1'b0, $sformatf("%s: record %0d not written", what, n));
      return;
    end
    env.check(env.seen[n].addr == ring_address(n) && record_tag(env.seen[n].bits) == 16'(n),
              $sformatf(
              "%s: record %0d at %h with tag %0d, expected %h and tag %0d",
              what,
              n,
              env.seen[n].addr,
              record_tag(
                  env.seen[n].bits
              ),
              ring_address(
                  n
              ),
              16'(n)
              ));
  endtask

  // The writer stopped at a full ring: exactly stop records written, the
  // next one held, one more holding the other credit, one fetched and one
  // queued (specification, Lane ownership).
  task automatic ring_stop(input int unsigned stop, input string what);
    env.wait_records(stop, RunLimit);
    env.cycles(Waiting);
    env.check(env.seen.size() == stop && env.u_mem.wlast_log.size() - wlasts_before == stop,
              $sformatf(
              "%s: %0d records written and %0d WLAST after %0d quiet cycles, %0d expected",
              what,
              env.seen.size(),
              env.u_mem.wlast_log.size() - wlasts_before,
              Waiting,
              stop
              ));
    env.reg_expect(REG_STATUS, status_word(1, 3), 32'h0000_ffff, {
                   what, ", STATUS: one request queued, three in flight"});
    env.reg_expect(REG_RING_WR, 32'(stop % CountWrap), 32'hffff_ffff, {what, ", RING_WR"});
    env.reg_expect(REG_REQ_TAG, 32'((stop + 4) % CountWrap), 32'hffff_ffff, {what, ", REQ_TAG"});
  endtask

  // ---------------------------------------------------------------------------
  // RECORD COUNT PAST 2^16
  // ---------------------------------------------------------------------------
  // A ring of 2^15 records with RING_RD left at 0 takes records 0 to 32767
  // and holds record 32768, for which n - RING_RD is 2^15. RING_RD = 32768
  // then lets records up to 65535 go and holds record 65536, for which
  // n - RING_RD modulo 2^16 is 0 - 32768, again 2^15, while RING_WR has
  // wrapped to 0. RING_RD = 0 releases it. Each record goes to
  // RING_BASE + 32 * (n mod 2^15) with tag n mod 2^16 (interface, Results).
  // Nothing shortens the count, since n and the tag only step by one per
  // record and per push, so the test runs 65,552 requests at the proof size.
  task automatic main();
    env.start_catalog(16);
    env.shared_cal_group_checked(group, 2);
    env.record_verbose = 1'b0;
    env.fresh_block(9);
    env.setup_ring(RingBase, RingLog);
    env.reg_expect(REG_RING_LOG, 32'(RingLog), 32'hffff_ffff, "RING_LOG 15");
    env.select_cal(env.catalog[group[0]].cal);
    wlasts_before = env.u_mem.wlast_log.size();

    push_until(RingSize + 4);
    ring_stop(RingSize, "ring of 2^15, RING_RD 0");
    record_at(RingSize - 1, "last record before the first ring stop");

    env.write_ring_rd(RingSize);
    push_until(CountWrap + 4);
    ring_stop(CountWrap, "ring of 2^15, RING_RD 0x8000, record count at 2^16");
    record_at(RingSize, "first record after RING_RD 0x8000");
    record_at(CountWrap - 1, "last record before the count wraps");

    env.write_ring_rd(0);
    push_until(CountWrap + 16);
    env.wait_all("record count past 2^16", 100_000);
    record_at(CountWrap, "first record past 2^16");
    record_at(CountWrap + 15, "last record of the test");
    env.check(env.seen.size() == CountWrap + 16, $sformatf(
              "%0d records since reset, %0d expected", env.seen.size(), CountWrap + 16));
    env.reg_expect(REG_STATUS, 32'h0, 32'h0000_ffff, "STATUS empty past 2^16 records");
    env.reg_expect(REG_RING_WR, 32'd16, 32'hffff_ffff, "RING_WR 16 after 65,552 records");
    env.reg_expect(REG_REQ_TAG, 32'd16, 32'hffff_ffff, "REQ_TAG 16 after 65,552 pushes");
    env.check_ring_wr("record count past 2^16");
    env.note($sformatf("%0d records checked against the model", env.records_matched));
    env.check(env.records_matched == CountWrap + 16 && env.records_mismatched == 0, $sformatf(
              "records equal to the model: %0d, different: %0d",
              env.records_matched,
              env.records_mismatched
              ));
    env.finish();
  endtask
endmodule
