// Fixed lane latency of hk_cfma, for the proof and for simulation.
module fv_cfma_check
  import hk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input lane_op_t  [HK_LANES-1:0] cov_op_i,
    input lane_op_t  [HK_LANES-1:0] chol_op_i,
    input lane_res_t [HK_LANES-1:0] res_i
);

  `include "hk_assert.svh"
  `include "fv_env.svh"

  // Operands and opcode are not watched, so every operand class counts.
  typedef struct packed {
    logic valid;
    lane_owner_e owner;
    logic [HK_DEST_W-1:0] dest;
  } tag_t;

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_lane
    lane_op_t issue;
    tag_t     ghost_q[HK_LANE_STAGES];

    `FV_ENV(OneIssuer, !(cov_op_i[lane].valid && chol_op_i[lane].valid))

    assign issue = cov_op_i[lane].valid ? cov_op_i[lane] : chol_op_i[lane];

    // GHOST PIPELINE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned stage = 0; stage < HK_LANE_STAGES; stage++) begin
          ghost_q[stage] <= '0;
        end
      end else begin
        ghost_q[0] <= '{valid: issue.valid, owner: issue.owner, dest: issue.dest};
        for (int unsigned stage = 1; stage < HK_LANE_STAGES; stage++) begin
          ghost_q[stage] <= ghost_q[stage-1];
        end
      end
    end

    // PROPERTIES
    `HK_PROVE(ResultAtLatency, res_i[lane].valid == ghost_q[HK_LANE_STAGES-1].valid)
    `HK_PROVE(ResultKeepsTags,
              !res_i[lane].valid || (res_i[lane].owner == ghost_q[HK_LANE_STAGES-1].owner &&
                                     res_i[lane].dest == ghost_q[HK_LANE_STAGES-1].dest))
  end

endmodule
