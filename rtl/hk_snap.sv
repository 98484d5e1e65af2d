// Row fetch over AXI4, calibration multiply and the shifting snapshot window.
module hk_snap
  import hk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // REQUEST QUEUE
    input  logic                                req_valid_i,
    input  req_desc_t                           req_i,
    output logic                                req_pop_o,
    // FETCH GATE
    input  logic     [      HK_COUNT_W-1:0]     lane_left_i,
    // AXI4 READ
    output logic                                m_axi_arvalid_o,
    input  logic                                m_axi_arready_i,
    output logic     [     HK_AXI_ID_W-1:0]     m_axi_arid_o,
    output logic     [       HK_ADDR_W-1:0]     m_axi_araddr_o,
    output logic     [                 7:0]     m_axi_arlen_o,
    output logic     [                 2:0]     m_axi_arsize_o,
    output logic     [                 1:0]     m_axi_arburst_o,
    output logic                                m_axi_arlock_o,
    output logic     [                 3:0]     m_axi_arcache_o,
    output logic     [                 2:0]     m_axi_arprot_o,
    input  logic                                m_axi_rvalid_i,
    output logic                                m_axi_rready_o,
    input  logic     [     HK_AXI_ID_W-1:0]     m_axi_rid_i,
    input  logic     [   HK_AXI_DATA_W-1:0]     m_axi_rdata_i,
    input  logic     [                 1:0]     m_axi_rresp_i,
    input  logic                                m_axi_rlast_i,
    // CALIBRATION TABLE
    input  tab_req_t                            tab_i,
    output logic     [                31:0]     cal_rdata_o,
    // ROW TO COVARIANCE
    output logic                                row_valid_o,
    output req_ctx_t                            row_ctx_o,
    input  logic                                row_take_i,
    input  logic                                win_shift_i,
    output cf16_t    [      HK_SUB_LEN-1:0]     win_o,
    input  logic                                row_done_i
);

`include "hk_assert.svh"

endmodule
