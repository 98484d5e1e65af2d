// Proof properties of every unit, checked in the top-level tests too
bind hk_cfma fv_cfma_check u_fv_cfma_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cov_op_i (cov_op_i),
    .chol_op_i(chol_op_i),
    .res_i    (res_o)
);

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

bind hk_ctl fv_ctl_check u_fv_ctl_check (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pready_i           (pready_o),
    .pslverr_i          (pslverr_o),
    .req_valid_i        (req_valid_o),
    .req_i              (req_o),
    .req_pop_i          (req_pop_i),
    .credit_ok_i        (credit_ok_o),
    .credit_take_i      (credit_take_i),
    .queue_rd_ptr_i     (u_queue.rd_ptr_q),
    .queue_wr_ptr_i     (u_queue.wr_ptr_q),
    .queue_count_i      (u_queue.count_q),
    .queue_bypass_i     (u_queue.bypass_q),
    .queue_bypass_desc_i(u_queue.bypass_desc_q),
    .queue_rdata_i      (u_queue.u_ram.g_flops.rdata_q),
    .queue_entry_i      (u_queue.u_ram.g_flops.mem_q),
    .regs_tag_i         (u_regs.tag_q),
    .regs_staged_i      (u_regs.staged_q),
    .regs_req_addr_i    (u_regs.req_addr_q),
    .regs_xfer_i        (u_regs.xfer_q),
    .regs_tab_wait_i    (u_regs.tab_wait_q),
    .regs_slverr_i      (u_regs.slverr_q)
);

bind hk_ctl_writer fv_writer_check u_fv_writer_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .awvalid_i    (m_axi_awvalid_o),
    .awready_i    (m_axi_awready_i),
    .wvalid_i     (m_axi_wvalid_o),
    .wready_i     (m_axi_wready_i),
    .wdata_i      (m_axi_wdata_o),
    .wlast_i      (m_axi_wlast_o),
    .bvalid_i     (m_axi_bvalid_i),
    .bready_i     (m_axi_bready_o),
    .res_valid_i  (res_valid_i),
    .res_i        (res_i),
    .credit_ok_i  (credit_ok_o),
    .credit_take_i(credit_take_i),
    .ring_log_i   (ring_log_i),
    .ring_rd_i    (ring_rd_i),
    .ring_wr_i    (ring_wr_o),
    .fifo_i       (fifo_q),
    .fifo_wr_i    (fifo_wr_q),
    .fifo_rd_i    (fifo_rd_q),
    .fifo_count_i (32'(fifo_count_q)),
    .credits_i    (32'(credits_q)),
    .state_i      (state_q),
    .beat_i       (32'(beat_q)),
    .data_done_i  (data_done_q),
    .issued_i     (issued_q)
);

bind hk_iqc fv_iqc_check u_fv_iqc_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .adc_valid_i       (adc_valid_i),
    .adc_channel_i     (adc_channel_i),
    .adc_chirp_i       (adc_chirp_i),
    .pending_i         (pending_o),
    .evt_i             (evt_o),
    .coef_sel_i        (coef_sel_i),
    .coef_i            (coef_o),
    .solve_valid_i     (solve_valid_i),
    .solve_i           (solve_i),
    .solve_done_i      (solve_done_i),
    .ingest_valid_i    (ingest_valid_q),
    .ingest_chirp_i    (ingest_chirp_q),
    .ingest_channel_i  (ingest_channel_q),
    .active_i          (active_q),
    .pend_mask_i       (pend_mask_q),
    .pend_coef_i       (pend_coef_q),
    .collect_seen_i    (collect_seen_q),
    .collect_reason_i  (collect_reason_q),
    .collect_coef_i    (collect_coef_q),
    .collect_rejected_i(collect_rejected_q)
);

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
