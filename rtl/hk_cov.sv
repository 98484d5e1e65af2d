// Covariance accumulation, forward-backward averaging, loading and scaling.
module hk_cov
  import hk_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // ROW FROM FETCH
    input  logic                               row_valid_i,
    input  req_ctx_t                           row_ctx_i,
    output logic                               row_take_o,
    output logic                               win_shift_o,
    input  cf16_t     [     HK_SUB_LEN-1:0]    win_i,
    output logic                               row_done_o,
    // RESULT CREDITS
    input  logic                               credit_ok_i,
    output logic                               credit_take_o,
    // LANES
    output logic                               lane_start_o,
    output lane_op_t  [       HK_LANES-1:0]    lane_op_o,
    input  lane_res_t [       HK_LANES-1:0]    lane_res_i,
    input  logic                               lanes_release_i,
    // HAND-OVER TO CHOLESKY
    output logic                               chol_start_o,
    output chol_ctx_t                          chol_ctx_o,
    input  store_req_t [      HK_LANES-1:0]    chol_store_i,
    output cf32_t     [       HK_LANES-1:0]    chol_store_rdata_o
);

`include "hk_assert.svh"

endmodule
