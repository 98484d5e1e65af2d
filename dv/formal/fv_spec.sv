// Formal harness for the record timing of hk_spec.
module fv_spec
  import hk_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input tab_req_t                    tab_i,
    input logic                        steer_rd_en_i,
    input logic                        steer_rd_sel_i,
    input logic      [HK_STEER_AW-1:0] steer_rd_addr_i,
    input logic                        den_valid_i,
    input f32_t      [   HK_LANES-1:0] den_i,
    input logic      [ HK_CHAIN_W-1:0] den_chain_i,
    input logic                        den_last_i,
    input chol_ctx_t                   den_ctx_i,
    input logic                        sfu_res_valid_i,
    input f32_t                        sfu_res_i
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The burst rules of the denominators are assumptions in the property
  // module. Their values and the special-function side are free.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  ResetFirst :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN AND PROPERTIES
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
      .steer_rd_sel_i (steer_rd_sel_i),
      .steer_rd_addr_i(steer_rd_addr_i),
      .steer_rdata_o  (steer_rdata),
      .den_valid_i    (den_valid_i),
      .den_i          (den_i),
      .den_chain_i    (den_chain_i),
      .den_last_i     (den_last_i),
      .den_ctx_i      (den_ctx_i),
      .sfu_req_o      (sfu_req),
      .sfu_res_valid_i(sfu_res_valid_i),
      .sfu_res_i      (sfu_res_i),
      .res_valid_o    (res_valid),
      .res_o          (res)
  );

  fv_spec_check u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .den_valid_i(den_valid_i),
      .den_chain_i(den_chain_i),
      .den_last_i (den_last_i),
      .den_ctx_i  (den_ctx_i),
      .res_valid_i(res_valid),
      .res_i      (res)
  );

  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  // The burst rules must let a record be made, with peaks found, and let the
  // next burst come at its closest spacing and give a second record.
  logic record_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_seen_q <= 1'b0;
    end else if (res_valid) begin
      record_seen_q <= 1'b1;
    end
  end

`ifdef FV_DEEP_COVER
  // The second burst comes a lane occupancy after the first, so these need
  // a depth of about 360 and run as a task of their own with the data covers
  // out of the model.
  CoverNextBurstAtSpacing :
  cover property (@(posedge clk_i)
      rst_ni && den_valid_i && !u_check.active_q && u_check.started_q &&
      u_check.since_last_q == 12'(HK_LANE_WORK - HK_CHAINS + 1));
  CoverSecondRecord :
  cover property (@(posedge clk_i) rst_ni && res_valid && record_seen_q);
`else
  CoverRecord :
  cover property (@(posedge clk_i) rst_ni && res_valid);
  CoverRecordWithPeaks :
  cover property (@(posedge clk_i) rst_ni && res_valid && res.count == 8'(HK_PEAKS));
`endif

endmodule
