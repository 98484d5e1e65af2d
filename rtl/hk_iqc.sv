// Quadrature-imbalance corrector with moment windows and shadowed coefficients.
module hk_iqc
  import hk_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // ADC INGEST
    input  logic                               adc_valid_i,
    input  logic          [     HK_CHAN_W-1:0] adc_channel_i,
    input  logic          [   HK_SAMPLE_W-1:0] adc_i_i,
    input  logic          [   HK_SAMPLE_W-1:0] adc_q_i,
    input  logic                               adc_chirp_i,
    // CORRECTED STREAM
    output logic                               m_axis_tvalid_o,
    input  logic                               m_axis_tready_i,
    output logic          [ 2*HK_SAMPLE_W-1:0] m_axis_tdata_o,
    output logic          [HK_AXIS_USER_W-1:0] m_axis_tuser_o,
    // REGISTERS
    input  iqc_cfg_t                           cfg_i,
    output iqc_evt_t                           evt_o,
    output iqc_reject_e   [   HK_CHANNELS-1:0] reject_o,
    output logic                               pending_o,
    input  logic          [     HK_CHAN_W-1:0] coef_sel_i,
    output iqc_coef_t                          coef_o,
    // SOLVER
    output logic                               solve_start_o,
    output logic          [     HK_WLOG_W-1:0] solve_wlog_o,
    input  logic          [     HK_CHAN_W-1:0] solve_chan_i,
    output iqc_sums_t                          solve_sums_o,
    input  logic                               solve_valid_i,
    input  iqc_solution_t                      solve_i,
    input  logic                               solve_done_i,
    input  logic                               solve_busy_i
);

  `include "hk_assert.svh"

  localparam int unsigned OFFSET_W = HK_SAMPLE_W + 1;  // exact x - dc
  localparam int unsigned PRODUCT_W = HK_COEF_W + OFFSET_W;
  localparam int unsigned ACCUM_W = PRODUCT_W + 1;
  localparam int unsigned SCALED_W = ACCUM_W - HK_COEF_FRAC;
  localparam logic signed [ACCUM_W-1:0] ROUND_HALF = ACCUM_W'(1) << (HK_COEF_FRAC - 1);
  localparam logic [HK_SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(HK_SAMPLE_W - 1) {1'b1}}};
  localparam logic [HK_SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(HK_SAMPLE_W - 1) {1'b0}}};
  localparam int unsigned CHANNEL_CODES = 2 ** HK_CHAN_W;
  localparam int unsigned CHANNEL_INDEX_W = $clog2(HK_CHANNELS);
  localparam logic [HK_CHAN_W-1:0] LAST_CHANNEL = HK_CHAN_W'(HK_CHANNELS - 1);
  // built channel mask
  localparam logic [CHANNEL_CODES-1:0] CHANNEL_MASK = {CHANNEL_CODES{1'b1}} >> (CHANNEL_CODES -
      HK_CHANNELS);

  // The moment store has no forwarding, so a channel must come back no sooner
  // than two samples later.
  if (HK_CHANNELS < 2 || HK_CHANNELS > CHANNEL_CODES) begin : g_channel_check
    $error("hk_iqc: the channel count must be 2 to %0d", CHANNEL_CODES);
  end

  // 16-bit saturation
  function automatic logic [HK_SAMPLE_W-1:0] saturate(input logic signed [SCALED_W-1:0] value);
    logic [SCALED_W-HK_SAMPLE_W:0] upper;
    upper = value[SCALED_W-1:HK_SAMPLE_W-1];
    if (upper == '0 || upper == '1) begin
      return value[HK_SAMPLE_W-1:0];
    end
    return value[SCALED_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
  endfunction

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic        [HK_AXIS_USER_W-1:0] adc_user;
  logic                             ingest_valid_q;
  logic        [     HK_CHAN_W-1:0] ingest_channel_q;
  logic                             ingest_chirp_q;  // only on channel 0
  logic signed [   HK_SAMPLE_W-1:0] ingest_i_q;
  logic signed [   HK_SAMPLE_W-1:0] ingest_q_q;

  assign adc_user = {adc_chirp_i && adc_channel_i == '0, adc_channel_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingest_valid_q   <= 1'b0;
      ingest_channel_q <= '0;
      ingest_chirp_q   <= 1'b0;
    end else begin
      ingest_valid_q <= adc_valid_i;
      if (adc_valid_i) begin
        {ingest_chirp_q, ingest_channel_q} <= adc_user;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adc_valid_i) begin
      ingest_i_q <= $signed(adc_i_i);
      ingest_q_q <= $signed(adc_q_i);
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE CHECK
  // ---------------------------------------------------------------------------
  logic                 seq_synced_q;
  logic [HK_CHAN_W-1:0] seq_expect_q;
  logic                 seq_wrap;
  logic                 seq_error;

  assign seq_error = ingest_valid_q && seq_synced_q && ingest_channel_q != seq_expect_q;

  // A channel past the built ones also wraps, so it is never expected.
  assign seq_wrap  = ingest_channel_q >= LAST_CHANNEL;

  // expected channel tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_synced_q <= 1'b0;
      seq_expect_q <= '0;
    end else if (ingest_valid_q) begin
      seq_synced_q <= 1'b1;
      seq_expect_q <= seq_wrap ? '0 : ingest_channel_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SOLUTION COLLECTION
  // ---------------------------------------------------------------------------
  iqc_coef_t   [    HK_CHANNELS-1:0] collect_coef_q;
  iqc_coef_t   [    HK_CHANNELS-1:0] collect_coef_d;
  iqc_reject_e [    HK_CHANNELS-1:0] collect_reason_q;
  iqc_reject_e [    HK_CHANNELS-1:0] collect_reason_d;
  logic        [    HK_CHANNELS-1:0] collect_seen_q;
  logic        [    HK_CHANNELS-1:0] collect_seen_d;
  logic        [    HK_CHANNELS-1:0] collect_accept;
  logic                              collect_rejected;
  logic        [CHANNEL_INDEX_W-1:0] solve_channel;
  logic                              collect_rejected_q;

  // built channels only
  assign solve_channel = solve_i.chan[CHANNEL_INDEX_W-1:0];

  // unreported channels not accepted
  always_comb begin
    collect_coef_d   = collect_coef_q;
    collect_reason_d = collect_reason_q;
    collect_seen_d   = collect_seen_q;
    if (solve_valid_i) begin
      collect_coef_d[solve_channel]   = solve_i.coef;
      collect_reason_d[solve_channel] = solve_i.reason;
      collect_seen_d[solve_channel]   = 1'b1;
    end
    collect_rejected = 1'b0;
    for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
      collect_accept[channel] = collect_seen_d[channel] && collect_reason_d[channel] == REJ_NONE;
      collect_rejected |= collect_seen_d[channel] && collect_reason_d[channel] != REJ_NONE;
    end
  end

  // The rejected flag is kept in a register so the solve event leaves for the
  // register block without the channel decode of the solver reply.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_seen_q     <= '0;
      collect_rejected_q <= 1'b0;
    end else begin
      collect_seen_q     <= solve_done_i ? '0 : collect_seen_d;
      collect_rejected_q <= solve_done_i ? 1'b0 : collect_rejected;
    end
  end

  always_ff @(posedge clk_i) begin
    collect_coef_q   <= collect_coef_d;
    collect_reason_q <= collect_reason_d;
  end

  // ---------------------------------------------------------------------------
  // PENDING AND ACTIVE COEFFICIENTS
  // ---------------------------------------------------------------------------
  iqc_coef_t   [HK_CHANNELS-1:0] pend_coef_q;
  logic        [HK_CHANNELS-1:0] pend_mask_q;
  logic                          pending_q;
  logic                          pending_d;
  iqc_reject_e [HK_CHANNELS-1:0] reject_q;
  iqc_coef_t   [HK_CHANNELS-1:0] active_q;
  iqc_coef_t   [HK_CHANNELS-1:0] active_d;
  logic                          chirp_start;
  logic                          swap;

  assign chirp_start = ingest_valid_q && ingest_chirp_q;
  assign swap = chirp_start && pending_q;

  // A set solved in the cycle of a swap becomes pending after the older set
  // has moved, so it is not an overrun.
  assign pending_d = (pending_q && !swap) || solve_done_i;

  always_comb begin
    active_d = active_q;
    for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
      if (swap && pend_mask_q[channel]) begin
        active_d[channel] = pend_coef_q[channel];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      pend_mask_q <= '0;
      for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
        active_q[channel] <= HK_COEF_IDENTITY;
        reject_q[channel] <= REJ_NONE;
      end
    end else begin
      pending_q <= pending_d;
      active_q  <= active_d;
      if (solve_done_i) begin
        pend_mask_q <= collect_accept;
        for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
          if (collect_seen_d[channel]) begin
            reject_q[channel] <= collect_reason_d[channel];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (solve_done_i) begin
      pend_coef_q <= collect_coef_d;
    end
  end

  // ---------------------------------------------------------------------------
  // LOOKUP AND DC SUBTRACTION
  // ---------------------------------------------------------------------------
  // The lookup reads the next active set, so the chirp sample that triggers a
  // swap already uses the new coefficients.
  iqc_coef_t                   lookup;
  logic                        offset_valid_q;
  logic        [HK_CHAN_W-1:0] offset_channel_q;
  logic                        offset_chirp_q;
  logic signed [ OFFSET_W-1:0] offset_i_q;
  logic signed [ OFFSET_W-1:0] offset_q_q;
  logic signed [HK_COEF_W-1:0] offset_c_iq_q;
  logic signed [HK_COEF_W-1:0] offset_c_qq_q;

  // unbuilt channels pass through
  always_comb begin
    lookup = active_d[ingest_channel_q];
    if (!cfg_i.correct_en || !CHANNEL_MASK[ingest_channel_q]) begin
      lookup = HK_COEF_IDENTITY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
    end else begin
      offset_valid_q <= ingest_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ingest_valid_q) begin
      offset_channel_q <= ingest_channel_q;
      offset_chirp_q   <= ingest_chirp_q;
      offset_i_q       <= OFFSET_W'(ingest_i_q) - OFFSET_W'(lookup.dc_i);
      offset_q_q       <= OFFSET_W'(ingest_q_q) - OFFSET_W'(lookup.dc_q);
      offset_c_iq_q    <= lookup.c_iq;
      offset_c_qq_q    <= lookup.c_qq;
    end
  end

  // ---------------------------------------------------------------------------
  // MULTIPLY
  // ---------------------------------------------------------------------------
  logic                        product_valid_q;
  logic        [HK_CHAN_W-1:0] product_channel_q;
  logic                        product_chirp_q;
  logic signed [ OFFSET_W-1:0] product_i_q;
  logic signed [PRODUCT_W-1:0] product_iq_q;
  logic signed [PRODUCT_W-1:0] product_qq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= offset_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (offset_valid_q) begin
      product_channel_q <= offset_channel_q;
      product_chirp_q   <= offset_chirp_q;
      product_i_q       <= offset_i_q;
      product_iq_q      <= offset_c_iq_q * HK_COEF_W'(offset_i_q);
      product_qq_q      <= offset_c_qq_q * HK_COEF_W'(offset_q_q);
    end
  end

  // ---------------------------------------------------------------------------
  // SUM, ROUND AND OUTPUT REGISTER
  // ---------------------------------------------------------------------------
  // low fraction bits only carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [       ACCUM_W-1:0] q_accum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   HK_SAMPLE_W-1:0] y_i;
  logic        [   HK_SAMPLE_W-1:0] y_q;
  logic                             out_free;
  logic                             out_load;
  logic                             out_discard;
  logic                             out_valid_q;
  logic        [ 2*HK_SAMPLE_W-1:0] out_data_q;
  logic        [HK_AXIS_USER_W-1:0] out_user_q;

  // floor division by shift
  assign q_accum = ACCUM_W'(product_iq_q) + ACCUM_W'(product_qq_q) + ROUND_HALF;
  assign y_q = saturate($signed(q_accum[ACCUM_W-1:HK_COEF_FRAC]));
  assign y_i = saturate(SCALED_W'(product_i_q));

  // output register free
  assign out_free = !out_valid_q || m_axis_tready_i;
  assign out_load = product_valid_q && out_free;
  assign out_discard = product_valid_q && !out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (m_axis_tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= {y_q, y_i};
      out_user_q <= {product_chirp_q, product_channel_q};
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_data_q;
  assign m_axis_tuser_o  = out_user_q;

  // ---------------------------------------------------------------------------
  // MOMENT WINDOWS
  // ---------------------------------------------------------------------------
  hk_iqc_moments u_moments (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sample_valid_i    (ingest_valid_q),
      .sample_channel_i  (ingest_channel_q),
      .sample_i_i        (ingest_i_q),
      .sample_q_i        (ingest_q_q),
      .sample_seq_error_i(seq_error),
      .estimate_en_i     (cfg_i.estimate_en),
      .wlog_i            (cfg_i.wlog),
      .solve_start_o     (solve_start_o),
      .solve_wlog_o      (solve_wlog_o),
      .solve_chan_i      (solve_chan_i),
      .solve_sums_o      (solve_sums_o),
      .solve_busy_i      (solve_busy_i)
  );

  // ---------------------------------------------------------------------------
  // EVENTS AND REGISTER VIEW
  // ---------------------------------------------------------------------------
  // Solve, overrun and swap events leave unregistered, in the cycle in which
  // they change the pending and active sets. A registered copy would show the
  // host a solve one cycle later than the swap rule takes it.
  logic seq_error_q;
  logic discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_error_q <= 1'b0;
      discard_q   <= 1'b0;
    end else begin
      seq_error_q <= seq_error;
      discard_q   <= out_discard;
    end
  end

  assign evt_o.seq_error = seq_error_q;
  assign evt_o.solved = solve_done_i;
  assign evt_o.rejected = solve_done_i && collect_rejected_q;
  assign evt_o.overrun = solve_done_i && pending_q && !swap;
  assign evt_o.swapped = swap;
  assign evt_o.discard = discard_q;

  assign reject_o  = reject_q;
  assign pending_o = pending_q;
  assign coef_o    = CHANNEL_MASK[coef_sel_i] ? active_q[coef_sel_i] : HK_COEF_IDENTITY;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  localparam int unsigned LATENCY = HK_IQC_LAT;

  logic swap_allowed;

  assign swap_allowed = ingest_valid_q && ingest_chirp_q && ingest_channel_q == '0;

  // built channels only
  `HK_PROVE(ExpectedChannelBuilt, CHANNEL_MASK[seq_expect_q])
  `HK_ASSERT(SolveChannelBuilt, solve_valid_i |-> CHANNEL_MASK[solve_i.chan])

  // stream handshake and fixed latency
  `HK_ASSERT(StreamHold, !out_free |=> m_axis_tvalid_o && $stable({out_data_q, out_user_q}))
  `HK_ASSERT(StreamLatency, adc_valid_i ##(LATENCY-1) out_free |=> m_axis_tvalid_o)
  `HK_ASSERT(StreamUser, adc_valid_i ##(LATENCY-1) out_free |=> out_user_q == $past(adc_user,
                                                                                    LATENCY))
  `HK_ASSERT(StreamDiscard, adc_valid_i ##(LATENCY-1) !out_free |=> evt_o.discard)
  `HK_ASSERT(StreamNoExtra, !adc_valid_i ##(LATENCY-1) out_free |=> !m_axis_tvalid_o)

  // swap at chirp only
  `HK_ASSERT(ChirpChannelZero, chirp_start |-> ingest_channel_q == '0)
  `HK_ASSERT(SwapOnlyAtChirp, !swap_allowed |=> $stable(active_q))
  `HK_PROVE(ActiveSetOnlyAtChirp, active_d == active_q || swap_allowed)
  `HK_ASSERT(SwapTakesPending, swap |=> pending_q == $past(solve_done_i))

  // register view follows the events
  `HK_ASSERT(PendingOnlyByEvent, !evt_o.solved && !evt_o.swapped |=> $stable(pending_q))
  `HK_ASSERT(ActiveOnlyBySwap, !evt_o.swapped |=> $stable(active_q))
  `HK_ASSERT(RejectOnlyBySolve, !evt_o.solved |=> $stable(reject_q))
  `HK_ASSERT(SolvedShowsPending, evt_o.solved |=> pending_q)
  `HK_ASSERT(SwapShowsEmpty, evt_o.swapped && !evt_o.solved |=> !pending_q)

  // overrun rule
  `HK_ASSERT(OverrunRule, evt_o.overrun == (evt_o.solved && pending_q && !evt_o.swapped))
  `HK_ASSERT(RejectedFlag, solve_done_i |-> evt_o.rejected == collect_rejected)

  // every channel solved
  `HK_ASSERT(SolveAllChannels, solve_done_i |-> collect_seen_d == '1)
  `HK_ASSERT(SolveDoneAlone, solve_done_i |-> !solve_valid_i)
  `HK_ASSERT(SolveValidBusy, solve_valid_i |-> solve_busy_i)

  // COVER POINTS
  `HK_COVER(IqcRejectZeroVariance, solve_valid_i && solve_i.reason == REJ_ZERO_VAR)
  `HK_COVER(IqcRejectGain, solve_valid_i && solve_i.reason == REJ_GAIN)
  `HK_COVER(IqcRejectDeterminant, solve_valid_i && solve_i.reason == REJ_DET)
  `HK_COVER(IqcRejectPhase, solve_valid_i && solve_i.reason == REJ_PHASE)
  `HK_COVER(IqcSwap, swap)
  `HK_COVER(IqcOverrun, solve_done_i && pending_q && !swap)
  `HK_COVER(IqcSolveAtSwap, solve_done_i && swap)
  `HK_COVER(IqcPendingNoChirp,
            ingest_valid_q && ingest_channel_q == '0 && !ingest_chirp_q && pending_q)
  `HK_COVER(IqcDiscard, out_discard)
  `HK_COVER(IqcReplace, product_valid_q && out_valid_q && m_axis_tready_i)
  `HK_COVER(IqcSequenceError, seq_error)

endmodule
