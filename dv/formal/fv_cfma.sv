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
  // RESET AND ISSUE RULE
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_issuer
    one_issuer :
    assume property (@(posedge clk_i) !(cov_op_i[lane].valid && chol_op_i[lane].valid));
  end

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  lane_res_t [HK_LANES-1:0] res;

  hk_cfma u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cov_op_i (cov_op_i),
      .chol_op_i(chol_op_i),
      .res_o    (res)
  );

  // ---------------------------------------------------------------------------
  // GHOST PIPELINE
  // ---------------------------------------------------------------------------
  // Operands and opcode stay free, so every operand class is covered.
  typedef struct packed {
    logic valid;
    lane_owner_e owner;
    logic [HK_DEST_W-1:0] dest;
  } tag_t;

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_lane
    lane_op_t issue;
    tag_t     ghost_q[HK_LANE_STAGES];

    assign issue = cov_op_i[lane].valid ? cov_op_i[lane] : chol_op_i[lane];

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

    result_exactly_at_latency :
    assert property (@(posedge clk_i)
        !rst_ni || res[lane].valid == ghost_q[HK_LANE_STAGES-1].valid);
    result_keeps_tags :
    assert property (@(posedge clk_i)
        !rst_ni || !res[lane].valid ||
        (res[lane].owner == ghost_q[HK_LANE_STAGES-1].owner &&
         res[lane].dest == ghost_q[HK_LANE_STAGES-1].dest));
  end

endmodule
