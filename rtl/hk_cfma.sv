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

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_lane
    lane_op_t issue;

    // INPUT SELECT
    assign issue = cov_op_i[lane].valid ? cov_op_i[lane] : chol_op_i[lane];

    hk_cfma_lane u_lane (
        .clk_i,
        .rst_ni,
        .op_i (issue),
        .res_o(res_o[lane])
    );

    // LATENCY SHADOW
    // Issue valids delayed apart from the lane, so that the latency check is
    // one expression for the proof.
    logic [HK_LANE_STAGES-1:0] shadow_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q <= '0;
      end else begin
        shadow_q <= {shadow_q[HK_LANE_STAGES-2:0], issue.valid};
      end
    end

    // ASSERTIONS
    `HK_ASSERT(OneIssuerPerLane, !(cov_op_i[lane].valid && chol_op_i[lane].valid))
    `HK_ASSERT(ResultAfterLatency, issue.valid |-> ##HK_LANE_STAGES res_o[lane].valid)
    `HK_PROVE(FixedLatency, res_o[lane].valid == shadow_q[HK_LANE_STAGES-1])
  end

endmodule
