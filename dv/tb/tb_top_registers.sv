module tb_top_registers;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam logic [31:0] RingBase = 32'h9000_0000;

  int unsigned group[$];  // unflagged catalog requests that share one calibration
  reg_info_t   map  [$];

  function automatic bit mapped(input logic [11:0] addr);
    foreach (map[k]) if (map[k].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Push that must be refused with exactly the given causes. It sets the
  // PUSH_ERR interrupt bit and leaves the tag and the queue alone.
  task automatic refused_push(input logic [3:0] causes, input logic [31:0] status,
                              input string what);
    logic [31:0] tag_before;
    env.reg_read(REG_REQ_TAG, tag_before);
    env.reg_write_expect(REG_REQ_PUSH, 32'h3c00_0001, 1'b1, what);
    env.reg_expect(REG_PUSH_ERR, {28'h0, causes}, 32'hffff_ffff, {what, ", PUSH_ERR causes"});
    env.reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_PUSH_ERR), 32'(1 << IRQ_PUSH_ERR), {
                   what, ", PUSH_ERR interrupt bit"});
    env.reg_expect(REG_REQ_TAG, tag_before, 32'hffff_ffff, {what, ", tag unchanged"});
    env.reg_expect(REG_STATUS, status, 32'h0001_00ff, {what, ", queue level and staged bit"});
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_PUSH_ERR));
  endtask

  // ---------------------------------------------------------------------------
  // FIELDS OF THE WRITABLE REGISTERS
  // ---------------------------------------------------------------------------
  // Only the fields of the interface document are kept, and the rest of
  // each word reads as zero, as the model reads the register table.
  task automatic field_masks();
    logic [11:0] addrs[9];
    logic [31:0] ones_read[9];
    logic [31:0] pattern_read[9];
    logic [31:0] selects[2] = '{32'hffff_ffff, 32'hffff_fff5};
    addrs = '{
        REG_CTRL,
        REG_IRQ_ENABLE,
        REG_REQ_ADDR,
        REG_RING_BASE,
        REG_RING_LOG,
        REG_RING_RD,
        REG_TAB_ADDR,
        REG_IQC_COEF_SEL,
        REG_IQC_CTRL
    };
    ones_read = '{
        32'h0000_0001,
        32'h0000_03ff,
        32'hffff_ffff,
        32'hffff_ffe0,
        32'h0000_000f,
        32'h0000_ffff,
        32'h0001_0fff,
        32'h0000_000f,
        32'h0000_1203
    };
    pattern_read = '{
        32'h0000_0000,
        32'h0000_025a,
        32'h5a5a_5a5a,
        32'h5a5a_5a40,
        32'h0000_000a,
        32'h0000_5a5a,
        32'h0000_0a5a,
        32'h0000_000a,
        32'h0000_0e02
    };
    env.fresh_block(9);
    env.reg_write(REG_CTRL, 32'h0);
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    foreach (addrs[k]) begin
      logic [31:0] ones;
      logic [31:0] pattern;
      // WLOG must stay in range, 18 for all ones and 14 for the pattern
      ones = (addrs[k] == REG_IQC_CTRL) ? 32'hffff_f2ff : 32'hffff_ffff;
      pattern = (addrs[k] == REG_IQC_CTRL) ? 32'h5a5a_4e5a : 32'h5a5a_5a5a;
      env.reg_write(addrs[k], ones);
      env.reg_expect(addrs[k], ones_read[k], 32'hffff_ffff, $sformatf(
                     "register %03h after a write of %h", addrs[k], ones));
      env.reg_write(addrs[k], pattern);
      env.reg_expect(addrs[k], pattern_read[k], 32'hffff_ffff, $sformatf(
                     "register %03h after a write of %h", addrs[k], pattern));
    end

    // channel 15 and then 5 selected through the 4-bit field
    foreach (selects[k]) begin
      env.reg_write(REG_IQC_COEF_SEL, selects[k]);
      env.reg_expect(REG_IQC_CIQ, 32'h0, 32'hffff_ffff, $sformatf(
                     "IQC_CIQ after reset, select written %h", selects[k]));
      env.reg_expect(REG_IQC_CQQ, IQC_CQQ_RESET, 32'hffff_ffff, $sformatf(
                     "IQC_CQQ after reset, select written %h", selects[k]));
      env.reg_expect(REG_IQC_DC, 32'h0, 32'hffff_ffff, $sformatf(
                     "IQC_DC after reset, select written %h", selects[k]));
    end
    env.check(env.irq == 1'b0, "irq_o low with no status bit set");
  endtask

  // ---------------------------------------------------------------------------
  // ADDRESS DECODE
  // ---------------------------------------------------------------------------
  // Every unmapped word and every read-only register refuses a write with
  // PSLVERR and no effect, and every unmapped word refuses a read. The
  // registers are set to values that a stray write of either pattern would
  // change, and are compared before and after.
  task automatic snapshot(output logic [31:0] values[$]);
    values.delete();
    foreach (map[k]) begin
      logic [31:0] value;
      if (map[k].addr == REG_TAB_DATA) begin
        values.push_back(32'h0);
        continue;
      end
      env.reg_read(map[k].addr, value);
      values.push_back(value);
    end
  endtask

  task automatic address_decode();
    logic [31:0] values_before[$];
    logic [31:0] values_after[$];
    logic [31:0] patterns[2];
    int unsigned refused_reads;
    int unsigned refused_writes;
    int unsigned unmapped;
    patterns = '{32'hffff_ffff, 32'h0000_1000};
    env.fresh_block(9);
    env.reg_write(REG_CTRL, 32'h0);
    env.reg_write(REG_IRQ_ENABLE, 32'h0000_0002);
    env.reg_write(REG_REQ_ADDR, RowBase + 32'h40);
    env.reg_write_expect(REG_REQ_PUSH, 32'h3c00_0000, 1'b1, "push refused while disabled");
    env.reg_write(REG_RING_RD, 32'h0000_1234);
    env.reg_write(REG_TAB_ADDR, 32'h0000_0003);
    env.reg_write(REG_IQC_COEF_SEL, 32'h0000_0006);
    snapshot(values_before);

    refused_reads = 0;
    refused_writes = 0;
    unmapped = 0;
    for (int unsigned word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      logic [31:0] data;
      logic error;
      int unsigned waits;
      addr = 12'(word * 4);
      if (mapped(addr)) continue;
      unmapped++;
      env.u_apb.read(addr, data, error, waits);
      if (error) refused_reads++;
      else
        env.check(1'b0, $sformatf("read of unmapped offset %03h gave %h without PSLVERR", addr, data
                  ));
      foreach (patterns[p]) begin
        env.u_apb.write(addr, patterns[p], error, waits);
        if (error) refused_writes++;
        else
          env.check(1'b0, $sformatf(
                    "write of %h to unmapped offset %03h without PSLVERR", patterns[p], addr));
      end
    end
    env.check(refused_reads == unmapped && refused_writes == 2 * unmapped, $sformatf(
              "%0d unmapped offsets: %0d reads and %0d writes refused",
              unmapped,
              refused_reads,
              refused_writes
              ));

    foreach (map[k]) begin
      if (map[k].writable) continue;
      foreach (patterns[p]) begin
        env.reg_write_expect(map[k].addr, patterns[p], 1'b1, $sformatf(
                             "write to read-only %s", map[k].name));
      end
    end

    snapshot(values_after);
    foreach (map[k]) begin
      if (map[k].addr == REG_TAB_DATA) continue;
      env.check(values_before[k] == values_after[k], $sformatf(
                "%s %h before the refused writes, %h after",
                map[k].name,
                values_before[k],
                values_after[k]
                ));
    end
    env.check(env.u_mem.ar_log.size() == env.ar_base, "no row read after the refused writes");
  endtask

  // ---------------------------------------------------------------------------
  // WRITE ONE TO CLEAR
  // ---------------------------------------------------------------------------
  task automatic write_one_to_clear();
    env.fresh_block(9);
    env.reg_write(REG_CTRL, 32'h0);
    env.reg_write(REG_IRQ_ENABLE, 32'hffff_fc00);
    env.reg_write_expect(REG_REQ_PUSH, 32'h3c00_0000, 1'b1, "push refused while disabled");
    env.check_irq(10'(1 << IRQ_PUSH_ERR), 10'h0, 10'h3ff,
                  "PUSH_ERR set, enable bits above bit 9 only");
    env.reg_expect(REG_IRQ_ENABLE, 32'h0, 32'hffff_ffff, "IRQ_ENABLE bits above bit 9 read zero");
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_PUSH_ERR));
    env.reg_write(REG_IRQ_STATUS, 32'h0);
    env.check_irq(10'(1 << IRQ_PUSH_ERR), 10'(1 << IRQ_PUSH_ERR), 10'h3ff,
                  "PUSH_ERR kept by a write of zero");
    env.reg_write(REG_IRQ_STATUS, 32'hffff_fffd);
    env.check_irq(10'(1 << IRQ_PUSH_ERR), 10'(1 << IRQ_PUSH_ERR), 10'h3ff,
                  "PUSH_ERR kept by a write of one to every other bit");
    env.reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_PUSH_ERR), 32'hffff_ffff,
                   "IRQ_STATUS bits above bit 9 read zero");
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_PUSH_ERR));
    env.check_irq(10'h0, 10'(1 << IRQ_PUSH_ERR), 10'h3ff, "PUSH_ERR cleared by a write of one");
  endtask

  // ---------------------------------------------------------------------------
  // PUSH RULES
  // ---------------------------------------------------------------------------
  // PUSH_ERR keeps the causes of the last refused push through accepted
  // ones, every address bit below bit 6 makes an address misaligned, and a
  // full queue is one more cause beside the others (interface, Requests).
  task automatic push_rules();
    int unsigned pushed;
    logic [31:0] staged;
    env.fresh_block(9);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_PUSH_ERR));
    env.select_cal(env.catalog[group[0]].cal);
    refused_push(4'b0100, 32'h0, "push with nothing staged");
    env.monitor_consume = 1'b1;
    env.push_catalog(group[0], env.next_row_addr());
    env.reg_expect(REG_PUSH_ERR, 32'h4, 32'hffff_ffff,
                   "PUSH_ERR kept by an accepted push (causes of the last refused push)");
    env.reg_expect(REG_REQ_ADDR, env.accepted_rows[0], 32'hffff_ffff,
                   "REQ_ADDR keeps the address that the push consumed");
    for (int unsigned bit_index = 0; bit_index < 6; bit_index++) begin
      staged = env.next_row_addr() | 32'(1 << bit_index);
      env.reg_write(REG_REQ_ADDR, staged);
      refused_push(4'b0010, 32'(1 << STATUS_STAGED), $sformatf(
                   "push from %h, address bit %0d set", staged, bit_index));
    end
    env.push_catalog(group[1%group.size()], env.next_row_addr() | 32'h40);
    env.wait_records(env.accepted_rows.size(), 50_000);
    env.monitor_consume = 1'b0;

    // A one-record ring that the host keeps full: record 0 waits in the
    // writer and the queue fills behind it.
    env.fresh_block(0);
    env.select_cal(env.catalog[group[0]].cal);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_PUSH_ERR));
    env.write_ring_rd(16'hffff);
    env.fill_queue(group, pushed);
    // the last accepted push consumed the staged address
    refused_push(4'b0101, 32'(QUEUE_DEPTH), "push into the full queue, nothing staged");
    env.reg_write(REG_CTRL, 32'h0);
    refused_push(4'b1101, 32'(QUEUE_DEPTH), "push into the full queue, disabled, nothing staged");
    env.reg_write(REG_REQ_ADDR, env.next_row_addr() | 32'h20);
    refused_push(4'b1011, 32'(QUEUE_DEPTH) | 32'(1 << STATUS_STAGED),
                 "push into the full queue, disabled, misaligned");
    env.reg_write(REG_CTRL, 32'h1);
    refused_push(4'b0011, 32'(QUEUE_DEPTH) | 32'(1 << STATUS_STAGED),
                 "push into the full queue, misaligned");
    staged = env.next_row_addr();
    env.reg_write(REG_REQ_ADDR, staged);
    refused_push(4'b0001, 32'(QUEUE_DEPTH) | 32'(1 << STATUS_STAGED), "push into the full queue");

    // the ring released, every accepted request gives its record in order
    env.monitor_consume = 1'b1;
    env.write_ring_rd(0);
    env.wait_records(pushed, 100_000);
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0 && env.seen.size() == pushed, $sformatf(
              "full queue released: %0d records of %0d, %0d still expected",
              env.seen.size(),
              pushed,
              env.expect_queue.size()
              ));
    env.check_ring_wr("full queue released");
  endtask

  // ---------------------------------------------------------------------------
  // TABLE ENDS
  // ---------------------------------------------------------------------------
  // The index advances past the last word of a table and stops there. The
  // next TAB_DATA access is refused without effect or advance.
  task automatic table_end(input logic table_sel, input int unsigned length);
    logic [31:0] words[2];
    logic [31:0] data;
    logic [31:0] select;
    logic error;
    string name;
    name   = table_sel ? "steering" : "calibration";
    select = table_sel ? 32'h0001_0000 : 32'h0;
    env.reg_write(REG_TAB_ADDR, select | 32'(length - 2));
    env.reg_read(REG_TAB_DATA, words[0]);
    env.reg_read(REG_TAB_DATA, words[1]);
    env.reg_expect(REG_TAB_ADDR, select | 32'(length), 32'hffff_ffff, {
                   name, " index advanced past its last word by reads"});
    env.reg_read_status(REG_TAB_DATA, data, error);
    env.check(error, {name, " TAB_DATA read past the end refused"});
    env.reg_write_expect(REG_TAB_DATA, 32'h0000_3c00, 1'b1, {name, " TAB_DATA write past the end"});
    env.reg_expect(REG_TAB_ADDR, select | 32'(length), 32'hffff_ffff, {
                   name, " index not advanced by the refused accesses"});
    env.reg_write(REG_TAB_ADDR, select | 32'(length - 2));
    env.reg_write(REG_TAB_DATA, words[1]);
    env.reg_write(REG_TAB_DATA, words[0]);
    env.reg_expect(REG_TAB_ADDR, select | 32'(length), 32'hffff_ffff, {
                   name, " index advanced past its last word by writes"});
    env.reg_write_expect(REG_TAB_DATA, 32'h0000_3c00, 1'b1, {
                         name, " TAB_DATA write past the end after writes"});
    env.reg_write(REG_TAB_ADDR, select | 32'(length - 2));
    env.reg_expect(REG_TAB_DATA, words[1], 32'hffff_ffff, {name, " last word but one as written"});
    env.reg_expect(REG_TAB_DATA, words[0], 32'hffff_ffff, {name, " last word as written"});
    env.reg_write(REG_TAB_ADDR, select | 32'h0000_0fff);
    env.reg_write_expect(REG_TAB_DATA, 32'h0000_3c00, 1'b1, {name, " TAB_DATA write at index 0xfff"
                         });
  endtask

  task automatic table_ends();
    env.fresh_block(9);
    table_end(1'b0, HK_ROW_LEN);
    table_end(1'b1, HK_STEER_WORDS);
    // the steering words swapped above are put back and used by a request
    env.load_table(1'b1, 0);
    env.select_cal(env.catalog[group[0]].cal);
    env.push_catalog(group[0], env.next_row_addr());
    env.wait_records(env.accepted_rows.size(), 50_000);
    env.check(env.expect_queue.size() == 0, "request after the table end accesses");
  endtask

  // ---------------------------------------------------------------------------
  // TRANSFERS RIGHT AFTER A PUSH OR A CTRL WRITE
  // ---------------------------------------------------------------------------
  // A write takes effect in the first cycle of its access phase, and the
  // next transfer is decided in its setup cycle, the cycle after (interface,
  // Registers). So a push is queued for a transfer that follows it without
  // an idle cycle, which must see the table and ring refusals, and a push
  // right after a CTRL write sees the new QUEUE_EN.
  task automatic right_after();
    logic [11:0] addrs[4];
    logic [31:0] word0;
    logic [31:0] row_addr;
    logic [31:0] rdata;
    logic error;
    int unsigned waits;
    addrs = '{REG_TAB_DATA, REG_RING_LOG, REG_RING_BASE, REG_TAB_DATA};
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    word0 = env.model_cal_word(env.catalog[group[0]].cal, 0);
    env.monitor_consume = 1'b1;
    foreach (addrs[k]) begin
      env.reg_write(REG_TAB_ADDR, 32'h0);
      row_addr = env.next_row_addr();
      env.place_row(row_addr, env.catalog[group[k%group.size()]].row, 32'hff);
      env.reg_write(REG_REQ_ADDR, row_addr);
      env.push_catalog_staged(group[k%group.size()], row_addr);
      if (k == 3) begin
        env.u_apb.read(addrs[k], rdata, error, waits);
        env.check(error, "TAB_DATA read right after a push: PSLVERR");
      end else begin
        env.u_apb.write(addrs[k], (addrs[k] == REG_TAB_DATA) ? ~word0 : 32'h0000_0002, error,
                        waits);
        env.check(error, $sformatf("write to %03h right after a push: PSLVERR", addrs[k]));
      end
      env.wait_records(env.accepted_rows.size(), 50_000);
      env.reg_expect(REG_TAB_ADDR, 32'h0, 32'hffff_ffff, "TAB_ADDR not advanced");
      env.reg_expect(REG_RING_LOG, 32'd9, 32'hffff_ffff, "RING_LOG unchanged");
      env.reg_expect(REG_RING_BASE, RingBase, 32'hffff_ffff, "RING_BASE unchanged");
    end
    env.reg_write(REG_TAB_ADDR, 32'h0);
    env.reg_expect(REG_TAB_DATA, word0, 32'hffff_ffff, "calibration word 0 unchanged");

    // QUEUE_EN written right before the push
    env.reg_write(REG_CTRL, 32'h0);
    row_addr = env.next_row_addr();
    env.place_row(row_addr, env.catalog[group[0]].row, 32'hff);
    env.reg_write(REG_REQ_ADDR, row_addr);
    env.reg_write(REG_CTRL, 32'h1);
    env.push_catalog_staged(group[0], row_addr);
    row_addr = env.next_row_addr();
    env.place_row(row_addr, env.catalog[group[0]].row, 32'hff);
    env.reg_write(REG_REQ_ADDR, row_addr);
    env.reg_write(REG_CTRL, 32'h0);
    env.u_apb.write(REG_REQ_PUSH, 32'h3c00_0000, error, waits);
    env.check(error, "push right after QUEUE_EN is cleared: PSLVERR");
    env.reg_expect(REG_PUSH_ERR, 32'h8, 32'hffff_ffff, "PUSH_ERR: queue disabled");
    env.wait_records(env.accepted_rows.size(), 50_000);
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0, "records of the pushes right after other transfers");
  endtask

  // ---------------------------------------------------------------------------
  // TABLE ACCESS AROUND THE LAST WRITE RESPONSE
  // ---------------------------------------------------------------------------
  // Tables are refused while a request is in flight, that is popped and its
  // write response not yet received (interface, Where requests meet). A
  // TAB_DATA write is started a different number of cycles after WLAST in
  // each trial, so its setup cycle falls before and after the cycle of the
  // response. One whose setup cycle comes before the response must be
  // refused and one after it accepted. The cycle of the response itself is
  // left open and only noted.
  localparam int unsigned EdgeTrials = 12;
  localparam int unsigned EdgeResponse = 20;  // cycles from WLAST to the response

  longint unsigned table_setup_cycle = 0;

  always @(posedge env.clk) begin
    if (env.write_setup(REG_TAB_DATA)) table_setup_cycle = env.cycle;
  end

  task automatic busy_end();
    int unsigned outcomes[int];
    logic [31:0] word0;
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    word0 = env.model_cal_word(env.catalog[group[0]].cal, 0);
    env.u_mem.write_latency = EdgeResponse;
    env.monitor_consume = 1'b1;
    for (int unsigned trial = 0; trial < EdgeTrials; trial++) begin
      int unsigned wlasts;
      int unsigned responses;
      longint unsigned response_cycle;
      int delta;
      logic error;
      int unsigned waits;
      env.reg_write(REG_TAB_ADDR, 32'h0);
      wlasts = env.u_mem.wlast_log.size();
      responses = env.u_mem.write_log.size();
      env.push_catalog(group[trial%group.size()], env.next_row_addr());
      while (env.u_mem.wlast_log.size() == wlasts) @(posedge env.clk);
      env.cycles(EdgeResponse - 7 + trial);
      env.u_apb.write(REG_TAB_DATA, ~word0, error, waits);
      env.wait_records(env.accepted_rows.size(), 10_000);
      response_cycle = env.u_mem.write_log[responses].b_cycle;
      delta = int'(table_setup_cycle) - int'(response_cycle);
      if (outcomes.exists(delta)) outcomes[delta]++;
      else outcomes[delta] = 1;
      if (delta == 0) begin
        env.note($sformatf("TAB_DATA write decided in the cycle of the response: PSLVERR %0d", error
                 ));
      end else begin
        env.check(
            error == (delta < 0), $sformatf(
            "TAB_DATA write decided %0d cycles after the write response: PSLVERR %0d", delta, error
            ));
      end
      env.reg_expect(REG_TAB_ADDR, error ? 32'h0 : 32'h1, 32'hffff_ffff,
                     "TAB_ADDR advanced exactly when the write was accepted");
      // an accepted write is read back and undone before the next push
      env.reg_write(REG_TAB_ADDR, 32'h0);
      env.reg_expect(REG_TAB_DATA, error ? word0 : ~word0, 32'hffff_ffff,
                     "calibration word 0 written exactly when the write was accepted");
      if (!error) begin
        env.reg_write(REG_TAB_ADDR, 32'h0);
        env.reg_write(REG_TAB_DATA, word0);
      end
    end
    env.u_mem.write_latency = 4;
    env.monitor_consume = 1'b0;
    env.check(outcomes.exists(-1) && outcomes.exists(1), $sformatf(
              "TAB_DATA writes decided one cycle before and after the response: %0d, %0d",
              outcomes.exists(
                  -1
              ) ? outcomes[-1] : 0,
              outcomes.exists(
                  1
              ) ? outcomes[1] : 0
              ));
    env.reg_write(REG_TAB_ADDR, 32'h0);
    env.reg_expect(REG_TAB_DATA, word0, 32'hffff_ffff, "calibration word 0 unchanged");
  endtask

  // ---------------------------------------------------------------------------
  // CORRECTOR EVENT CYCLES
  // ---------------------------------------------------------------------------
  // A sample on the ADC ports in cycle t raises a swap in t+1, a sequence
  // error in t+2 and a discard in t+4 (interface, Interrupts). An event in
  // cycle E shows in reads set up in E+1 or later (interface, Registers), so
  // its status bit is set from E+1 and irq_o, the enabled status bits
  // registered, from E+2. A write of one set up in cycle W clears the bit
  // from W+1, unless the event falls in W or later.
  localparam int SwapOffset = 1;
  localparam int SeqOffset = 2;
  localparam int DiscardOffset = 4;
  localparam int unsigned IrqTraceDepth = 256;  // cycles of irq_o kept

  longint unsigned read_setup_cycle = 0;
  longint unsigned clear_setup_cycle = 0;
  longint unsigned marked_cycle = 0;
  logic [HK_CHAN_W-1:0] marked_channel = '0;
  bit marked_armed = 1'b0;
  logic irq_trace[IrqTraceDepth];
  int unsigned channel_next = 0;

  always @(posedge env.clk) begin
    if (env.psel && !env.penable && !env.pwrite) read_setup_cycle = env.cycle;
    if (env.write_setup(REG_IRQ_STATUS)) clear_setup_cycle = env.cycle;
    irq_trace[env.cycle%IrqTraceDepth] = env.irq;
    if (marked_armed && env.adc_valid && env.adc_channel == marked_channel) begin
      marked_cycle = env.cycle;
      marked_armed = 1'b0;
    end
  end

  // Returns at the edge that ends the cycle in which the marked sample is
  // on the ADC ports, so a transfer started at once is set up in the next
  // cycle.
  task automatic wait_marked();
    do @(posedge env.clk); while (!(env.adc_valid && env.adc_channel == marked_channel));
  endtask

  function automatic string cycle_name(input longint signed offset);
    if (offset < 0) return $sformatf("E-%0d", -offset);
    if (offset == 0) return "E";
    return $sformatf("E+%0d", offset);
  endfunction

  // irq_o in cycles first to last, with only the event's bit enabled (or
  // bits that show together), against the status bit of the cycle before.
  // A clear_setup of zero means no clearing write.
  function automatic void check_irq_trace(
      input longint unsigned event_cycle, input longint unsigned clear_setup,
      input longint unsigned first, input longint unsigned last, input string what);
    string seen;
    string expected;
    int unsigned wrong;
    seen = "";
    expected = "";
    wrong = 0;
    for (longint unsigned c = first; c <= last; c++) begin
      logic status_before;
      status_before = (c - 1 >= event_cycle + 1) &&
          !(clear_setup != 0 && event_cycle < clear_setup && c - 1 >= clear_setup + 1);
      if (irq_trace[c%IrqTraceDepth] !== status_before) wrong++;
      seen = {seen, irq_trace[c%IrqTraceDepth] ? "1" : "0"};
      expected = {expected, status_before ? "1" : "0"};
    end
    env.check(wrong == 0 && env.cycle > last && env.cycle - first < IrqTraceDepth, $sformatf(
              "%s: irq_o from %s to %s is %s, expected %s",
              what,
              cycle_name(
                  longint'(first) - longint'(event_cycle)
              ),
              cycle_name(
                  longint'(last) - longint'(event_cycle)
              ),
              seen,
              expected
              ));
  endfunction

  // The next expected channel, then one channel skipped. Correction is off
  // after reset, so each beat carries its sample unchanged.
  function automatic void queue_skip();
    logic [HK_CHAN_W-1:0] good;
    good = HK_CHAN_W'(channel_next % HK_CHANNELS);
    marked_channel = HK_CHAN_W'((channel_next + 2) % HK_CHANNELS);
    marked_armed = 1'b1;
    env.u_adc.push_sample(good, 16'h0123, 16'h4567, 1'b0, 32'h4567_0123);
    env.u_adc.push_sample(marked_channel, 16'h89ab, 16'hcdef, 1'b0, 32'hcdef_89ab);
    channel_next = (channel_next + 3) % HK_CHANNELS;
  endfunction

  // The next channel in order, to be discarded behind a held beat
  function automatic void queue_discard();
    marked_channel = HK_CHAN_W'(channel_next % HK_CHANNELS);
    marked_armed   = 1'b1;
    env.u_adc.push_sample(marked_channel, 16'h2468, 16'h1357, 1'b0, 32'h1357_2468);
    channel_next = (channel_next + 1) % HK_CHANNELS;
  endfunction

  function automatic void queue_event(input bit discard);
    if (discard) queue_discard();
    else queue_skip();
  endfunction

  function automatic string event_name(input bit discard);
    return discard ? "discard" : "sequence error";
  endfunction

  function automatic int event_offset(input bit discard);
    return discard ? DiscardOffset : SeqOffset;
  endfunction

  function automatic logic [IRQ_BITS-1:0] event_bit(input bit discard);
    return discard ? 10'(1 << IRQ_IQC_DISCARD) : 10'(1 << IRQ_IQC_SEQ);
  endfunction

  function automatic logic [11:0] event_counter(input bit discard);
    return discard ? REG_IQC_DISCARDS : REG_IQC_SEQ_ERRORS;
  endfunction

  // Trials by setup cycle minus event cycle
  int unsigned status_outcomes[int];
  int unsigned count_outcomes [int];
  int unsigned race_outcomes  [int];

  function automatic void tally(ref int unsigned outcomes[int], input int delta);
    outcomes[delta] = outcomes.exists(delta) ? outcomes[delta] + 1 : 1;
  endfunction

  // One event, and a read of IRQ_STATUS or of the event's counter set up
  // lead cycles (one or more) after the sample is on the ports. The read
  // must show the event exactly when its setup cycle comes after the
  // event's.
  task automatic event_read(input bit discard, input bit read_counter, input int unsigned lead);
    logic [31:0] count_before;
    logic [31:0] value;
    longint unsigned event_cycle;
    longint unsigned setup;
    int delta;
    bit shown;
    string register;
    string what;
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_read(event_counter(discard), count_before);
    env.cycles(10);
    queue_event(discard);
    wait_marked();
    env.cycles(lead - 1);
    env.reg_read(read_counter ? event_counter(discard) : REG_IRQ_STATUS, value);
    setup = read_setup_cycle;
    env.cycles(12);

    event_cycle = marked_cycle + longint'(event_offset(discard));
    delta = int'(setup) - int'(event_cycle);
    shown = delta >= 1;
    register = "IRQ_STATUS";
    if (read_counter) register = "counter";
    what = $sformatf("%s, %s read set up in %s", event_name(discard), register, cycle_name(delta));
    env.check(
        setup == marked_cycle + lead, $sformatf(
        "%s: read set up %0d cycles after the sample, planned %0d", what, setup - marked_cycle, lead
        ));
    if (read_counter) begin
      tally(count_outcomes, delta);
      env.check(value == count_before + 32'(shown), $sformatf(
                "%s: %0d, expected %0d", what, value, count_before + 32'(shown)));
    end else begin
      tally(status_outcomes, delta);
      env.check(value[IRQ_BITS-1:0] == (shown ? event_bit(discard) : '0), $sformatf(
                "%s: %b, expected %b", what, value[IRQ_BITS-1:0], shown ? event_bit(discard) : '0));
    end
    env.reg_expect(event_counter(discard), count_before + 1, 32'hffff_ffff, {what, ", counted once"
                   });
    check_irq_trace(event_cycle, 0, marked_cycle - 2, event_cycle + 6, what);
  endtask

  // Reads set up in the event's cycle and the next must both have run.
  function automatic void check_straddle(input int unsigned outcomes[int], input string what);
    env.check(outcomes.exists(0) && outcomes.exists(1), $sformatf(
              "%s set up in the event's cycle and the next: %0d, %0d",
              what,
              outcomes.exists(
                  0
              ) ? outcomes[0] : 0,
              outcomes.exists(
                  1
              ) ? outcomes[1] : 0
              ));
  endfunction

  // One event against a write of one to its bit started delay cycles after
  // the sample is queued. The bit stays set exactly when the event falls in
  // or after the setup cycle of the write (interface, Interrupts).
  task automatic race_trial(input bit discard, input int unsigned delay, input int unsigned settle);
    longint unsigned event_cycle;
    longint unsigned setup;
    int delta;
    logic error;
    int unsigned waits;
    logic [IRQ_BITS-1:0] expected;
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.cycles(10);
    fork
      queue_event(discard);
      begin
        env.cycles(delay);
        env.u_apb.write(REG_IRQ_STATUS, 32'(event_bit(discard)), error, waits);
      end
    join
    setup = clear_setup_cycle;
    env.cycles(settle);
    event_cycle = marked_cycle + longint'(event_offset(discard));
    delta = int'(event_cycle) - int'(setup);
    expected = (delta >= 0) ? event_bit(discard) : '0;
    tally(race_outcomes, delta);
    env.check(!error, "IRQ_STATUS write without PSLVERR");
    check_irq_trace(
        event_cycle, setup, marked_cycle - 2, ((event_cycle > setup) ? event_cycle : setup) + 4,
        $sformatf("%s %0d cycles after the clearing write's setup cycle", event_name(discard), delta
        ));
    env.check_irq(expected, event_bit(discard), event_bit(discard), $sformatf(
                  "%s %0d cycles after the clearing write's setup cycle", event_name(discard), delta
                  ));
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE ERROR
  // ---------------------------------------------------------------------------
  // A channel skipped, with IRQ_STATUS read from t+1 to t+5 and
  // IQC_SEQ_ERRORS in t+2 and t+3, then the clearing write set up before,
  // in and after the cycle of the error.
  localparam int unsigned RaceTrials = 10;

  task automatic sequence_events();
    int unsigned errors_expected;
    env.fresh_block(9);
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_SEQ));
    // the first sample after reset sets the expected channel
    env.u_adc.push_sample(4'h0, 16'h0001, 16'h0002, 1'b0, 32'h0002_0001);
    channel_next = 1;
    env.cycles(10);
    env.check(!env.irq, "irq_o low after the first sample");
    errors_expected = 0;

    status_outcomes.delete();
    count_outcomes.delete();
    for (int unsigned lead = 1; lead <= SeqOffset + 3; lead++) begin
      event_read(1'b0, 1'b0, lead);
      errors_expected++;
    end
    for (int unsigned lead = SeqOffset; lead <= SeqOffset + 1; lead++) begin
      event_read(1'b0, 1'b1, lead);
      errors_expected++;
    end
    check_straddle(status_outcomes, "sequence error, IRQ_STATUS reads");
    check_straddle(count_outcomes, "sequence error, IQC_SEQ_ERRORS reads");

    race_outcomes.delete();
    for (int unsigned trial = 0; trial < RaceTrials; trial++) begin
      race_trial(1'b0, trial, 10);
      errors_expected++;
    end
    env.check_race_offsets(race_outcomes,
                           "sequence errors one cycle before, in and after the setup cycle");
    env.reg_expect(REG_IQC_SEQ_ERRORS, 32'(errors_expected), 32'hffff_ffff,
                   "IQC_SEQ_ERRORS counts every sample out of order");
  endtask

  // ---------------------------------------------------------------------------
  // STREAM DISCARD
  // ---------------------------------------------------------------------------
  // The sink holds TREADY low, so one beat is held and the next sample is
  // discarded at the output stage, with the same reads from t+1 to t+7 and
  // in t+4 and t+5, and the same race with a clearing write.
  task automatic hold_one_beat();
    env.u_sink.ready_pct = 0;
    env.cycles(4);
    env.u_adc.push_sample(HK_CHAN_W'(channel_next % HK_CHANNELS), 16'h1111, 16'h2222, 1'b0,
                          32'h2222_1111);
    channel_next = (channel_next + 1) % HK_CHANNELS;
    env.cycles(10);
  endtask

  task automatic release_beat();
    env.u_sink.ready_pct = 100;
    env.cycles(10);
  endtask

  task automatic discard_events();
    int unsigned discards_expected;
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_DISCARD));
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.cycles(10);
    env.check(!env.irq, "irq_o low before the first discard");
    discards_expected = 0;

    status_outcomes.delete();
    count_outcomes.delete();
    for (int unsigned lead = 1; lead <= DiscardOffset + 3; lead++) begin
      hold_one_beat();
      event_read(1'b1, 1'b0, lead);
      discards_expected++;
      release_beat();
    end
    for (int unsigned lead = DiscardOffset; lead <= DiscardOffset + 1; lead++) begin
      hold_one_beat();
      event_read(1'b1, 1'b1, lead);
      discards_expected++;
      release_beat();
    end
    check_straddle(status_outcomes, "discard, IRQ_STATUS reads");
    check_straddle(count_outcomes, "discard, IQC_DISCARDS reads");

    race_outcomes.delete();
    for (int unsigned trial = 0; trial < RaceTrials + 4; trial++) begin
      hold_one_beat();
      race_trial(1'b1, trial, 12);
      discards_expected++;
      release_beat();
    end
    env.check_race_offsets(race_outcomes,
                           "discards one cycle before, in and after the setup cycle");
    env.reg_expect(REG_IQC_DISCARDS, 32'(discards_expected), 32'hffff_ffff,
                   "IQC_DISCARDS counts every discarded sample");
  endtask

  // ---------------------------------------------------------------------------
  // SOLVER BUSY
  // ---------------------------------------------------------------------------
  // IQC_STATUS bit 1 shows the solver at work (interface, Registers). The
  // corrector scripts mask it, so here one window of 2^14 frames is sent
  // with estimation on and correction off, and IQC_STATUS is read in every
  // transfer from the last sample until the set becomes pending. The busy
  // bit must be seen set, and clear once the set is pending. The stream
  // carries every sample unchanged, as correction stays off.
  localparam int unsigned WindowFrames = 1 << HK_WLOG_MIN;
  localparam int unsigned SolveLimit = 8_192;  // the specification's solver bound

  logic [31:0] noise_state = 32'h7a31_c9e5;

  function automatic void push_noise(input int unsigned channel, input logic chirp);
    logic [31:0] value;
    noise_state = xorshift32(noise_state);
    value = {{3{noise_state[31]}}, noise_state[31:19], {3{noise_state[15]}}, noise_state[15:3]};
    env.u_adc.push_sample(HK_CHAN_W'(channel), value[15:0], value[31:16], chirp, value);
  endfunction

  // IQC_STATUS read back to back from the window's last sample until a set
  // is pending
  task automatic wait_solved(output int unsigned busy_reads, output int unsigned reads,
                             output logic [31:0] status);
    longint unsigned start;
    while (env.u_adc.pending() != 0) @(posedge env.clk);
    busy_reads = 0;
    reads = 0;
    start = env.cycle;
    forever begin
      env.reg_read(REG_IQC_STATUS, status);
      reads++;
      if (status[1]) busy_reads++;
      if (status[0] || env.cycle - start > SolveLimit + 200) break;
    end
    env.note($sformatf(
             "IQC_STATUS read %0d times until the set was pending, busy in %0d, %0d cycles",
             reads,
             busy_reads,
             env.cycle - start
             ));
    env.check(status[0], $sformatf(
              "set pending within %0d cycles of the last sample", SolveLimit + 200));
  endtask

  task automatic solver_busy();
    int unsigned busy_reads;
    int unsigned reads;
    logic [31:0] status;
    env.fresh_block(9);
    env.reg_write(REG_IQC_CTRL, 32'(HK_WLOG_MIN) << IQC_WLOG_LSB | 32'(1 << IQC_ESTIMATE_EN));
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.cycles(10);
    for (int unsigned frame = 0; frame < WindowFrames; frame++) begin
      for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) push_noise(channel, 1'b0);
    end
    while (env.u_adc.pending() != 0) @(posedge env.clk);
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'h0000_0001, "no set pending before the window ends");
    wait_solved(busy_reads, reads, status);
    env.check(
        busy_reads != 0, $sformatf(
        "IQC_STATUS solver busy seen while the set was solved (%0d of %0d reads)", busy_reads, reads
        ));
    env.reg_expect(REG_IQC_STATUS, 32'h1, 32'h0000_0003, "set pending and solver idle");
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, "one set solved");
    env.reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_SOLVED), 32'(1 << IRQ_IQC_SOLVED),
                   "IQC_SOLVED set");
  endtask

  // ---------------------------------------------------------------------------
  // SWAP CYCLE
  // ---------------------------------------------------------------------------
  // Each trial swaps in one set with a chirp-marked channel 0 sample and
  // makes planned transfers around the swap's cycle E = t+1. The set left
  // pending above goes first, and every marker starts the window whose set
  // the next trial swaps in. IRQ_STATUS, IQC_SWAPS and IQC_STATUS bit 0 are
  // each read in E and E+1, and three trials race a write of one to
  // IQC_SWAP set up in E-1, E and E+1. In the last trial the marker is out
  // of order, so its sequence error falls in E+1 and shows only from E+2.
  typedef struct {
    int          offset;  // setup cycle minus E
    logic [11:0] addr;
    bit          clear;   // a write of one to IQC_SWAP instead of a read
  } planned_transfer_t;

  localparam int unsigned SwapTrials = 8;

  int unsigned swap_outcomes[int];

  function automatic planned_transfer_t read_at(input int offset, input logic [11:0] addr);
    return '{offset: offset, addr: addr, clear: 1'b0};
  endfunction

  function automatic planned_transfer_t clear_at(input int offset);
    return '{offset: offset, addr: REG_IRQ_STATUS, clear: 1'b1};
  endfunction

  function automatic void swap_plan(input int unsigned number, output planned_transfer_t plan[$]);
    plan.delete();
    case (number)
      0: begin
        plan.push_back(read_at(0, REG_IRQ_STATUS));
        plan.push_back(read_at(2, REG_IQC_SWAPS));
      end
      1: begin
        plan.push_back(read_at(0, REG_IQC_SWAPS));
        plan.push_back(read_at(2, REG_IQC_STATUS));
      end
      2: begin
        plan.push_back(read_at(0, REG_IQC_STATUS));
        plan.push_back(read_at(2, REG_IRQ_STATUS));
      end
      3: begin
        plan.push_back(read_at(-1, REG_IQC_SWAPS));
        plan.push_back(read_at(1, REG_IQC_SWAPS));
      end
      4: begin
        plan.push_back(clear_at(-1));
        plan.push_back(read_at(1, REG_IQC_STATUS));
        plan.push_back(read_at(3, REG_IRQ_STATUS));
      end
      5: begin
        plan.push_back(read_at(-2, REG_IQC_STATUS));
        plan.push_back(clear_at(0));
        plan.push_back(read_at(2, REG_IRQ_STATUS));
      end
      6: begin
        plan.push_back(read_at(-1, REG_IRQ_STATUS));
        plan.push_back(clear_at(1));
        plan.push_back(read_at(3, REG_IRQ_STATUS));
      end
      default: begin
        plan.push_back(read_at(1, REG_IRQ_STATUS));
        plan.push_back(read_at(3, REG_IRQ_STATUS));
      end
    endcase
  endfunction

  // Value of a read set up in cycle setup, for a swap in swap_cycle and a
  // clearing write set up in clear_setup (zero for none)
  function automatic logic [31:0] swap_read_expected(
      input logic [11:0] addr, input longint unsigned setup, input longint unsigned swap_cycle,
      input longint unsigned clear_setup, input bit out_of_order, input logic [31:0] swaps_before);
    logic [IRQ_BITS-1:0] bits;
    bit shown;
    shown = setup >= swap_cycle + 1;
    case (addr)
      REG_IRQ_STATUS: begin
        bits = '0;
        bits[IRQ_IQC_SWAP] = shown &&
            !(clear_setup != 0 && swap_cycle < clear_setup && setup >= clear_setup + 1);
        bits[IRQ_IQC_SEQ] = out_of_order &&
            setup >= swap_cycle + longint'(SeqOffset - SwapOffset) + 1;
        return 32'(bits);
      end
      REG_IQC_SWAPS: return swaps_before + 32'(shown);
      REG_IQC_STATUS: return shown ? 32'h0 : 32'h1;
      default: return 32'hx;
    endcase
  endfunction

  function automatic string register_name(input logic [11:0] addr);
    case (addr)
      REG_IRQ_STATUS: return "IRQ_STATUS";
      REG_IQC_SWAPS:  return "IQC_SWAPS";
      REG_IQC_STATUS: return "IQC_STATUS";
      default:        return "?";
    endcase
  endfunction

  task automatic swap_trial(input int unsigned number);
    planned_transfer_t plan[$];
    logic [31:0] values[$];
    longint unsigned setups[$];
    logic [31:0] swaps_before;
    longint unsigned swap_cycle;
    longint unsigned clear_setup;
    int lead;
    bit out_of_order;
    string what;
    swap_plan(number, plan);
    out_of_order = number == SwapTrials - 1;
    what = $sformatf("swap %0d, marker in order", number);
    if (out_of_order) what = $sformatf("swap %0d, marker out of order", number);
    env.reg_write(
        REG_IRQ_ENABLE,
        out_of_order ? 32'(1 << IRQ_IQC_SWAP | 1 << IRQ_IQC_SEQ) : 32'(1 << IRQ_IQC_SWAP));
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_read(REG_IQC_SWAPS, swaps_before);
    env.reg_expect(REG_IQC_STATUS, 32'h1, 32'h0000_0003, {what, ", set pending before the marker"});
    env.cycles(10);
    env.check(!env.irq, {what, ": irq_o low before the marker"});

    // The marker is queued at a falling edge and is on the ports in the
    // next cycle t. Transfers start early enough for the first planned one.
    lead = -(SwapOffset + plan[0].offset);
    if (lead < 0) lead = 0;
    marked_channel = '0;
    marked_armed = 1'b1;
    clear_setup = 0;
    @(posedge env.clk);
    fork
      begin
        env.cycles(lead);
        @(negedge env.clk);
        push_noise(0, 1'b1);
      end
      begin
        int position;  // start of this cycle minus t
        position = -(lead + 1);
        foreach (plan[k]) begin
          int setup;
          logic [31:0] value;
          logic error;
          int unsigned waits;
          setup = SwapOffset + plan[k].offset;
          env.cycles(setup - position);
          if (plan[k].clear) begin
            env.u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_SWAP), error, waits);
            env.check(!error, {what, ": IRQ_STATUS write without PSLVERR"});
            clear_setup = clear_setup_cycle;
            setups.push_back(clear_setup_cycle);
            values.push_back('0);
          end else begin
            env.reg_read(plan[k].addr, value);
            setups.push_back(read_setup_cycle);
            values.push_back(value);
          end
          position = setup + 2;
        end
      end
    join
    env.cycles(8);

    // every transfer against the cycle of the swap
    swap_cycle = marked_cycle + longint'(SwapOffset);
    foreach (plan[k]) begin
      longint signed offset;
      string kind;
      offset = longint'(setups[k]) - longint'(swap_cycle);
      kind   = "read";
      if (plan[k].clear) kind = "write";
      env.check(offset == plan[k].offset, $sformatf(
                "%s: %s %s set up in %s, planned %s",
                what,
                register_name(
                    plan[k].addr
                ),
                kind,
                cycle_name(
                    offset
                ),
                cycle_name(
                    plan[k].offset
                )
                ));
      if (plan[k].clear) begin
        tally(swap_outcomes, -int'(offset));
      end else begin
        logic [31:0] expected;
        expected = swap_read_expected(plan[k].addr, setups[k], swap_cycle, clear_setup,
                                      out_of_order, swaps_before);
        env.check(values[k] == expected, $sformatf(
                  "%s: %s set up in %s is %h, expected %h",
                  what,
                  register_name(
                      plan[k].addr
                  ),
                  cycle_name(
                      offset
                  ),
                  values[k],
                  expected
                  ));
      end
    end
    check_irq_trace(swap_cycle, clear_setup, marked_cycle - 2,
                    (clear_setup > swap_cycle ? clear_setup : swap_cycle) + 6, what);
    env.reg_expect(REG_IQC_STATUS, 32'h0, 32'h0000_0003, {what, ", no set pending after the swap"});
    env.reg_expect(REG_IQC_SWAPS, swaps_before + 1, 32'hffff_ffff, {what, ", counted once"});
  endtask

  task automatic swap_events();
    int unsigned busy_reads;
    int unsigned reads;
    logic [31:0] status;
    swap_outcomes.delete();
    for (int unsigned number = 0; number < SwapTrials; number++) begin
      if (number != 0) begin
        // the rest of the window that the last marker began
        for (int unsigned channel = 1; channel < HK_CHANNELS; channel++) push_noise(channel, 1'b0);
        for (int unsigned frame = 1; frame < WindowFrames; frame++) begin
          for (int unsigned channel = 0; channel < HK_CHANNELS; channel++)
          push_noise(channel, 1'b0);
        end
        wait_solved(busy_reads, reads, status);
        env.reg_expect(REG_IQC_WINDOWS, 32'(number + 1), 32'hffff_ffff, $sformatf(
                       "set %0d solved", number + 1));
      end
      if (number == SwapTrials - 1) begin
        // channel 5 where channel 0 is expected, so channel 0 is out of order next
        push_noise(5, 1'b0);
        env.cycles(10);
      end
      swap_trial(number);
    end
    env.check_race_offsets(swap_outcomes, "swaps one cycle before, in and after the setup cycle");
    env.reg_expect(REG_IQC_SEQ_ERRORS, 32'h2, 32'hffff_ffff,
                   "IQC_SEQ_ERRORS counts channel 5 and the marked channel 0");
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic main();
    register_map(map);
    env.start_catalog(64);
    env.shared_cal_group_checked(group, 3);
    field_masks();
    address_decode();
    write_one_to_clear();
    push_rules();
    table_ends();
    right_after();
    busy_end();
    sequence_events();
    discard_events();
    solver_busy();
    swap_events();
    env.finish();
  endtask
endmodule
