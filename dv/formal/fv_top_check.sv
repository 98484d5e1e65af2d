// Request order, one record per push and the latency bound of hk_rsp, seen at its ports.
module fv_top_check
  import hk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,           // the block's internal reset
    // APB4
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic [HK_APB_ADDR_W-1:0] paddr_i,
    input logic                     pready_i,
    input logic                     pslverr_i,
    // AXI4 READ
    input logic                     m_axi_arvalid_i,
    input logic                     m_axi_arready_i,
    input logic                     m_axi_rvalid_i,
    input logic                     m_axi_rready_i,
    input logic                     m_axi_rlast_i,
    // AXI4 WRITE
    input logic                     m_axi_awvalid_i,
    input logic                     m_axi_awready_i,
    input logic                     m_axi_wvalid_i,
    input logic                     m_axi_wready_i,
    input logic [     HK_TAG_W-1:0] m_axi_wdata_i,    // bits 15:0 of the beat
    input logic                     m_axi_wlast_i,
    input logic                     m_axi_bvalid_i,
    input logic                     m_axi_bready_i,
    // WRITER
    input logic                     ring_space_i
);

  `include "hk_assert.svh"

  localparam logic [HK_APB_ADDR_W-1:2] WORD_REQ_PUSH = 10'(12'h018 >> 2);

  // Limits of the memory, from the 64-cycle memory of the specification
  localparam int unsigned MEM_LIMIT = 64;

  // Push to pop of a request that is alone in the block, with margin
  localparam int unsigned POP_LIMIT = 4;

  // Longest time a request waits as the oldest one outstanding: pop, one
  // row read at the memory limits, then the latency bound.
  localparam int unsigned PROGRESS_BOUND = POP_LIMIT + HK_ROW_BURSTS * MEM_LIMIT +
      HK_ROW_BEATS * MEM_LIMIT + HK_LATENCY_BOUND;

  localparam int unsigned SLOTS = 4;  // requests between last row beat and WLAST
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned TIME_W = $clog2(PROGRESS_BOUND + 2);
  localparam int unsigned LIMIT_W = $clog2(MEM_LIMIT + 2);
  localparam int unsigned BURST_W = (HK_ROW_BURSTS > 1) ? $clog2(HK_ROW_BURSTS) : 1;
  localparam int unsigned READS_W = $clog2(HK_MAX_READS + 1);

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic push;
  logic ar_fire;
  logic r_fire;
  logic row_last;
  logic aw_fire;
  logic w_fire;
  logic first_beat;
  logic record_done;
  logic b_fire;
  logic writer_idle;

  assign push = psel_i && penable_i && pready_i && pwrite_i && !pslverr_i &&
      paddr_i[HK_APB_ADDR_W-1:2] == WORD_REQ_PUSH;
  assign ar_fire = m_axi_arvalid_i && m_axi_arready_i;
  assign r_fire = m_axi_rvalid_i && m_axi_rready_i;
  assign aw_fire = m_axi_awvalid_i && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_i && m_axi_wready_i;
  assign first_beat = w_fire && !m_axi_wlast_i;
  assign record_done = w_fire && m_axi_wlast_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_i;
  assign writer_idle = !m_axi_awvalid_i && !m_axi_wvalid_i && !m_axi_bready_i;

  // Bursts of a row arrive in order on one ID, so RLAST of every
  // HK_ROW_BURSTS-th burst ends a row.
  logic [BURST_W-1:0] burst_q;

  assign row_last = r_fire && m_axi_rlast_i && (burst_q == BURST_W'(HK_ROW_BURSTS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
    end else if (r_fire && m_axi_rlast_i) begin
      burst_q <= (burst_q == BURST_W'(HK_ROW_BURSTS - 1)) ? '0 : burst_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CONDITIONS OF THE BOUNDS
  // ---------------------------------------------------------------------------
  // The latency bound holds with the ring not full and the write channel
  // ready. We add the 64-cycle memory for the write response and for reads.
  // A condition broken once clears the bounds until the next reset, because
  // a late record holds its credit and delays the requests behind it.
  logic [LIMIT_W-1:0] ar_wait_q;
  logic [LIMIT_W-1:0] r_wait_q;
  logic [LIMIT_W-1:0] b_wait_q;
  logic [READS_W-1:0] reads_q;
  logic               conditions_q;
  logic               conditions;

  assign conditions = conditions_q && !(m_axi_awvalid_i && !m_axi_awready_i) &&
      !(m_axi_wvalid_i && !m_axi_wready_i) && !(writer_idle && !ring_space_i) &&
      ar_wait_q <= LIMIT_W'(MEM_LIMIT) && r_wait_q <= LIMIT_W'(MEM_LIMIT) &&
      b_wait_q <= LIMIT_W'(MEM_LIMIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q    <= '0;
      r_wait_q     <= '0;
      b_wait_q     <= '0;
      reads_q      <= '0;
      conditions_q <= 1'b1;
    end else begin
      conditions_q <= conditions;
      reads_q <= reads_q + READS_W'(ar_fire) - READS_W'(r_fire && m_axi_rlast_i);
      if (!m_axi_arvalid_i || ar_fire) begin
        ar_wait_q <= '0;
      end else if (ar_wait_q != '1) begin
        ar_wait_q <= ar_wait_q + 1'b1;
      end
      if (r_fire || reads_q == '0) begin
        r_wait_q <= '0;
      end else if (r_wait_q != '1) begin
        r_wait_q <= r_wait_q + 1'b1;
      end
      if (!m_axi_bready_i || b_fire) begin
        b_wait_q <= '0;
      end else if (b_wait_q != '1) begin
        b_wait_q <= b_wait_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GHOST REQUESTS
  // ---------------------------------------------------------------------------
  // Pushes and records are counted on the tag's 16 bits, so a record's tag
  // is its count. Rows are counted from the last beat of each row. A row
  // that has arrived and whose record has not left holds the slot of its
  // count, which measures its age.
  logic [HK_TAG_W-1:0] pushes_q;
  logic [HK_TAG_W-1:0] rows_q;
  logic [HK_TAG_W-1:0] records_q;
  logic [HK_TAG_W-1:0] outstanding;
  logic [HK_TAG_W-1:0] pending;
  logic [  TIME_W-1:0] age_q       [SLOTS];
  logic [  TIME_W-1:0] oldest_q;

  assign outstanding = pushes_q - records_q;
  assign pending = rows_q - records_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushes_q  <= '0;
      rows_q    <= '0;
      records_q <= '0;
      oldest_q  <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        age_q[slot] <= '0;
      end
    end else begin
      pushes_q  <= pushes_q + HK_TAG_W'(push);
      rows_q    <= rows_q + HK_TAG_W'(row_last);
      records_q <= records_q + HK_TAG_W'(record_done);
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (row_last && rows_q[SLOT_W-1:0] == SLOT_W'(slot)) begin
          age_q[slot] <= TIME_W'(1);
        end else if (age_q[slot] != '1) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
      // time as the oldest request outstanding
      if (record_done || outstanding == '0) begin
        oldest_q <= '0;
      end else if (oldest_q != '1) begin
        oldest_q <= oldest_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ORDER AND COUNT
  // ---------------------------------------------------------------------------
  // The first beat of a record carries its tag in bits 15:0.
  `HK_PROVE(RecordInPushOrder, !first_beat || m_axi_wdata_i == records_q)
  `HK_PROVE(RecordOfPushedRequest, !record_done || outstanding != '0)
  `HK_PROVE(RecordOfFetchedRow, !record_done || pending != '0)
  `HK_PROVE(RowOfPushedRequest, !row_last || rows_q != pushes_q)
  `HK_PROVE(RowsInFlight, pending <= HK_TAG_W'(SLOTS - 1))

  // ---------------------------------------------------------------------------
  // BOUNDS
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic waiting;

    assign waiting = SLOT_W'(SLOT_W'(slot) - records_q[SLOT_W-1:0]) < SLOT_W'(pending);

    `HK_PROVE(RecordWithinBound,
              !conditions_q || !waiting || age_q[slot] <= TIME_W'(HK_LATENCY_BOUND))
  end

  `HK_PROVE(RecordForEveryPush,
            !conditions_q || outstanding == '0 || oldest_q <= TIME_W'(PROGRESS_BOUND))

endmodule
