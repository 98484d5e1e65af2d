// Formal harness for the coefficient swap rule of the corrector.
module fv_iqc
  import hk_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            adc_valid_i,
    input logic          [  HK_CHAN_W-1:0] adc_channel_i,
    input logic          [HK_SAMPLE_W-1:0] adc_i_i,
    input logic          [HK_SAMPLE_W-1:0] adc_q_i,
    input logic                            adc_chirp_i,
    input logic                            m_axis_tready_i,
    input iqc_cfg_t                        cfg_i,
    input logic          [  HK_CHAN_W-1:0] solve_chan_i,
    input logic                            solve_valid_i,
    input iqc_solution_t                   solve_i,
    input logic                            solve_done_i,
    input logic                            solve_busy_i
);

  // ---------------------------------------------------------------------------
  // RESET AND WATCHED CHANNEL
  // ---------------------------------------------------------------------------
  // The solver side stays free, so the rule must hold for any solver output.
  logic                 first_q = 1'b1;
  logic [HK_CHAN_W-1:0] watch_q;  // free initial value, held

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    watch_q <= watch_q;
  end

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                             tvalid;
  logic        [ 2*HK_SAMPLE_W-1:0] tdata;
  logic        [HK_AXIS_USER_W-1:0] tuser;
  iqc_evt_t                         evt;
  iqc_reject_e [   HK_CHANNELS-1:0] reject;
  logic                             pending;
  iqc_coef_t                        coef;
  logic                             solve_start;
  logic        [     HK_WLOG_W-1:0] solve_wlog;
  iqc_sums_t                        solve_sums;

  hk_iqc u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adc_valid_i    (adc_valid_i),
      .adc_channel_i  (adc_channel_i),
      .adc_i_i        (adc_i_i),
      .adc_q_i        (adc_q_i),
      .adc_chirp_i    (adc_chirp_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .cfg_i          (cfg_i),
      .evt_o          (evt),
      .reject_o       (reject),
      .pending_o      (pending),
      .coef_sel_i     (watch_q),
      .coef_o         (coef),
      .solve_start_o  (solve_start),
      .solve_wlog_o   (solve_wlog),
      .solve_chan_i   (solve_chan_i),
      .solve_sums_o   (solve_sums),
      .solve_valid_i  (solve_valid_i),
      .solve_i        (solve_i),
      .solve_done_i   (solve_done_i),
      .solve_busy_i   (solve_busy_i)
  );

  // ---------------------------------------------------------------------------
  // PORT-LEVEL MODEL OF THE WATCHED CHANNEL
  // ---------------------------------------------------------------------------
  // A chirp-marked channel 0 sample on the ports is in the input register one
  // cycle later, and the pending set becomes active at the end of that cycle.
  logic      chirp_in_register_q;
  logic      reported;
  iqc_coef_t reported_coef;
  logic      seen_q;
  logic      accepted_q;
  iqc_coef_t coef_q;
  logic      pending_q;
  logic      pending_ok_q;
  iqc_coef_t pending_coef_q;
  iqc_coef_t active_q;
  logic      swap;

  assign reported = solve_valid_i && solve_i.chan == watch_q;
  assign reported_coef = reported ? solve_i.coef : coef_q;
  assign swap = chirp_in_register_q && pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chirp_in_register_q <= 1'b0;
      seen_q              <= 1'b0;
      accepted_q          <= 1'b0;
      coef_q              <= '0;
      pending_q           <= 1'b0;
      pending_ok_q        <= 1'b0;
      pending_coef_q      <= '0;
      active_q            <= HK_COEF_IDENTITY;
    end else begin
      chirp_in_register_q <= adc_valid_i && adc_chirp_i && adc_channel_i == '0;
      coef_q <= reported_coef;
      if (solve_done_i) begin
        seen_q         <= 1'b0;
        pending_ok_q   <= reported ? solve_i.reason == REJ_NONE : seen_q && accepted_q;
        pending_coef_q <= reported_coef;
      end else if (reported) begin
        seen_q     <= 1'b1;
        accepted_q <= solve_i.reason == REJ_NONE;
      end
      pending_q <= (pending_q && !swap) || solve_done_i;
      if (swap && pending_ok_q) begin
        active_q <= pending_coef_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  coef_follows_swap_rule :
  assert property (@(posedge clk_i) !rst_ni || coef == active_q);
  pending_flag :
  assert property (@(posedge clk_i) !rst_ni || pending == pending_q);

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // The model state of the watched channel matches the unit's own registers,
  // which makes the two properties above provable by one-step induction.
  chirp_register :
  assert property (@(posedge clk_i)
      !rst_ni || chirp_in_register_q == (u_dut.ingest_valid_q && u_dut.ingest_chirp_q &&
                                         u_dut.ingest_channel_q == '0));
  active_register :
  assert property (@(posedge clk_i) !rst_ni || u_dut.active_q[watch_q] == active_q);
  pending_mask :
  assert property (@(posedge clk_i) !rst_ni || u_dut.pend_mask_q[watch_q] == pending_ok_q);
  pending_value :
  assert property (@(posedge clk_i)
      !rst_ni || !pending_ok_q || u_dut.pend_coef_q[watch_q] == pending_coef_q);
  collected_seen :
  assert property (@(posedge clk_i) !rst_ni || u_dut.collect_seen_q[watch_q] == seen_q);
  collected_reason :
  assert property (@(posedge clk_i)
      !rst_ni || !seen_q || (u_dut.collect_reason_q[watch_q] == REJ_NONE) == accepted_q);
  collected_value :
  assert property (@(posedge clk_i) !rst_ni || !seen_q || u_dut.collect_coef_q[watch_q] == coef_q);

endmodule
