// Accumulation order and phase length properties bound into hk_cov.
bind hk_cov fv_cov_check u_fv_cov_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .row_valid_i    (row_valid_i),
    .row_ctx_i      (row_ctx_i),
    .row_take_i     (row_take_o),
    .win_shift_i    (win_shift_o),
    .win_i          (win_i),
    .credit_ok_i    (credit_ok_i),
    .credit_take_i  (credit_take_o),
    .lane_start_i   (lane_start_o),
    .lane_op_i      (lane_op_o),
    .lane_res_i     (lane_res_i),
    .lanes_release_i(lanes_release_i),
    .chol_start_i   (chol_start_o),
    .chol_ctx_i     (chol_ctx_o),
    .chol_store_i   (chol_store_i),
    .state_i        (state_q),
    .snap_i         (32'(snap_q)),
    .period_i       (32'(period_q)),
    .drain_i        (32'(drain_q)),
    // one register file per lane, joined for the lane count of the build
`ifdef HK_PROOF_SIZE
    .store_i        ({g_bank[1].u_bank.mem_q, g_bank[0].u_bank.mem_q})
`else
    .store_i        ({g_bank[7].u_bank.mem_q, g_bank[6].u_bank.mem_q, g_bank[5].u_bank.mem_q,
                      g_bank[4].u_bank.mem_q, g_bank[3].u_bank.mem_q, g_bank[2].u_bank.mem_q,
                      g_bank[1].u_bank.mem_q, g_bank[0].u_bank.mem_q})
`endif
);
