// Coefficient swap properties bound into hk_iqc.
bind hk_iqc fv_iqc_check u_fv_iqc_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .adc_valid_i     (adc_valid_i),
    .adc_channel_i   (adc_channel_i),
    .adc_chirp_i     (adc_chirp_i),
    .pending_i       (pending_o),
    .coef_sel_i      (coef_sel_i),
    .coef_i          (coef_o),
    .solve_valid_i   (solve_valid_i),
    .solve_i         (solve_i),
    .solve_done_i    (solve_done_i),
    .ingest_valid_i  (ingest_valid_q),
    .ingest_chirp_i  (ingest_chirp_q),
    .ingest_channel_i(ingest_channel_q),
    .active_i        (active_q),
    .pend_mask_i     (pend_mask_q),
    .pend_coef_i     (pend_coef_q),
    .collect_seen_i  (collect_seen_q),
    .collect_reason_i(collect_reason_q),
    .collect_coef_i  (collect_coef_q)
);
