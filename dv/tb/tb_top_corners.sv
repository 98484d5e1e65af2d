module tb_top_corners;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam logic [31:0] RingBase = 32'h9000_0000;  // the bench's ring for its own sequences
  localparam logic [IRQ_BITS-1:0] RequestIrqs = 10'h00f;
  localparam int unsigned DrainLimit = 300_000;  // cycles for the records of a step

  int unsigned normal_entry;
  int unsigned nonfinite_entry;
  int unsigned read_error_entry;
  int unsigned clamp_entry;
  int unsigned group[$];  // entries that share the calibration of normal_entry

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // First catalog entry whose model record has the flags under the mask.
  function automatic int find_entry(input logic [7:0] flags, input logic [7:0] mask,
                                    input bit read_error);
    foreach (env.catalog[k]) begin
      if (env.catalog[k].row < 0) continue;
      if ((env.catalog[k].error_beat != 32'hff) != read_error) continue;
      if ((record_flags(env.catalog[k].bits) & mask) == flags) return k;
    end
    return -1;
  endfunction

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask, input string what);
    env.reg_expect(addr, value, mask, what);
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic expect_error, input string what);
    logic error;
    int unsigned waits;
    env.u_apb.write(addr, data, error, waits);
    env.check(
        error == expect_error, $sformatf(
        "%s: write %h to %03h PSLVERR %0d, expected %0d", what, data, addr, error, expect_error));
  endtask

  task automatic expect_read_error(input logic [11:0] addr, input string what);
    logic [31:0] data;
    logic error;
    int unsigned waits;
    env.u_apb.read(addr, data, error, waits);
    env.check(error, $sformatf("%s: read of %03h PSLVERR %0d, expected 1", what, addr, error));
  endtask

  // Push that must be refused with exactly the given causes, which also sets
  // the PUSH_ERR interrupt bit and leaves the tag alone.
  task automatic refused_push(input logic [3:0] causes, input string what);
    logic [31:0] tag_before;
    env.reg_read(REG_REQ_TAG, tag_before);
    expect_write(REG_REQ_PUSH, 32'h3c00_0001, 1'b1, what);
    expect_reg(REG_PUSH_ERR, {28'h0, causes}, 32'hffff_ffff, {what, ", PUSH_ERR causes"});
    expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_PUSH_ERR), 32'(1 << IRQ_PUSH_ERR), {
               what, ", PUSH_ERR interrupt bit"});
    expect_reg(REG_REQ_TAG, tag_before, 32'hffff_ffff, {what, ", tag unchanged"});
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_PUSH_ERR));
  endtask

  function automatic logic [31:0] row_addr(input int unsigned k);
    return RowBase + 32'(k * 256);
  endfunction

  // ---------------------------------------------------------------------------
  // APB IN THE FIRST CYCLES AFTER RESET
  // ---------------------------------------------------------------------------
  // rst_n rises between the edges E0 and E1 and the block leaves reset at
  // E2. A transfer started after edge E<start> has its setup phase sampled
  // at E<start+1> and its access phase at E<start+2>, so start 0 has its
  // access phase in reset and must wait, start 1 has it in the first cycle
  // after reset and start 2 its setup phase there.
  task automatic apb_after_reset();
    for (int unsigned start = 0; start < 4; start++) begin
      logic [31:0] data;
      logic error;
      int unsigned waits;
      int unsigned expected;
      string text;
      env.reset_assert();
      env.cycles(3);
      fork
        begin
          @(negedge env.clk);
          env.rst_n = 1'b1;
        end
        begin
          repeat (start) @(posedge env.clk);
          env.u_apb.read(REG_ID, data, error, waits);
        end
      join
      // An access phase waits through reset, and one whose setup phase fell
      // in reset takes one more wait state (interface, Registers). Start 0
      // has one access cycle in reset plus that wait state, start 1 has the
      // wait state only.
      expected = (start == 0) ? 2 : (start == 1) ? 1 : 0;
      text = $sformatf(
          "ID read started after edge E%0d: %h PSLVERR %0d with %0d wait states",
          start,
          data,
          error,
          waits
      );
      env.check(data == ID_VALUE && !error && waits == expected, {
                text, $sformatf(", expected %0d", expected)});
      env.u_apb.write(REG_REQ_ADDR, row_addr(start), error, waits);
      env.check(!error && waits == 0, $sformatf(
                "REQ_ADDR write right after it: PSLVERR %0d with %0d wait states", error, waits));
      expect_reg(REG_REQ_ADDR, row_addr(start), 32'hffff_ffff, "REQ_ADDR read back");
      expect_reg(REG_STATUS, 32'(1 << STATUS_STAGED), 32'hffff_ffff,
                 "STATUS with the address staged");
      expect_reg(REG_IQC_CTRL, IQC_CTRL_RESET, 32'hffff_ffff, "IQC_CTRL reset value");
    end

    // a push as the first access, its setup phase in reset
    env.reset_assert();
    env.cycles(3);
    fork
      begin
        @(negedge env.clk);
        env.rst_n = 1'b1;
      end
      begin
        logic error;
        int unsigned waits;
        @(posedge env.clk);
        env.u_apb.write(REG_REQ_PUSH, 32'h3c00_0000, error, waits);
        env.check(error && waits == 1, $sformatf(
                  "push with its setup phase in reset: PSLVERR %0d with %0d wait states, expected 1",
                  error,
                  waits
                  ));
      end
    join
    expect_reg(REG_PUSH_ERR, 32'h0000_000c, 32'hffff_ffff, "PUSH_ERR: disabled, nothing staged");
    env.request_epoch();
  endtask

  // ---------------------------------------------------------------------------
  // PUSH RULES
  // ---------------------------------------------------------------------------
  task automatic push_rules();
    env.fresh_block(9);
    env.reg_write(REG_CTRL, 32'h0);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_PUSH_ERR));
    refused_push(4'b1100, "push, queue disabled and no address staged");
    env.reg_write(REG_REQ_ADDR, row_addr(0) + 32'h20);
    refused_push(4'b1010, "push, queue disabled and address misaligned");
    env.reg_write(REG_CTRL, 32'h1);
    refused_push(4'b0010, "push, address misaligned");
    expect_reg(REG_STATUS, 32'(1 << STATUS_STAGED), 32'(1 << STATUS_STAGED),
               "misaligned address still staged");
    env.reg_write(REG_REQ_ADDR, row_addr(1) + 32'h10);
    refused_push(4'b0010, "push, replaced address misaligned");
    env.reg_write(REG_CTRL, 32'h0);
    env.reg_write(REG_REQ_ADDR, row_addr(1));
    refused_push(4'b1000, "push, queue disabled");
    env.reg_write(REG_CTRL, 32'h1);
    env.select_cal(env.catalog[normal_entry].cal);
    env.push_catalog(normal_entry, row_addr(2));
    expect_reg(REG_STATUS, 32'h0, 32'(1 << STATUS_STAGED), "address consumed by the push");
    expect_reg(REG_REQ_TAG, 32'h1, 32'hffff_ffff, "REQ_TAG after one push");
    refused_push(4'b0100, "push, no address staged");
    env.wait_all("push rules", DrainLimit);
    env.check_irq(10'(1 << IRQ_DONE), 10'(1 << IRQ_PUSH_ERR), RequestIrqs,
                  "DONE set, only PUSH_ERR enabled");
    env.reg_write(REG_IRQ_ENABLE, 32'(RequestIrqs));
    env.check_irq(10'(1 << IRQ_DONE), RequestIrqs, RequestIrqs, "DONE enabled");
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_DONE));
    env.check_irq('0, RequestIrqs, 10'h3ff, "DONE cleared");
  endtask

  // ---------------------------------------------------------------------------
  // FLAGGED REQUESTS AND ERROR RESPONSES
  // ---------------------------------------------------------------------------
  // Each request alone into an idle block: the record is the model's, the
  // flag interrupt follows the record, and the latency equals that of the
  // unflagged request.
  task automatic flagged_requests();
    int unsigned entries[$];
    longint unsigned normal_latency;
    entries = {normal_entry, nonfinite_entry, read_error_entry, clamp_entry};
    env.fresh_block(9);
    env.monitor_consume = 1'b1;
    foreach (entries[j]) begin
      int unsigned k;
      logic [7:0] flags;
      k = entries[j];
      env.select_cal(env.catalog[k].cal);
      env.reg_write(REG_IRQ_STATUS, 32'h3ff);
      env.push_catalog(k, row_addr(10 + j));
      env.wait_all(env.catalog[k].name, DrainLimit);
      flags = record_flags(env.catalog[k].bits);
      env.check_irq(10'((1 << IRQ_DONE) | ((flags != 0) << IRQ_REQ_FLAGGED)), RequestIrqs,
                    RequestIrqs, $sformatf("after %s (flags %02h)", env.catalog[k].name, flags));
      if (j == 0) normal_latency = env.seen_all[env.seen_all.size()-1].latency;
      env.check(env.seen_all[env.seen_all.size()-1].latency == normal_latency, $sformatf(
                "%s, flags %02h: latency %0d cycles, unflagged request %0d",
                env.catalog[k].name,
                flags,
                env.seen_all[env.seen_all.size()-1].latency,
                normal_latency
                ));
    end

    // write error response: the record still counts and WRITE_ERR is set
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.u_mem.write_resp[env.accepted_rows.size()] = RESP_SLVERR;
    env.select_cal(env.catalog[normal_entry].cal);
    env.push_catalog(normal_entry, row_addr(20));
    env.wait_all("write error response", DrainLimit);
    env.check(env.seen[env.seen.size()-1].resp == RESP_SLVERR, $sformatf(
              "record answered with BRESP %b", env.seen[env.seen.size()-1].resp));
    env.monitor_consume = 1'b0;
    env.check_ring_wr("after the write error");
    env.check_irq(10'((1 << IRQ_DONE) | (1 << IRQ_WRITE_ERR)), RequestIrqs, RequestIrqs,
                  "after the write error response");
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_PUSH_ERR));
    env.check_irq(10'((1 << IRQ_DONE) | (1 << IRQ_WRITE_ERR)), 10'(1 << IRQ_PUSH_ERR), 10'h3ff,
                  "line low with only PUSH_ERR enabled");
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_WRITE_ERR));
    env.check_irq(10'(1 << IRQ_DONE), 10'(1 << IRQ_PUSH_ERR), 10'h3ff,
                  "WRITE_ERR cleared alone, DONE kept");
    env.reg_write(REG_IRQ_ENABLE, 32'(RequestIrqs));
  endtask

  // ---------------------------------------------------------------------------
  // BACK-TO-BACK PUSHES INTO AN IDLE BLOCK
  // ---------------------------------------------------------------------------
  task automatic back_to_back();
    int unsigned first;
    env.fresh_block(9);
    env.monitor_consume = 1'b1;
    env.select_cal(env.catalog[normal_entry].cal);
    first = env.seen_all.size();
    for (int unsigned j = 0; j < 8 && j < group.size(); j++) begin
      env.push_catalog(group[j], row_addr(30 + j));
    end
    env.wait_all("back-to-back pushes", DrainLimit);
    env.monitor_consume = 1'b0;
    env.report_latency("back_to_back_idle", first, env.seen_all.size() - first, 0);
  endtask

  // ---------------------------------------------------------------------------
  // TABLE AND RING ACCESS WHILE BUSY
  // ---------------------------------------------------------------------------
  // Refused from the push until the write response of the last record,
  // which the memory holds back here for 300 cycles after WLAST.
  task automatic access_while_busy();
    logic [31:0] cal_word;
    logic [31:0] steer_word;
    int unsigned wlasts;
    env.fresh_block(9);
    env.select_cal(env.catalog[normal_entry].cal);
    cal_word = env.model_cal_word(env.catalog[normal_entry].cal, 0);
    steer_word = env.steer_words[0];
    env.u_mem.write_latency = 300;
    wlasts = env.u_mem.wlast_log.size();
    env.push_catalog(normal_entry, row_addr(40));
    // TAB_ADDR itself stays writable, as the model reads the interface
    expect_write(REG_TAB_ADDR, 32'h0, 1'b0, "TAB_ADDR write with a request queued");
    expect_write(REG_TAB_DATA, ~cal_word, 1'b1, "TAB_DATA write with a request queued");
    expect_read_error(REG_TAB_DATA, "TAB_DATA read with a request queued");
    expect_write(REG_RING_BASE, 32'h4000_0000, 1'b1, "RING_BASE write with a request queued");
    expect_write(REG_RING_LOG, 32'h2, 1'b1, "RING_LOG write with a request queued");
    while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
    env.cycles(20);
    env.check(env.seen.size() == 0, "write response still held after WLAST");
    expect_write(REG_TAB_DATA, ~cal_word, 1'b1,
                 "TAB_DATA write after WLAST before the write response");
    expect_write(REG_RING_LOG, 32'h2, 1'b1, "RING_LOG write after WLAST before the write response");
    env.wait_all("access while busy", DrainLimit);
    env.u_mem.write_latency = 4;
    expect_reg(REG_RING_BASE, RingBase, 32'hffff_ffff, "RING_BASE unchanged");
    expect_reg(REG_RING_LOG, 32'd9, 32'hffff_ffff, "RING_LOG unchanged");
    expect_reg(REG_TAB_ADDR, 32'h0000_0000, 32'hffff_ffff,
               "TAB_ADDR as written, no advance on the refused accesses");
    env.reg_write(REG_TAB_ADDR, 32'h0);
    expect_reg(REG_TAB_DATA, cal_word, 32'hffff_ffff, "calibration word 0 unchanged");
    env.reg_write(REG_TAB_ADDR, 32'h0001_0000);
    expect_reg(REG_TAB_DATA, steer_word, 32'hffff_ffff, "steering word 0 unchanged");
  endtask

  // ---------------------------------------------------------------------------
  // FULL QUEUE UNDER A FULL RING OR WREADY HELD LOW
  // ---------------------------------------------------------------------------
  // Three runs: a one-record ring that the host does not consume, WREADY
  // held low with a 2^9-record ring that the monitor empties, and both. The
  // writer waits while the ring is full (interface, Results), so with WREADY
  // high exactly one record is written and its result credit returns, and
  // with WREADY low no credit returns. Two more requests then hold the two
  // credits, and the next one waits for the lanes with its row fetched,
  // which stops further fetches (specification, Queue and fetch, Lane
  // ownership). The rest stay in the queue.
  task automatic full_queue(input bit ring_held, input bit wready_held);
    int unsigned pushed;
    int unsigned popped;
    int unsigned written;
    int unsigned expected_popped;
    logic [31:0] status;
    string what;
    what = ring_held && wready_held ? "one-record ring held, WREADY low" :
        ring_held ? "one-record ring held" : "WREADY low";
    written = wready_held ? 0 : 1;
    expected_popped = written + RESULT_CREDITS + 1;
    env.fresh_block(ring_held ? 0 : 9);
    env.select_cal(env.catalog[normal_entry].cal);
    env.monitor_consume = !ring_held;
    env.u_mem.w_ready_hold = wready_held;
    pushed = 0;
    // Fill the queue, and fill it again whenever a request leaves, until it
    // has stayed full for 20000 cycles.
    forever begin
      env.reg_read(REG_STATUS, status);
      if (status[7:0] < QUEUE_DEPTH && pushed < QUEUE_DEPTH + 8) begin
        env.push_catalog(group[pushed%group.size()], row_addr(100 + pushed));
        pushed++;
        continue;
      end
      env.cycles(20_000);
      env.reg_read(REG_STATUS, status);
      if (status[7:0] == QUEUE_DEPTH || pushed >= QUEUE_DEPTH + 8) break;
    end
    popped = pushed - status[7:0];
    env.check(status[7:0] == QUEUE_DEPTH && popped == expected_popped, $sformatf(
              "%s: %0d pushes accepted, %0d queued after 20000 cycles, %0d left the queue (%0d expected)",
              what,
              pushed,
              status[7:0],
              popped,
              expected_popped
              ));
    env.check(env.seen.size() == written, $sformatf(
              "%s: %0d records completed, %0d expected", what, env.seen.size(), written));
    env.check_ring_wr({"full queue, ", what});
    env.place_row(row_addr(99), env.catalog[normal_entry].row, 32'hff);
    env.reg_write(REG_REQ_ADDR, row_addr(99));
    refused_push(4'b0001, {"push into the full queue, ", what});
    expect_reg(REG_STATUS, 32'(1 << STATUS_STAGED) | 32'(QUEUE_DEPTH),
               32'(1 << STATUS_STAGED) | 32'hff, {what, ", queue still full, address kept staged"});

    // release WREADY, then the host frees the ring of one slot per record
    env.u_mem.w_ready_hold = 1'b0;
    if (ring_held) begin
      env.cycles(2_000);
      env.check(env.seen.size() == 1, $sformatf(
                "%s, then WREADY high: %0d record written to the ring of one", what, env.seen.size()
                ));
      env.monitor_consume = 1'b1;
      env.write_ring_rd(env.seen.size());
    end
    env.wait_all({"full queue drained, ", what}, DrainLimit);
    env.monitor_consume = 1'b0;
    env.check(env.seen.size() == pushed, $sformatf(
              "%s: every tag written exactly once in order, %0d records for %0d pushes",
              what,
              env.seen.size(),
              pushed
              ));
    env.check_ring_wr({"full queue drained, ", what});
  endtask

  // ---------------------------------------------------------------------------
  // RESET IN MID-TRAFFIC
  // ---------------------------------------------------------------------------
  // Reset hits at a chosen point, then the block must be at its reset
  // values and run requests normally, with tags from 0 and the steering
  // table kept.
  task automatic reset_mid_traffic(input int unsigned point);
    string names[4];
    int unsigned dropped;
    int unsigned wlasts;
    names = '{
        "during the row reads",
        "during the lane work",
        "with WREADY low and a record offered",
        "between WLAST and the write response"
    };
    env.fresh_block(9);
    env.select_cal(env.catalog[normal_entry].cal);
    if (point == 2) env.u_mem.w_ready_hold = 1'b1;
    if (point == 3) env.u_mem.write_latency = 400;
    wlasts = env.u_mem.wlast_log.size();
    for (int unsigned j = 0; j < 3; j++) env.push_catalog(group[j%group.size()], row_addr(200 + j));
    case (point)
      0: while (env.u_mem.ar_log.size() <= env.ar_base) @(posedge env.clk);
      1: begin
        while (env.u_mem.read_log.size() < env.read_base + HK_ROW_BURSTS) @(posedge env.clk);
        env.cycles(1000);
      end
      2: while (!env.wvalid) @(posedge env.clk);
      default: while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
    endcase
    env.cycles(3);
    env.reset_assert();
    env.cycles(5);
    env.u_mem.w_ready_hold  = 1'b0;
    env.u_mem.write_latency = 4;
    env.reset_release();
    while (env.in_reset) @(posedge env.clk);
    dropped = env.drop_expected();
    env.note($sformatf("reset %s abandoned %0d expected records", names[point], dropped));
    env.request_epoch();
    env.check(dropped != 0, $sformatf("reset %s came before the last record", names[point]));
    expect_reg(REG_STATUS, 32'h0, 32'hffff_ffff, {"STATUS after reset ", names[point]});
    expect_reg(REG_RING_WR, 32'h0, 32'hffff_ffff, "RING_WR after reset");
    expect_reg(REG_REQ_TAG, 32'h0, 32'hffff_ffff, "REQ_TAG after reset");
    expect_reg(REG_CTRL, 32'h0, 32'hffff_ffff, "CTRL after reset");
    expect_reg(REG_IRQ_STATUS, 32'h0, 32'hffff_ffff, "IRQ_STATUS after reset");
    env.cycles(500);
    env.check(env.u_mem.ar_log.size() == env.ar_base, "no read issued after the reset");

    // normal operation, steering table as loaded before the reset
    env.setup_ring(RingBase, 9);
    env.reg_write(REG_CTRL, 32'h1);
    env.select_cal(env.catalog[normal_entry].cal);
    for (int unsigned j = 0; j < 2; j++) env.push_catalog(group[j%group.size()], row_addr(210 + j));
    env.wait_all({"after the reset ", names[point]}, DrainLimit);
  endtask

  // ---------------------------------------------------------------------------
  // RESET BETWEEN THE TWO PUSH WORDS
  // ---------------------------------------------------------------------------
  task automatic reset_between_push_words();
    env.fresh_block(9);
    env.place_row(row_addr(300), env.catalog[normal_entry].row, 32'hff);
    env.reg_write(REG_REQ_ADDR, row_addr(300));
    env.reset_block(3);
    env.request_epoch();
    env.reg_write(REG_CTRL, 32'h1);
    refused_push(4'b0100, "push word after a reset that followed the address word");
    refused_push(4'b0100, "the push repeated");
    env.cycles(1000);
    env.check(env.u_mem.ar_log.size() == env.ar_base, "no row read after the refused pushes");

    // queue enabled and an address staged before the reset, the address
    // staged again after it and the queue left disabled
    env.reg_write(REG_REQ_ADDR, row_addr(300));
    expect_reg(REG_CTRL, 32'h1, 32'hffff_ffff, "CTRL before the second reset");
    expect_reg(REG_STATUS, 32'(1 << STATUS_STAGED), 32'hffff_ffff,
               "STATUS before the second reset");
    env.reset_block(3);
    env.request_epoch();
    refused_push(4'b1100, "push after a reset that followed CTRL and the address word");
    env.reg_write(REG_REQ_ADDR, row_addr(300));
    refused_push(4'b1000, "push with the address staged again and the queue not enabled again");
    expect_reg(REG_STATUS, 32'(1 << STATUS_STAGED), 32'hffff_ffff,
               "address kept staged, nothing queued");
    env.cycles(1000);
    env.check(env.u_mem.ar_log.size() == env.ar_base,
              "no row read after the pushes to the disabled queue");
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic main();
    int found;
    env.u_mem.max_reads = HK_MAX_READS;
    env.start_test(64);
    apb_after_reset();

    env.run_script("host_directed", 1'b0);
    found = find_entry(8'h00, 8'hff, 1'b0);
    env.require_entry(found >= 0, $sformatf("an unflagged row (entry %0d)", found));
    normal_entry = found;
    found = find_entry(8'h01, 8'h01, 1'b0);
    env.require_entry(found >= 0, $sformatf("a row with row_nonfinite (entry %0d)", found));
    nonfinite_entry = found;
    found = find_entry(8'h02, 8'h02, 1'b1);
    env.require_entry(found >= 0, $sformatf("a row with a read error (entry %0d)", found));
    read_error_entry = found;
    found = find_entry(8'h04, 8'h05, 1'b0);
    env.require_entry(found >= 0, $sformatf("a row with pivot_clamp (entry %0d)", found));
    clamp_entry = found;
    // the control sequences use unflagged requests that share one calibration
    foreach (env.catalog[k]) begin
      if (env.catalog[k].cal == env.catalog[normal_entry].cal && env.catalog[k].row >= 0 &&
          env.catalog[k].error_beat == 32'hff && record_flags(
              env.catalog[k].bits
          ) == 8'h00) begin
        group.push_back(k);
      end
    end
    env.check(group.size() >= 8, $sformatf(
              "%0d unflagged catalog requests share calibration %0d",
              group.size(),
              env.catalog[normal_entry].cal
              ));

    push_rules();
    flagged_requests();
    back_to_back();
    access_while_busy();
    full_queue(1'b1, 1'b1);
    full_queue(1'b1, 1'b0);
    full_queue(1'b0, 1'b1);
    for (int unsigned point = 0; point < 4; point++) reset_mid_traffic(point);
    reset_between_push_words();
    env.finish();
  endtask
endmodule
