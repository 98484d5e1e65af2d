// Coefficient swap rule of hk_iqc, for the proof and for simulation.
module fv_iqc_check
  import hk_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            adc_valid_i,
    input logic          [  HK_CHAN_W-1:0] adc_channel_i,
    input logic                            adc_chirp_i,
    input logic                            pending_i,
    input iqc_evt_t                        evt_i,
    input logic          [  HK_CHAN_W-1:0] coef_sel_i,
    input iqc_coef_t                       coef_i,
    input logic                            solve_valid_i,
    input iqc_solution_t                   solve_i,
    input logic                            solve_done_i,
    // unit registers for the inductive strengthening
    input logic                            ingest_valid_i,
    input logic                            ingest_chirp_i,
    input logic          [  HK_CHAN_W-1:0] ingest_channel_i,
    input iqc_coef_t     [HK_CHANNELS-1:0] active_i,
    input logic          [HK_CHANNELS-1:0] pend_mask_i,
    input iqc_coef_t     [HK_CHANNELS-1:0] pend_coef_i,
    input logic          [HK_CHANNELS-1:0] collect_seen_i,
    input iqc_reject_e   [HK_CHANNELS-1:0] collect_reason_i,
    input iqc_coef_t     [HK_CHANNELS-1:0] collect_coef_i,
    input logic                            collect_rejected_i
);

  `include "hk_assert.svh"

  // The proof watches one channel, the one the harness holds on coef_sel_i
  // with a free initial value. Simulation models every channel and checks
  // whichever one the host selects.
`ifdef HK_FORMAL
  localparam int unsigned WATCHES = 1;
`else
  localparam int unsigned WATCHES = HK_CHANNELS;
`endif

  // A chirp-marked channel 0 sample on the ports is in the input register one
  // cycle later, and the pending set becomes active at the end of that cycle.
  logic chirp_in_register_q;
  logic pending_q;
  logic swap;

  assign swap = chirp_in_register_q && pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chirp_in_register_q <= 1'b0;
      pending_q           <= 1'b0;
    end else begin
      chirp_in_register_q <= adc_valid_i && adc_chirp_i && adc_channel_i == '0;
      pending_q           <= (pending_q && !swap) || solve_done_i;
    end
  end

  `HK_PROVE(PendingFlag, pending_i == pending_q)
  `HK_PROVE(ChirpRegister,
            chirp_in_register_q == (ingest_valid_i && ingest_chirp_i && ingest_channel_i == '0))

  // The events mark the cycles in which the model's sets change, so the
  // counters and status bits order a solve and a swap as the pending flag and
  // the coefficients do.
  `HK_PROVE(SolvedEvent, evt_i.solved == solve_done_i)
  `HK_PROVE(SwapEvent, evt_i.swapped == swap)
  `HK_PROVE(OverrunEvent, evt_i.overrun == (solve_done_i && pending_q && !swap))

  for (genvar index = 0; index < WATCHES; index++) begin : g_watch
    // -------------------------------------------------------------------------
    // PORT-LEVEL MODEL OF ONE CHANNEL
    // -------------------------------------------------------------------------
    logic      [HK_CHAN_W-1:0] channel;
    logic                      reported;
    iqc_coef_t                 reported_coef;
    logic                      seen_q;
    logic                      accepted_q;
    iqc_coef_t                 coef_q;
    logic                      pending_ok_q;
    iqc_coef_t                 pending_coef_q;
    iqc_coef_t                 active_q;

`ifdef HK_FORMAL
    assign channel = coef_sel_i;
`else
    assign channel = HK_CHAN_W'(index);
`endif
    assign reported = solve_valid_i && solve_i.chan == channel;
    assign reported_coef = reported ? solve_i.coef : coef_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q         <= 1'b0;
        accepted_q     <= 1'b0;
        coef_q         <= '0;
        pending_ok_q   <= 1'b0;
        pending_coef_q <= '0;
        active_q       <= HK_COEF_IDENTITY;
      end else begin
        coef_q <= reported_coef;
        if (solve_done_i) begin
          seen_q         <= 1'b0;
          pending_ok_q   <= reported ? solve_i.reason == REJ_NONE : seen_q && accepted_q;
          pending_coef_q <= reported_coef;
        end else if (reported) begin
          seen_q     <= 1'b1;
          accepted_q <= solve_i.reason == REJ_NONE;
        end
        if (swap && pending_ok_q) begin
          active_q <= pending_coef_q;
        end
      end
    end

    // -------------------------------------------------------------------------
    // PROPERTIES
    // -------------------------------------------------------------------------
    `HK_PROVE(CoefFollowsSwapRule, coef_sel_i != channel || coef_i == active_q)
    `HK_PROVE(RejectedEvent, !(solve_done_i && seen_q && !accepted_q) || evt_i.rejected)

    // -------------------------------------------------------------------------
    // INDUCTIVE STRENGTHENING
    // -------------------------------------------------------------------------
    // The model state of the channel matches the unit's own registers, which
    // makes the properties above provable by one-step induction.
    `HK_PROVE(ActiveRegister, active_i[channel] == active_q)
    `HK_PROVE(PendingMask, pend_mask_i[channel] == pending_ok_q)
    `HK_PROVE(PendingValue, !pending_ok_q || pend_coef_i[channel] == pending_coef_q)
    `HK_PROVE(CollectedSeen, collect_seen_i[channel] == seen_q)
    `HK_PROVE(CollectedReason, !seen_q || (collect_reason_i[channel] == REJ_NONE) == accepted_q)
    `HK_PROVE(CollectedValue, !seen_q || collect_coef_i[channel] == coef_q)
    `HK_PROVE(CollectedRejected, !(seen_q && !accepted_q) || collect_rejected_i)
  end

endmodule
