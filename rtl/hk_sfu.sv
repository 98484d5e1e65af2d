// Binary32 reciprocal and reciprocal square root, and the corrector solver.
module hk_sfu
  import hk_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // REQUEST PATH
    input  sfu_req_t                      chol_req_i,
    input  sfu_req_t                      spec_req_i,
    output logic                          chol_res_valid_o,
    output logic                          spec_res_valid_o,
    output f32_t                          res_o,
    // CORRECTOR SOLVER
    input  logic                          solve_start_i,
    input  logic          [HK_WLOG_W-1:0] solve_wlog_i,
    output logic          [HK_CHAN_W-1:0] solve_chan_o,
    input  iqc_sums_t                     solve_sums_i,
    output logic                          solve_valid_o,
    output iqc_solution_t                 solve_o,
    output logic                          solve_done_o,
    output logic                          solve_busy_o
);

  `include "hk_assert.svh"

  localparam int unsigned TAG_W = 3;
  localparam int unsigned TAG_CHOL = 0;
  localparam int unsigned TAG_SPEC = 1;
  localparam int unsigned TAG_SOLVER = 2;

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  // requester priority
  logic                solver_req;
  f32_t                solver_x;
  logic                solver_grant;
  logic                issue_valid;
  logic    [TAG_W-1:0] issue_tag;
  sfu_op_e             issue_op;
  f32_t                issue_x;

  assign solver_grant = solver_req && !chol_req_i.valid && !spec_req_i.valid;
  assign issue_valid = chol_req_i.valid || spec_req_i.valid || solver_grant;
  assign issue_tag[TAG_CHOL] = chol_req_i.valid;
  assign issue_tag[TAG_SPEC] = spec_req_i.valid && !chol_req_i.valid;
  assign issue_tag[TAG_SOLVER] = solver_grant;

  always_comb begin
    if (chol_req_i.valid) begin
      issue_op = chol_req_i.op;
      issue_x  = chol_req_i.x;
    end else if (spec_req_i.valid) begin
      issue_op = spec_req_i.op;
      issue_x  = spec_req_i.x;
    end else begin
      issue_op = SFU_RSQRT;
      issue_x  = solver_x;
    end
  end

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  logic             res_valid;
  logic [TAG_W-1:0] res_tag;

  hk_sfu_recip #(
      .TAG_W  (TAG_W),
      .LATENCY(HK_SFU_LAT)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue_valid),
      .tag_i  (issue_tag),
      .op_i   (issue_op),
      .x_i    (issue_x),
      .valid_o(res_valid),
      .tag_o  (res_tag),
      .res_o  (res_o)
  );

  assign chol_res_valid_o = res_tag[TAG_CHOL];
  assign spec_res_valid_o = res_tag[TAG_SPEC];

  // ---------------------------------------------------------------------------
  // SOLVER
  // ---------------------------------------------------------------------------
  hk_sfu_solver u_solver (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (solve_start_i),
      .wlog_i       (solve_wlog_i),
      .chan_o       (solve_chan_o),
      .sums_i       (solve_sums_i),
      .valid_o      (solve_valid_o),
      .solution_o   (solve_o),
      .done_o       (solve_done_o),
      .busy_o       (solve_busy_o),
      .rsqrt_req_o  (solver_req),
      .rsqrt_x_o    (solver_x),
      .rsqrt_grant_i(solver_grant),
      .rsqrt_valid_i(res_tag[TAG_SOLVER]),
      .rsqrt_res_i  (res_o)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // $past over the latency costs a short shift register in simulation only
  /* verilator lint_off TICKCOUNT */
  `HK_ASSERT(OneRequester, !(chol_req_i.valid && spec_req_i.valid))
  `HK_ASSERT(CholLatency, chol_req_i.valid |-> ##HK_SFU_LAT chol_res_valid_o)
  `HK_ASSERT(SpecLatency, spec_req_i.valid |-> ##HK_SFU_LAT spec_res_valid_o)
  `HK_ASSERT(CholResultIssued, chol_res_valid_o |-> $past(chol_req_i.valid, HK_SFU_LAT))
  `HK_ASSERT(SpecResultIssued, spec_res_valid_o |-> $past(spec_req_i.valid, HK_SFU_LAT))
  `HK_ASSERT(ResultTagged, res_valid == (res_tag != '0) && $onehot0(res_tag))

`ifndef SYNTHESIS
  // Cycles since reset, saturating at the latency, so that the one-expression
  // form below never looks back past a reset.
  localparam int unsigned SETTLE_W = $clog2(HK_SFU_LAT + 1);
  localparam logic [SETTLE_W-1:0] SETTLED = SETTLE_W'(HK_SFU_LAT);
  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != SETTLED) begin
      settle_q <= settle_q + SETTLE_W'(1'b1);
    end
  end

  // verilog_format: off
  `HK_PROVE(FixedLatency,
            settle_q != SETTLED ||
            (chol_res_valid_o == $past(chol_req_i.valid, HK_SFU_LAT) &&
             spec_res_valid_o == $past(spec_req_i.valid && !chol_req_i.valid, HK_SFU_LAT)))
  // verilog_format: on
`endif
  /* verilator lint_on TICKCOUNT */

endmodule
