// Formal harness for the phase lengths and lane countdown of hk_chol.
module fv_chol
  import hk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     lane_start_i,
    input chol_ctx_t                chol_ctx_i,
    input cf32_t     [HK_LANES-1:0] store_rdata_i,
    input lane_res_t [HK_LANES-1:0] lane_res_i,
    input logic                     sfu_res_valid_i,
    input f32_t                     sfu_res_i,
    input cf16_t     [HK_LANES-1:0] steer_rdata_i
);

  localparam int unsigned TIME_W = 12;
  localparam int unsigned HANDOVER_AT = HK_COV_CYCLES + HK_FB_CYCLES;
  localparam int unsigned RELEASE_AT = HK_CHOL_CYCLES + HK_SUB_ISSUE;
  localparam int unsigned DEN_LAST_AT = HK_CHOL_CYCLES + HK_SUB_CYCLES;
  localparam int unsigned DEN_FIRST_AT = DEN_LAST_AT - HK_CHAINS + 1;

  // ---------------------------------------------------------------------------
  // RESET AND COVARIANCE STAND-IN
  // ---------------------------------------------------------------------------
  // Lane results, special-function results and table words stay free. The
  // covariance side starts only on free lanes and hands over after its own
  // proved phase length.
  logic                   first_q = 1'b1;
  logic                   lanes_free_q;
  logic                   lane_started_q;
  logic      [TIME_W-1:0] since_lane_q;
  logic                   chol_started_q;
  logic      [TIME_W-1:0] since_chol_q;
  logic                   chol_start;
  chol_ctx_t              handed_q;  // context handed over at the last chol_start

  always_ff @(posedge clk_i) first_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic       [ HK_COUNT_W-1:0] lane_left;
  store_req_t [   HK_LANES-1:0] store;
  lane_op_t   [   HK_LANES-1:0] lane_op;
  logic                         lanes_release;
  sfu_req_t                     sfu_req;
  logic                         steer_rd_en;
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
      .chol_start_i   (chol_start),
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
      .steer_rd_addr_o(steer_rd_addr),
      .steer_rdata_i  (steer_rdata_i),
      .den_valid_o    (den_valid),
      .den_o          (den),
      .den_chain_o    (den_chain),
      .den_last_o     (den_last),
      .den_ctx_o      (den_ctx)
  );

  assign chol_start = lane_started_q && since_lane_q == TIME_W'(HANDOVER_AT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_free_q   <= 1'b1;
      lane_started_q <= 1'b0;
      since_lane_q   <= '0;
      chol_started_q <= 1'b0;
      since_chol_q   <= '0;
      handed_q       <= '0;
    end else begin
      if (lane_start_i) begin
        lanes_free_q <= 1'b0;
      end else if (lanes_release) begin
        lanes_free_q <= 1'b1;
      end
      if (lane_start_i) begin
        lane_started_q <= 1'b1;
        since_lane_q   <= TIME_W'(1);
      end else if (since_lane_q != '1) begin
        since_lane_q <= since_lane_q + 1'b1;
      end
      if (chol_start) begin
        handed_q       <= chol_ctx_i;
        chol_started_q <= 1'b1;
        since_chol_q   <= TIME_W'(1);
      end else if (since_chol_q != '1) begin
        since_chol_q <= since_chol_q + 1'b1;
      end
    end
  end

  start_on_free_lanes :
  assume property (@(posedge clk_i) !lane_start_i || lanes_free_q || lanes_release);

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  release_timing :
  assert property (@(posedge clk_i)
      !rst_ni || lanes_release == (chol_started_q && since_chol_q == TIME_W'(RELEASE_AT)));
  den_last_timing :
  assert property (@(posedge clk_i)
      !rst_ni || den_last == (chol_started_q && since_chol_q == TIME_W'(DEN_LAST_AT)));
  den_window :
  assert property (@(posedge clk_i)
      !rst_ni || den_valid == (chol_started_q && since_chol_q >= TIME_W'(DEN_FIRST_AT) &&
                               since_chol_q <= TIME_W'(DEN_LAST_AT)));
  den_chain_order :
  assert property (@(posedge clk_i)
      !rst_ni || !den_valid || den_chain == HK_CHAIN_W'(since_chol_q - TIME_W'(DEN_FIRST_AT)));
  countdown :
  assert property (@(posedge clk_i)
      !rst_ni || lane_left == ((lane_started_q && since_lane_q <= TIME_W'(HK_LANE_WORK)) ?
                               HK_COUNT_W'(HK_LANE_WORK + 1 - int'(since_lane_q)) : '0));
  den_ctx_request :
  assert property (@(posedge clk_i)
      !rst_ni || !den_valid ||
      (den_ctx.req.tag == handed_q.req.tag && den_ctx.req.cell_idx == handed_q.req.cell_idx &&
       den_ctx.scale_exp == handed_q.scale_exp));

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // The ghost timers match the phase counter of the unit and of its
  // substitution sequencer, and one request's hand-over comes only after the
  // previous request's denominators.
  localparam int unsigned SUBST_AT = HK_CHOL_CYCLES;
  localparam int unsigned SUBST_FROM = SUBST_AT - 2;

  logic in_request;
  logic substituting;

  assign in_request = chol_started_q && since_chol_q <= TIME_W'(DEN_LAST_AT);
  assign substituting = chol_started_q && since_chol_q >= TIME_W'(SUBST_FROM) &&
      since_chol_q <= TIME_W'(DEN_LAST_AT);

  phase_state :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.state_q != CHOL_IDLE) == in_request);
  phase_counter :
  assert property (@(posedge clk_i)
      !rst_ni || !in_request ||
      (32'(u_dut.cycle_q) == 32'(since_chol_q) &&
       (u_dut.state_q == CHOL_FACTOR) == (since_chol_q < TIME_W'(SUBST_AT)) &&
       (u_dut.state_q == CHOL_DRAIN) == (since_chol_q >= TIME_W'(RELEASE_AT))));
  subst_phase :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dut.u_subst.active_q == substituting &&
                  (!substituting ||
                   32'(u_dut.u_subst.phase_q) == 32'(since_chol_q) - SUBST_FROM)));
  lanes_free :
  assert property (@(posedge clk_i)
      !rst_ni || lanes_free_q == !(lane_started_q && since_lane_q <= TIME_W'(HK_LANE_WORK)));
  hand_over_follows_start :
  assert property (@(posedge clk_i)
      !rst_ni || !(lane_started_q && since_lane_q > TIME_W'(HANDOVER_AT) && since_lane_q != '1) ||
      (chol_started_q && since_chol_q == since_lane_q - TIME_W'(HANDOVER_AT)));
  hand_over_long_ago :
  assert property (@(posedge clk_i)
      !rst_ni || !(lane_started_q && since_lane_q == '1) ||
      (chol_started_q && since_chol_q >= '1 - TIME_W'(HANDOVER_AT)));
  previous_request_done :
  assert property (@(posedge clk_i)
      !rst_ni || !(lane_started_q && since_lane_q <= TIME_W'(HANDOVER_AT) && chol_started_q) ||
      since_chol_q >= TIME_W'(RELEASE_AT) + since_lane_q);
  handed_context :
  assert property (@(posedge clk_i) !rst_ni || u_dut.ctx_q == handed_q);
  chol_after_lane :
  assert property (@(posedge clk_i) !rst_ni || !chol_started_q || lane_started_q);

endmodule
