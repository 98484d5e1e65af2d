// Fetch gate and calibration time of hk_snap, for the proof and for simulation.
module fv_snap_check
  import hk_pkg::*;
#(
    // Assert that a row is freed only after its take and never in the cycle
    // of a take. Off only where a testbench frees and takes together, which
    // hk_cov never does.
    parameter bit CHECK_DONE_AFTER_TAKE = 1'b1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       req_valid_i,
    input req_desc_t                  req_i,
    input logic                       req_pop_i,
    input logic      [HK_COUNT_W-1:0] lane_left_i,
    input logic                       arvalid_i,
    input logic                       arready_i,
    input logic                       rvalid_i,
    input logic                       rready_i,
    input logic                       rlast_i,
    input logic                       row_valid_i,
    input req_ctx_t                   row_ctx_i,
    input logic                       row_take_i,
    input logic                       row_done_i
);

  `include "hk_assert.svh"
  `include "fv_env.svh"

  localparam int unsigned TIME_W = 10;
  localparam int unsigned BEAT_W = 8;

  // ---------------------------------------------------------------------------
  // MEMORY AND COVARIANCE SIDES
  // ---------------------------------------------------------------------------
  // R beats answer accepted bursts in order, with RLAST on the last beat of
  // each, at any pace. A row is taken only while it is offered and freed only
  // after it was taken.
  logic [BEAT_W-1:0] bursts_open_q;
  logic [BEAT_W-1:0] burst_beat_q;
  logic              ar_fire;
  logic              r_fire;
  logic              in_use_q;

  assign ar_fire = arvalid_i && arready_i;
  assign r_fire  = rvalid_i && rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_open_q <= '0;
      burst_beat_q  <= '0;
      in_use_q      <= 1'b0;
    end else begin
      bursts_open_q <= bursts_open_q + BEAT_W'(ar_fire) - BEAT_W'(r_fire && rlast_i);
      if (r_fire) begin
        burst_beat_q <= rlast_i ? '0 : burst_beat_q + 1'b1;
      end
      if (row_take_i) begin
        in_use_q <= 1'b1;
      end else if (row_done_i) begin
        in_use_q <= 1'b0;
      end
    end
  end

  `FV_ENV(RAfterAr, !rvalid_i || bursts_open_q != '0)
  `FV_ENV(RLastBeat, !rvalid_i || rlast_i == (burst_beat_q == BEAT_W'(HK_BURST_BEATS - 1)))
  `FV_ENV(TakeOfferedRow, !row_take_i || row_valid_i)
  if (CHECK_DONE_AFTER_TAKE) begin : g_done_rule
    `FV_ENV(DoneAfterTake, !row_done_i || (in_use_q && !row_take_i))
  end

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
      if (req_pop_i) begin
        fetching_q   <= 1'b1;
        beats_q      <= '0;
        beats_done_q <= 1'b0;
        popped_q     <= req_i;
      end else if (fetching_q && row_valid_i) begin
        fetching_q <= 1'b0;
      end
      if (!req_pop_i && r_fire) begin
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
  `HK_PROVE(
      PopGate,
      !req_pop_i || (req_valid_i && lane_left_i <= HK_COUNT_W'(HK_FETCH_LEAD) && !row_valid_i && !fetching_q))
  `HK_PROVE(BeatsOnlyWhileFetching, !r_fire || (fetching_q && !beats_done_q))
  `HK_PROVE(RowReadyAfterCalibration,
            !fetching_q || row_valid_i == (beats_done_q && since_last_q == TIME_W'(HK_CAL_CYCLES)))
  `HK_PROVE(
      RowContext,
      !(fetching_q && row_valid_i) || (row_ctx_i.tag == popped_q.tag && row_ctx_i.cell_idx == popped_q.cell_idx && row_ctx_i.lambda == popped_q.lambda))

endmodule
