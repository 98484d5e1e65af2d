// AXI4 read manager that fetches one row as a train of INCR bursts.
module hk_snap_reader
  import hk_pkg::*;
#(
    localparam int unsigned BEAT_IDX_W = (HK_ROW_BEATS > 1) ? $clog2(HK_ROW_BEATS) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // ROW REQUEST
    input  logic                     start_i,
    input  logic [    HK_ADDR_W-1:0] addr_i,
    output logic                     active_o,
    // AXI4 READ
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    output logic [  HK_AXI_ID_W-1:0] m_axi_arid_o,
    output logic [    HK_ADDR_W-1:0] m_axi_araddr_o,
    output logic [              7:0] m_axi_arlen_o,
    output logic [              2:0] m_axi_arsize_o,
    output logic [              1:0] m_axi_arburst_o,
    output logic                     m_axi_arlock_o,
    output logic [              3:0] m_axi_arcache_o,
    output logic [              2:0] m_axi_arprot_o,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    input  logic [  HK_AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [HK_AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [              1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,
    // BEATS
    output logic                     beat_valid_o,
    output logic [   BEAT_IDX_W-1:0] beat_index_o,
    output logic [HK_AXI_DATA_W-1:0] beat_data_o,
    output logic                     beat_error_o,
    output logic                     beat_last_o
);

  `include "hk_assert.svh"

  localparam int unsigned BURST_W = $clog2(HK_ROW_BURSTS + 1);
  localparam int unsigned READS_W = $clog2(HK_MAX_READS + 1);
  localparam int unsigned IN_BURST_W = (HK_BURST_BEATS > 1) ? $clog2(HK_BURST_BEATS) : 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [HK_ADDR_W-1:0] BURST_STRIDE = HK_BURST_BYTES;
  localparam int unsigned ROW_ALIGN_W = $clog2(HK_ROW_ALIGN);
  localparam int unsigned BURST_ALIGN_W = $clog2(HK_BURST_BYTES);

  logic                     active_q;
  logic [      BURST_W-1:0] bursts_q;
  logic [      BURST_W-1:0] bursts_d;
  logic [      READS_W-1:0] reads_q;
  logic [      READS_W-1:0] reads_d;
  logic                     arvalid_q;
  logic [    HK_ADDR_W-1:0] araddr_q;
  logic [   BEAT_IDX_W-1:0] beat_q;
  logic                     ar_fire;
  logic                     r_fire;
  logic                     burst_done;
  logic                     row_done;
  logic [   IN_BURST_W-1:0] beat_in_burst;
  logic                     beat_valid_q;
  logic [   BEAT_IDX_W-1:0] beat_index_q;
  logic [HK_AXI_DATA_W-1:0] beat_data_q;
  logic                     beat_error_q;
  logic                     beat_last_q;

  assign ar_fire       = arvalid_q && m_axi_arready_i;
  assign r_fire        = m_axi_rvalid_i && m_axi_rready_o;
  assign beat_in_burst = beat_q[IN_BURST_W-1:0];
  assign burst_done    = r_fire && (beat_in_burst == IN_BURST_W'(HK_BURST_BEATS - 1));
  assign row_done      = r_fire && (beat_q == BEAT_IDX_W'(HK_ROW_BEATS - 1));
  assign bursts_d      = start_i ? '0 : (ar_fire ? bursts_q + 1'b1 : bursts_q);

  always_comb begin
    reads_d = reads_q;
    if (ar_fire && !burst_done) begin
      reads_d = reads_q + 1'b1;
    end else if (!ar_fire && burst_done) begin
      reads_d = reads_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ADDRESS CHANNEL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      bursts_q  <= '0;
      reads_q   <= '0;
      arvalid_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      bursts_q <= bursts_d;
      reads_q  <= reads_d;
      if (start_i) begin
        active_q  <= 1'b1;
        arvalid_q <= 1'b1;
        beat_q    <= '0;
      end else begin
        if (ar_fire || !arvalid_q) begin
          arvalid_q <= active_q && (bursts_d < BURST_W'(HK_ROW_BURSTS)) &&
              (reads_d < READS_W'(HK_MAX_READS));
        end
        if (r_fire) begin
          beat_q <= beat_q + 1'b1;
        end
        if (row_done) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT REGISTER
  // ---------------------------------------------------------------------------
  // Beats are registered before they reach the row buffers, so no port input
  // drives the buffer write enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= r_fire;
      beat_last_q  <= row_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      beat_index_q <= beat_q;
      beat_data_q  <= m_axi_rdata_i;
      beat_error_q <= m_axi_rresp_i != RESP_OKAY;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      araddr_q <= addr_i;
    end else if (ar_fire) begin
      araddr_q <= araddr_q + BURST_STRIDE;
    end
  end

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  assign active_o        = active_q || beat_valid_q;
  assign m_axi_arvalid_o = arvalid_q;
  assign m_axi_arid_o    = HK_AXI_ID;
  assign m_axi_araddr_o  = araddr_q;
  assign m_axi_arlen_o   = 8'(HK_BURST_BEATS - 1);
  assign m_axi_arsize_o  = 3'($clog2(HK_AXI_STRB_W));
  assign m_axi_arburst_o = BURST_INCR;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o  = '0;
  assign m_axi_rready_o  = reads_q != '0;

  assign beat_valid_o    = beat_valid_q;
  assign beat_index_o    = beat_index_q;
  assign beat_data_o     = beat_data_q;
  assign beat_error_o    = beat_error_q;
  assign beat_last_o     = beat_last_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if ((1 << IN_BURST_W) != HK_BURST_BEATS || HK_ROW_BURSTS * HK_BURST_BEATS != HK_ROW_BEATS)
  begin : g_burst_check
    $error("hk_snap_reader: a row must be whole power-of-two bursts");
  end

  `HK_ASSERT(ArStable, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                       (m_axi_araddr_o))
  `HK_ASSERT(StartWhenIdle, start_i |-> !active_q && (reads_q == '0) && !arvalid_q)
  `HK_ASSERT(ReadsLimit, reads_q <= READS_W'(HK_MAX_READS))
  `HK_ASSERT(BurstsLimit, ar_fire |-> bursts_q < BURST_W'(HK_ROW_BURSTS))
  `HK_ASSERT(ROnlyOutstanding, m_axi_rvalid_i |-> reads_q != '0)
  `HK_ASSERT(RId, r_fire |-> m_axi_rid_i == HK_AXI_ID)
  `HK_ASSERT(RLast, r_fire |-> m_axi_rlast_i == (beat_in_burst == IN_BURST_W'(HK_BURST_BEATS - 1)))
  `HK_ASSERT(RreadyWhileReading, reads_q != '0 |-> m_axi_rready_o)
  // the push rule aligns every row, so no burst crosses a 4 KB boundary
  `HK_ASSERT(RowAligned, start_i |-> addr_i[ROW_ALIGN_W-1:0] == '0)
  `HK_ASSERT(BurstAligned, m_axi_arvalid_o |-> m_axi_araddr_o[BURST_ALIGN_W-1:0] == '0)

  `HK_COVER(SnapReadError, r_fire && m_axi_rresp_i != RESP_OKAY)

endmodule
