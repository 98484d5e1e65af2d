// Record write time and order of the result writer, for the proof and for simulation.
module fv_writer_check
  import hk_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    awvalid_i,
    input logic                                    awready_i,
    input logic                                    wvalid_i,
    input logic                                    wready_i,
    input logic      [          HK_AXI_DATA_W-1:0] wdata_i,
    input logic                                    wlast_i,
    input logic                                    bvalid_i,
    input logic                                    bready_i,
    input logic                                    res_valid_i,
    input result_t                                 res_i,
    input logic                                    credit_ok_i,
    input logic                                    credit_take_i,
    input logic      [                        3:0] ring_log_i,
    input logic      [                       15:0] ring_rd_i,
    input logic      [                       15:0] ring_wr_i,
    // unit registers for the inductive strengthening
    input result_t   [        HK_RESULT_SLOTS-1:0] fifo_i,
    input logic      [$clog2(HK_RESULT_SLOTS)-1:0] fifo_wr_i,
    input logic      [$clog2(HK_RESULT_SLOTS)-1:0] fifo_rd_i,
    input logic      [                       31:0] fifo_count_i,
    input logic      [                       31:0] credits_i,
    input wr_state_e                               state_i,
    input logic      [                       31:0] beat_i,
    input logic                                    data_done_i,
    input logic      [                       15:0] issued_i
);

  `include "hk_assert.svh"
  `include "fv_env.svh"

  localparam int unsigned TIME_W = 8;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned SLOT_W = $clog2(HK_RESULT_SLOTS);

  // ---------------------------------------------------------------------------
  // GHOST RECORDS
  // ---------------------------------------------------------------------------
  logic               wlast_fire;
  logic               b_fire;
  logic               path_clear;
  logic [COUNT_W-1:0] taken_q;  // credits taken, not yet returned by WLAST
  logic [COUNT_W-1:0] records_q;  // records in, not yet out by WLAST
  logic [COUNT_W-1:0] unanswered_q;  // records out, no write response yet
  logic               idle_arrival_q;
  logic               clear;
  logic [ TIME_W-1:0] since_arrival_q;
  logic [      127:0] first_beat_q;
  logic               first_beat_done_q;

  assign wlast_fire = wvalid_i && wready_i && wlast_i;
  assign b_fire     = bvalid_i && bready_i;

  `FV_ENV(CreditBeforeRecord, !credit_take_i || credit_ok_i)
  `FV_ENV(RecordAfterCredit, !res_valid_i || records_q < taken_q)
  `FV_ENV(ResponseAfterWrite, !bvalid_i || unanswered_q != '0)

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
        if (wvalid_i && wready_i) first_beat_done_q <= 1'b1;
        if (since_arrival_q != '1) since_arrival_q <= since_arrival_q + 1'b1;
      end
    end
  end

  // The bound holds while the write channel is ready and the ring has room
  // for the next record, and the state pattern below needs a ready write
  // channel in the cycle before. The proof ties AWREADY and WREADY high and
  // keeps the ring read index up with the write index, so there both are
  // constants. Simulation checks the bound only for records whose path was
  // clear from their arrival on.
  logic was_ready;

  assign path_clear = (!awvalid_i || awready_i) && (!wvalid_i || wready_i) &&
      {1'b0, ring_wr_i - ring_rd_i} < (17'd1 << ring_log_i);

`ifdef HK_FORMAL
  assign clear     = 1'b1;
  assign was_ready = 1'b1;
`else
  logic clear_q;
  logic was_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q     <= 1'b0;
      was_ready_q <= 1'b1;
    end else begin
      if (res_valid_i && records_q == '0 && unanswered_q == '0) begin
        clear_q <= 1'b1;
      end else if (!path_clear) begin
        clear_q <= 1'b0;
      end
      was_ready_q <= awready_i && wready_i;
    end
  end

  assign clear     = clear_q;
  assign was_ready = was_ready_q;
`endif

  // ---------------------------------------------------------------------------
  // WATCHED RECORD
  // ---------------------------------------------------------------------------
  // A watched record, counted from reset, must leave as that record whatever
  // came before it, so records leave in the order they came.
  logic [TIME_W-1:0] watch_q;
  logic [TIME_W-1:0] arrivals_q;
  logic [TIME_W-1:0] departures_q;
  logic              watch_held_q;
  logic [     127:0] watch_beat_q;

