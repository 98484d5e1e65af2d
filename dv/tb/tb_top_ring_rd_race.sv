module tb_top_ring_rd_race;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam int Before = 5;  // probes from this many cycles before the reference check
  localparam int After = 3;
  localparam int unsigned Held = 2_000;  // cycles a held record must stay unoffered

  typedef enum int {
    PROBE_NONE,
    PROBE_CLOSE,  // RING_RD written ahead, taking the space away
    PROBE_OPEN    // RING_RD written up to n, giving the space
  } probe_e;

  int unsigned group[$];

  // setup cycles of the writes that matter and the first offer of a record,
  // in the cycle count of the logs
  longint unsigned push_setup = 0;
  longint unsigned ring_rd_setup = 0;
  longint unsigned aw_first = 0;
  longint unsigned w_first = 0;
  bit watch_offer = 1'b0;

  always @(posedge env.clk) begin
    if (env.write_setup(REG_REQ_PUSH)) push_setup = env.cycle;
    if (env.write_setup(REG_RING_RD)) ring_rd_setup = env.cycle;
    if (watch_offer && env.awvalid && aw_first == 0) aw_first = env.cycle;
    if (watch_offer && env.wvalid && w_first == 0) w_first = env.cycle;
  end

  task automatic ring_rd_write(input int unsigned value);
    logic error;
    int unsigned waits;
    env.u_apb.write(REG_RING_RD, 32'(value), error, waits);
    env.check(!error, $sformatf("RING_RD write of %0d without PSLVERR", value));
    env.note_ring_rd(value);
  endtask

  // One trial from reset with a one-record ring. Record 0 is written and
  // consumed or not, then request 1 is pushed and its record is the one
  // probed. PROBE_CLOSE starts with RING_RD = 1, so record 1 has its place,
  // and writes RING_RD = 2, so n - RING_RD is 0xffff and the writer waits
  // (interface, Results). PROBE_OPEN starts with RING_RD = 0, so record 1
  // waits, and writes RING_RD = 1. The probe has its setup cycle at about
  // the given offset from that of the push. The trials are cycle for cycle
  // the same up to the probe. Offsets are returned from the push's setup
  // cycle, and a record never offered gives -1.
  task automatic trial(input probe_e kind, input int offset, output int probe_offset,
                       output int offer_offset, output int data_offset);
    env.fresh_block(0);
    env.select_cal(env.catalog[group[0]].cal);
    env.push_catalog(group[0], RowBase);
    env.wait_records(1, 20_000);
    ring_rd_write(kind == PROBE_OPEN ? 0 : 1);
    aw_first = 0;
    w_first = 0;
    watch_offer = 1'b1;
    env.push_catalog(group[1], RowBase + 32'h100);
    probe_offset = -1;
    if (kind != PROBE_NONE) begin
      while (env.cycle + 1 < push_setup + longint'(offset)) @(posedge env.clk);
      ring_rd_write(kind == PROBE_CLOSE ? 2 : 1);
      probe_offset = int'(ring_rd_setup - push_setup);
    end
    env.cycles(Held);
    offer_offset = (aw_first != 0) ? int'(aw_first - push_setup) : -1;
    data_offset  = (w_first != 0) ? int'(w_first - push_setup) : -1;
    watch_offer  = 1'b0;
  endtask

  // A record held by RING_RD ahead of it goes once RING_RD is written back
  // to its n. The writer checks for space in every cycle while it waits, and
  // the value written counts from the cycle after the write's setup cycle,
  // so the record is offered two cycles after that setup cycle.
  task automatic release_held(input string what);
    longint unsigned setup;
    watch_offer = 1'b1;
    ring_rd_write(1);
    setup = ring_rd_setup;
    env.cycles(20);
    env.check(aw_first == setup + 2 && w_first == setup + 2, $sformatf(
              "%s: RING_RD written back to 1 in setup cycle %0d, record offered with AWVALID in %0d and WVALID in %0d, expected %0d",
              what,
              setup,
              aw_first,
              w_first,
              setup + 2
              ));
    watch_offer = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // The reference trial gives the cycle K in which record 1 is offered with
  // room in the ring, so the writer checks for space in K-1 (interface,
  // Where requests meet). A RING_RD write decided in setup cycle s counts
  // from s+1. A write that takes the space away holds the record exactly
  // when s < K-1. A write that gives the space lets the record go in K when
  // s < K-1, and in s+2 otherwise, since the writer then checks again in
  // every cycle. Each probe is swept over the cycles around K-1.
  task automatic main();
    int reference;
    int probe;
    int offer;
    int data;
    int unsigned failures;
    bit covered;
    bit close_seen[int];
    bit open_seen[int];
    env.start_catalog(16);
    env.shared_cal_group_checked(group, 2);

    trial(PROBE_NONE, 0, probe, reference, data);
    env.check(reference > 0 && data == reference, $sformatf(
              "reference: record 1 offered with AWVALID %0d and WVALID %0d cycles after its push",
              reference,
              data
              ));
    env.wait_all("reference trial", 20_000);
    trial(PROBE_NONE, 0, probe, offer, data);
    env.check(
        offer == reference, $sformatf(
        "trials repeat cycle for cycle: record 1 offered at %0d, first trial %0d", offer, reference
        ));
    env.wait_all("second reference trial", 20_000);

    // RING_RD written ahead of the record
    failures = 0;
    for (int offset = reference - 1 - Before; offset <= reference - 1 + After; offset++) begin
      bit held_expected;
      trial(PROBE_CLOSE, offset, probe, offer, data);
      held_expected = probe < reference - 1;
      close_seen[probe-(reference-1)] = 1'b1;
      if (held_expected) begin
        if (offer != -1 || data != -1) failures++;
        env.check(offer == -1 && data == -1, $sformatf(
                  "RING_RD 2 in setup cycle %0d, writer checks in %0d: record 1 must wait, AWVALID at %0d, WVALID at %0d",
                  probe,
                  reference - 1,
                  offer,
                  data
                  ));
        if (offer == -1) release_held($sformatf("probe at %0d", probe));
      end else begin
        if (offer != reference || data != reference) failures++;
        env.check(offer == reference && data == reference, $sformatf(
                  "RING_RD 2 in setup cycle %0d, writer checks in %0d: record 1 offered at %0d, AWVALID at %0d, WVALID at %0d",
                  probe,
                  reference - 1,
                  reference,
                  offer,
                  data
                  ));
      end
      env.wait_all($sformatf("RING_RD ahead at %0d", probe), 20_000);
    end
    covered = close_seen.exists(-1) && close_seen.exists(0) && close_seen.exists(1);
    env.check(covered && failures == 0, $sformatf(
              "RING_RD written ahead in the cycle before, of and after the check: %0d, %0d, %0d, %0d disagreements",
              close_seen.exists(
                  -1
              ),
              close_seen.exists(
                  0
              ),
              close_seen.exists(
                  1
              ),
              failures
              ));

    // RING_RD written up to the record
    failures = 0;
    for (int offset = reference - 1 - Before; offset <= reference - 1 + After; offset++) begin
      int expected;
      trial(PROBE_OPEN, offset, probe, offer, data);
      expected = (probe < reference - 1) ? reference : probe + 2;
      open_seen[probe-(reference-1)] = 1'b1;
      if (offer != expected || data != expected) failures++;
      env.check(offer == expected && data == expected, $sformatf(
                "RING_RD 1 in setup cycle %0d, writer checks in %0d: record 1 offered at %0d, AWVALID at %0d, WVALID at %0d",
                probe,
                reference - 1,
                expected,
                offer,
                data
                ));
      env.wait_all($sformatf("RING_RD up to the record at %0d", probe), 20_000);
    end
    covered = open_seen.exists(-1) && open_seen.exists(0) && open_seen.exists(1);
    env.check(covered && failures == 0, $sformatf(
              "RING_RD written up to the record in the cycle before, of and after the check: %0d, %0d, %0d, %0d disagreements",
              open_seen.exists(
                  -1
              ),
              open_seen.exists(
                  0
              ),
              open_seen.exists(
                  1
              ),
              failures
              ));
    env.check_ring_wr("RING_RD races");
    env.finish();
  endtask
endmodule
