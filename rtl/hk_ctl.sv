// APB4 register block, request queue, result ring writer and interrupts.
module hk_ctl
  import hk_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // APB4 TARGET
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic        [   HK_APB_ADDR_W-1:0]     paddr_i,
    input  logic        [                31:0]     pwdata_i,
    input  logic        [                 3:0]     pstrb_i,
    input  logic        [                 2:0]     pprot_i,
    output logic        [                31:0]     prdata_o,
    output logic                                   pready_o,
    output logic                                   pslverr_o,
    // AXI4 WRITE
    output logic                                   m_axi_awvalid_o,
    input  logic                                   m_axi_awready_i,
    output logic        [     HK_AXI_ID_W-1:0]     m_axi_awid_o,
    output logic        [       HK_ADDR_W-1:0]     m_axi_awaddr_o,
    output logic        [                 7:0]     m_axi_awlen_o,
    output logic        [                 2:0]     m_axi_awsize_o,
    output logic        [                 1:0]     m_axi_awburst_o,
    output logic                                   m_axi_awlock_o,
    output logic        [                 3:0]     m_axi_awcache_o,
    output logic        [                 2:0]     m_axi_awprot_o,
    output logic                                   m_axi_wvalid_o,
    input  logic                                   m_axi_wready_i,
    output logic        [   HK_AXI_DATA_W-1:0]     m_axi_wdata_o,
    output logic        [   HK_AXI_STRB_W-1:0]     m_axi_wstrb_o,
    output logic                                   m_axi_wlast_o,
    input  logic                                   m_axi_bvalid_i,
    output logic                                   m_axi_bready_o,
    input  logic        [     HK_AXI_ID_W-1:0]     m_axi_bid_i,
    input  logic        [                 1:0]     m_axi_bresp_i,
    output logic                                   irq_o,
    // REQUEST QUEUE
    output logic                                   req_valid_o,
    output req_desc_t                              req_o,
    input  logic                                   req_pop_i,
    // TABLES
    output tab_req_t                               tab_o,
    input  logic        [                31:0]     cal_rdata_i,
    input  logic        [                31:0]     steer_rdata_i,
    // RESULTS AND CREDITS
    input  logic                                   res_valid_i,
    input  result_t                                res_i,
    output logic                                   credit_ok_o,
    input  logic                                   credit_take_i,
    // CORRECTOR
    output iqc_cfg_t                               iqc_cfg_o,
    input  iqc_evt_t                               iqc_evt_i,
    input  iqc_reject_e [     HK_CHANNELS-1:0]     iqc_reject_i,
    input  logic                                   iqc_pending_i,
    input  logic                                   iqc_solve_busy_i,
    output logic        [       HK_CHAN_W-1:0]     iqc_coef_sel_o,
    input  iqc_coef_t                              iqc_coef_i
);

`include "hk_assert.svh"

endmodule
