module tb_top_ring;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam logic [31:0] RingBase = 32'h9000_0400;
  localparam int unsigned Waiting = 20_000;  // cycles that must pass with no record written

  int unsigned group[$];

  function automatic logic [31:0] status_word(input int unsigned queued,
                                              input int unsigned in_flight);
    return 32'((in_flight << 8) | queued);
  endfunction

  // ---------------------------------------------------------------------------
  // RING FULL THROUGH THE 16-BIT WRAP OF RING_RD
  // ---------------------------------------------------------------------------
  // With RING_RD = 0xfffd and a four-record ring, n - RING_RD modulo 2^16 is
  // 3 for record 0 and 4 for record 1, so record 0 is written and the writer
  // then waits (interface, Results). Request 1 holds its record and request
  // 2 the other result credit, request 3 is fetched and waits for a credit
  // before its lane work, and request 4 stays queued because a fetched row
  // waits (specification, Queue and fetch and Lane ownership). RING_RD = 0
  // then releases them all, with ring addresses modulo four.
  task automatic ring_wrap();
    int unsigned wlasts;
    env.fresh_block(2);
    env.setup_ring(RingBase, 2);
    env.select_cal(env.catalog[group[0]].cal);
    env.write_ring_rd(16'hfffd);
    wlasts = env.u_mem.wlast_log.size();
    for (int unsigned j = 0; j < 5; j++) begin
      env.push_catalog(group[j%group.size()], RowBase + 32'(j * 256));
    end
    env.wait_records(1, 20_000);
    env.cycles(Waiting);
    env.check(env.seen.size() == 1 && env.u_mem.wlast_log.size() == wlasts + 1, $sformatf(
              "RING_RD 0xfffd, ring of four: %0d record written, %0d WLAST, after %0d cycles (1 expected)",
              env.seen.size(),
              env.u_mem.wlast_log.size() - wlasts,
              Waiting
              ));
    env.reg_expect(REG_STATUS, status_word(1, 3), 32'h0000_ffff,
                   "STATUS: one request queued, three in flight behind the full ring");
    env.reg_expect(REG_RING_WR, 32'h1, 32'hffff_ffff, "RING_WR with the ring full");
    env.monitor_consume = 1'b1;
    env.write_ring_rd(0);
    env.wait_records(5, 50_000);
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0, $sformatf(
              "ring released: %0d records still expected", env.expect_queue.size()));
    env.reg_expect(REG_STATUS, 32'h0, 32'h0000_ffff, "STATUS empty after the ring drained");
    env.check_ring_wr("ring wrap drained");
  endtask

  // ---------------------------------------------------------------------------
  // RING_RD AHEAD OF THE RECORDS BY ONE
  // ---------------------------------------------------------------------------
  // RING_RD = 0xffff with a one-record ring makes n - RING_RD = 1 for record
  // 0 already, so not even the first record may be written.
  task automatic ring_ahead();
    int unsigned wlasts;
    env.fresh_block(0);
    env.setup_ring(RingBase, 0);
    env.select_cal(env.catalog[group[0]].cal);
    env.write_ring_rd(16'hffff);
    wlasts = env.u_mem.wlast_log.size();
    env.push_catalog(group[0], RowBase);
    env.cycles(Waiting);
    env.check(env.u_mem.wlast_log.size() == wlasts && env.seen.size() == 0, $sformatf(
              "RING_RD 0xffff, ring of one: %0d records written after %0d cycles (none expected)",
              env.u_mem.wlast_log.size() - wlasts,
              Waiting
              ));
    env.reg_expect(REG_STATUS, status_word(0, 1), 32'h0000_ffff,
                   "STATUS: the request in flight, its record held");
    env.write_ring_rd(0);
    env.wait_records(1, 20_000);
    env.check(env.expect_queue.size() == 0, "record written once RING_RD caught up");
    env.check_ring_wr("ring of one");
  endtask

  // ---------------------------------------------------------------------------
  // DECODE ERRORS
  // ---------------------------------------------------------------------------
  // DECERR is a response other than OKAY as much as SLVERR: on a row beat it
  // sets read_error and the beat's data is used as it is, on a record it
  // sets WRITE_ERR and RING_WR still counts the record (specification,
  // Calibration; interface, Results).
  task automatic decode_errors();
    int found;
    logic [31:0] row_addr;
    found = env.read_error_entry();
    if (found < 0) return;
    env.fresh_block(9);
    env.select_cal(env.catalog[found].cal);
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    for (int unsigned j = 0; j < 2; j++) begin
      row_addr = RowBase + 32'h1000 + 32'(j * 256);
      env.place_row(row_addr, env.catalog[found].row, 32'hff);
      // the error beat of the catalog entry answers DECERR instead of SLVERR
      env.u_mem.read_resp[(row_addr+32'(env.catalog[found].error_beat*(HK_AXI_DATA_W/8)))>>4] =
          2'b11;
      if (j == 1) env.u_mem.write_resp[env.accepted_rows.size()] = 2'b11;
      env.reg_write(REG_REQ_ADDR, row_addr);
      env.push_catalog_staged(found, row_addr);
      env.wait_records(env.accepted_rows.size(), 20_000);
    end
    env.check(env.expect_queue.size() == 0 && env.seen[1].resp == 2'b11, $sformatf(
              "DECERR on a row beat and on a record: %0d records still expected, BRESP %b",
              env.expect_queue.size(),
              env.seen[1].resp
              ));
    env.check_irq(10'((1 << IRQ_DONE) | (1 << IRQ_WRITE_ERR) | (1 << IRQ_REQ_FLAGGED)), 10'h00f,
                  10'h00f, "DONE, WRITE_ERR and REQ_FLAGGED after the DECERR responses");
    env.check_ring_wr("DECERR on a record");
  endtask

  task automatic main();
    env.start_catalog(64);
    env.shared_cal_group_checked(group, 5);
    ring_wrap();
    ring_ahead();
    decode_errors();
    env.finish();
  endtask
endmodule
