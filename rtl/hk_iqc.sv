// Quadrature-imbalance corrector with moment windows and shadowed coefficients.
module hk_iqc
  import hk_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // ADC INGEST
    input  logic                                   adc_valid_i,
    input  logic        [       HK_CHAN_W-1:0]     adc_channel_i,
    input  logic        [     HK_SAMPLE_W-1:0]     adc_i_i,
    input  logic        [     HK_SAMPLE_W-1:0]     adc_q_i,
    input  logic                                   adc_chirp_i,
    // CORRECTED STREAM
    output logic                                   m_axis_tvalid_o,
    input  logic                                   m_axis_tready_i,
    output logic        [ 2*HK_SAMPLE_W-1:0]       m_axis_tdata_o,
    output logic        [  HK_AXIS_USER_W-1:0]     m_axis_tuser_o,
    // REGISTERS
    input  iqc_cfg_t                               cfg_i,
    output iqc_evt_t                               evt_o,
    output iqc_reject_e [     HK_CHANNELS-1:0]     reject_o,
    output logic                                   pending_o,
    input  logic        [       HK_CHAN_W-1:0]     coef_sel_i,
    output iqc_coef_t                              coef_o,
    // SOLVER
    output logic                                   solve_start_o,
    output logic        [       HK_WLOG_W-1:0]     solve_wlog_o,
    input  logic        [       HK_CHAN_W-1:0]     solve_chan_i,
    output iqc_sums_t                              solve_sums_o,
    input  logic                                   solve_valid_i,
    input  iqc_solution_t                          solve_i,
    input  logic                                   solve_done_i,
    input  logic                                   solve_busy_i
);

`include "hk_assert.svh"

endmodule
