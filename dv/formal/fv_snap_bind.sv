// Fetch gate and calibration time properties bound into hk_snap.
bind hk_snap fv_snap_check u_fv_snap_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_i      (req_i),
    .req_pop_i  (req_pop_o),
    .lane_left_i(lane_left_i),
    .arvalid_i  (m_axi_arvalid_o),
    .arready_i  (m_axi_arready_i),
    .rvalid_i   (m_axi_rvalid_i),
    .rready_i   (m_axi_rready_o),
    .rlast_i    (m_axi_rlast_i),
    .row_valid_i(row_valid_o),
    .row_ctx_i  (row_ctx_o),
    .row_take_i (row_take_i),
    .row_done_i (row_done_i)
);