`ifdef HK_FORMAL
  // free initial value, held
  always_ff @(posedge clk_i) watch_q <= watch_q;
`else
  // Simulation picks the watched record at random at reset and picks a later
  // one each time it leaves, so every run watches many records.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= TIME_W'($urandom_range(2, 0));
    end else if (wlast_fire && departures_q == watch_q) begin
      watch_q <= arrivals_q + TIME_W'(res_valid_i) + TIME_W'($urandom_range(2, 0));
    end
  end
`endif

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
  `HK_PROVE(
      RecordOrder,
      !(wvalid_i && !wlast_i && departures_q == watch_q && watch_held_q) || wdata_i == watch_beat_q)
  `HK_PROVE(RecordWrittenInTime,
            !(idle_arrival_q && clear) || since_arrival_q <= TIME_W'(HK_WRITE_CYCLES))
  `HK_PROVE(RecordFirstBeat,
            !(idle_arrival_q && wvalid_i && !first_beat_done_q) || wdata_i == first_beat_q)

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // The ghost counts match the writer's record FIFO, credits and state, and a
  // record that found the writer idle is at the FIFO head until it leaves.
  logic [              127:0] head_low;
  logic [HK_RESULT_SLOTS-1:0] slot_ok;

  assign head_low = fifo_i[fifo_rd_i][127:0];

  always_comb begin
    for (int unsigned offset = 0; offset < HK_RESULT_SLOTS; offset++) begin
      slot_ok[offset] = !(COUNT_W'(offset) < records_q && watch_held_q &&
                          departures_q + TIME_W'(offset) == watch_q) ||
          fifo_i[SLOT_W'(fifo_rd_i + SLOT_W'(offset))][127:0] == watch_beat_q;
    end
  end

  `HK_PROVE(
      WriterCounts,
      fifo_count_i == 32'(records_q) && records_q <= taken_q && taken_q <= COUNT_W'(HK_RESULT_SLOTS) && credits_i == HK_RESULT_SLOTS - 32'(taken_q) && fifo_wr_i == SLOT_W'(fifo_rd_i + SLOT_W'(records_q)))
  `HK_PROVE(
      WriterState,
      unanswered_q == COUNT_W'(state_i == WR_RESP || (state_i == WR_ADDR && data_done_i)) && (state_i == WR_IDLE ? !awvalid_i && !wvalid_i && beat_i == '0 : state_i == WR_ADDR ? awvalid_i && wvalid_i == !data_done_i && (!data_done_i || beat_i == '0) : state_i == WR_DATA ? !awvalid_i && wvalid_i && !data_done_i : !awvalid_i && !wvalid_i && beat_i == '0))
  `HK_PROVE(
      WriterStateReady,
      !was_ready || (state_i == WR_ADDR ? wvalid_i && beat_i == '0 && !data_done_i : state_i != WR_DATA || beat_i == 32'd1))
  `HK_PROVE(
      WriterOrderCounts,
      arrivals_q - departures_q == TIME_W'(records_q) && (!watch_held_q || watch_q - departures_q < TIME_W'(records_q)))
  `HK_PROVE(WriterOrderSlots, slot_ok == '1)
  `HK_PROVE(WriterRing, issued_i - ring_wr_i == 16'(state_i != WR_IDLE))
  `HK_PROVE(
      WriterArrival,
      !(idle_arrival_q && clear) || (records_q != '0 && head_low == first_beat_q && (since_arrival_q == TIME_W'(1) ? state_i == WR_IDLE && !first_beat_done_q : since_arrival_q == TIME_W'(2) ? state_i == WR_ADDR && !first_beat_done_q : since_arrival_q == TIME_W'(3) && state_i == WR_DATA && first_beat_done_q)))

endmodule
