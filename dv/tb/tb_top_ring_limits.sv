module tb_top_ring_limits;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RingBase = 32'h9000_0000;
  localparam logic [31:0] TopBase = 32'hffff_ffc0;  // last two records of the address space
  localparam logic [31:0] TopRow = 32'hffff_ff80;  // last aligned row below the ring
  localparam logic [1:0] RespExokay = 2'b01;
  localparam int unsigned Waiting = 5_000;  // cycles that must pass with no record written

  int unsigned group[$];  // unflagged catalog requests that share one calibration

  function automatic logic [31:0] status_word(input int unsigned queued,
                                              input int unsigned in_flight);
    return 32'((in_flight << 8) | queued);
  endfunction

  // ---------------------------------------------------------------------------
  // RING AT THE TOP OF THE ADDRESS SPACE
  // ---------------------------------------------------------------------------
  // Records go to RING_BASE + 32 * (n mod 2^RING_LOG) in 32-bit addresses,
  // so a four-record ring at 0xffffffc0 wraps to address 0 (interface,
  // Results). The first row lies just below the ring.
  task automatic top_of_space();
    env.fresh_block(2);
    env.setup_ring(TopBase, 2);
    env.select_cal(env.catalog[group[0]].cal);
    env.monitor_consume = 1'b1;
    if (HK_ROW_BURSTS * HK_BURST_BYTES <= 64) env.push_catalog(group[0], TopRow);
    else env.push_catalog(group[0], env.next_row_addr());
    for (int unsigned j = 1; j < 6; j++) begin
      env.wait_queue(1'b1, 0, 20_000);
      env.push_catalog(group[j%group.size()], env.next_row_addr());
    end
    env.wait_records(6, 50_000);
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0 && env.seen.size() == 6, $sformatf(
              "ring at %h: %0d of 6 records, %0d still expected",
              TopBase,
              env.seen.size(),
              env.expect_queue.size()
              ));
    env.check_ring_wr("ring at the top of the address space");
  endtask

  // ---------------------------------------------------------------------------
  // LARGEST RING
  // ---------------------------------------------------------------------------
  // With RING_LOG = 15 the writer waits while n - RING_RD modulo 2^16 is
  // 2^15 or more. RING_RD = 0x8000 holds record 0, 0x8001 lets it go and
  // holds record 1, and 1 lets record 1 go.
  task automatic largest_ring();
    env.fresh_block(9);
    env.setup_ring(RingBase, 15);
    env.reg_expect(REG_RING_LOG, 32'd15, 32'hffff_ffff, "RING_LOG 15");
    env.select_cal(env.catalog[group[0]].cal);
    env.write_ring_rd(16'h8000);
    for (int unsigned j = 0; j < 2; j++)
      env.push_catalog(group[j%group.size()], env.next_row_addr());
    env.cycles(Waiting);
    env.check(env.seen.size() == 0, $sformatf(
              "RING_LOG 15, RING_RD 0x8000: %0d records written after %0d cycles (none expected)",
              env.seen.size(),
              Waiting
              ));
    env.write_ring_rd(16'h8001);
    env.wait_records(1, 20_000);
    env.cycles(Waiting);
    env.check(env.seen.size() == 1, $sformatf(
              "RING_LOG 15, RING_RD 0x8001: %0d records written after %0d cycles (1 expected)",
              env.seen.size(),
              Waiting
              ));
    env.reg_expect(REG_STATUS, status_word(0, 1), 32'h0000_ffff,
                   "STATUS: one request in flight, its record held by the ring");
    env.write_ring_rd(1);
    env.wait_records(2, 20_000);
    env.check(env.expect_queue.size() == 0, "RING_LOG 15: both records written");
    env.check_ring_wr("largest ring");
  endtask

  // ---------------------------------------------------------------------------
  // RING RESIZED WITH RECORDS UNREAD
  // ---------------------------------------------------------------------------
  // Only requests queued or in flight refuse a ring change, so the host may
  // move and resize the ring while records wait unread in it. The writer
  // then counts n - RING_RD against the new size and writes record n at
  // RING_BASE + 32 * (n mod 2^RING_LOG) of the new ring (interface,
  // Results and Where requests meet).
  task automatic ring_resized();
    localparam logic [31:0] SecondBase = RingBase + 32'h0000_1000;
    localparam logic [31:0] ThirdBase = RingBase + 32'h0000_2000;
    env.fresh_block(2);
    env.select_cal(env.catalog[group[0]].cal);
    for (int unsigned j = 0; j < 3; j++) begin
      env.wait_queue(1'b1, 0, 20_000);
      env.push_catalog(group[j%group.size()], env.next_row_addr());
    end
    env.wait_records(3, 20_000);
    env.setup_ring(SecondBase, 0);
    env.reg_expect(REG_RING_BASE, SecondBase, 32'hffff_ffff, "RING_BASE moved with records unread");
    env.reg_expect(REG_RING_LOG, 32'h0, 32'hffff_ffff, "RING_LOG 0 with records unread");
    env.push_catalog(group[0], env.next_row_addr());
    env.cycles(Waiting);
    env.check(env.seen.size() == 3, $sformatf(
              "ring of one with three records unread: %0d records after %0d cycles (3 expected)",
              env.seen.size(),
              Waiting
              ));
    env.write_ring_rd(2);
    env.cycles(Waiting);
    env.check(env.seen.size() == 3, $sformatf(
              "ring of one, RING_RD 2: %0d records after %0d cycles (3 expected)",
              env.seen.size(),
              Waiting
              ));
    env.write_ring_rd(3);
    env.wait_records(4, 20_000);
    env.setup_ring(ThirdBase, 3);
    for (int unsigned j = 0; j < 3; j++) begin
      env.wait_queue(1'b1, 0, 20_000);
      env.push_catalog(group[j%group.size()], env.next_row_addr());
    end
    env.wait_records(7, 20_000);
    env.check(env.expect_queue.size() == 0 && env.seen.size() == 7, $sformatf(
              "ring moved twice: %0d of 7 records, %0d still expected",
              env.seen.size(),
              env.expect_queue.size()
              ));
    env.check_ring_wr("ring resized with records unread");
  endtask

  // ---------------------------------------------------------------------------
  // READS UNDER TRAFFIC
  // ---------------------------------------------------------------------------
  // Every mapped register but TAB_DATA is read over and over while eight
  // requests run. No read may fail or change anything, the fixed and
  // host-written registers must read as written, and the records must be
  // the model's.
  task automatic reads_under_traffic();
    reg_info_t map[$];
    bit done;
    int unsigned reads;
    register_map(map);
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.reg_write(REG_TAB_ADDR, 32'h0001_0003);
    env.monitor_consume = 1'b1;
    done = 1'b0;
    reads = 0;
    fork
      begin
        for (int unsigned j = 0; j < 8; j++) begin
          env.wait_queue(1'b1, 0, 20_000);
          env.push_catalog(group[j%group.size()], env.next_row_addr());
        end
        env.wait_records(8, 50_000);
        done = 1'b1;
      end
      while (!done) begin
        foreach (map[k]) begin
          logic [31:0] data;
          logic error;
          if (map[k].addr == REG_TAB_DATA) continue;
          // one idle cycle, so that the record monitor gets the bus for RING_RD
          env.cycles(1);
          env.reg_read_status(map[k].addr, data, error);
          reads++;
          if (error)
            env.check(1'b0, $sformatf("read of %s under traffic gave PSLVERR", map[k].name));
          case (map[k].addr)
            REG_ID, REG_IQC_CTRL, REG_IQC_CQQ, REG_REQ_PUSH, REG_IQC_CIQ, REG_IQC_DC:
            if (data != map[k].reset_value) begin
              env.check(
                  1'b0, $sformatf(
                  "%s read %h under traffic, expected %h", map[k].name, data, map[k].reset_value));
            end
            REG_CTRL, REG_RING_BASE, REG_RING_LOG, REG_TAB_ADDR: begin
              logic [31:0] wanted;
              wanted = (map[k].addr == REG_CTRL) ? 32'h1 : (map[k].addr == REG_RING_BASE) ?
                  RingBase : (map[k].addr == REG_RING_LOG) ? 32'd9 : 32'h0001_0003;
              if (data != wanted) begin
                env.check(1'b0, $sformatf(
                          "%s read %h under traffic, written %h", map[k].name, data, wanted));
              end
            end
            default: ;
          endcase
        end
      end
    join
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0 && env.seen.size() == 8, $sformatf(
              "reads under traffic: %0d reads, %0d of 8 records, %0d still expected",
              reads,
              env.seen.size(),
              env.expect_queue.size()
              ));
    env.reg_expect(REG_TAB_ADDR, 32'h0001_0003, 32'hffff_ffff, "TAB_ADDR after the reads");
    env.check_ring_wr("reads under traffic");
  endtask

  // ---------------------------------------------------------------------------
  // BETWEEN WLAST AND THE WRITE RESPONSE
  // ---------------------------------------------------------------------------
  // A request stays in flight until its write response, and only the
  // response advances RING_WR and sets DONE (interface, Results and
  // Interrupts).
  task automatic response_held();
    int unsigned wlasts;
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.u_mem.write_latency = 600;
    wlasts = env.u_mem.wlast_log.size();
    env.push_catalog(group[0], env.next_row_addr());
    while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
    env.cycles(10);
    env.check(env.seen.size() == 0, "write response still held after WLAST");
    env.reg_expect(REG_STATUS, status_word(0, 1), 32'h0001_ffff,
                   "STATUS after WLAST before the response: one request in flight");
    env.reg_expect(REG_RING_WR, 32'h0, 32'hffff_ffff, "RING_WR after WLAST before the response");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'(1 << IRQ_DONE),
                   "DONE after WLAST before the response");
    env.wait_records(1, 20_000);
    env.u_mem.write_latency = 4;
    env.reg_expect(REG_STATUS, 32'h0, 32'h0001_ffff, "STATUS after the response");
    env.reg_expect(REG_RING_WR, 32'h1, 32'hffff_ffff, "RING_WR after the response");
    env.reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_DONE), 32'(1 << IRQ_DONE),
                   "DONE after the response");
  endtask

  // ---------------------------------------------------------------------------
  // QUEUE DISABLED WITH REQUESTS QUEUED
  // ---------------------------------------------------------------------------
  // QUEUE_EN decides whether a push is accepted. The fetch rule of the
  // specification (Queue and fetch) does not name it, so requests already
  // queued still run when it is cleared, and pushes are refused.
  task automatic queue_disabled();
    logic [31:0] row_addr;
    int unsigned pushed;
    env.fresh_block(0);
    env.select_cal(env.catalog[group[0]].cal);
    env.write_ring_rd(16'hffff);
    env.fill_queue(group, pushed);
    env.reg_write(REG_CTRL, 32'h0);
    env.reg_expect(REG_CTRL, 32'h0, 32'hffff_ffff, "QUEUE_EN cleared");
    env.monitor_consume = 1'b1;
    env.write_ring_rd(0);
    env.wait_records(pushed, 100_000);
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0 && env.seen.size() == pushed, $sformatf(
              "QUEUE_EN cleared with %0d requests queued: %0d of %0d records written",
              QUEUE_DEPTH,
              env.seen.size(),
              pushed
              ));
    env.reg_expect(REG_STATUS, 32'h0, 32'h0000_ffff, "STATUS empty with QUEUE_EN clear");
    row_addr = env.next_row_addr();
    env.place_row(row_addr, env.catalog[group[0]].row, 32'hff);
    env.reg_write(REG_REQ_ADDR, row_addr);
    env.reg_write_expect(REG_REQ_PUSH, 32'h3c00_0000, 1'b1, "push with QUEUE_EN clear");
    env.reg_expect(REG_PUSH_ERR, 32'h8, 32'hffff_ffff, "PUSH_ERR: queue disabled");
    env.check_ring_wr("queue disabled");
  endtask

  // ---------------------------------------------------------------------------
  // EXOKAY RESPONSES
  // ---------------------------------------------------------------------------
  // EXOKAY is a response other than OKAY. On a row beat it sets read_error
  // and the beat's data is used as it is (specification, Calibration), on a
  // record it sets WRITE_ERR and RING_WR still counts it (interface,
  // Results).
  task automatic exokay_responses();
    int found;
    logic [31:0] row_addr;
    found = env.read_error_entry();
    if (found < 0) return;
    env.fresh_block(9);
    env.reg_write(REG_IRQ_ENABLE, 32'h0000_000f);
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);

    // a row beat answered EXOKAY, the record OKAY
    env.select_cal(env.catalog[found].cal);
    row_addr = env.next_row_addr();
    env.place_row(row_addr, env.catalog[found].row, 32'hff);
    env.u_mem.read_resp[(row_addr+32'(env.catalog[found].error_beat*(HK_AXI_DATA_W/8)))>>4] =
        RespExokay;
    env.reg_write(REG_REQ_ADDR, row_addr);
    env.push_catalog_staged(found, row_addr);
    env.wait_records(1, 20_000);
    env.check(env.expect_queue.size() == 0, "EXOKAY on a row beat gives the read_error record");
    env.check_irq(10'((1 << IRQ_DONE) | (1 << IRQ_REQ_FLAGGED)), 10'h00f, 10'h00f,
                  "DONE and REQ_FLAGGED after a row beat answered EXOKAY");
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);

    // an unflagged request whose record is answered EXOKAY
    env.select_cal(env.catalog[group[0]].cal);
    env.u_mem.write_resp[env.accepted_rows.size()] = RespExokay;
    env.push_catalog(group[0], env.next_row_addr());
    env.wait_records(2, 20_000);
    env.check(env.expect_queue.size() == 0 && env.seen[1].resp == RespExokay, $sformatf(
              "record answered EXOKAY: %0d records still expected, BRESP %b",
              env.expect_queue.size(),
              env.seen[1].resp
              ));
    env.check_irq(10'((1 << IRQ_DONE) | (1 << IRQ_WRITE_ERR)), 10'h00f, 10'h00f,
                  "DONE and WRITE_ERR after a record answered EXOKAY");
    env.check_ring_wr("EXOKAY on a record");
  endtask

  // ---------------------------------------------------------------------------
  // RESET PULSE BETWEEN TWO CLOCK EDGES
  // ---------------------------------------------------------------------------
  // rst_ni is asynchronous, so a pulse that no clock edge samples still
  // resets the block, which leaves reset two edges after the pulse
  // (specification, Reset). It falls with requests queued, in the lanes
  // and a record held by WREADY, and the block must come back at its reset
  // values and run the next requests bit for bit.
  task automatic short_reset();
    int unsigned dropped;
    int unsigned ars;
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.u_mem.w_ready_hold = 1'b1;
    for (int unsigned j = 0; j < 5; j++) begin
      env.wait_queue(1'b1, 0, 20_000);
      env.push_catalog(group[j%group.size()], env.next_row_addr());
    end
    while (!env.wvalid) @(posedge env.clk);
    env.cycles(50);
    env.u_mem.w_ready_hold = 1'b0;
    @(negedge env.clk);
    #(env.HalfPeriod / 4);
    env.rst_n = 1'b0;
    #(env.HalfPeriod / 4);
    env.rst_n = 1'b1;
    env.check(env.in_reset, "the block in reset after a pulse that no clock edge sampled");
    while (env.in_reset) @(posedge env.clk);
    dropped = env.drop_expected();
    env.request_epoch();
    env.check(dropped == 5, $sformatf("reset pulse abandoned %0d of 5 expected records", dropped));
    env.reg_expect(REG_STATUS, 32'h0, 32'hffff_ffff, "STATUS after the reset pulse");
    env.reg_expect(REG_REQ_TAG, 32'h0, 32'hffff_ffff, "REQ_TAG after the reset pulse");
    env.reg_expect(REG_RING_WR, 32'h0, 32'hffff_ffff, "RING_WR after the reset pulse");
    env.reg_expect(REG_CTRL, 32'h0, 32'hffff_ffff, "CTRL after the reset pulse");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hffff_ffff, "IRQ_STATUS after the reset pulse");
    env.reg_expect(REG_RING_BASE, 32'h0, 32'hffff_ffff, "RING_BASE after the reset pulse");
    ars = env.u_mem.ar_log.size();
    env.cycles(300);
    env.check(env.u_mem.ar_log.size() == ars && env.u_mem.write_log.size() == env.write_base,
              "no read or write after the reset pulse");
    env.setup_ring(RingBase, 9);
    env.reg_write(REG_CTRL, 32'h1);
    env.monitor_consume = 1'b1;
    for (int unsigned j = 0; j < 3; j++) begin
      env.wait_queue(1'b1, 0, 20_000);
      env.push_catalog(group[j%group.size()], env.next_row_addr());
    end
    env.wait_records(3, 50_000);
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0 && env.seen.size() == 3, $sformatf(
              "after the reset pulse: %0d of 3 records, %0d still expected",
              env.seen.size(),
              env.expect_queue.size()
              ));
    env.check_ring_wr("after the reset pulse");
  endtask

  // ---------------------------------------------------------------------------
  // RESET IN AN ACCESS PHASE
  // ---------------------------------------------------------------------------
  // rst_ni falls in the access phase of a transfer whose setup phase came
  // before it, and the host keeps the transfer on the bus. PREADY is low in
  // reset (the environment checks every cycle). The transfer is decided
  // again after the reset against the reset registers, so REQ_ADDR and
  // TAB_DATA writes complete without PSLVERR and take effect, and a push
  // is refused for the cleared QUEUE_EN and staged address. The checks
  // below also require the effect to agree with the response.
  task automatic reset_in_access(input logic [11:0] addr, input logic [31:0] data,
                                 output logic error, output int unsigned waits);
    logic [31:0] unused_rdata;
    reset_in_transfer(1'b1, addr, data, unused_rdata, error, waits);
  endtask

  task automatic reset_in_transfer(input logic write, input logic [11:0] addr,
                                   input logic [31:0] data, output logic [31:0] rdata,
                                   output logic error, output int unsigned waits);
    fork
      env.u_apb.transfer(write, addr, data, write ? 4'hf : 4'h0, rdata, error, waits);
      begin
        wait (env.psel && env.penable);
        #(env.HalfPeriod / 2);
        env.rst_n = 1'b0;
        env.cycles(3);
        @(negedge env.clk);
        env.rst_n = 1'b1;
      end
    join
    while (env.in_reset) @(posedge env.clk);
    env.drop_expected();
    env.request_epoch();
    env.note($sformatf(
             "%s %03h across a reset: PSLVERR %0d after %0d wait states",
             write ? $sformatf(
                 "write of %h to", data
             ) : "read of",
             addr,
             error,
             waits
             ));
  endtask

  task automatic resets_in_access();
    logic error;
    int unsigned waits;
    logic [31:0] row_addr;
    logic [31:0] word;

    // REQ_ADDR
    env.fresh_block(9);
    row_addr = env.next_row_addr();
    reset_in_access(REG_REQ_ADDR, row_addr, error, waits);
    env.check(!error, "REQ_ADDR write across a reset completes without PSLVERR");
    env.reg_expect(REG_REQ_ADDR, error ? 32'h0 : row_addr, 32'hffff_ffff, $sformatf(
                   "REQ_ADDR after a write across a reset with PSLVERR %0d", error));
    env.reg_expect(REG_STATUS, error ? 32'h0 : 32'(1 << STATUS_STAGED), 32'hffff_ffff, $sformatf(
                   "STATUS after a REQ_ADDR write across a reset with PSLVERR %0d", error));

    // TAB_DATA, calibration word 0 back to 1 + 0i by the reset
    env.fresh_block(9);
    env.reg_write(REG_TAB_ADDR, 32'h0);
    reset_in_access(REG_TAB_DATA, 32'h0000_4000, error, waits);
    env.check(!error, "TAB_DATA write across a reset completes without PSLVERR");
    env.reg_expect(REG_TAB_ADDR, error ? 32'h0 : 32'h1, 32'hffff_ffff, $sformatf(
                   "TAB_ADDR after a TAB_DATA write across a reset with PSLVERR %0d", error));
    env.reg_write(REG_TAB_ADDR, 32'h0);
    env.reg_expect(
        REG_TAB_DATA, error ? 32'h0000_3c00 : 32'h0000_4000, 32'hffff_ffff, $sformatf(
        "calibration word 0 after a TAB_DATA write across a reset with PSLVERR %0d", error));

    // REQ_PUSH with an address staged and the queue enabled before the reset
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    row_addr = env.next_row_addr();
    env.place_row(row_addr, env.catalog[group[0]].row, 32'hff);
    env.reg_write(REG_REQ_ADDR, row_addr);
    reset_in_access(REG_REQ_PUSH, {env.catalog[group[0]].lambda, env.catalog[group[0]].cell_idx},
                    error, waits);
    env.check(error, "push across a reset is refused with PSLVERR");
    env.reg_expect(REG_REQ_TAG, error ? 32'h0 : 32'h1, 32'hffff_ffff, $sformatf(
                   "REQ_TAG after a push across a reset with PSLVERR %0d", error));
    env.reg_expect(REG_PUSH_ERR, error ? 32'hc : 32'h0, 32'hffff_ffff, $sformatf(
                   "PUSH_ERR after a push across a reset with PSLVERR %0d", error));
    env.cycles(2_000);
    env.check(env.u_mem.ar_log.size() == env.ar_base + (error ? 0 : HK_ROW_BURSTS), $sformatf(
              "%0d row reads after a push across a reset with PSLVERR %0d",
              env.u_mem.ar_log.size() - env.ar_base,
              error
              ));
  endtask

  // ---------------------------------------------------------------------------
  // READS ACROSS A RESET
  // ---------------------------------------------------------------------------
  // A read is decided again in the first cycle after a reset that falls in
  // its access phase, against the reset registers (interface, Registers). So
  // it returns the reset value of its register, and a TAB_DATA read returns
  // calibration word 0, which the reset TAB_ADDR selects and the reset sets
  // to 1 + 0i, and advances the index to 1. Before each reset the register
  // holds another value and TAB_ADDR selects a steering word that the bench
  // wrote, so a read that kept its first decision, or returned zero, differs.
  localparam logic [31:0] CalIdentity = 32'h0000_3c00;  // 1 + 0i
  localparam logic [31:0] IqcCtrlWritten = 32'h0000_1203;  // correct, estimate, WLOG 18
  localparam logic [31:0] SteerWord = 32'h5a5a_1234;
  localparam logic [31:0] SteerIndex = 32'h0001_0005;  // steering word 5

  task automatic steering_word_and_cal_zero();
    env.reg_write(REG_TAB_ADDR, SteerIndex);
    env.reg_write(REG_TAB_DATA, SteerWord);
    env.reg_write(REG_TAB_ADDR, 32'h0);
    env.reg_write(REG_TAB_DATA, 32'h1111_2222);
    env.reg_write(REG_TAB_ADDR, SteerIndex);
  endtask

  task automatic tables_after_reset(input string what);
    env.reg_expect(REG_TAB_ADDR, 32'h1, 32'hffff_ffff, {what, ": TAB_ADDR advanced once from 0"});
    env.reg_write(REG_TAB_ADDR, SteerIndex);
    env.reg_expect(REG_TAB_DATA, SteerWord, 32'hffff_ffff, {
                   what, ": steering word 5 kept through the reset"});
  endtask

  // The first transfer after a reset, a read started after edge E<start>,
  // where rst_n rises between E0 and E1 and the block leaves reset at E2.
  // With start 1 its setup phase falls in reset and its access phase is
  // decided in its first cycle with one wait state, three for TAB_DATA
  // (interface, Registers). With start 2 its setup phase is the first cycle
  // after reset and it has the usual wait states.
  task automatic read_after_reset(input int unsigned start, input logic [11:0] addr,
                                  output logic [31:0] rdata, output logic error,
                                  output int unsigned waits);
    env.reset_assert();
    env.cycles(3);
    fork
      begin
        @(negedge env.clk);
        env.rst_n = 1'b1;
      end
      begin
        repeat (start) @(posedge env.clk);
        env.u_apb.read(addr, rdata, error, waits);
      end
    join
    env.drop_expected();
    env.request_epoch();
  endtask

  task automatic reads_across_reset();
    logic [31:0] rdata;
    logic error;
    int unsigned waits;
    int unsigned expected_waits;

    // IQC_CTRL, whose reset value is neither zero nor the value written,
    // and RING_BASE, which reset clears
    env.fresh_block(9);
    env.reg_write(REG_IQC_CTRL, IqcCtrlWritten);
    env.reg_expect(REG_IQC_CTRL, IqcCtrlWritten, 32'hffff_ffff,
                   "IQC_CTRL written before the reset");
    reset_in_transfer(1'b0, REG_IQC_CTRL, 32'h0, rdata, error, waits);
    env.check(!error && rdata == IQC_CTRL_RESET, $sformatf(
              "IQC_CTRL read across a reset: %h PSLVERR %0d, expected %h without PSLVERR",
              rdata,
              error,
              IQC_CTRL_RESET
              ));
    env.fresh_block(9);
    env.reg_write(REG_RING_BASE, RingBase);
    env.reg_expect(REG_RING_BASE, RingBase, 32'hffff_ffff, "RING_BASE written before the reset");
    reset_in_transfer(1'b0, REG_RING_BASE, 32'h0, rdata, error, waits);
    env.check(
        !error && rdata == 32'h0, $sformatf(
        "RING_BASE read across a reset: %h PSLVERR %0d, expected 0 without PSLVERR", rdata, error));

    // TAB_DATA with TAB_ADDR at a steering word
    env.fresh_block(9);
    steering_word_and_cal_zero();
    reset_in_transfer(1'b0, REG_TAB_DATA, 32'h0, rdata, error, waits);
    env.check(!error && rdata == CalIdentity, $sformatf(
              "TAB_DATA read across a reset: %h PSLVERR %0d, expected calibration word 0 %h",
              rdata,
              error,
              CalIdentity
              ));
    tables_after_reset("TAB_DATA read across a reset");

    // TAB_DATA as the first transfer after a reset
    for (int unsigned start = 1; start <= 2; start++) begin
      string what;
      what = $sformatf("TAB_DATA read started after edge E%0d", start);
      env.fresh_block(9);
      steering_word_and_cal_zero();
      read_after_reset(start, REG_TAB_DATA, rdata, error, waits);
      expected_waits = (start == 1) ? 3 : 2;
      env.check(!error && rdata == CalIdentity && waits == expected_waits, $sformatf(
                "%s: %h PSLVERR %0d with %0d wait states, expected %h with %0d",
                what,
                rdata,
                error,
                waits,
                CalIdentity,
                expected_waits
                ));
      tables_after_reset(what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic main();
    env.start_catalog(64);
    env.shared_cal_group_checked(group, 3);
    top_of_space();
    largest_ring();
    ring_resized();
    reads_under_traffic();
    response_held();
    queue_disabled();
    exokay_responses();
    short_reset();
    resets_in_access();
    reads_across_reset();
    env.finish();
  endtask
endmodule
