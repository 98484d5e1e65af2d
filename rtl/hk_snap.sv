// Row fetch over AXI4, calibration multiply and the shifting snapshot window.
module hk_snap
  import hk_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // REQUEST QUEUE
    input  logic                          req_valid_i,
    input  req_desc_t                     req_i,
    output logic                          req_pop_o,
    // FETCH GATE
    input  logic      [   HK_COUNT_W-1:0] lane_left_i,
    // AXI4 READ
    output logic                          m_axi_arvalid_o,
    input  logic                          m_axi_arready_i,
    output logic      [  HK_AXI_ID_W-1:0] m_axi_arid_o,
    output logic      [    HK_ADDR_W-1:0] m_axi_araddr_o,
    output logic      [              7:0] m_axi_arlen_o,
    output logic      [              2:0] m_axi_arsize_o,
    output logic      [              1:0] m_axi_arburst_o,
    output logic                          m_axi_arlock_o,
    output logic      [              3:0] m_axi_arcache_o,
    output logic      [              2:0] m_axi_arprot_o,
    input  logic                          m_axi_rvalid_i,
    output logic                          m_axi_rready_o,
    input  logic      [  HK_AXI_ID_W-1:0] m_axi_rid_i,
    input  logic      [HK_AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic      [              1:0] m_axi_rresp_i,
    input  logic                          m_axi_rlast_i,
    // CALIBRATION TABLE
    input  tab_req_t                      tab_i,
    output logic      [             31:0] cal_rdata_o,
    // ROW TO COVARIANCE
    output logic                          row_valid_o,
    output req_ctx_t                      row_ctx_o,
    input  logic                          row_take_i,
    input  logic                          win_shift_i,
    output cf16_t     [   HK_SUB_LEN-1:0] win_o,
    input  logic                          row_done_i
);

  `include "hk_assert.svh"

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BEAT_IDX_W = (HK_ROW_BEATS > 1) ? $clog2(HK_ROW_BEATS) : 1;
  localparam int unsigned WALK_W = HK_ROW_IDX_W + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(HK_ROW_BEATS + 1);
  localparam int unsigned DRAIN_W = $clog2(HK_CAL_CYCLES);
  localparam int unsigned BEAT_SHIFT = $clog2(HK_ELEMS_PER_BEAT);

  snap_state_e                    state_q;
  logic                           fill_q;
  logic        [     BUFFERS-1:0] ready_q;
  logic        [     BUFFERS-1:0] busy_q;
  logic                           window_q;
  req_ctx_t    [     BUFFERS-1:0] ctx_q;
  logic        [BEAT_COUNT_W-1:0] beats_q;
  logic        [      WALK_W-1:0] walk_q;
  logic        [      WALK_W-1:0] written_q;
  logic        [     DRAIN_W-1:0] drain_q;

  // ---------------------------------------------------------------------------
  // FETCH GATE
  // ---------------------------------------------------------------------------
  // A new row is fetched only when no other row is in flight or waiting for
  // the lanes, so a fetched row waits at most HK_FETCH_LEAD cycles.
  logic        [     BUFFERS-1:0] free;
  logic                           live_q;
  logic                           start;
  logic                           start_buffer;
  logic                           ready_buffer;

  // no pop in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign free = ~(ready_q | busy_q);
  assign start        = live_q && (state_q == SNAP_IDLE) && req_valid_i && (ready_q == '0) &&
      (free != '0) && (lane_left_i <= HK_COUNT_W'(HK_FETCH_LEAD));
  assign start_buffer = !free[0];
  assign ready_buffer = ready_q[1];
  assign req_pop_o = start;

  // ---------------------------------------------------------------------------
  // AXI4 READ
  // ---------------------------------------------------------------------------
  logic                     reader_active;
  logic                     beat_valid;
  logic [   BEAT_IDX_W-1:0] beat_index;
  logic [HK_AXI_DATA_W-1:0] beat_data;
  logic                     beat_error;
  logic                     beat_last;

  hk_snap_reader u_reader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .addr_i         (req_i.row_addr),
      .active_o       (reader_active),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .beat_valid_o   (beat_valid),
      .beat_index_o   (beat_index),
      .beat_data_o    (beat_data),
      .beat_error_o   (beat_error),
      .beat_last_o    (beat_last)
  );

  // ---------------------------------------------------------------------------
  // CALIBRATION WALK
  // ---------------------------------------------------------------------------
  // Elements are calibrated in order, one per cycle, as soon as their beat is
  // in the buffer. Back-to-back beats leave a backlog that the fixed drain
  // length covers.
  logic                     walk_issue;
  logic  [HK_ROW_IDX_W-1:0] walk_index;
  cf16_t                    raw_element;
  cf16_t                    coef;
  logic                     s0_valid_q;
  logic  [HK_ROW_IDX_W-1:0] s0_index_q;
  cf16_t                    s0_u_q;
  cf16_t                    s0_g_q;
  logic                     cal_valid;
  logic  [HK_ROW_IDX_W-1:0] cal_index;
  cf16_t                    cal_x;
  logic                     cal_nonfinite;

  // walk issue
  assign walk_issue = (state_q != SNAP_IDLE) && (walk_q < WALK_W'(HK_ROW_LEN)) &&
      (walk_q < (WALK_W'(beats_q) << BEAT_SHIFT));
  assign walk_index = walk_issue ? walk_q[HK_ROW_IDX_W-1:0] : '0;

  // element and coefficient
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= walk_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    s0_index_q <= walk_index;
    s0_u_q     <= raw_element;
    s0_g_q     <= coef;
  end

  // coefficient table
  hk_snap_table u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .tab_i  (tab_i),
      .rdata_o(cal_rdata_o),
      .index_i(walk_index),
      .coef_o (coef)
  );

  // A write register in front of the buffers keeps the rounding logic apart
  // from the write enables of the whole row.
  logic                     cal_write_q;
  logic  [HK_ROW_IDX_W-1:0] cal_write_index_q;
  cf16_t                    cal_write_x_q;
  logic                     cal_write_nonfinite_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_write_q <= 1'b0;
    end else begin
      cal_write_q <= cal_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cal_valid) begin
      cal_write_index_q     <= cal_index;
      cal_write_x_q         <= cal_x;
      cal_write_nonfinite_q <= cal_nonfinite;
    end
  end

  // calibration multiply
  hk_snap_cal u_cal (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s0_valid_q),
      .index_i    (s0_index_q),
      .u_i        (s0_u_q),
      .g_i        (s0_g_q),
      .valid_o    (cal_valid),
      .index_o    (cal_index),
      .x_o        (cal_x),
      .nonfinite_o(cal_nonfinite)
  );

  // ---------------------------------------------------------------------------
  // ROW BUFFERS
  // ---------------------------------------------------------------------------
  hk_snap_rows u_rows (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid),
      .beat_buffer_i  (fill_q),
      .beat_index_i   (beat_index),
      .beat_data_i    (beat_data),
      .cal_valid_i    (cal_write_q),
      .cal_buffer_i   (fill_q),
      .cal_index_i    (cal_write_index_q),
      .cal_data_i     (cal_write_x_q),
      .read_buffer_i  (fill_q),
      .read_index_i   (walk_index),
      .read_data_o    (raw_element),
      .shift_i        (win_shift_i),
      .window_buffer_i(window_q),
      .window_o       (win_o)
  );

  // ---------------------------------------------------------------------------
  // ROW STATE
  // ---------------------------------------------------------------------------
  logic ready_set;

  assign ready_set = (state_q == SNAP_DRAIN) && (drain_q == DRAIN_W'(1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SNAP_IDLE;
      fill_q    <= 1'b0;
      ready_q   <= '0;
      busy_q    <= '0;
      window_q  <= 1'b0;
      beats_q   <= '0;
      walk_q    <= '0;
      written_q <= '0;
      drain_q   <= '0;
    end else begin
      case (state_q)
        SNAP_IDLE: begin
          if (start) begin
            state_q   <= SNAP_FETCH;
            fill_q    <= start_buffer;
            beats_q   <= '0;
            walk_q    <= '0;
            written_q <= '0;
          end
        end
        SNAP_FETCH: begin
          // the registered last beat is one cycle behind the R channel
          if (beat_last) begin
            state_q <= SNAP_DRAIN;
            drain_q <= DRAIN_W'(HK_CAL_CYCLES - 2);
          end
        end
        SNAP_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (ready_set) begin
            state_q <= SNAP_IDLE;
          end
        end
        default: state_q <= SNAP_IDLE;
      endcase

      if (beat_valid) begin
        beats_q <= beats_q + 1'b1;
      end
      if (walk_issue) begin
        walk_q <= walk_q + 1'b1;
      end
      if (cal_write_q) begin
        written_q <= written_q + 1'b1;
      end

      if (ready_set) begin
        ready_q[fill_q] <= 1'b1;
      end
      if (row_take_i) begin
        ready_q[ready_buffer] <= 1'b0;
        busy_q[ready_buffer]  <= 1'b1;
        window_q              <= ready_buffer;
      end
      if (row_done_i) begin
        busy_q[window_q] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST CONTEXT AND FLAGS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start) begin
      ctx_q[start_buffer] <= '{
          lambda: req_i.lambda,
          cell_idx: req_i.cell_idx,
          tag: req_i.tag,
          flags: '0
      };
    end else begin
      if (beat_valid && beat_error) begin
        ctx_q[fill_q].flags.read_error <= 1'b1;
      end
      if (cal_write_q && cal_write_nonfinite_q) begin
        ctx_q[fill_q].flags.row_nonfinite <= 1'b1;
      end
    end
  end

  assign row_valid_o = ready_q != '0;
  assign row_ctx_o   = ctx_q[ready_buffer];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(PopWithHead, req_pop_o |-> req_valid_i)
  `HK_ASSERT(FetchLead, req_pop_o |-> lane_left_i <= HK_COUNT_W'(HK_FETCH_LEAD))
  `HK_ASSERT(OneRowReady, !(ready_q[0] && ready_q[1]))
  `HK_ASSERT(OneRowBusy, !(busy_q[0] && busy_q[1]))
  `HK_ASSERT(BufferStates, (ready_q & busy_q) == '0)
  `HK_ASSERT(FillBufferFree, state_q != SNAP_IDLE |-> free[fill_q])
  `HK_ASSERT(TakeReadyRow, row_take_i |-> row_valid_o)
  `HK_ASSERT(ShiftBusyRow, win_shift_i |-> busy_q[window_q] && !row_take_i)
  `HK_ASSERT(DoneBusyRow, row_done_i |-> busy_q[window_q])
  `HK_ASSERT(BeatsWhileFetching, beat_valid |-> state_q == SNAP_FETCH)
  `HK_ASSERT(ReaderFollowsState, reader_active == (state_q == SNAP_FETCH))
  `HK_ASSERT(WriteInOrder, cal_write_q |-> WALK_W'(cal_write_index_q) == written_q)
  // row complete when offered
  `HK_ASSERT(RowComplete, ready_set |-> written_q + WALK_W'(cal_write_q) == WALK_W'(HK_ROW_LEN))
  `HK_ASSERT(CalLength, beat_last |-> ##(HK_CAL_CYCLES-1) $rose(row_valid_o))
  `HK_ASSERT(CalQuietAfterRow, state_q == SNAP_IDLE |-> !s0_valid_q && !walk_issue && !cal_write_q)

endmodule
