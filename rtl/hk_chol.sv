// Cholesky factorization and forward substitution over the lane array.
module hk_chol
  import hk_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // LANE WORK COUNTDOWN
    input  logic                                 lane_start_i,
    output logic       [      HK_COUNT_W-1:0]    lane_left_o,
    // HAND-OVER FROM COVARIANCE
    input  logic                                 chol_start_i,
    input  chol_ctx_t                            chol_ctx_i,
    output store_req_t [        HK_LANES-1:0]    store_o,
    input  cf32_t      [        HK_LANES-1:0]    store_rdata_i,
    // LANES
    output lane_op_t   [        HK_LANES-1:0]    lane_op_o,
    input  lane_res_t  [        HK_LANES-1:0]    lane_res_i,
    output logic                                 lanes_release_o,
    // SPECIAL FUNCTIONS
    output sfu_req_t                             sfu_req_o,
    input  logic                                 sfu_res_valid_i,
    input  f32_t                                 sfu_res_i,
    // STEERING TABLE
    output logic                                 steer_rd_en_o,
    output logic       [     HK_STEER_AW-1:0]    steer_rd_addr_o,
    input  cf16_t      [        HK_LANES-1:0]    steer_rdata_i,
    // DENOMINATORS
    output logic                                 den_valid_o,
    output f32_t       [        HK_LANES-1:0]    den_o,
    output logic       [      HK_CHAIN_W-1:0]    den_chain_o,
    output logic                                 den_last_o,
    output chol_ctx_t                            den_ctx_o
);

`include "hk_assert.svh"

endmodule
