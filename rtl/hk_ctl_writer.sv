// Result record FIFO, ring writer on AXI4 AW/W/B and result credits.
module hk_ctl_writer
  import hk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // AXI4 WRITE
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic    [  HK_AXI_ID_W-1:0] m_axi_awid_o,
    output logic    [    HK_ADDR_W-1:0] m_axi_awaddr_o,
    output logic    [              7:0] m_axi_awlen_o,
    output logic    [              2:0] m_axi_awsize_o,
    output logic    [              1:0] m_axi_awburst_o,
    output logic                        m_axi_awlock_o,
    output logic    [              3:0] m_axi_awcache_o,
    output logic    [              2:0] m_axi_awprot_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    output logic    [HK_AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic    [HK_AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  logic    [  HK_AXI_ID_W-1:0] m_axi_bid_i,
    input  logic    [              1:0] m_axi_bresp_i,
    // RECORDS AND CREDITS
    input  logic                        res_valid_i,
    input  result_t                     res_i,
    output logic                        credit_ok_o,
    input  logic                        credit_take_i,
    // RING
    input  logic    [    HK_ADDR_W-1:0] ring_base_i,      // bits 4:0 are zero
    input  logic    [              3:0] ring_log_i,
    input  logic    [             15:0] ring_rd_i,
    output logic    [             15:0] ring_wr_o,
    // COMPLETION EVENTS
    output logic                        done_o,
    output logic                        write_error_o,
    output logic                        flagged_o
);

  `include "hk_assert.svh"

  localparam int unsigned SLOT_W = $clog2(HK_RESULT_SLOTS);
  localparam int unsigned CREDIT_W = $clog2(HK_RESULT_SLOTS + 1);
  localparam int unsigned BEAT_W = $clog2(HK_RECORD_BEATS);
  localparam int unsigned RECORD_SHIFT = $clog2(HK_RECORD_BYTES);
  localparam int unsigned SLOT_ADDR_W = HK_ADDR_W - RECORD_SHIFT;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // ---------------------------------------------------------------------------
  // RECORD FIFO
  // ---------------------------------------------------------------------------
  typedef logic [HK_RECORD_BEATS-1:0][HK_AXI_DATA_W-1:0] record_beats_t;

  result_t       [HK_RESULT_SLOTS-1:0] fifo_q;
  logic          [         SLOT_W-1:0] fifo_wr_q;
  logic          [         SLOT_W-1:0] fifo_rd_q;
  logic          [       CREDIT_W-1:0] fifo_count_q;
  result_t                             head;
  record_beats_t                       head_beats;
  logic                                fifo_pop;

  assign head       = fifo_q[fifo_rd_q];
  assign head_beats = record_beats_t'(head);

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      fifo_q[fifo_wr_q] <= res_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      if (res_valid_i) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + CREDIT_W'(res_valid_i) - CREDIT_W'(fifo_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // RING SPACE
  // ---------------------------------------------------------------------------
  logic [           15:0] issued_q;
  logic [           15:0] unread;
  logic                   ring_space;
  logic [           16:0] ring_size;
  logic [SLOT_ADDR_W-1:0] slot_mask;
  logic [SLOT_ADDR_W-1:0] slot_addr;

  // RING_RD is taken from its register, so a write counts from the next cycle.
  assign unread     = issued_q - ring_rd_i;
  assign ring_size  = 17'd1 << ring_log_i;
  assign ring_space = {1'b0, unread} < ring_size;
  assign slot_mask  = SLOT_ADDR_W'(ring_size - 17'd1);
  assign slot_addr  = ring_base_i[HK_ADDR_W-1:RECORD_SHIFT] + (SLOT_ADDR_W'(issued_q) & slot_mask);

  logic unused_base_bits;
  assign unused_base_bits = ^ring_base_i[RECORD_SHIFT-1:0];

  // ---------------------------------------------------------------------------
  // WRITER
  // ---------------------------------------------------------------------------
  wr_state_e                 state_q;
  logic                      awvalid_q;
  logic      [HK_ADDR_W-1:0] awaddr_q;
  logic                      wvalid_q;
  logic      [   BEAT_W-1:0] beat_q;
  logic                      data_done_q;
  logic                      flagged_q;
  logic                      start;
  logic                      aw_fire;
  logic                      w_fire;
  logic                      wlast_fire;
  logic                      b_fire;

  // channel handshakes
  assign start      = (state_q == WR_IDLE) && (fifo_count_q != '0) && ring_space;
  assign aw_fire    = awvalid_q && m_axi_awready_i;
  assign w_fire     = wvalid_q && m_axi_wready_i;
  assign wlast_fire = w_fire && (beat_q == BEAT_W'(HK_RECORD_BEATS - 1));
  assign b_fire     = (state_q == WR_RESP) && m_axi_bvalid_i;
  assign fifo_pop   = wlast_fire;

  // writer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= WR_IDLE;
      awvalid_q   <= 1'b0;
      wvalid_q    <= 1'b0;
      beat_q      <= '0;
      data_done_q <= 1'b0;
      flagged_q   <= 1'b0;
      issued_q    <= '0;
    end else begin
      unique case (state_q)
        WR_IDLE: begin
          if (start) begin
            state_q     <= WR_ADDR;
            awvalid_q   <= 1'b1;
            wvalid_q    <= 1'b1;
            beat_q      <= '0;
            data_done_q <= 1'b0;
            flagged_q   <= head.flags != '0;
            issued_q    <= issued_q + 1'b1;
          end
        end
        // address pending, W may lead
        WR_ADDR: begin
          if (aw_fire) begin
            awvalid_q <= 1'b0;
            state_q   <= (data_done_q || wlast_fire) ? WR_RESP : WR_DATA;
          end
        end
        WR_DATA: begin
          if (wlast_fire) begin
            state_q <= WR_RESP;
          end
        end
        WR_RESP: begin
          if (b_fire) begin
            state_q <= WR_IDLE;
          end
        end
      endcase

      if (w_fire) begin
        beat_q <= beat_q + 1'b1;
      end
      if (wlast_fire) begin
        wvalid_q    <= 1'b0;
        data_done_q <= 1'b1;
      end
    end
  end

  // record slot address
  always_ff @(posedge clk_i) begin
    if (start) begin
      awaddr_q <= {slot_addr, RECORD_SHIFT'(0)};
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  logic [CREDIT_W-1:0] credits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(HK_RESULT_SLOTS);
    end else begin
      credits_q <= credits_q + CREDIT_W'(wlast_fire) - CREDIT_W'(credit_take_i);
    end
  end

  assign credit_ok_o = credits_q != '0;

  // ---------------------------------------------------------------------------
  // COMPLETIONS
  // ---------------------------------------------------------------------------
  logic [15:0] ring_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wr_q <= '0;
    end else if (b_fire) begin
      ring_wr_q <= ring_wr_q + 1'b1;
    end
  end

  assign ring_wr_o       = ring_wr_q;
  assign done_o          = b_fire;
  assign write_error_o   = b_fire && (m_axi_bresp_i != RESP_OKAY);
  assign flagged_o       = b_fire && flagged_q;

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awid_o    = HK_AXI_ID;
  assign m_axi_awaddr_o  = awaddr_q;
  assign m_axi_awlen_o   = 8'(HK_RECORD_BEATS - 1);
  assign m_axi_awsize_o  = 3'($clog2(HK_AXI_STRB_W));
  assign m_axi_awburst_o = BURST_INCR;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o  = '0;
  assign m_axi_wvalid_o  = wvalid_q;
  assign m_axi_wdata_o   = head_beats[beat_q];
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = beat_q == BEAT_W'(HK_RECORD_BEATS - 1);
  assign m_axi_bready_o  = state_q == WR_RESP;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(AddressStable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                            (m_axi_awaddr_o))
  `HK_ASSERT(DataStable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                         (m_axi_wdata_o) && $stable(m_axi_wlast_o))
  `HK_ASSERT(ResponseId, m_axi_bvalid_i && m_axi_bready_o |-> m_axi_bid_i == HK_AXI_ID)
  `HK_ASSERT(ResponseExpected, m_axi_bvalid_i |-> state_q == WR_RESP)
  `HK_ASSERT(FifoNoOverflow, res_valid_i |-> fifo_count_q < CREDIT_W'(HK_RESULT_SLOTS))
  `HK_ASSERT(FifoNoUnderflow, fifo_pop |-> fifo_count_q != '0)
  `HK_ASSERT(CreditNotNegative, credit_take_i |-> credits_q != '0)
  `HK_ASSERT(CreditRange, credits_q <= CREDIT_W'(HK_RESULT_SLOTS))
  `HK_ASSERT(CreditCoversRecord, CREDIT_W'(HK_RESULT_SLOTS) - credits_q >= fifo_count_q)
  `HK_ASSERT(RecordAligned, m_axi_awvalid_o |-> m_axi_awaddr_o[RECORD_SHIFT-1:0] == '0)
  // record start and beats
  `HK_ASSERT(RecordStarts,
             res_valid_i && (state_q == WR_IDLE) && (fifo_count_q == '0) |=> start || !ring_space)
  `HK_ASSERT(RecordLength, start ##1 m_axi_wready_i |=> m_axi_wvalid_o && m_axi_wlast_o)

  `HK_COVER(WriterRingFull, state_q == WR_IDLE && fifo_count_q != '0 && !ring_space)
  `HK_COVER(WriterWriteError, write_error_o)

  if (HK_RECORD_BEATS + 1 > HK_WRITE_CYCLES) begin : g_write_budget_check
    $error("hk_ctl_writer: a record does not fit in HK_WRITE_CYCLES");
  end

endmodule
