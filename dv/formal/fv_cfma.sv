// Formal harness for the fixed latency of the lane array.
module fv_cfma
  import hk_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input lane_op_t [HK_LANES-1:0] cov_op_i,
    input lane_op_t [HK_LANES-1:0] chol_op_i
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  ResetFirst :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN AND PROPERTIES
  // ---------------------------------------------------------------------------
  lane_res_t [HK_LANES-1:0] res;

  hk_cfma u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cov_op_i (cov_op_i),
      .chol_op_i(chol_op_i),
      .res_o    (res)
  );

  fv_cfma_check u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cov_op_i (cov_op_i),
      .chol_op_i(chol_op_i),
      .res_i    (res)
  );

endmodule
