module hk_tb_env;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned HalfPeriod = 1250;  // 400 MHz in picoseconds

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND CYCLE COUNT
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic [63:0] cycle = '0;
  logic [ 1:0] release_count;
  logic        in_reset;  // block reset as the ports see it

  always #HalfPeriod clk = ~clk;

  // Reset falls before the first edge, so asynchronous resets act at once.
  initial #(HalfPeriod / 2) rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // The block leaves reset two rising edges after rst_n rises.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= '0;
    else if (release_count != 2'd3) release_count <= release_count + 2'd1;
  end

  assign in_reset = !rst_n || release_count < 2'd2;

  // Registers start from random values, and an asynchronous reset whose
  // net already starts low sees no edge, so the ports are only defined
  // after the first clock edge in reset. Reset checks start after it.
  logic powered = 1'b0;

  always @(posedge clk) powered <= 1'b1;

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [ HK_APB_ADDR_W-1:0] paddr;
  logic [              31:0] pwdata;
  logic [               3:0] pstrb;
  logic [               2:0] pprot;
  logic [              31:0] prdata;
  logic                      pready;
  logic                      pslverr;

  logic                      arvalid;
  logic                      arready;
  logic [   HK_AXI_ID_W-1:0] arid;
  logic [     HK_ADDR_W-1:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic                      arlock;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic                      rvalid;
  logic                      rready;
  logic [   HK_AXI_ID_W-1:0] rid;
  logic [ HK_AXI_DATA_W-1:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
  logic                      awvalid;
  logic                      awready;
  logic [   HK_AXI_ID_W-1:0] awid;
  logic [     HK_ADDR_W-1:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic                      awlock;
  logic [               3:0] awcache;
  logic [               2:0] awprot;
  logic                      wvalid;
  logic                      wready;
  logic [ HK_AXI_DATA_W-1:0] wdata;
  logic [ HK_AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic [   HK_AXI_ID_W-1:0] bid;
  logic [               1:0] bresp;

  logic                      adc_valid;
  logic [     HK_CHAN_W-1:0] adc_channel;
  logic [   HK_SAMPLE_W-1:0] adc_i;
  logic [   HK_SAMPLE_W-1:0] adc_q;
  logic                      adc_chirp;
  logic [ 2*HK_SAMPLE_W-1:0] adc_expect_data;
  logic                      adc_expect_check;
  logic                      tvalid;
  logic                      tready;
  logic [ 2*HK_SAMPLE_W-1:0] tdata;
  logic [HK_AXIS_USER_W-1:0] tuser;
  logic                      irq;
  logic                      replay_ready;
  logic                      replay_valid;
  logic [              63:0] replay_cycle;
  logic                      sink_ready;

  // ---------------------------------------------------------------------------
  // BLOCK
  // ---------------------------------------------------------------------------
  hk_rsp u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .adc_valid_i    (adc_valid),
      .adc_channel_i  (adc_channel),
      .adc_i_i        (adc_i),
      .adc_q_i        (adc_q),
      .adc_chirp_i    (adc_chirp),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------------------
  // PORT MODELS AND CHECKERS
  // ---------------------------------------------------------------------------
  hk_tb_apb_host u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  hk_tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp)
  );

  hk_tb_axi_check u_axi_check (
      .clk_i     (clk),
      .in_reset_i(in_reset),
      .powered_i (powered),
      .arvalid_i (arvalid),
      .arready_i (arready),
      .arid_i    (arid),
      .araddr_i  (araddr),
      .arlen_i   (arlen),
      .arsize_i  (arsize),
      .arburst_i (arburst),
      .arlock_i  (arlock),
      .arcache_i (arcache),
      .arprot_i  (arprot),
      .rvalid_i  (rvalid),
      .rready_i  (rready),
      .rid_i     (rid),
      .rdata_i   (rdata),
      .rresp_i   (rresp),
      .rlast_i   (rlast),
      .awvalid_i (awvalid),
      .awready_i (awready),
      .awid_i    (awid),
      .awaddr_i  (awaddr),
      .awlen_i   (awlen),
      .awsize_i  (awsize),
      .awburst_i (awburst),
      .awlock_i  (awlock),
      .awcache_i (awcache),
      .awprot_i  (awprot),
      .wvalid_i  (wvalid),
      .wready_i  (wready),
      .wdata_i   (wdata),
      .wstrb_i   (wstrb),
      .wlast_i   (wlast),
      .bvalid_i  (bvalid),
      .bready_i  (bready),
      .bid_i     (bid),
      .bresp_i   (bresp)
  );

  hk_tb_adc_source u_adc (
      .clk_i         (clk),
      .adc_valid_o   (adc_valid),
      .adc_channel_o (adc_channel),
      .adc_i_o       (adc_i),
      .adc_q_o       (adc_q),
      .adc_chirp_o   (adc_chirp),
      .ready_o       (replay_ready),
      .replay_valid_o(replay_valid),
      .replay_cycle_o(replay_cycle),
      .expect_data_o (adc_expect_data),
      .expect_check_o(adc_expect_check)
  );

  hk_tb_axis_sink u_sink (
      .clk_i         (clk),
      .in_reset_i    (in_reset),
      .powered_i     (powered),
      .cycle_i       (cycle),
      .adc_valid_i   (adc_valid),
      .adc_channel_i (adc_channel),
      .adc_chirp_i   (adc_chirp),
      .expect_data_i (adc_expect_data),
      .expect_check_i(adc_expect_check),
      .replay_valid_i(replay_valid),
      .replay_cycle_i(replay_cycle),
      .tvalid_i      (tvalid),
      .tready_i      (tready),
      .tdata_i       (tdata),
      .tuser_i       (tuser),
      .tready_o      (sink_ready)
  );

  // A replayed stream brings its own sink ready, cycle by cycle.
  bit replay_ready_select = 1'b0;

  assign tready = replay_ready_select ? replay_ready : sink_ready;

  // ---------------------------------------------------------------------------
  // PORTS IN RESET
  // ---------------------------------------------------------------------------
  int unsigned reset_port_failures = 0;
  longint unsigned reset_cycles_checked = 0;

  always @(posedge clk) begin
    if (in_reset && powered) begin
      reset_cycles_checked++;
      if (pready || irq) begin
        reset_port_failures++;
        if (reset_port_failures <= 10) begin
          $display("ERROR cycle %0d: in reset pready %0d irq %0d", cycle, pready, irq);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTS IN FLIGHT AT A RESET
  // ---------------------------------------------------------------------------
  // Accepted pushes less write responses, from the ports alone. The count is
  // cleared on a clock edge with rst_n low rather than at the falling edge,
  // so that the edge after rst_n falls still samples the count from before.
  logic        [15:0] requests_open;
  logic               push_accepted;
  logic               record_answered;
  int unsigned        reset_mid_request_hits = 0;

  assign push_accepted = psel && penable && pready && pwrite && !pslverr &&
      paddr[HK_APB_ADDR_W-1:2] == REG_REQ_PUSH[HK_APB_ADDR_W-1:2];
  assign record_answered = bvalid && bready;

  always @(posedge clk) begin
    if (!rst_n || !powered) requests_open <= '0;
    else requests_open <= requests_open + 16'(push_accepted) - 16'(record_answered);
  end

  logic rst_n_before;  // rst_n at the previous edge

  always @(posedge clk) rst_n_before <= rst_n;

  TopResetMidRequest :
  cover property (@(posedge clk) powered && rst_n_before && !rst_n && requests_open != 0);

  always @(posedge clk) begin
    if (powered && rst_n_before && !rst_n && requests_open != 0) reset_mid_request_hits++;
  end

  // ---------------------------------------------------------------------------
  // BOOKKEEPING
  // ---------------------------------------------------------------------------
  int unsigned     checks = 0;
  int unsigned     errors = 0;
  string           failure_reasons                 [$];
  longint unsigned watchdog_limit = 64'd20_000_000;

  initial begin
    longint unsigned limit;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
  end

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("ERROR watchdog: %0d cycles reached", cycle);
      $display("TEST FAILED");
      $display("  watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // A hung APB transfer stops the test, since little after it means much,
  // unless +keep_going asks to see the rest while bringing a unit up.
  bit keep_going = 1'b0;

  initial keep_going = $test$plusargs("keep_going");

  always @(posedge clk) begin
    if (u_apb.hung != 0 && !keep_going) begin
      $display("ERROR cycle %0d: APB transfer hung, stopping", cycle);
      finish();
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (ok) begin
      $display("CHECK ok: %s", what);
    end else begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (failure_reasons.size() < 40) failure_reasons.push_back(what);
    end
  endfunction

  function automatic void note(input string what);
    $display("NOTE cycle %0d: %s", cycle, what);
  endfunction

  // Trials counted by the offset of an event from the cycle it races with.
  // Offsets -1, 0 and +1 must each have been reached.
  function automatic void check_race_offsets(input int unsigned outcomes[int], input string what);
    check(outcomes.exists(-1) && outcomes.exists(0) && outcomes.exists(1), $sformatf(
          "%s: %0d, %0d, %0d",
          what,
          outcomes.exists(
              -1
          ) ? outcomes[-1] : 0,
          outcomes.exists(
              0
          ) ? outcomes[0] : 0,
          outcomes.exists(
              1
          ) ? outcomes[1] : 0
          ));
  endfunction

  // Count the port models' own failures and close the test.
  task automatic finish();
    check_records_closed();
    u_axi_check.report();
    u_sink.report("stream");
    $display(
        "CHECK apb: %0d transfers, %0d hung, %0d protocol failures, %0d wait-state counts compared",
        u_apb.transfers, u_apb.hung, u_apb.failures, wait_checks);
    $display("CHECK reset ports: %0d cycles in reset checked, %0d failures", reset_cycles_checked,
             reset_port_failures);
    $display("NOTE resets with a request between its push and its record: %0d",
             reset_mid_request_hits);
    if (u_axi_check.failures != 0) begin
      errors++;
      failure_reasons.push_back($sformatf("%0d AXI protocol violations", u_axi_check.failures));
    end
    if (u_sink.failures != 0) begin
      errors++;
      failure_reasons.push_back($sformatf("%0d stream failures", u_sink.failures));
    end
    if (u_apb.failures != 0) begin
      errors++;
      failure_reasons.push_back($sformatf("%0d APB failures", u_apb.failures));
    end
    if (reset_port_failures != 0) begin
      errors++;
      failure_reasons.push_back($sformatf("%0d port outputs active in reset", reset_port_failures));
    end
    if (u_mem.unloaded_reads != 0) begin
      errors++;
      failure_reasons.push_back($sformatf(
                                "%0d reads of memory no row was loaded at", u_mem.unloaded_reads));
    end
    $display("CHECK summary: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks != 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      if (checks == 0) $display("  no check ran");
      foreach (failure_reasons[k]) $display("  %s", failure_reasons[k]);
      $fatal(1, "test failed");
    end
    // $finish ends the run at the end of this time step; nothing after it may print
    forever @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // CYCLES AND RESET
  // ---------------------------------------------------------------------------
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Assert rst_n between edges, hold it for the given cycles, release it
  // between edges and return after the first rising edge at which the block
  // is out of reset.
  task automatic reset_assert();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  task automatic reset_release();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic reset_block(input int unsigned hold_cycles);
    reset_assert();
    repeat (hold_cycles) @(negedge clk);
    reset_release();
    while (in_reset) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  longint unsigned wait_checks = 0;

  function automatic int unsigned expected_waits(input logic [11:0] addr);
    return (addr == REG_TAB_DATA) ? 2 : 0;
  endfunction

  // Setup phase of a write to the register at addr on the ports
  function automatic bit write_setup(input logic [11:0] addr);
    return psel && !penable && pwrite && paddr[HK_APB_ADDR_W-1:2] == addr[HK_APB_ADDR_W-1:2];
  endfunction

  // A transfer that must complete with the given PSLVERR. Wait states are
  // checked on every transfer that completes without error.
  task automatic reg_write_expect(input logic [11:0] addr, input logic [31:0] data,
                                  input logic expect_error, input string what);
    logic error;
    int unsigned waits;
    u_apb.write(addr, data, error, waits);
    if (error != expect_error) begin
      check(1'b0, $sformatf(
            "%s: write %h to %h PSLVERR %0d, expected %0d", what, data, addr, error, expect_error));
    end
    if (!error) begin
      wait_checks++;
      if (waits != expected_waits(addr)) begin
        check(1'b0, $sformatf(
              "%s: write to %h took %0d wait states, expected %0d",
              what,
              addr,
              waits,
              expected_waits(
                  addr
              )
              ));
      end
    end
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    reg_write_expect(addr, data, 1'b0, "register write");
  endtask

  task automatic reg_read_status(input logic [11:0] addr, output logic [31:0] data,
                                 output logic error);
    int unsigned waits;
    u_apb.read(addr, data, error, waits);
    if (!error) begin
      wait_checks++;
      if (waits != expected_waits(addr)) begin
        check(1'b0, $sformatf(
              "read of %h took %0d wait states, expected %0d", addr, waits, expected_waits(addr)));
      end
    end
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    reg_read_status(addr, data, error);
    if (error) check(1'b0, $sformatf("read of %h gave PSLVERR", addr));
  endtask

  // Read and compare under a mask, printing the comparison.
  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s: read %h & %h = %h, expected %h", what, data, mask, data & mask, expected & mask));
  endtask

  // ---------------------------------------------------------------------------
  // LAYERS
  // ---------------------------------------------------------------------------
  `include "hk_tb_request.svh"
  `include "hk_tb_iqc.svh"
  `include "hk_tb_race.svh"

endmodule
