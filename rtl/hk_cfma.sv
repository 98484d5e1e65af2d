// Eight complex fused multiply-add lanes with a fixed six-cycle latency.
module hk_cfma
  import hk_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  lane_op_t  [HK_LANES-1:0] cov_op_i,
    input  lane_op_t  [HK_LANES-1:0] chol_op_i,
    output lane_res_t [HK_LANES-1:0] res_o
);

`include "hk_assert.svh"

endmodule
