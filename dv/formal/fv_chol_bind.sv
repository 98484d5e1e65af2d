// Phase length and lane countdown properties bound into hk_chol.
bind hk_chol fv_chol_check u_fv_chol_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lane_start_i   (lane_start_i),
    .lane_left_i    (lane_left_o),
    .chol_start_i   (chol_start_i),
    .chol_ctx_i     (chol_ctx_i),
    .lanes_release_i(lanes_release_o),
    .den_valid_i    (den_valid_o),
    .den_chain_i    (den_chain_o),
    .den_last_i     (den_last_o),
    .den_ctx_i      (den_ctx_o),
    .state_i        (state_q),
    .cycle_i        (32'(cycle_q)),
    .ctx_i          (ctx_q),
    .subst_active_i (u_subst.active_q),
    .subst_phase_i  (32'(u_subst.phase_q))
);
