// Steering table, Capon peak search and peak power rescale.
module hk_spec
  import hk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // TABLE ACCESS
    input  tab_req_t                            tab_i,
    output logic      [                31:0]    tab_rdata_o,
    // STEERING READ FOR SUBSTITUTION
    input  logic                                steer_rd_en_i,
    input  logic      [     HK_STEER_AW-1:0]    steer_rd_addr_i,
    output cf16_t     [        HK_LANES-1:0]    steer_rdata_o,
    // DENOMINATORS
    input  logic                                den_valid_i,
    input  f32_t      [        HK_LANES-1:0]    den_i,
    input  logic      [      HK_CHAIN_W-1:0]    den_chain_i,
    input  logic                                den_last_i,
    input  chol_ctx_t                           den_ctx_i,
    // SPECIAL FUNCTIONS
    output sfu_req_t                            sfu_req_o,
    input  logic                                sfu_res_valid_i,
    input  f32_t                                sfu_res_i,
    // RESULT RECORD
    output logic                                res_valid_o,
    output result_t                             res_o
);

`include "hk_assert.svh"

endmodule
