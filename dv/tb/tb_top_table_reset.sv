module tb_top_table_reset;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned BankWidth = $clog2(HK_LANES);
  localparam int unsigned SteerIndex = 1234;  // angle 77, element 2
  localparam int unsigned LastBankIndex = ((HK_LANES - 1) << HK_STEER_AW) |
      (32'h0000_00a5 & (HK_STEER_DEPTH - 1));  // every bank bit set
  localparam int unsigned CalIndex = HK_ROW_LEN - 3;
  localparam int unsigned ResetLead = 30;  // picoseconds from rst_n falling to the clock edge
  localparam logic [31:0] CalReset = 32'h0000_3c00;
  localparam int unsigned ReportLimit = 10;

  logic [31:0] sample_state = 32'h6d2b_79f5;

  `include "hk_tb_steer_pins.svh"

  // ---------------------------------------------------------------------------
  // TABLES
  // ---------------------------------------------------------------------------
  logic [31:0] cal_copy[HK_ROW_LEN];

  // Both tables with words not used before, and TAB_ADDR after the
  // calibration table.
  task automatic load_tables();
    env.reg_write(REG_TAB_ADDR, 32'h0001_0000);
    for (int unsigned k = 0; k < HK_STEER_WORDS; k++) begin
      steer_copy[k] = draw();
      env.reg_write(REG_TAB_DATA, steer_copy[k]);
    end
    env.reg_write(REG_TAB_ADDR, 32'h0);
    for (int unsigned k = 0; k < HK_ROW_LEN; k++) begin
      cal_copy[k] = draw();
      env.reg_write(REG_TAB_DATA, cal_copy[k]);
    end
    env.reg_expect(REG_TAB_ADDR, 32'(HK_ROW_LEN), 32'hffff_ffff, "TAB_ADDR after the table loads");
  endtask

  // Reset returns every calibration word to 1 + 0i, and the cut transfer
  // then writes its word to calibration word 0.
  task automatic read_calibration(input logic [31:0] cut_word, input string what);
    int unsigned mismatches;
    env.reg_write(REG_TAB_ADDR, 32'h0);
    mismatches = 0;
    for (int unsigned k = 0; k < HK_ROW_LEN; k++) begin
      logic [31:0] data;
      logic [31:0] expected;
      expected = (k == 0) ? cut_word : CalReset;
      env.reg_read(REG_TAB_DATA, data);
      if (data !== expected) begin
        mismatches++;
        if (mismatches <= ReportLimit) begin
          env.check(1'b0, $sformatf(
                    "%s: calibration word %0d reads %h, expected %h", what, k, data, expected));
        end
      end
    end
    env.check(mismatches == 0, $sformatf(
              "%s: calibration words 1 to %0d read 1 + 0i and word 0 %h, %0d differ",
              what,
              HK_ROW_LEN - 1,
              cut_word,
              mismatches
              ));
  endtask

  // ---------------------------------------------------------------------------
  // RESET IN THE FIRST ACCESS CYCLE OF A TABLE WRITE
  // ---------------------------------------------------------------------------
  // The write is set up with TAB_ADDR at the chosen word, and its access
  // phase presents it to the RAM in the cycle after the setup cycle. rst_n
  // falls ResetLead ps before the edge that ends that cycle and rises
  // three cycles later. The host keeps the transfer on the bus, so it is
  // decided again after the reset against TAB_ADDR 0 and must complete
  // without PSLVERR, writing calibration word 0 and advancing TAB_ADDR to
  // 1 (interface, Registers and Tables).
  task automatic cut_write(input logic table_sel, input int unsigned index, input string what);
    logic [31:0] cut_word;
    logic error;
    int unsigned waits;
    longint unsigned edge_time;
    int unsigned bank;
    bit presented;
    bank = bank_of(index);
    env.note($sformatf("%s, TAB_ADDR %h", what, {15'h0, table_sel, 4'h0, 12'(index)}));
    load_tables();
    cut_word = draw();
    env.reg_write(REG_TAB_ADDR, {15'h0, table_sel, 4'h0, 12'(index)});
    fork
      env.u_apb.write(REG_TAB_DATA, cut_word, error, waits);
      begin
        do @(posedge env.clk); while (!env.write_setup(REG_TAB_DATA));
        edge_time = $time + 2 * env.HalfPeriod;
        #(2 * env.HalfPeriod - ResetLead - 1);

        // the write on the pins, one picosecond before rst_n falls
        if (table_sel) begin
          presented = ram_en[bank] === 1'b1 && ram_we[bank] === 1'b1 &&
              ram_addr[bank] === bank_addr_of(index) && ram_wdata[bank] === cut_word;
          env.check(presented, $sformatf(
                    "%s: bank %0d en_i %b we_i %b addr_i %h wdata_i %h, expected 1 1 %h %h",
                    what,
                    bank,
                    ram_en[bank],
                    ram_we[bank],
                    ram_addr[bank],
                    ram_wdata[bank],
                    bank_addr_of(
                        index
                    ),
                    cut_word
                    ));
          env.check((ram_en & ram_we & ~(HK_LANES'(1) << bank)) == '0, $sformatf(
                    "%s: no other steering bank written (en_i %b we_i %b)", what, ram_en, ram_we));
        end else begin
          env.check((ram_en & ram_we) == '0, $sformatf(
                    "%s: no steering bank written by a calibration write (en_i %b we_i %b)",
                    what,
                    ram_en,
                    ram_we
                    ));
        end

        watch_done = 1'b0;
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
      end
    join
    while (env.in_reset) @(posedge env.clk);
    env.request_epoch();
    env.note(
        $sformatf(
        "%s: the cut TAB_DATA write completed after the reset with %0d wait states", what, waits));

    env.check(!error, $sformatf(
              "%s: the cut TAB_DATA write decided again after the reset, PSLVERR %0d", what, error
              ));
    env.reg_expect(REG_TAB_ADDR, 32'h1, 32'hffff_ffff, $sformatf(
                   "%s: TAB_ADDR after the cut write wrote calibration word 0", what));
    read_steering(table_sel, index, cut_word, what);
    read_calibration(cut_word, what);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic main();
    env.watchdog_limit = 400_000;
    env.check(SteerIndex < HK_STEER_WORDS && bank_of(SteerIndex) != bank_of(LastBankIndex),
              $sformatf(
              "steering words %0d (bank %0d) and %0d (bank %0d) lie in two banks of the table",
              SteerIndex,
              bank_of(
                  SteerIndex
              ),
              LastBankIndex,
              bank_of(
                  LastBankIndex
              )
              ));
    env.check(BankWidth + HK_STEER_AW == $clog2(HK_STEER_WORDS) && $bits(
              env.u_dut.u_spec.g_bank[0].u_ram.wdata_i) == 32 && $bits(
              env.u_dut.u_spec.g_bank[0].u_ram.addr_i) == HK_STEER_AW, $sformatf(
              "%0d steering banks of %0d words, 32-bit words", HK_LANES, HK_STEER_DEPTH));
    env.reset_block(4);
    env.request_epoch();
    cut_write(TAB_STEER, SteerIndex, $sformatf("reset in a write of steering word %0d", SteerIndex
              ));
    cut_write(TAB_STEER, LastBankIndex, $sformatf(
              "reset in a write of steering word %0d", LastBankIndex));
    cut_write(TAB_CAL, CalIndex, $sformatf("reset in a write of calibration word %0d", CalIndex));
    env.finish();
  endtask
endmodule
