// Formal harness for the fetch gate and calibration time of hk_snap.
module fv_snap
  import hk_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          req_valid_i,
    input req_desc_t                     req_i,
    input logic      [   HK_COUNT_W-1:0] lane_left_i,
    input logic                          m_axi_arready_i,
    input logic                          m_axi_rvalid_i,
    input logic      [HK_AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic      [              1:0] m_axi_rresp_i,
    input logic                          m_axi_rlast_i,
    input tab_req_t                      tab_i,
    input logic                          row_take_i,
    input logic                          win_shift_i,
    input logic                          row_done_i
);

  localparam int unsigned TIME_W = 10;
  localparam int unsigned BEAT_W = 8;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                       req_pop;
  logic                       arvalid;
  logic     [HK_AXI_ID_W-1:0] arid;
  logic     [  HK_ADDR_W-1:0] araddr;
  logic     [            7:0] arlen;
  logic     [            2:0] arsize;
  logic     [            1:0] arburst;
  logic                       arlock;
  logic     [            3:0] arcache;
  logic     [            2:0] arprot;
  logic                       rready;
  logic     [           31:0] cal_rdata;
  logic                       row_valid;
  req_ctx_t                   row_ctx;
  cf16_t    [ HK_SUB_LEN-1:0] win;

  hk_snap u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .req_pop_o      (req_pop),
      .lane_left_i    (lane_left_i),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (HK_AXI_ID),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .tab_i          (tab_i),
      .cal_rdata_o    (cal_rdata),
      .row_valid_o    (row_valid),
      .row_ctx_o      (row_ctx),
      .row_take_i     (row_take_i),
      .win_shift_i    (win_shift_i),
      .win_o          (win),
      .row_done_i     (row_done_i)
  );

  // ---------------------------------------------------------------------------
  // MEMORY AND COVARIANCE STAND-INS
  // ---------------------------------------------------------------------------
  // R beats answer accepted bursts in order, with RLAST on the last beat of
  // each, at any pace. A row is taken only while it is offered and freed only
  // after it was taken.
  logic [BEAT_W-1:0] bursts_open_q;
  logic [BEAT_W-1:0] burst_beat_q;
  logic              ar_fire;
  logic              r_fire;
  logic              in_use_q;

  assign ar_fire = arvalid && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_open_q <= '0;
      burst_beat_q  <= '0;
      in_use_q      <= 1'b0;
    end else begin
      bursts_open_q <= bursts_open_q + BEAT_W'(ar_fire) - BEAT_W'(r_fire && m_axi_rlast_i);
      if (r_fire) begin
        burst_beat_q <= m_axi_rlast_i ? '0 : burst_beat_q + 1'b1;
      end
      if (row_take_i) begin
        in_use_q <= 1'b1;
      end else if (row_done_i) begin
        in_use_q <= 1'b0;
      end
    end
  end

  r_after_ar :
  assume property (@(posedge clk_i) !m_axi_rvalid_i || bursts_open_q != '0);
  r_last_beat :
  assume property (@(posedge clk_i)
      !m_axi_rvalid_i || m_axi_rlast_i == (burst_beat_q == BEAT_W'(HK_BURST_BEATS - 1)));
  take_offered_row :
  assume property (@(posedge clk_i) !row_take_i || row_valid);
  done_after_take :
  assume property (@(posedge clk_i) !row_done_i || (in_use_q && !row_take_i));

  // ---------------------------------------------------------------------------
  // GHOST ROW
  // ---------------------------------------------------------------------------
  logic                   fetching_q;
  logic      [BEAT_W-1:0] beats_q;
  logic                   beats_done_q;
  logic      [TIME_W-1:0] since_last_q;
  req_desc_t              popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetching_q   <= 1'b0;
      beats_q      <= '0;
      beats_done_q <= 1'b0;
      since_last_q <= '0;
      popped_q     <= '0;
    end else begin
      if (req_pop) begin
        fetching_q   <= 1'b1;
        beats_q      <= '0;
        beats_done_q <= 1'b0;
        popped_q     <= req_i;
      end else if (fetching_q && row_valid) begin
        fetching_q <= 1'b0;
      end
      if (!req_pop && r_fire) begin
        beats_q <= beats_q + 1'b1;
        if (beats_q == BEAT_W'(HK_ROW_BEATS - 1)) begin
          beats_done_q <= 1'b1;
          since_last_q <= TIME_W'(1);
        end
      end else if (since_last_q != '1) begin
        since_last_q <= since_last_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  pop_gate :
  assert property (@(posedge clk_i)
      !rst_ni || !req_pop ||
      (req_valid_i && lane_left_i <= HK_COUNT_W'(HK_FETCH_LEAD) && !row_valid && !fetching_q));
  beats_only_while_fetching :
  assert property (@(posedge clk_i) !rst_ni || !r_fire || (fetching_q && !beats_done_q));
  row_ready_after_calibration :
  assert property (@(posedge clk_i)
      !rst_ni || !fetching_q ||
      row_valid == (beats_done_q && since_last_q == TIME_W'(HK_CAL_CYCLES)));
  row_context :
  assert property (@(posedge clk_i)
      !rst_ni || !(fetching_q && row_valid) ||
      (row_ctx.tag == popped_q.tag && row_ctx.cell_idx == popped_q.cell_idx &&
       row_ctx.lambda == popped_q.lambda));

endmodule
