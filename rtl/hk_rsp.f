+incdir+rtl
rtl/hk_pkg.sv
rtl/hk_rst_sync.sv
rtl/hk_ram_1p.sv
rtl/hk_ram_1r1w.sv
rtl/hk_ram_regfile.sv
rtl/hk_cfma_lzc.sv
rtl/hk_cfma_real.sv
rtl/hk_cfma_lane.sv
rtl/hk_cfma.sv
rtl/hk_sfu_recip.sv
rtl/hk_sfu_mul.sv
rtl/hk_sfu_round.sv
rtl/hk_sfu_solver.sv
rtl/hk_sfu.sv
rtl/hk_iqc_moments.sv
rtl/hk_iqc.sv
rtl/hk_ctl_regs.sv
rtl/hk_ctl_queue.sv
rtl/hk_ctl_writer.sv
rtl/hk_ctl.sv
rtl/hk_snap_reader.sv
rtl/hk_snap_table.sv
rtl/hk_snap_cal.sv
rtl/hk_snap_rows.sv
rtl/hk_snap.sv
rtl/hk_fp_round.sv
rtl/hk_cov_fadd.sv
rtl/hk_cov_fmul.sv
rtl/hk_cov_fb.sv
rtl/hk_cov.sv
rtl/hk_chol_factor.sv
rtl/hk_chol_chains.sv
rtl/hk_chol_subst.sv
rtl/hk_chol.sv
rtl/hk_spec_peaks.sv
rtl/hk_spec.sv
rtl/hk_rsp.sv
