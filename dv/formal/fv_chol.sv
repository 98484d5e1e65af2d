// Formal harness for the phase lengths and lane countdown of hk_chol.
module fv_chol
  import hk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     lane_start_i,
    input logic                     chol_start_i,
    input chol_ctx_t                chol_ctx_i,
    input cf32_t     [HK_LANES-1:0] store_rdata_i,
    input lane_res_t [HK_LANES-1:0] lane_res_i,
    input logic                     sfu_res_valid_i,
    input f32_t                     sfu_res_i,
    input cf16_t     [HK_LANES-1:0] steer_rdata_i
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // Lane results, special-function results and table words stay free. The
  // start and hand-over rules of the covariance side are assumptions in the
  // property module.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  ResetFirst :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN AND PROPERTIES
  // ---------------------------------------------------------------------------
  logic       [ HK_COUNT_W-1:0] lane_left;
  store_req_t [   HK_LANES-1:0] store;
  lane_op_t   [   HK_LANES-1:0] lane_op;
  logic                         lanes_release;
  sfu_req_t                     sfu_req;
  logic                         steer_rd_en;
  logic                         steer_rd_sel;
  logic       [HK_STEER_AW-1:0] steer_rd_addr;
  logic                         den_valid;
  f32_t       [   HK_LANES-1:0] den;
  logic       [ HK_CHAIN_W-1:0] den_chain;
  logic                         den_last;
  chol_ctx_t                    den_ctx;

  hk_chol u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lane_start_i   (lane_start_i),
      .lane_left_o    (lane_left),
      .chol_start_i   (chol_start_i),
      .chol_ctx_i     (chol_ctx_i),
      .store_o        (store),
      .store_rdata_i  (store_rdata_i),
      .lane_op_o      (lane_op),
      .lane_res_i     (lane_res_i),
      .lanes_release_o(lanes_release),
      .sfu_req_o      (sfu_req),
      .sfu_res_valid_i(sfu_res_valid_i),
      .sfu_res_i      (sfu_res_i),
      .steer_rd_en_o  (steer_rd_en),
      .steer_rd_sel_o (steer_rd_sel),
      .steer_rd_addr_o(steer_rd_addr),
      .steer_rdata_i  (steer_rdata_i),
      .den_valid_o    (den_valid),
      .den_o          (den),
      .den_chain_o    (den_chain),
      .den_last_o     (den_last),
      .den_ctx_o      (den_ctx)
  );

  fv_chol_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lane_start_i   (lane_start_i),
      .lane_left_i    (lane_left),
      .chol_start_i   (chol_start_i),
      .chol_ctx_i     (chol_ctx_i),
      .lanes_release_i(lanes_release),
      .den_valid_i    (den_valid),
      .den_chain_i    (den_chain),
      .den_last_i     (den_last),
      .den_ctx_i      (den_ctx),
      .state_i        (u_dut.state_q),
      .cycle_i        (32'(u_dut.cycle_q)),
      .ctx_i          (u_dut.ctx_q),
      .subst_active_i (u_dut.u_subst.active_q),
      .subst_phase_i  (32'(u_dut.u_subst.phase_q))
  );

  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  // The start and hand-over rules must let a factorization and substitution
  // run to the last denominator, and let the next covariance start in the
  // release cycle and overlap the drain.
  CoverHandover :
  cover property (@(posedge clk_i) rst_ni && chol_start_i);
  CoverLaneOpIssued :
  cover property (@(posedge clk_i) rst_ni && lane_op[0].valid && lane_op[0].owner == OWN_CHOL);
  CoverLanesReleased :
  cover property (@(posedge clk_i) rst_ni && lanes_release);
  CoverStartOnRelease :
  cover property (@(posedge clk_i) rst_ni && lanes_release && lane_start_i);
  CoverLastDenominator :
  cover property (@(posedge clk_i) rst_ni && den_last && den_chain == HK_CHAIN_W'(HK_CHAINS - 1));
  CoverLastDenominatorOverlap :
  cover property (@(posedge clk_i)
      rst_ni && den_last && u_check.lane_started_q &&
      u_check.since_lane_q < u_check.since_chol_q);

endmodule
