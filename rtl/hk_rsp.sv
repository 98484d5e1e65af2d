// Hakea-RSP top: request path, corrector and register block.
module hk_rsp
  import hk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // APB4 TARGET
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [ HK_APB_ADDR_W-1:0] paddr_i,
    input  logic [              31:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [              31:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    // AXI4 MANAGER
    output logic                      m_axi_arvalid_o,
    input  logic                      m_axi_arready_i,
    output logic [   HK_AXI_ID_W-1:0] m_axi_arid_o,
    output logic [     HK_ADDR_W-1:0] m_axi_araddr_o,
    output logic [               7:0] m_axi_arlen_o,
    output logic [               2:0] m_axi_arsize_o,
    output logic [               1:0] m_axi_arburst_o,
    output logic                      m_axi_arlock_o,
    output logic [               3:0] m_axi_arcache_o,
    output logic [               2:0] m_axi_arprot_o,
    input  logic                      m_axi_rvalid_i,
    output logic                      m_axi_rready_o,
    input  logic [   HK_AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [ HK_AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [               1:0] m_axi_rresp_i,
    input  logic                      m_axi_rlast_i,
    output logic                      m_axi_awvalid_o,
    input  logic                      m_axi_awready_i,
    output logic [   HK_AXI_ID_W-1:0] m_axi_awid_o,
    output logic [     HK_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [               7:0] m_axi_awlen_o,
    output logic [               2:0] m_axi_awsize_o,
    output logic [               1:0] m_axi_awburst_o,
    output logic                      m_axi_awlock_o,
    output logic [               3:0] m_axi_awcache_o,
    output logic [               2:0] m_axi_awprot_o,
    output logic                      m_axi_wvalid_o,
    input  logic                      m_axi_wready_i,
    output logic [ HK_AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [ HK_AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                      m_axi_wlast_o,
    input  logic                      m_axi_bvalid_i,
    output logic                      m_axi_bready_o,
    input  logic [   HK_AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [               1:0] m_axi_bresp_i,
    // ADC INGEST
    input  logic                      adc_valid_i,
    input  logic [     HK_CHAN_W-1:0] adc_channel_i,
    input  logic [   HK_SAMPLE_W-1:0] adc_i_i,
    input  logic [   HK_SAMPLE_W-1:0] adc_q_i,
    input  logic                      adc_chirp_i,
    // CORRECTED STREAM
    output logic                      m_axis_tvalid_o,
    input  logic                      m_axis_tready_i,
    output logic [ 2*HK_SAMPLE_W-1:0] m_axis_tdata_o,
    output logic [HK_AXIS_USER_W-1:0] m_axis_tuser_o,
    // INTERRUPT
    output logic                      irq_o
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  hk_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // INTERNAL NETS
  // ---------------------------------------------------------------------------
  // queue and tables
  logic                            req_valid;
  req_desc_t                       req_head;
  logic                            req_pop;
  tab_req_t                        tab_req;
  logic          [           31:0] cal_rdata;
  logic          [           31:0] steer_rdata;

  // row hand-over
  logic                            row_valid;
  req_ctx_t                        row_ctx;
  logic                            row_take;
  logic                            win_shift;
  cf16_t         [ HK_SUB_LEN-1:0] win;
  logic                            row_done;

  // credits and results
  logic                            credit_ok;
  logic                            credit_take;
  logic                            res_valid;
  result_t                         res;

  // lane ports
  lane_op_t      [   HK_LANES-1:0] cov_op;
  lane_op_t      [   HK_LANES-1:0] chol_op;
  lane_res_t     [   HK_LANES-1:0] lane_res;
  logic                            lane_start;
  logic                            lanes_release;
  logic          [ HK_COUNT_W-1:0] lane_left;

  // Cholesky hand-over
  logic                            chol_start;
  chol_ctx_t                       chol_ctx;
  store_req_t    [   HK_LANES-1:0] chol_store;
  cf32_t         [   HK_LANES-1:0] chol_store_rdata;
  logic                            steer_rd_en;
  logic                            steer_rd_sel;
  logic          [HK_STEER_AW-1:0] steer_rd_addr;
  cf16_t         [   HK_LANES-1:0] steer_lane_rdata;
  logic                            den_valid;
  f32_t          [   HK_LANES-1:0] den;
  logic          [ HK_CHAIN_W-1:0] den_chain;
  logic                            den_last;
  chol_ctx_t                       den_ctx;

  // special functions
  sfu_req_t                        sfu_chol_req;
  sfu_req_t                        sfu_spec_req;
  logic                            sfu_chol_valid;
  logic                            sfu_spec_valid;
  f32_t                            sfu_res;

  // corrector ports
  iqc_cfg_t                        iqc_cfg;
  iqc_evt_t                        iqc_evt;
  iqc_reject_e   [HK_CHANNELS-1:0] iqc_reject;
  logic                            iqc_pending;
  logic          [  HK_CHAN_W-1:0] iqc_coef_sel;
  iqc_coef_t                       iqc_coef;
  logic                            solve_start;
  logic          [  HK_WLOG_W-1:0] solve_wlog;
  logic          [  HK_CHAN_W-1:0] solve_chan;
  iqc_sums_t                       solve_sums;
  logic                            solve_valid;
  iqc_solution_t                   solution;
  logic                            solve_done;
  logic                            solve_busy;

  // ---------------------------------------------------------------------------
  // REGISTER BLOCK
  // ---------------------------------------------------------------------------
  hk_ctl u_ctl (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .irq_o           (irq_o),
      .req_valid_o     (req_valid),
      .req_o           (req_head),
      .req_pop_i       (req_pop),
      .tab_o           (tab_req),
      .cal_rdata_i     (cal_rdata),
      .steer_rdata_i   (steer_rdata),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .credit_ok_o     (credit_ok),
      .credit_take_i   (credit_take),
      .iqc_cfg_o       (iqc_cfg),
      .iqc_evt_i       (iqc_evt),
      .iqc_reject_i    (iqc_reject),
      .iqc_pending_i   (iqc_pending),
      .iqc_solve_busy_i(solve_busy),
      .iqc_coef_sel_o  (iqc_coef_sel),
      .iqc_coef_i      (iqc_coef)
  );

  // ---------------------------------------------------------------------------
  // REQUEST PATH
  // ---------------------------------------------------------------------------
  hk_snap u_snap (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .req_valid_i    (req_valid),
      .req_i          (req_head),
      .req_pop_o      (req_pop),
      .lane_left_i    (lane_left),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .tab_i          (tab_req),
      .cal_rdata_o    (cal_rdata),
      .row_valid_o    (row_valid),
      .row_ctx_o      (row_ctx),
      .row_take_i     (row_take),
      .win_shift_i    (win_shift),
      .win_o          (win),
      .row_done_i     (row_done)
  );

  // covariance
  hk_cov u_cov (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .row_valid_i       (row_valid),
      .row_ctx_i         (row_ctx),
      .row_take_o        (row_take),
      .win_shift_o       (win_shift),
      .win_i             (win),
      .row_done_o        (row_done),
      .credit_ok_i       (credit_ok),
      .credit_take_o     (credit_take),
      .lane_start_o      (lane_start),
      .lane_op_o         (cov_op),
      .lane_res_i        (lane_res),
      .lanes_release_i   (lanes_release),
      .chol_start_o      (chol_start),
      .chol_ctx_o        (chol_ctx),
      .chol_store_i      (chol_store),
      .chol_store_rdata_o(chol_store_rdata)
  );

  // lane array
  hk_cfma u_cfma (
      .clk_i    (clk_i),
      .rst_ni   (rst_sync_n),
      .cov_op_i (cov_op),
      .chol_op_i(chol_op),
      .res_o    (lane_res)
  );

  // Cholesky and substitution
  hk_chol u_chol (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .lane_start_i   (lane_start),
      .lane_left_o    (lane_left),
      .chol_start_i   (chol_start),
      .chol_ctx_i     (chol_ctx),
      .store_o        (chol_store),
      .store_rdata_i  (chol_store_rdata),
      .lane_op_o      (chol_op),
      .lane_res_i     (lane_res),
      .lanes_release_o(lanes_release),
      .sfu_req_o      (sfu_chol_req),
      .sfu_res_valid_i(sfu_chol_valid),
      .sfu_res_i      (sfu_res),
      .steer_rd_en_o  (steer_rd_en),
      .steer_rd_sel_o (steer_rd_sel),
      .steer_rd_addr_o(steer_rd_addr),
      .steer_rdata_i  (steer_lane_rdata),
      .den_valid_o    (den_valid),
      .den_o          (den),
      .den_chain_o    (den_chain),
      .den_last_o     (den_last),
      .den_ctx_o      (den_ctx)
  );

  // Capon spectrum and peaks
  hk_spec u_spec (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .tab_i          (tab_req),
      .tab_rdata_o    (steer_rdata),
      .steer_rd_en_i  (steer_rd_en),
      .steer_rd_sel_i (steer_rd_sel),
      .steer_rd_addr_i(steer_rd_addr),
      .steer_rdata_o  (steer_lane_rdata),
      .den_valid_i    (den_valid),
      .den_i          (den),
      .den_chain_i    (den_chain),
      .den_last_i     (den_last),
      .den_ctx_i      (den_ctx),
      .sfu_req_o      (sfu_spec_req),
      .sfu_res_valid_i(sfu_spec_valid),
      .sfu_res_i      (sfu_res),
      .res_valid_o    (res_valid),
      .res_o          (res)
  );

  // ---------------------------------------------------------------------------
  // SHARED SPECIAL FUNCTIONS
  // ---------------------------------------------------------------------------
  hk_sfu u_sfu (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .chol_req_i      (sfu_chol_req),
      .spec_req_i      (sfu_spec_req),
      .chol_res_valid_o(sfu_chol_valid),
      .spec_res_valid_o(sfu_spec_valid),
      .res_o           (sfu_res),
      .solve_start_i   (solve_start),
      .solve_wlog_i    (solve_wlog),
      .solve_chan_o    (solve_chan),
      .solve_sums_i    (solve_sums),
      .solve_valid_o   (solve_valid),
      .solve_o         (solution),
      .solve_done_o    (solve_done),
      .solve_busy_o    (solve_busy)
  );

  // ---------------------------------------------------------------------------
  // CORRECTOR PATH
  // ---------------------------------------------------------------------------
  hk_iqc u_iqc (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .adc_valid_i    (adc_valid_i),
      .adc_channel_i  (adc_channel_i),
      .adc_i_i        (adc_i_i),
      .adc_q_i        (adc_q_i),
      .adc_chirp_i    (adc_chirp_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .cfg_i          (iqc_cfg),
      .evt_o          (iqc_evt),
      .reject_o       (iqc_reject),
      .pending_o      (iqc_pending),
      .coef_sel_i     (iqc_coef_sel),
      .coef_o         (iqc_coef),
      .solve_start_o  (solve_start),
      .solve_wlog_o   (solve_wlog),
      .solve_chan_i   (solve_chan),
      .solve_sums_o   (solve_sums),
      .solve_valid_i  (solve_valid),
      .solve_i        (solution),
      .solve_done_i   (solve_done),
      .solve_busy_i   (solve_busy)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // A row is fetched only when the lanes have at most HK_FETCH_LEAD cycles of
  // work left, so once ready it waits no longer than that for a covariance
  // start while a result credit is free.
`ifndef SYNTHESIS
  logic [HK_COUNT_W-1:0] row_wait_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      row_wait_q <= '0;
    end else if (!row_valid || row_take) begin
      row_wait_q <= '0;
    end else if (credit_ok && row_wait_q != '1) begin
      row_wait_q <= row_wait_q + 1'b1;
    end
  end

  `HK_ASSERT_CLK(RowWaitBounded, clk_i, rst_sync_n, row_wait_q <= HK_COUNT_W'(HK_FETCH_LEAD))
`endif

endmodule
