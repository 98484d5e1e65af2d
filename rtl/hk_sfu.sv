// Binary32 reciprocal and reciprocal square root, and the corrector solver.
module hk_sfu
  import hk_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // REQUEST PATH
    input  sfu_req_t             chol_req_i,
    input  sfu_req_t             spec_req_i,
    output logic                 chol_res_valid_o,
    output logic                 spec_res_valid_o,
    output f32_t                 res_o,
    // CORRECTOR SOLVER
    input  logic                 solve_start_i,
    input  logic [HK_WLOG_W-1:0] solve_wlog_i,
    output logic [HK_CHAN_W-1:0] solve_chan_o,
    input  iqc_sums_t            solve_sums_i,
    output logic                 solve_valid_o,
    output iqc_solution_t        solve_o,
    output logic                 solve_done_o,
    output logic                 solve_busy_o
);

`include "hk_assert.svh"

endmodule
