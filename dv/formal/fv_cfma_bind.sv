// Fixed lane latency properties bound into hk_cfma.
bind hk_cfma fv_cfma_check u_fv_cfma_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cov_op_i (cov_op_i),
    .chol_op_i(chol_op_i),
    .res_i    (res_o)
);
