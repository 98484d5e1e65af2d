// Formal harness for the record timing of hk_spec.
module fv_spec
  import hk_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input tab_req_t                    tab_i,
    input logic                        steer_rd_en_i,
    input logic      [HK_STEER_AW-1:0] steer_rd_addr_i,
    input logic                        den_first_i,
    input f32_t      [   HK_LANES-1:0] den_i,
    input chol_ctx_t                   den_ctx_i,
    input logic                        sfu_res_valid_i,
    input f32_t                        sfu_res_i
);

  localparam int unsigned TIME_W = 12;
  localparam int unsigned C = HK_CHAINS;

  // ---------------------------------------------------------------------------
  // RESET AND CHOLESKY STAND-IN
  // ---------------------------------------------------------------------------
  // Denominators come as the Cholesky proof shows them: C consecutive cycles
  // with chains in order, the last marked, at least one lane occupancy after
  // the previous last. Their values and the special-function side are free.
  logic                       first_q = 1'b1;
  logic                       den_active_q;
  logic      [HK_CHAIN_W-1:0] chain_q;
  logic                       den_valid;
  logic      [HK_CHAIN_W-1:0] den_chain;
  logic                       den_last;
  logic                       started_q;
  logic      [    TIME_W-1:0] since_last_q;
  chol_ctx_t                  ctx_at_last_q;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);
  burst_spacing :
  assume property (@(posedge clk_i)
      !den_first_i || (!den_active_q &&
                       (!started_q || since_last_q >= TIME_W'(HK_LANE_WORK - C + 1))));
  context_stable :
  assume property (@(posedge clk_i) !den_active_q || den_ctx_i == ctx_at_last_q);

  assign den_valid = den_first_i || den_active_q;
  assign den_chain = den_first_i ? '0 : chain_q;
  assign den_last  = den_valid && den_chain == HK_CHAIN_W'(C - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      den_active_q  <= 1'b0;
      chain_q       <= '0;
      started_q     <= 1'b0;
      since_last_q  <= '0;
      ctx_at_last_q <= '0;
    end else begin
      if (den_valid) begin
        ctx_at_last_q <= den_ctx_i;
      end
      den_active_q <= den_valid && !den_last;
      chain_q      <= den_chain + 1'b1;
      if (den_last) begin
        started_q    <= 1'b1;
        since_last_q <= TIME_W'(1);
      end else if (since_last_q != '1) begin
        since_last_q <= since_last_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic     [        31:0] tab_rdata;
  cf16_t    [HK_LANES-1:0] steer_rdata;
  sfu_req_t                sfu_req;
  logic                    res_valid;
  result_t                 res;

  hk_spec u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tab_i          (tab_i),
      .tab_rdata_o    (tab_rdata),
      .steer_rd_en_i  (steer_rd_en_i),
      .steer_rd_addr_i(steer_rd_addr_i),
      .steer_rdata_o  (steer_rdata),
      .den_valid_i    (den_valid),
      .den_i          (den_i),
      .den_chain_i    (den_chain),
      .den_last_i     (den_last),
      .den_ctx_i      (den_ctx_i),
      .sfu_req_o      (sfu_req),
      .sfu_res_valid_i(sfu_res_valid_i),
      .sfu_res_i      (sfu_res_i),
      .res_valid_o    (res_valid),
      .res_o          (res)
  );

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  record_timing :
  assert property (@(posedge clk_i)
      !rst_ni || res_valid == (started_q && since_last_q == TIME_W'(HK_SPEC_CYCLES)));
  record_context :
  assert property (@(posedge clk_i)
      !rst_ni || !res_valid ||
      (res.tag == ctx_at_last_q.req.tag && res.cell_idx == ctx_at_last_q.req.cell_idx &&
       res.scale_exp == ctx_at_last_q.scale_exp));

endmodule
