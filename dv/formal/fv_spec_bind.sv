// Record timing properties bound into hk_spec.
bind hk_spec fv_spec_check u_fv_spec_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .den_valid_i(den_valid_i),
    .den_chain_i(den_chain_i),
    .den_last_i (den_last_i),
    .den_ctx_i  (den_ctx_i),
    .res_valid_i(res_valid_o),
    .res_i      (res_o)
);
