// APB4 register block, request queue, result ring writer and interrupts.
module hk_ctl
  import hk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // APB4 TARGET
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic        [HK_APB_ADDR_W-1:0] paddr_i,
    input  logic        [             31:0] pwdata_i,
    input  logic        [              3:0] pstrb_i,
    input  logic        [              2:0] pprot_i,
    output logic        [             31:0] prdata_o,
    output logic                            pready_o,
    output logic                            pslverr_o,
    // AXI4 WRITE
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output logic        [  HK_AXI_ID_W-1:0] m_axi_awid_o,
    output logic        [    HK_ADDR_W-1:0] m_axi_awaddr_o,
    output logic        [              7:0] m_axi_awlen_o,
    output logic        [              2:0] m_axi_awsize_o,
    output logic        [              1:0] m_axi_awburst_o,
    output logic                            m_axi_awlock_o,
    output logic        [              3:0] m_axi_awcache_o,
    output logic        [              2:0] m_axi_awprot_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    output logic        [HK_AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic        [HK_AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                            m_axi_wlast_o,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o,
    input  logic        [  HK_AXI_ID_W-1:0] m_axi_bid_i,
    input  logic        [              1:0] m_axi_bresp_i,
    output logic                            irq_o,
    // REQUEST QUEUE
    output logic                            req_valid_o,
    output req_desc_t                       req_o,
    input  logic                            req_pop_i,
    // TABLES
    output tab_req_t                        tab_o,
    input  logic        [             31:0] cal_rdata_i,
    input  logic        [             31:0] steer_rdata_i,
    // RESULTS AND CREDITS
    input  logic                            res_valid_i,
    input  result_t                         res_i,
    output logic                            credit_ok_o,
    input  logic                            credit_take_i,
    // CORRECTOR
    output iqc_cfg_t                        iqc_cfg_o,
    input  iqc_evt_t                        iqc_evt_i,
    input  iqc_reject_e [  HK_CHANNELS-1:0] iqc_reject_i,
    input  logic                            iqc_pending_i,
    input  logic                            iqc_solve_busy_i,
    output logic        [    HK_CHAN_W-1:0] iqc_coef_sel_o,
    input  iqc_coef_t                       iqc_coef_i
);

  `include "hk_assert.svh"

  logic                       push;
  req_desc_t                  push_desc;
  logic      [HK_QUEUE_W-1:0] queue_count;
  logic      [ HK_ADDR_W-1:0] ring_base;
  logic      [           3:0] ring_log;
  logic      [          15:0] ring_rd;
  logic      [          15:0] ring_wr;
  logic                       done;
  logic                       write_error;
  logic                       flagged;
  logic                       unused_prot;

  assign unused_prot = ^pprot_i;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  hk_ctl_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .push_o          (push),
      .push_desc_o     (push_desc),
      .queue_count_i   (queue_count),
      .pop_i           (req_pop_i),
      .tab_o           (tab_o),
      .cal_rdata_i     (cal_rdata_i),
      .steer_rdata_i   (steer_rdata_i),
      .ring_base_o     (ring_base),
      .ring_log_o      (ring_log),
      .ring_rd_o       (ring_rd),
      .ring_wr_i       (ring_wr),
      .done_i          (done),
      .write_error_i   (write_error),
      .flagged_i       (flagged),
      .iqc_cfg_o       (iqc_cfg_o),
      .iqc_evt_i       (iqc_evt_i),
      .iqc_reject_i    (iqc_reject_i),
      .iqc_pending_i   (iqc_pending_i),
      .iqc_solve_busy_i(iqc_solve_busy_i),
      .iqc_coef_sel_o  (iqc_coef_sel_o),
      .iqc_coef_i      (iqc_coef_i)
  );

  // ---------------------------------------------------------------------------
  // REQUEST QUEUE
  // ---------------------------------------------------------------------------
  hk_ctl_queue u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_desc_i(push_desc),
      .pop_i      (req_pop_i),
      .valid_o    (req_valid_o),
      .head_o     (req_o),
      .count_o    (queue_count)
  );

  // ---------------------------------------------------------------------------
  // RESULT WRITER
  // ---------------------------------------------------------------------------
  hk_ctl_writer u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .res_valid_i    (res_valid_i),
      .res_i          (res_i),
      .credit_ok_o    (credit_ok_o),
      .credit_take_i  (credit_take_i),
      .ring_base_i    (ring_base),
      .ring_log_i     (ring_log),
      .ring_rd_i      (ring_rd),
      .ring_wr_o      (ring_wr),
      .done_o         (done),
      .write_error_o  (write_error),
      .flagged_o      (flagged)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(PopNeedsHead, req_pop_i |-> req_valid_o)

endmodule
