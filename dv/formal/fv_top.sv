// Formal harness for the whole request path of hk_rsp at the proof size.
module fv_top
  import hk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic [HK_APB_ADDR_W-1:0] paddr_i,
    input logic [             31:0] pwdata_i,
    input logic [              3:0] pstrb_i,
    input logic [              2:0] pprot_i,
    input logic                     m_axi_arready_i,
    input logic                     m_axi_rvalid_i,
    input logic [  HK_AXI_ID_W-1:0] m_axi_rid_i,
    input logic [HK_AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic [              1:0] m_axi_rresp_i,
    input logic                     m_axi_rlast_i,
    input logic                     m_axi_awready_i,
    input logic                     m_axi_wready_i,
    input logic                     m_axi_bvalid_i,
    input logic [  HK_AXI_ID_W-1:0] m_axi_bid_i,
    input logic [              1:0] m_axi_bresp_i,
    input logic                     adc_valid_i,
    input logic [    HK_CHAN_W-1:0] adc_channel_i,
    input logic [  HK_SAMPLE_W-1:0] adc_i_i,
    input logic [  HK_SAMPLE_W-1:0] adc_q_i,
    input logic                     adc_chirp_i,
    input logic                     m_axis_tready_i
);

  // ---------------------------------------------------------------------------
  // CUT POINTS
  // ---------------------------------------------------------------------------
  // The proof script replaces these with free values in every cycle. None of
  // them feeds a state machine, counter, valid, owner, destination or tag,
  // because every phase of the request path has a fixed length whatever the
  // data (the specification's Phase lengths), so the control below them is
  // the real RTL.
  //
  // hk_cfma_real    lane result value and status bits. Valid, owner and
  //                 destination travel in hk_cfma_lane's own pipeline.
  // hk_cov_fadd     binary32 sums and products of the averaging passes. The
  // hk_cov_fmul     pass schedule is the counter of hk_cov_fb.
  // hk_fp_round     rounding of the peak powers and of the two units above.
  // hk_sfu_recip    res_o only. The result valid and requester tag are a
  //                 shift register beside the arithmetic and stay real.
  // hk_snap_cal     x_o and nonfinite_o only. Valid and index stay real.
  // hk_spec_peaks   the peak list and den_nan_o. done_o is the scan counter
  //                 and stays real. A free peak valid only drops reciprocal
  //                 issues from their fixed slots, it never adds one.
  // hk_sfu_solver   the whole corrector solver. Its rsqrt requests are free
  //                 in every cycle, which covers a solver that asks in every
  //                 cycle. The fixed priority grants it only cycles that
  //                 neither hk_chol nor hk_spec uses, so its requests cannot
  //                 move a request-path result.
  // hk_iqc          the whole corrector. It meets the request path only in
  //                 the register block (events, status, coefficient reads)
  //                 and in the solver, so its outputs are free there.
  //
  // Values that are never read by any property (row data, tables, the
  // covariance and factor stores) stay real and fall out of the cone of
  // influence.

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // Reset in the first cycle only. The block leaves reset two edges later.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  ResetFirst :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic [              31:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      arvalid;
  logic [   HK_AXI_ID_W-1:0] arid;
  logic [     HK_ADDR_W-1:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic                      arlock;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic                      rready;
  logic                      awvalid;
  logic [   HK_AXI_ID_W-1:0] awid;
  logic [     HK_ADDR_W-1:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic                      awlock;
  logic [               3:0] awcache;
  logic [               2:0] awprot;
  logic                      wvalid;
  logic [ HK_AXI_DATA_W-1:0] wdata;
  logic [ HK_AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      bready;
  logic                      tvalid;
  logic [ 2*HK_SAMPLE_W-1:0] tdata;
  logic [HK_AXIS_USER_W-1:0] tuser;
  logic                      irq;

  hk_rsp u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .adc_valid_i    (adc_valid_i),
      .adc_channel_i  (adc_channel_i),
      .adc_i_i        (adc_i_i),
      .adc_q_i        (adc_q_i),
      .adc_chirp_i    (adc_chirp_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  fv_top_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (u_dut.rst_sync_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pready_i       (pready),
      .pslverr_i      (pslverr),
      .m_axi_arvalid_i(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_i (rready),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_awvalid_i(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wvalid_i (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_i  (wdata[HK_TAG_W-1:0]),
      .m_axi_wlast_i  (wlast),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_i (bready),
      .ring_space_i   (u_dut.u_ctl.u_writer.ring_space)
  );

  // ---------------------------------------------------------------------------
  // APB4 MASTER RULES
  // ---------------------------------------------------------------------------
  // Setup before access, signals stable until PREADY, PENABLE low after a
  // completed transfer. Addresses, data, strobes and timing are otherwise
  // free, so the host may push, refuse, reconfigure and access tables.
  logic                     setup_q;
  logic                     waiting_q;
  logic                     done_q;
  logic [HK_APB_ADDR_W-1:0] paddr_q;
  logic                     pwrite_q;
  logic [             31:0] pwdata_q;
  logic [              3:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    setup_q   <= psel_i && !penable_i;
    waiting_q <= psel_i && penable_i && !pready;
    done_q    <= psel_i && penable_i && pready;
    paddr_q   <= paddr_i;
    pwrite_q  <= pwrite_i;
    pwdata_q  <= pwdata_i;
    pstrb_q   <= pstrb_i;
  end

  ApbEnableNeedsSelect :
  assume property (@(posedge clk_i) !penable_i || psel_i);
  ApbEnableAfterSetup :
  assume property (@(posedge clk_i) first_q || !penable_i || setup_q || waiting_q);
  ApbAccessFollowsSetup :
  assume property (@(posedge clk_i)
      first_q || !(setup_q || waiting_q) ||
      (psel_i && penable_i && paddr_i == paddr_q && pwrite_i == pwrite_q &&
       pwdata_i == pwdata_q && pstrb_i == pstrb_q));
  ApbIdleAfterDone :
  assume property (@(posedge clk_i) first_q || !done_q || !penable_i);

  // ---------------------------------------------------------------------------
  // AXI4 SUBORDINATE RULES
  // ---------------------------------------------------------------------------
  // Read data only for an accepted burst, in order on ID 0, RLAST on the last
  // beat of each burst, and a response only for a burst whose address and
  // last beat were both accepted. A valid stays up with its payload until its
  // handshake. Ready signals, gaps and responses are otherwise free, and the
  // memory is reset with the block.
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BEAT_W = 8;

  logic [COUNT_W-1:0] reads_q;
  logic [ BEAT_W-1:0] beat_q;
  logic [COUNT_W-1:0] aw_open_q;
  logic [COUNT_W-1:0] w_open_q;
  logic               rvalid_q;
  logic               rready_q;
  logic               rlast_q;
  logic [        1:0] rresp_q;
  logic               bvalid_q;
  logic               bready_q;
  logic [        1:0] bresp_q;
  logic               ar_fire;
  logic               r_fire;
  logic               aw_fire;
  logic               wlast_fire;
  logic               b_fire;

  assign ar_fire    = arvalid && m_axi_arready_i;
  assign r_fire     = m_axi_rvalid_i && rready;
  assign aw_fire    = awvalid && m_axi_awready_i;
  assign wlast_fire = wvalid && m_axi_wready_i && wlast;
  assign b_fire     = m_axi_bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q   <= '0;
      beat_q    <= '0;
      aw_open_q <= '0;
      w_open_q  <= '0;
    end else begin
      reads_q   <= reads_q + COUNT_W'(ar_fire) - COUNT_W'(r_fire && m_axi_rlast_i);
      aw_open_q <= aw_open_q + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      w_open_q  <= w_open_q + COUNT_W'(wlast_fire) - COUNT_W'(b_fire);
      if (r_fire) begin
        beat_q <= m_axi_rlast_i ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rvalid_q <= m_axi_rvalid_i;
    rready_q <= rready;
    rlast_q  <= m_axi_rlast_i;
    rresp_q  <= m_axi_rresp_i;
    bvalid_q <= m_axi_bvalid_i;
    bready_q <= bready;
    bresp_q  <= m_axi_bresp_i;
  end

  ReadOnlyOutstanding :
  assume property (@(posedge clk_i) !m_axi_rvalid_i || reads_q != '0);
  ReadIdZero :
  assume property (@(posedge clk_i) !m_axi_rvalid_i || m_axi_rid_i == HK_AXI_ID);
  ReadLastBeat :
  assume property (@(posedge clk_i)
      !m_axi_rvalid_i || m_axi_rlast_i == (beat_q == BEAT_W'(HK_BURST_BEATS - 1)));
  ReadHeld :
  assume property (@(posedge clk_i)
      first_q || !rvalid_q || rready_q ||
      (m_axi_rvalid_i && m_axi_rlast_i == rlast_q && m_axi_rresp_i == rresp_q));
  ResponseOnlyWritten :
  assume property (@(posedge clk_i) !m_axi_bvalid_i || (aw_open_q != '0 && w_open_q != '0));
  ResponseIdZero :
  assume property (@(posedge clk_i) !m_axi_bvalid_i || m_axi_bid_i == HK_AXI_ID);
  ResponseHeld :
  assume property (@(posedge clk_i)
      first_q || !bvalid_q || bready_q || (m_axi_bvalid_i && m_axi_bresp_i == bresp_q));

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // Counts of the hand-overs between units, and what each unit holds. Every
  // line below is proved like the properties, and together they make the
  // order properties inductive. They name internal registers and must follow
  // when those are renamed.
  localparam int unsigned PTR_W = $clog2(HK_QUEUE_DEPTH);
  localparam int unsigned COV_ELAPSED_W = 8;
  localparam int unsigned CHOL_SUBST_FROM = HK_CHOL_CYCLES - 2;
  localparam int unsigned CHOL_RELEASE_AT = HK_CHOL_CYCLES + HK_SUB_ISSUE;
  localparam int unsigned CHOL_DEN_LAST_AT = HK_CHOL_CYCLES + HK_SUB_CYCLES;
  localparam int unsigned SPEC_DONE_COUNT = HK_ANGLES / 2 + 3;
  localparam int unsigned SPEC_RECORD = 1 + HK_SFU_LAT + 2 + HK_PEAKS;

  logic                live;
  logic                live_q;
  logic                first_live;
  logic [HK_TAG_W-1:0] pops_q;
  logic [HK_TAG_W-1:0] covs_q;
  logic [HK_TAG_W-1:0] chols_q;
  logic [HK_TAG_W-1:0] dens_q;
  logic [HK_TAG_W-1:0] results_q;

  assign live = u_dut.rst_sync_n;
  assign first_live = live && !live_q;

  always_ff @(posedge clk_i or negedge live) begin
    if (!live) begin
      live_q    <= 1'b0;
      pops_q    <= '0;
      covs_q    <= '0;
      chols_q   <= '0;
      dens_q    <= '0;
      results_q <= '0;
    end else begin
      live_q    <= 1'b1;
      pops_q    <= pops_q + HK_TAG_W'(u_dut.req_pop);
      covs_q    <= covs_q + HK_TAG_W'(u_dut.lane_start);
      chols_q   <= chols_q + HK_TAG_W'(u_dut.chol_start);
      dens_q    <= dens_q + HK_TAG_W'(u_dut.den_last);
      results_q <= results_q + HK_TAG_W'(u_dut.res_valid);
    end
  end

  // Register block, as the request queue proof states it. An accepted push
  // is queued by its access phase and counted at its completion.
  localparam logic [HK_APB_ADDR_W-1:2] WORD_TAB_DATA = 10'(12'h038 >> 2);
  localparam logic [HK_APB_ADDR_W-1:2] WORD_REQ_PUSH = 10'(12'h018 >> 2);

  logic transfer;
  logic table_transfer;
  logic in_push;
  logic pending_push;

  assign transfer = u_dut.u_ctl.u_regs.xfer_q;
  assign table_transfer = transfer && paddr_i[HK_APB_ADDR_W-1:2] == WORD_TAB_DATA;
  assign in_push = psel_i && pwrite_i && paddr_i[HK_APB_ADDR_W-1:2] == WORD_REQ_PUSH;
  assign pending_push = transfer && in_push && !u_dut.u_ctl.u_regs.slverr_q;

  TransferState :
  assert property (@(posedge clk_i) !live || transfer == ((setup_q || waiting_q) && !first_live));
  TransferIdle :
  assert property (@(posedge clk_i)
      !live || transfer || (!pready && u_dut.u_ctl.u_regs.tab_wait_q == '0));
  TransferRegister :
  assert property (@(posedge clk_i)
      !live || !transfer || table_transfer || (pready && u_dut.u_ctl.u_regs.tab_wait_q == '0));
  TransferTable :
  assert property (@(posedge clk_i)
      !live || !table_transfer ||
      (pready == (u_dut.u_ctl.u_regs.tab_wait_q == '0) && u_dut.u_ctl.u_regs.tab_wait_q != 2'd3));
  RegisterTag :
  assert property (@(posedge clk_i)
      !live || u_dut.u_ctl.u_regs.tag_q == u_check.pushes_q + HK_TAG_W'(pending_push));

  // Request queue
  req_desc_t [HK_QUEUE_DEPTH-1:0] entry;
  logic      [HK_QUEUE_DEPTH-1:0] entry_ok;
  logic      [         PTR_W-1:0] read_ptr;
  logic      [      HK_TAG_W-1:0] queued;
  req_desc_t                      queue_head;

  assign read_ptr = u_dut.u_ctl.u_queue.rd_ptr_q;
  assign queued = u_check.pushes_q + HK_TAG_W'(pending_push) - pops_q;
  assign queue_head = u_dut.u_ctl.u_queue.bypass_q ? u_dut.u_ctl.u_queue.bypass_desc_q :
      req_desc_t'(u_dut.u_ctl.u_queue.u_ram.g_flops.rdata_q);

  for (genvar slot = 0; slot < HK_QUEUE_DEPTH; slot++) begin : g_entry
    assign entry[slot] = u_dut.u_ctl.u_queue.u_ram.g_flops.mem_q[slot];
  end

  always_comb begin
    for (int unsigned offset = 0; offset < HK_QUEUE_DEPTH; offset++) begin
      entry_ok[offset] = HK_TAG_W'(offset) >= queued ||
          entry[PTR_W'(read_ptr + PTR_W'(offset))].tag == pops_q + HK_TAG_W'(offset);
    end
  end

  QueueCount :
  assert property (@(posedge clk_i)
      !live || (queued <= HK_TAG_W'(HK_QUEUE_DEPTH) &&
                HK_TAG_W'(u_dut.u_ctl.u_queue.count_q) == queued &&
                u_dut.u_ctl.u_queue.wr_ptr_q == PTR_W'(read_ptr + PTR_W'(queued))));
  QueueEntries :
  assert property (@(posedge clk_i) !live || entry_ok == '1);
  QueueHead :
  assert property (@(posedge clk_i) !live || queue_head.tag == entry[read_ptr].tag);

  // Row fetch: one row fetched or offered, carrying the last popped tag
  logic snap_idle;
  logic snap_fetching;

  assign snap_idle = u_dut.u_snap.state_q == SNAP_IDLE;
  assign snap_fetching = u_dut.u_snap.state_q == SNAP_FETCH && !u_dut.u_snap.u_reader.beat_last_q;

  SnapState :
  assert property (@(posedge clk_i)
      !live || (u_dut.u_snap.state_q inside {SNAP_IDLE, SNAP_FETCH, SNAP_DRAIN} &&
                u_dut.u_snap.ready_q != 2'b11 && (snap_idle || u_dut.u_snap.ready_q == '0)));
  SnapHolds :
  assert property (@(posedge clk_i)
      !live || (pops_q - covs_q == HK_TAG_W'(!snap_idle || u_dut.u_snap.ready_q != '0)));
  SnapFillTag :
  assert property (@(posedge clk_i)
      !live || snap_idle || u_dut.u_snap.ctx_q[u_dut.u_snap.fill_q].tag == pops_q - 1'b1);
  SnapReadyTag :
  assert property (@(posedge clk_i)
      !live || u_dut.u_snap.ready_q == '0 ||
      u_dut.u_snap.ctx_q[u_dut.u_snap.ready_q[1]].tag == pops_q - 1'b1);
  SnapRows :
  assert property (@(posedge clk_i)
      !live || (u_check.rows_q == pops_q - HK_TAG_W'(snap_fetching) && u_check.burst_q == '0));
  SnapReaderQuiet :
  assert property (@(posedge clk_i)
      !live || snap_fetching ||
      (!u_dut.u_snap.u_reader.active_q && u_dut.u_snap.u_reader.reads_q == '0 &&
       !u_dut.u_snap.u_reader.arvalid_q && reads_q == '0 && beat_q == '0 &&
       u_dut.u_snap.u_reader.beat_q == '0));
  SnapReaderActive :
  assert property (@(posedge clk_i)
      !live || !snap_fetching ||
      (u_dut.u_snap.u_reader.active_q && 32'(reads_q) == 32'(u_dut.u_snap.u_reader.reads_q) &&
       32'(beat_q) == 32'(u_dut.u_snap.u_reader.beat_q) &&
       (u_dut.u_snap.u_reader.arvalid_q ?
            (u_dut.u_snap.u_reader.bursts_q == '0 && reads_q == '0 && beat_q == '0) :
            (u_dut.u_snap.u_reader.bursts_q == 1'b1 && reads_q == 4'd1))));

  // Covariance
  logic                     cov_active;
  logic [COV_ELAPSED_W-1:0] cov_elapsed;

  assign cov_active = u_dut.u_cov.state_q inside {COV_ACCUM, COV_DRAIN, COV_DIAG, COV_MIRROR};
  assign cov_elapsed = COV_ELAPSED_W'(u_dut.u_cov.snap_q) * COV_ELAPSED_W'(HK_COV_PERIOD) +
      COV_ELAPSED_W'(u_dut.u_cov.period_q);

  CovState :
  assert property (@(posedge clk_i)
      !live || (u_dut.u_cov.state_q inside
                {COV_IDLE, COV_ACCUM, COV_DRAIN, COV_DIAG, COV_MIRROR, COV_HANDOVER} &&
                covs_q - chols_q == HK_TAG_W'(cov_active)));
  CovTag :
  assert property (@(posedge clk_i)
      !live || u_dut.u_cov.state_q == COV_IDLE || u_dut.u_cov.ctx_q.tag == covs_q - 1'b1);

  // Cholesky and substitution, and how they overlap the next covariance
  logic chol_busy;

  assign chol_busy = u_dut.u_chol.state_q != CHOL_IDLE;

  CholPhase :
  assert property (@(posedge clk_i)
      !live || (chols_q - dens_q == HK_TAG_W'(chol_busy) &&
                (!chol_busy ||
                 (u_dut.u_chol.cycle_q >= 1 && u_dut.u_chol.cycle_q <= CHOL_DEN_LAST_AT &&
                  (u_dut.u_chol.state_q == CHOL_FACTOR) == (u_dut.u_chol.cycle_q < HK_CHOL_CYCLES) &&
                  (u_dut.u_chol.state_q == CHOL_DRAIN) ==
                      (u_dut.u_chol.cycle_q >= CHOL_RELEASE_AT)))));
  CholSubst :
  assert property (@(posedge clk_i)
      !live || (u_dut.u_chol.u_subst.active_q ==
                    (chol_busy && u_dut.u_chol.cycle_q >= CHOL_SUBST_FROM) &&
                (!u_dut.u_chol.u_subst.active_q ||
                 32'(u_dut.u_chol.u_subst.phase_q) ==
                     32'(u_dut.u_chol.cycle_q) - CHOL_SUBST_FROM) &&
                !u_dut.u_chol.u_subst.den_last_q == !(u_dut.u_chol.state_q == CHOL_DRAIN &&
                                                       u_dut.u_chol.cycle_q == CHOL_DEN_LAST_AT) &&
                !u_dut.u_chol.u_subst.release_q == !(u_dut.u_chol.state_q == CHOL_DRAIN &&
                                                      u_dut.u_chol.cycle_q == CHOL_RELEASE_AT)));
  CholTag :
  assert property (@(posedge clk_i)
      !live || !chol_busy || u_dut.u_chol.ctx_q.req.tag == chols_q - 1'b1);
  CholOwnsLanes :
  assert property (@(posedge clk_i)
      !live || ((u_dut.u_cov.state_q == COV_HANDOVER) ==
                (chol_busy && (u_dut.u_chol.state_q != CHOL_DRAIN ||
                               u_dut.u_chol.cycle_q == CHOL_RELEASE_AT))));
  CholDrainOverlap :
  assert property (@(posedge clk_i)
      !live || !(chol_busy && cov_active) ||
      (u_dut.u_chol.state_q == CHOL_DRAIN && u_dut.u_cov.state_q == COV_ACCUM &&
       32'(cov_elapsed) + CHOL_RELEASE_AT < 32'(u_dut.u_chol.cycle_q)));

  // Spectrum, which finishes long before the next hand-over
  logic                     spec_busy;
  logic [COV_ELAPSED_W-1:0] spec_elapsed;

  assign spec_busy = u_dut.u_spec.state_q inside {SPEC_SEARCH, SPEC_POWER};
  assign spec_elapsed = (u_dut.u_spec.state_q == SPEC_SEARCH) ?
      COV_ELAPSED_W'(u_dut.u_spec.u_peaks.cnt_q) :
      COV_ELAPSED_W'(SPEC_DONE_COUNT + 1) + COV_ELAPSED_W'(u_dut.u_spec.cnt_q);

  SpecPhase :
  assert property (@(posedge clk_i)
      !live || (dens_q - results_q == HK_TAG_W'(spec_busy) &&
                (u_dut.u_spec.state_q != SPEC_SEARCH ||
                 (u_dut.u_spec.u_peaks.busy_q &&
                  u_dut.u_spec.u_peaks.cnt_q <= SPEC_DONE_COUNT)) &&
                (u_dut.u_spec.state_q != SPEC_POWER || u_dut.u_spec.cnt_q <= SPEC_RECORD)));
  SpecTag :
  assert property (@(posedge clk_i) !live || !spec_busy || u_dut.u_spec.tag_q == dens_q - 1'b1);
  SpecOverlap :
  assert property (@(posedge clk_i)
      !live || !spec_busy ||
      (!chol_busy && (u_dut.u_cov.state_q == COV_IDLE ||
                      (u_dut.u_cov.state_q == COV_ACCUM &&
                       cov_elapsed <= spec_elapsed + COV_ELAPSED_W'(8)))));

  // Result writer and credits
  localparam int unsigned SLOT_W = $clog2(HK_RESULT_SLOTS);

  logic [       HK_TAG_W-1:0] in_fifo;
  logic [       HK_TAG_W-1:0] credited;
  logic [HK_RESULT_SLOTS-1:0] fifo_ok;

  assign in_fifo  = results_q - u_check.records_q;
  assign credited = covs_q - u_check.records_q;

  always_comb begin
    for (int unsigned offset = 0; offset < HK_RESULT_SLOTS; offset++) begin
      fifo_ok[offset] = HK_TAG_W'(offset) >= in_fifo ||
          u_dut.u_ctl.u_writer.fifo_q[SLOT_W'(u_dut.u_ctl.u_writer.fifo_rd_q + SLOT_W'(offset))].tag ==
          u_check.records_q + HK_TAG_W'(offset);
    end
  end

  WriterFifo :
  assert property (@(posedge clk_i)
      !live || (32'(in_fifo) == 32'(u_dut.u_ctl.u_writer.fifo_count_q) &&
                u_dut.u_ctl.u_writer.fifo_wr_q ==
                    SLOT_W'(u_dut.u_ctl.u_writer.fifo_rd_q + SLOT_W'(in_fifo)) &&
                fifo_ok == '1));
  WriterCredits :
  assert property (@(posedge clk_i)
      !live || (credited <= HK_TAG_W'(HK_RESULT_SLOTS) &&
                32'(u_dut.u_ctl.u_writer.credits_q) == HK_RESULT_SLOTS - 32'(credited)));
  WriterBeat :
  assert property (@(posedge clk_i) !live || !u_dut.u_ctl.u_writer.wvalid_q || in_fifo != '0);

  // ---------------------------------------------------------------------------
  // LATENCY STRENGTHENING
  // ---------------------------------------------------------------------------
  // Each request's age since its last row beat, by the unit that holds it.
  // Once a covariance starts, every phase has its fixed length, so the age is
  // at most HK_FETCH_LEAD plus the time since the start. Before the start the
  // fetch gate keeps age plus lane countdown within HK_FETCH_LEAD. Under the
  // conditions of the bound a record leaves three cycles after it is ready,
  // and the writer and credits are free again long before the next record.
  localparam int unsigned ELAPSED_W = 10;
  localparam int unsigned SINCE_W = 8;
  // first mirror read of hk_cov_fb, after the diagonal, trace, load and G passes
  localparam int unsigned FB_MIRROR_READ = 12 + 3 * HK_SUB_LEN + HK_SUB_LEN / 2;
  localparam int unsigned AT_CHOL = HK_COV_CYCLES + HK_FB_CYCLES;
  localparam int unsigned AT_SPEC = AT_CHOL + CHOL_DEN_LAST_AT + 1;
  localparam int unsigned AT_WRITER = AT_SPEC + SPEC_DONE_COUNT + 1 + SPEC_RECORD + 1;

  logic [ ELAPSED_W-1:0] cov_time;
  logic [ ELAPSED_W-1:0] lane_time;
  logic [ ELAPSED_W-1:0] spec_time;
  logic [ ELAPSED_W-1:0] writer_time;
  logic [ ELAPSED_W-1:0] age           [4];
  logic [ ELAPSED_W-1:0] age_waiting;
  logic [ ELAPSED_W-1:0] age_cov;
  logic [ ELAPSED_W-1:0] age_chol;
  logic [ ELAPSED_W-1:0] age_spec;
  logic [ ELAPSED_W-1:0] age_writer;
  logic [   SINCE_W-1:0] since_pop_q;
  logic [HK_COUNT_W-1:0] lane_left;
  logic                  lanes_held;
  logic                  conditions;
  logic [ ELAPSED_W-1:0] response_time;

  for (genvar slot = 0; slot < 4; slot++) begin : g_age
    assign age[slot] = ELAPSED_W'(u_check.age_q[slot]);
  end

  assign conditions = u_check.conditions_q;
  assign response_time = ELAPSED_W'(AT_WRITER + 3 - HK_LANE_WORK) + ELAPSED_W'(u_check.b_wait_q);
  assign lane_left = u_dut.lane_left;
  assign lanes_held = cov_active || u_dut.u_cov.state_q == COV_HANDOVER;

  always_comb begin
    unique case (u_dut.u_cov.state_q)
      COV_ACCUM: cov_time = ELAPSED_W'(1) + cov_elapsed;
      COV_DRAIN: cov_time = ELAPSED_W'(1 + HK_COV_ISSUE) + ELAPSED_W'(u_dut.u_cov.drain_q);
      COV_DIAG, COV_MIRROR:
      cov_time = ELAPSED_W'(HK_COV_CYCLES) + ELAPSED_W'(u_dut.u_cov.u_fb.cnt_q);
      default: cov_time = '0;
    endcase
    lane_time = cov_active ? cov_time : ELAPSED_W'(AT_CHOL) + ELAPSED_W'(u_dut.u_chol.cycle_q);
    spec_time = ELAPSED_W'(AT_SPEC) + ELAPSED_W'(spec_elapsed);
    unique case (u_dut.u_ctl.u_writer.state_q)
      WR_ADDR: writer_time = ELAPSED_W'(AT_WRITER + 1);
      WR_DATA: writer_time = ELAPSED_W'(AT_WRITER + 2);
      default: writer_time = ELAPSED_W'(AT_WRITER);
    endcase
    age_waiting = age[covs_q[1:0]];
    age_cov     = age[2'(covs_q-1'b1)];
    age_chol    = age[2'(chols_q-1'b1)];
    age_spec    = age[2'(dens_q-1'b1)];
    age_writer  = age[u_check.records_q[1:0]];
  end

  always_ff @(posedge clk_i or negedge live) begin
    if (!live) begin
      since_pop_q <= '0;
    end else if (u_dut.req_pop) begin
      since_pop_q <= SINCE_W'(1);
    end else if (since_pop_q != '1) begin
      since_pop_q <= since_pop_q + 1'b1;
    end
  end

  CovCounters :
  assert property (@(posedge clk_i)
      !live || ((u_dut.u_cov.state_q != COV_ACCUM ||
                 (u_dut.u_cov.snap_q < HK_SNAPSHOTS && u_dut.u_cov.period_q < HK_COV_PERIOD)) &&
                (u_dut.u_cov.state_q != COV_DRAIN || u_dut.u_cov.drain_q < HK_LANE_STAGES + 1) &&
                (u_dut.u_cov.u_fb.busy_q == (u_dut.u_cov.state_q inside {COV_DIAG, COV_MIRROR})) &&
                (!u_dut.u_cov.u_fb.busy_q || u_dut.u_cov.u_fb.cnt_q <= HK_FB_CYCLES) &&
                (u_dut.u_cov.state_q != COV_DIAG || u_dut.u_cov.u_fb.cnt_q <= FB_MIRROR_READ) &&
                (u_dut.u_cov.state_q != COV_MIRROR || u_dut.u_cov.u_fb.cnt_q > FB_MIRROR_READ)));
  LaneCountdown :
  assert property (@(posedge clk_i)
      !live || 32'(lane_left) == ((lanes_held && lane_time <= HK_LANE_WORK) ?
                                  HK_LANE_WORK + 1 - 32'(lane_time) : 0));
  FetchGate :
  assert property (@(posedge clk_i)
      !live || !snap_fetching ||
      (since_pop_q != '0 &&
       (lane_left == '0 || 32'(lane_left) + 32'(since_pop_q) <= HK_FETCH_LEAD)));
  AgeBeforeStart :
  assert property (@(posedge clk_i)
      !live || !conditions || u_check.rows_q == covs_q ||
      ((u_dut.u_snap.state_q != SNAP_FETCH || age_waiting == ELAPSED_W'(1)) &&
       (u_dut.u_snap.state_q != SNAP_DRAIN ||
        32'(age_waiting) + 32'(u_dut.u_snap.drain_q) == HK_CAL_CYCLES) &&
       (lane_left == '0 ? age_waiting <= ELAPSED_W'(HK_CAL_CYCLES) :
        32'(age_waiting) + 32'(lane_left) <= HK_FETCH_LEAD)));
  AgeOnLanes :
  assert property (@(posedge clk_i)
      !live || !conditions ||
      ((!cov_active || 32'(age_cov) <= HK_FETCH_LEAD + 32'(cov_time)) &&
       (!chol_busy || 32'(age_chol) <= HK_FETCH_LEAD + AT_CHOL + 32'(u_dut.u_chol.cycle_q))));
  AgeInSpectrum :
  assert property (@(posedge clk_i)
      !live || !conditions || !spec_busy || 32'(age_spec) <= HK_FETCH_LEAD + 32'(spec_time));
  AgeInWriter :
  assert property (@(posedge clk_i)
      !live || !conditions || in_fifo == '0 ||
      (in_fifo == HK_TAG_W'(1) && u_dut.u_ctl.u_writer.state_q != WR_RESP &&
       32'(age_writer) <= HK_FETCH_LEAD + 32'(writer_time)));
  WriterSteps :
  assert property (@(posedge clk_i)
      !live || !conditions ||
      ((u_dut.u_ctl.u_writer.state_q != WR_ADDR ||
        (u_dut.u_ctl.u_writer.beat_q == '0 && !u_dut.u_ctl.u_writer.data_done_q &&
         u_dut.u_ctl.u_writer.wvalid_q && u_dut.u_ctl.u_writer.awvalid_q)) &&
       (u_dut.u_ctl.u_writer.state_q != WR_DATA ||
        (u_dut.u_ctl.u_writer.beat_q == 1'b1 && u_dut.u_ctl.u_writer.wvalid_q &&
         !u_dut.u_ctl.u_writer.awvalid_q)) &&
       (!(u_dut.u_ctl.u_writer.state_q inside {WR_IDLE, WR_RESP}) ||
        (!u_dut.u_ctl.u_writer.wvalid_q && !u_dut.u_ctl.u_writer.awvalid_q &&
         u_dut.u_ctl.u_writer.beat_q == '0))));
  WriterAhead :
  assert property (@(posedge clk_i)
      !live || !conditions ||
      ((in_fifo == '0 || (!chol_busy && !spec_busy &&
                          (!lanes_held || lane_time + ELAPSED_W'(HK_LANE_WORK) <= writer_time))) &&
       (u_dut.u_ctl.u_writer.state_q != WR_RESP ||
        (!spec_busy &&
         (!lanes_held || lane_time <= response_time) &&
         (!chol_busy || ELAPSED_W'(AT_CHOL) + ELAPSED_W'(u_dut.u_chol.cycle_q) <= response_time)))));
  CreditsFree :
  assert property (@(posedge clk_i)
      !live || !conditions || credited <= HK_TAG_W'(1 + 32'(cov_active)));

  // ---------------------------------------------------------------------------
  // PROGRESS STRENGTHENING
  // ---------------------------------------------------------------------------
  // The oldest request outstanding is popped at once, because everything
  // before it has left, then fetched within the memory limits, then written
  // within its age bound.
  localparam int unsigned MEM_LIMIT = 64;
  localparam int unsigned FETCH_MAX = 2 + MEM_LIMIT + HK_ROW_BEATS * (MEM_LIMIT + 1);

  logic [HK_TAG_W-1:0] outstanding;
  logic [HK_TAG_W-1:0] pending;

  assign outstanding = u_check.pushes_q - u_check.records_q;
  assign pending = u_check.rows_q - u_check.records_q;

  SnapBusy :
  assert property (@(posedge clk_i)
      !live || (u_dut.u_snap.live_q == live_q && u_dut.u_snap.busy_q != 2'b11 &&
                (u_dut.u_snap.busy_q == '0 || u_dut.u_snap.busy_q[u_dut.u_snap.window_q]) &&
                (u_dut.u_snap.busy_q != '0) ==
                    (u_dut.u_cov.state_q == COV_ACCUM ||
                     (u_dut.u_cov.state_q == COV_DRAIN && u_dut.u_cov.drain_q == '0))));
  ReadCount :
  assert property (@(posedge clk_i) !live || 32'(u_check.reads_q) == 32'(reads_q));
  OldestQueued :
  assert property (@(posedge clk_i)
      !live || !conditions || outstanding == '0 || pops_q != u_check.records_q ||
      u_check.oldest_q <= 1);
  OldestFetching :
  assert property (@(posedge clk_i)
      !live || !conditions || outstanding == '0 || pops_q == u_check.records_q ||
      pending != '0 || (snap_fetching && 32'(u_check.oldest_q) <= 32'(since_pop_q) + 1));
  FetchTime :
  assert property (@(posedge clk_i)
      !live || !conditions || !snap_fetching ||
      (u_dut.u_snap.u_reader.arvalid_q ?
           32'(since_pop_q) == 1 + 32'(u_check.ar_wait_q) :
           32'(since_pop_q) <= 2 + MEM_LIMIT + 32'(beat_q) * (MEM_LIMIT + 1) +
                               32'(u_check.r_wait_q)));
  OldestFetched :
  assert property (@(posedge clk_i)
      !live || !conditions || pending == '0 ||
      32'(u_check.oldest_q) <= 32'(age[u_check.records_q[1:0]]) + FETCH_MAX);

  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  // The protocol assumptions must let a request go through every unit with
  // the conditions of the bounds still holding, and let two requests be in
  // the block at once. Each milestone is the hand-over into the next unit.
  // A whole record is about 400 cycles deep, so the milestones from the
  // second row on run as a task of their own, which checks only the steps
  // from the first possible last denominator on. Below 200 steps, a second
  // row in flight makes every step's check too slow for one task.
`ifdef FV_DEEP_COVER
  CoverTwoRowsInFlight :
  cover property (@(posedge clk_i) live && conditions && u_check.pending == HK_TAG_W'(2));
  CoverLastDenominator :
  cover property (@(posedge clk_i) live && conditions && u_dut.den_last);
  CoverRecordReady :
  cover property (@(posedge clk_i) live && conditions && u_dut.res_valid);
  CoverRecordWritten :
  cover property (@(posedge clk_i) live && conditions && wvalid && m_axi_wready_i && wlast);
`else
  CoverPush :
  cover property (@(posedge clk_i) live && conditions && u_check.push);
  CoverTwoOutstanding :
  cover property (@(posedge clk_i) live && conditions && u_check.outstanding == HK_TAG_W'(2));
  CoverReadAddress :
  cover property (@(posedge clk_i) live && conditions && arvalid && m_axi_arready_i);
  CoverRowArrived :
  cover property (@(posedge clk_i) live && conditions && u_check.row_last);
  CoverCovarianceStart :
  cover property (@(posedge clk_i) live && conditions && u_dut.lane_start);
  CoverCholeskyStart :
  cover property (@(posedge clk_i) live && conditions && u_dut.chol_start);
`endif

endmodule
