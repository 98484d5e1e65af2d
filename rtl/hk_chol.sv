// Cholesky factorization and forward substitution over the lane array.
module hk_chol
  import hk_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // LANE WORK COUNTDOWN
    input  logic                         lane_start_i,
    output logic       [ HK_COUNT_W-1:0] lane_left_o,
    // HAND-OVER FROM COVARIANCE
    input  logic                         chol_start_i,
    input  chol_ctx_t                    chol_ctx_i,
    output store_req_t [   HK_LANES-1:0] store_o,
    input  cf32_t      [   HK_LANES-1:0] store_rdata_i,
    // LANES
    output lane_op_t   [   HK_LANES-1:0] lane_op_o,
    input  lane_res_t  [   HK_LANES-1:0] lane_res_i,
    output logic                         lanes_release_o,
    // SPECIAL FUNCTIONS
    output sfu_req_t                     sfu_req_o,
    input  logic                         sfu_res_valid_i,
    input  f32_t                         sfu_res_i,
    // STEERING TABLE
    output logic                         steer_rd_en_o,
    output logic                         steer_rd_sel_o,
    output logic       [HK_STEER_AW-1:0] steer_rd_addr_o,
    input  cf16_t      [   HK_LANES-1:0] steer_rdata_i,
    // DENOMINATORS
    output logic                         den_valid_o,
    output f32_t       [   HK_LANES-1:0] den_o,
    output logic       [ HK_CHAIN_W-1:0] den_chain_o,
    output logic                         den_last_o,
    output chol_ctx_t                    den_ctx_o
);

  `include "hk_assert.svh"

  localparam int unsigned L = HK_LANES;
  localparam int unsigned UPPER = HK_SUB_LEN * (HK_SUB_LEN - 1) / 2;
  localparam int unsigned FACTOR_AW = (UPPER > 1) ? $clog2(UPPER) : 1;
  localparam int unsigned SUBST_AT = HK_CHOL_CYCLES;
  localparam int unsigned RELEASE_AT = HK_CHOL_CYCLES + HK_SUB_ISSUE;
  localparam int unsigned DEN_LAST_AT = HK_CHOL_CYCLES + HK_SUB_CYCLES;
  localparam int unsigned CYCLE_W = $clog2(DEN_LAST_AT + 1);

  // The substitution sequencer reads two cycles ahead of its first issue
  // and takes its start one cycle before that.
  if (SUBST_AT < 4) begin : g_length_check
    $error("hk_chol: Cholesky phase too short");
  end

  // ---------------------------------------------------------------------------
  // LANE WORK COUNTDOWN
  // ---------------------------------------------------------------------------
  logic [HK_COUNT_W-1:0] lane_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_left_q <= '0;
    end else if (lane_start_i) begin
      lane_left_q <= HK_COUNT_W'(HK_LANE_WORK);
    end else if (lane_left_q != '0) begin
      lane_left_q <= lane_left_q - 1'b1;
    end
  end

  assign lane_left_o = lane_left_q;

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  chol_state_e               state_q;
  logic        [CYCLE_W-1:0] cycle_q;
  chol_ctx_t                 ctx_q;
  logic                      subst_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CHOL_IDLE;
      cycle_q <= '0;
      ctx_q   <= '0;
    end else begin
      if (chol_start_i) begin
        ctx_q <= chol_ctx_i;
      end
      unique case (state_q)
        CHOL_IDLE: begin
          if (chol_start_i) begin
            state_q <= CHOL_FACTOR;
            cycle_q <= CYCLE_W'(1);
          end
        end
        CHOL_FACTOR: begin
          cycle_q <= cycle_q + 1'b1;
          if (cycle_q == CYCLE_W'(SUBST_AT - 1)) begin
            state_q <= CHOL_SUBST;
          end
        end
        CHOL_SUBST: begin
          cycle_q <= cycle_q + 1'b1;
          if (cycle_q == CYCLE_W'(RELEASE_AT - 1)) begin
            state_q <= CHOL_DRAIN;
          end
        end
        CHOL_DRAIN: begin
          cycle_q <= cycle_q + 1'b1;
          if (cycle_q == CYCLE_W'(DEN_LAST_AT)) begin
            state_q <= CHOL_IDLE;
            cycle_q <= '0;
          end
        end
      endcase
    end
  end

  assign subst_start = state_q == CHOL_FACTOR && cycle_q == CYCLE_W'(SUBST_AT - 3);

  // ---------------------------------------------------------------------------
  // FACTORIZATION
  // ---------------------------------------------------------------------------
  lane_op_t [         L-1:0] factor_op;
  logic                      clamp;
  logic                      factor_we;
  logic     [ FACTOR_AW-1:0] factor_waddr;
  cf16_t                     factor_wdata;
  logic                      factor_re;
  logic     [ FACTOR_AW-1:0] factor_raddr;
  cf16_t                     factor_rdata;
  cf16_t    [HK_SUB_LEN-1:0] pivot;

  hk_chol_factor u_factor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (chol_start_i),
      .floor_i        (ctx_q.floor),
      .clamp_o        (clamp),
      .store_o        (store_o),
      .store_rdata_i  (store_rdata_i),
      .lane_op_o      (factor_op),
      .lane_res_i     (lane_res_i),
      .sfu_req_o      (sfu_req_o),
      .sfu_res_valid_i(sfu_res_valid_i),
      .sfu_res_i      (sfu_res_i),
      .factor_we_o    (factor_we),
      .factor_waddr_o (factor_waddr),
      .factor_wdata_o (factor_wdata),
      .pivot_o        (pivot)
  );

  // off-diagonal factor store
  hk_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(UPPER)
  ) u_factor_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (factor_re),
      .raddr_i(factor_raddr),
      .rdata_o(factor_rdata),
      .we_i   (factor_we),
      .waddr_i(factor_waddr),
      .wdata_i(factor_wdata),
      .wmask_i({32{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // SUBSTITUTION
  // ---------------------------------------------------------------------------
  lane_op_t [L-1:0] subst_op;

  hk_chol_subst u_subst (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (subst_start),
      .release_o      (lanes_release_o),
      .pivot_i        (pivot),
      .factor_re_o    (factor_re),
      .factor_raddr_o (factor_raddr),
      .factor_rdata_i (factor_rdata),
      .steer_rd_en_o  (steer_rd_en_o),
      .steer_rd_sel_o (steer_rd_sel_o),
      .steer_rd_addr_o(steer_rd_addr_o),
      .steer_rdata_i  (steer_rdata_i),
      .lane_op_o      (subst_op),
      .lane_res_i     (lane_res_i),
      .den_valid_o    (den_valid_o),
      .den_o          (den_o),
      .den_chain_o    (den_chain_o),
      .den_last_o     (den_last_o)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      lane_op_o[lane] = factor_op[lane].valid ? factor_op[lane] : subst_op[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST FLAGS
  // ---------------------------------------------------------------------------
  lane_status_t status_q;
  lane_status_t status_now;

  always_comb begin
    status_now = '0;
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (lane_res_i[lane].valid && lane_res_i[lane].owner == OWN_CHOL) begin
        status_now = status_now | lane_res_i[lane].status;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (chol_start_i) begin
      status_q <= '0;
    end else begin
      status_q <= status_q | status_now;
    end
  end

  always_comb begin
    den_ctx_o = ctx_q;
    den_ctx_o.req.flags.pivot_clamp = ctx_q.req.flags.pivot_clamp | clamp;
    den_ctx_o.req.flags.lane_invalid = ctx_q.req.flags.lane_invalid | status_q.invalid;
    den_ctx_o.req.flags.lane_nan = ctx_q.req.flags.lane_nan | status_q.nan;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic in_request;
  assign in_request = state_q != CHOL_IDLE;

  `HK_ASSERT(StartWhenIdle, chol_start_i |-> !in_request)
  `HK_ASSERT(LaneStartWhenFree, lane_start_i |-> lane_left_q <= HK_COUNT_W'(1'b1))
  `HK_ASSERT(CountdownFalls, !lane_start_i && lane_left_q != '0 |=> lane_left_q == $past
                             (lane_left_q) - 1'b1)
  `HK_ASSERT(CountdownLoads, lane_start_i |=> lane_left_q == HK_COUNT_W'(HK_LANE_WORK))
  `HK_ASSERT(ReleaseAtOne, lanes_release_o |-> lane_left_q == HK_COUNT_W'(1'b1))
  `HK_ASSERT(ReleaseTiming,
             lanes_release_o == (state_q == CHOL_DRAIN && cycle_q == CYCLE_W'(RELEASE_AT)))
  `HK_ASSERT(DenLastTiming,
             den_last_o == (state_q == CHOL_DRAIN && cycle_q == CYCLE_W'(DEN_LAST_AT)))
  `HK_ASSERT(DenWindow, den_valid_o == (in_request && cycle_q > CYCLE_W'(DEN_LAST_AT - HK_CHAINS)))
  `HK_ASSERT(
      DenChainOrder,
      den_valid_o |-> den_chain_o == HK_CHAIN_W'(cycle_q - CYCLE_W'(DEN_LAST_AT - HK_CHAINS + 1)))
  `HK_ASSERT(SfuOnlyWhileFactoring, sfu_req_o.valid |-> state_q == CHOL_FACTOR)
  `HK_ASSERT(
      SteerOnlyWhileSolving,
      steer_rd_en_o |-> (state_q == CHOL_FACTOR && cycle_q >= CYCLE_W'(SUBST_AT - 2)) || state_q == CHOL_SUBST)

  for (genvar lane = 0; lane < L; lane++) begin : g_lane_assert
    `HK_ASSERT(FactorOpsInPhase, factor_op[lane].valid |-> state_q == CHOL_FACTOR)
    `HK_ASSERT(SubstOpsInPhase, subst_op[lane].valid |-> state_q == CHOL_SUBST)
    `HK_ASSERT(OwnerTag, lane_op_o[lane].valid |-> lane_op_o[lane].owner == OWN_CHOL)
    `HK_ASSERT(StoreOnlyWhileFactoring,
               store_o[lane].rd_en || store_o[lane].wr_en |-> state_q == CHOL_FACTOR)
  end

`ifndef SYNTHESIS
  // own result latency and destination
  typedef struct packed {
    logic valid;
    logic [HK_DEST_W-1:0] dest;
  } ghost_issue_t;

  ghost_issue_t [HK_LANE_STAGES-1:0][L-1:0] ghost_issue_q;
  logic [HK_SFU_LAT-1:0] ghost_sfu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_issue_q <= '0;
      ghost_sfu_q   <= '0;
    end else begin
      for (int unsigned lane = 0; lane < L; lane++) begin
        ghost_issue_q[0][lane].valid <= lane_op_o[lane].valid;
        ghost_issue_q[0][lane].dest  <= lane_op_o[lane].dest;
      end
      for (int unsigned stage = 1; stage < HK_LANE_STAGES; stage++) begin
        ghost_issue_q[stage] <= ghost_issue_q[stage-1];
      end
      ghost_sfu_q <= {ghost_sfu_q[HK_SFU_LAT-2:0], sfu_req_o.valid};
    end
  end

  for (genvar lane = 0; lane < L; lane++) begin : g_result_assert
    `HK_ASSERT(ResultLatency,
               (lane_res_i[lane].valid && lane_res_i[lane].owner == OWN_CHOL) ==
               ghost_issue_q[HK_LANE_STAGES-1][lane].valid)
    `HK_ASSERT(ResultDest,
               ghost_issue_q[HK_LANE_STAGES-1][lane].valid |->
               lane_res_i[lane].dest == ghost_issue_q[HK_LANE_STAGES-1][lane].dest)
  end
  `HK_ASSERT(SfuLatency, sfu_res_valid_i == ghost_sfu_q[HK_SFU_LAT-1])
`endif

endmodule
