// Phase lengths and lane countdown of hk_chol, for the proof and for simulation.
module fv_chol_check
  import hk_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         lane_start_i,
    input logic        [HK_COUNT_W-1:0] lane_left_i,
    input logic                         chol_start_i,
    input chol_ctx_t                    chol_ctx_i,
    input logic                         lanes_release_i,
    input logic                         den_valid_i,
    input logic        [HK_CHAIN_W-1:0] den_chain_i,
    input logic                         den_last_i,
    input chol_ctx_t                    den_ctx_i,
    // unit registers for the inductive strengthening
    input chol_state_e                  state_i,
    input logic        [          31:0] cycle_i,
    input chol_ctx_t                    ctx_i,
    input logic                         subst_active_i,
    input logic        [          31:0] subst_phase_i
);

  `include "hk_assert.svh"
  `include "fv_env.svh"

  localparam int unsigned TIME_W = 12;
  localparam int unsigned HANDOVER_AT = HK_COV_CYCLES + HK_FB_CYCLES;
  localparam int unsigned RELEASE_AT = HK_CHOL_CYCLES + HK_SUB_ISSUE;
  localparam int unsigned DEN_LAST_AT = HK_CHOL_CYCLES + HK_SUB_CYCLES;
  localparam int unsigned DEN_FIRST_AT = DEN_LAST_AT - HK_CHAINS + 1;
  localparam int unsigned SUBST_AT = HK_CHOL_CYCLES;
  localparam int unsigned SUBST_FROM = SUBST_AT - 2;

  // ---------------------------------------------------------------------------
  // GHOST TIMERS
  // ---------------------------------------------------------------------------
  logic                   lanes_free_q;
  logic                   lane_started_q;
  logic      [TIME_W-1:0] since_lane_q;
  logic                   chol_started_q;
  logic      [TIME_W-1:0] since_chol_q;
  chol_ctx_t              handed_q;  // context handed over at the last chol_start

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
      end else if (lanes_release_i) begin
        lanes_free_q <= 1'b1;
      end
      if (lane_start_i) begin
        lane_started_q <= 1'b1;
        since_lane_q   <= TIME_W'(1);
      end else if (since_lane_q != '1) begin
        since_lane_q <= since_lane_q + 1'b1;
      end
      if (chol_start_i) begin
        handed_q       <= chol_ctx_i;
        chol_started_q <= 1'b1;
        since_chol_q   <= TIME_W'(1);
      end else if (since_chol_q != '1) begin
        since_chol_q <= since_chol_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COVARIANCE SIDE
  // ---------------------------------------------------------------------------
  // The covariance side starts only on free lanes and hands over after its own
  // proved phase length.
  `FV_ENV(StartOnFreeLanes, !lane_start_i || lanes_free_q || lanes_release_i)
  `FV_ENV(HandOverAfterStart,
          chol_start_i == (lane_started_q && since_lane_q == TIME_W'(HANDOVER_AT)))

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  `HK_PROVE(ReleaseTiming,
            lanes_release_i == (chol_started_q && since_chol_q == TIME_W'(RELEASE_AT)))
  `HK_PROVE(DenLastTiming, den_last_i == (chol_started_q && since_chol_q == TIME_W'(DEN_LAST_AT)))
  `HK_PROVE(
      DenWindow,
      den_valid_i == (chol_started_q && since_chol_q >= TIME_W'(DEN_FIRST_AT) && since_chol_q <= TIME_W'(DEN_LAST_AT)))
  `HK_PROVE(DenChainOrder,
            !den_valid_i || den_chain_i == HK_CHAIN_W'(since_chol_q - TIME_W'(DEN_FIRST_AT)))
  `HK_PROVE(
      Countdown,
      lane_left_i == ((lane_started_q && since_lane_q <= TIME_W'(HK_LANE_WORK)) ? HK_COUNT_W'(HK_LANE_WORK + 1 - int'(since_lane_q)) : '0))
  `HK_PROVE(
      DenContext,
      !den_valid_i || (den_ctx_i.req.tag == handed_q.req.tag && den_ctx_i.req.cell_idx == handed_q.req.cell_idx && den_ctx_i.scale_exp == handed_q.scale_exp))

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // The ghost timers match the phase counter of the unit and of its
  // substitution sequencer, and one request's hand-over comes only after the
  // previous request's denominators.
  logic in_request;
  logic substituting;

  assign in_request = chol_started_q && since_chol_q <= TIME_W'(DEN_LAST_AT);
  assign substituting = chol_started_q && since_chol_q >= TIME_W'(SUBST_FROM) &&
      since_chol_q <= TIME_W'(DEN_LAST_AT);

  `HK_PROVE(PhaseState, (state_i != CHOL_IDLE) == in_request)
  `HK_PROVE(
      PhaseCounter,
      !in_request || (cycle_i == 32'(since_chol_q) && (state_i == CHOL_FACTOR) == (since_chol_q < TIME_W'(SUBST_AT)) && (state_i == CHOL_DRAIN) == (since_chol_q >= TIME_W'(RELEASE_AT))))
  `HK_PROVE(
      SubstPhase,
      subst_active_i == substituting && (!substituting || subst_phase_i == 32'(since_chol_q) - SUBST_FROM))
  `HK_PROVE(LanesFree, lanes_free_q == !(lane_started_q && since_lane_q <= TIME_W'(HK_LANE_WORK)))
  `HK_PROVE(
      HandOverFollowsStart,
      !(lane_started_q && since_lane_q > TIME_W'(HANDOVER_AT) && since_lane_q != '1) || (chol_started_q && since_chol_q == since_lane_q - TIME_W'(HANDOVER_AT)))
  `HK_PROVE(
      HandOverLongAgo,
      !(lane_started_q && since_lane_q == '1) || (chol_started_q && since_chol_q >= '1 - TIME_W'(HANDOVER_AT)))
  `HK_PROVE(
      PreviousRequestDone,
      !(lane_started_q && since_lane_q <= TIME_W'(HANDOVER_AT) && chol_started_q) || since_chol_q >= TIME_W'(RELEASE_AT) + since_lane_q)
  `HK_PROVE(HandedContext, ctx_i == handed_q)
  `HK_PROVE(CholAfterLane, !chol_started_q || lane_started_q)

endmodule
