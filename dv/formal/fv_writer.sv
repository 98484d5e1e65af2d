// Formal harness for the record write time of the result writer in hk_ctl.
module fv_writer
  import hk_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      m_axi_bvalid_i,
    input logic    [HK_AXI_ID_W-1:0] m_axi_bid_i,
    input logic    [            1:0] m_axi_bresp_i,
    input logic                      res_valid_i,
    input result_t                   res_i,
    input logic                      credit_take_i,
    input logic    [  HK_ADDR_W-1:0] ring_base_i
);

  localparam int unsigned TIME_W = 8;
  localparam int unsigned COUNT_W = 4;

  // ---------------------------------------------------------------------------
  // RESET AND ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The write channel is ready and the host keeps the ring read index up with
  // the write index, which is the condition of the latency bound. Records come
  // only against credits, and a write response only for a written record.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                     awvalid;
  logic [  HK_AXI_ID_W-1:0] awid;
  logic [    HK_ADDR_W-1:0] awaddr;
  logic [              7:0] awlen;
  logic [              2:0] awsize;
  logic [              1:0] awburst;
  logic                     awlock;
  logic [              3:0] awcache;
  logic [              2:0] awprot;
  logic                     wvalid;
  logic [HK_AXI_DATA_W-1:0] wdata;
  logic [HK_AXI_STRB_W-1:0] wstrb;
  logic                     wlast;
  logic                     bready;
  logic                     credit_ok;
  logic [             15:0] ring_wr;
  logic                     done;
  logic                     write_error;
  logic                     flagged;

  hk_ctl_writer u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .res_valid_i    (res_valid_i),
      .res_i          (res_i),
      .credit_ok_o    (credit_ok),
      .credit_take_i  (credit_take_i),
      .ring_base_i    (ring_base_i),
      .ring_log_i     (4'd15),
      .ring_rd_i      (ring_wr),
      .ring_wr_o      (ring_wr),
      .done_o         (done),
      .write_error_o  (write_error),
      .flagged_o      (flagged)
  );

  // ---------------------------------------------------------------------------
  // GHOST RECORDS
  // ---------------------------------------------------------------------------
  logic               wlast_fire;
  logic               b_fire;
  logic [COUNT_W-1:0] taken_q;  // credits taken, not yet returned by WLAST
  logic [COUNT_W-1:0] records_q;  // records in, not yet out by WLAST
  logic [COUNT_W-1:0] unanswered_q;  // records out, no write response yet
  logic               idle_arrival_q;
  logic [ TIME_W-1:0] since_arrival_q;
  logic [      127:0] first_beat_q;
  logic               first_beat_done_q;

  assign wlast_fire = wvalid && wlast;
  assign b_fire     = m_axi_bvalid_i && bready;

  credit_before_record :
  assume property (@(posedge clk_i) !credit_take_i || credit_ok);
  record_after_credit :
  assume property (@(posedge clk_i) !res_valid_i || records_q < taken_q);
  response_after_write :
  assume property (@(posedge clk_i) !m_axi_bvalid_i || unanswered_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q           <= '0;
      records_q         <= '0;
      unanswered_q      <= '0;
      idle_arrival_q    <= 1'b0;
      since_arrival_q   <= '0;
      first_beat_q      <= '0;
      first_beat_done_q <= 1'b0;
    end else begin
      taken_q      <= taken_q + COUNT_W'(credit_take_i) - COUNT_W'(wlast_fire);
      records_q    <= records_q + COUNT_W'(res_valid_i) - COUNT_W'(wlast_fire);
      unanswered_q <= unanswered_q + COUNT_W'(wlast_fire) - COUNT_W'(b_fire);
      if (res_valid_i && records_q == '0 && unanswered_q == '0) begin
        idle_arrival_q    <= 1'b1;
        since_arrival_q   <= TIME_W'(1);
        first_beat_q      <= res_i[127:0];
        first_beat_done_q <= 1'b0;
      end else begin
        if (wlast_fire) idle_arrival_q <= 1'b0;
        if (wvalid) first_beat_done_q <= 1'b1;
        if (since_arrival_q != '1) since_arrival_q <= since_arrival_q + 1'b1;
      end
    end
  end

  // A freely chosen record, counted from reset, must leave as that record
  // whatever came before it, so records leave in the order they came.
  logic [TIME_W-1:0] watch_q;  // free initial value, held
  logic [TIME_W-1:0] arrivals_q;
  logic [TIME_W-1:0] departures_q;
  logic              watch_held_q;
  logic [     127:0] watch_beat_q;

  always_ff @(posedge clk_i) watch_q <= watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrivals_q   <= '0;
      departures_q <= '0;
      watch_held_q <= 1'b0;
      watch_beat_q <= '0;
    end else begin
      if (res_valid_i) begin
        arrivals_q <= arrivals_q + 1'b1;
        if (arrivals_q == watch_q) begin
          watch_held_q <= 1'b1;
          watch_beat_q <= res_i[127:0];
        end
      end
      if (wlast_fire) begin
        departures_q <= departures_q + 1'b1;
        if (departures_q == watch_q) watch_held_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  record_order :
  assert property (@(posedge clk_i)
      !rst_ni || !(wvalid && !wlast && departures_q == watch_q && watch_held_q) ||
      wdata == watch_beat_q);
  record_written_in_time :
  assert property (@(posedge clk_i)
      !rst_ni || !idle_arrival_q || since_arrival_q <= TIME_W'(HK_WRITE_CYCLES));
  record_first_beat :
  assert property (@(posedge clk_i)
      !rst_ni || !(idle_arrival_q && wvalid && !first_beat_done_q) || wdata == first_beat_q);

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // The ghost counts match the writer's record FIFO, credits and state, and a
  // record that found the writer idle is at the FIFO head until it leaves.
  localparam int unsigned SlotW = $clog2(HK_RESULT_SLOTS);

  logic [127:0] head_low;

  assign head_low = u_dut.head[127:0];

  writer_counts :
  assert property (@(posedge clk_i)
      !rst_ni || (32'(u_dut.fifo_count_q) == 32'(records_q) && records_q <= taken_q &&
                  taken_q <= COUNT_W'(HK_RESULT_SLOTS) &&
                  32'(u_dut.credits_q) == HK_RESULT_SLOTS - 32'(taken_q) &&
                  u_dut.fifo_wr_q == SlotW'(u_dut.fifo_rd_q + SlotW'(records_q))));
  writer_state :
  assert property (@(posedge clk_i)
      !rst_ni || (unanswered_q == COUNT_W'(u_dut.state_q == WR_RESP) &&
                  (u_dut.state_q == WR_IDLE ? !awvalid && !wvalid && u_dut.beat_q == '0 :
                   u_dut.state_q == WR_ADDR ? awvalid && wvalid && u_dut.beat_q == '0 &&
                                              !u_dut.data_done_q :
                   u_dut.state_q == WR_DATA ? !awvalid && wvalid && u_dut.beat_q == 1'b1 &&
                                              !u_dut.data_done_q :
                   !awvalid && !wvalid && u_dut.beat_q == '0)));
  logic [HK_RESULT_SLOTS-1:0] slot_ok;

  always_comb begin
    for (int unsigned offset = 0; offset < HK_RESULT_SLOTS; offset++) begin
      slot_ok[offset] = !(COUNT_W'(offset) < records_q && watch_held_q &&
                          departures_q + TIME_W'(offset) == watch_q) ||
          u_dut.fifo_q[SlotW'(u_dut.fifo_rd_q + SlotW'(offset))][127:0] == watch_beat_q;
    end
  end

  writer_order_counts :
  assert property (@(posedge clk_i)
      !rst_ni || (arrivals_q - departures_q == TIME_W'(records_q) &&
                  (!watch_held_q || watch_q - departures_q < TIME_W'(records_q))));
  writer_order_slots :
  assert property (@(posedge clk_i) !rst_ni || slot_ok == '1);
  writer_ring :
  assert property (@(posedge clk_i)
      !rst_ni || u_dut.issued_q - ring_wr == 16'(u_dut.state_q != WR_IDLE));
  writer_arrival :
  assert property (@(posedge clk_i)
      !rst_ni || !idle_arrival_q ||
      (records_q != '0 && head_low == first_beat_q &&
       (since_arrival_q == TIME_W'(1) ? u_dut.state_q == WR_IDLE && !first_beat_done_q :
        since_arrival_q == TIME_W'(2) ? u_dut.state_q == WR_ADDR && !first_beat_done_q :
        since_arrival_q == TIME_W'(3) && u_dut.state_q == WR_DATA && first_beat_done_q)));

endmodule
