[options]
mode cover
depth 420
# known: the record covers are not reached within the time-out
# reaches: CoverTwoRowsInFlight CoverLastDenominator
# Every cover here can be reached at step 364 or later (the last denominator
# comes first at step 364, and two rows can be in flight later when the
# first push is later), so the steps before it are only unrolled and not
# checked. Each reached cover's trace is written by simulation of its
# witness, which is far quicker than reading every signal from the solver.
skip 364
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --blackboxed-module hk_cfma_real --blackboxed-module hk_cov_fadd --blackboxed-module hk_cov_fmul --blackboxed-module hk_fp_round --blackboxed-module hk_sfu_solver --blackboxed-module hk_iqc -DHK_FORMAL -DHK_PROOF_SIZE -DFV_DEEP_COVER hk_pkg.sv hk_rst_sync.sv hk_ram_1p.sv hk_ram_1r1w.sv hk_ram_regfile.sv hk_cfma_lzc.sv hk_cfma_real.sv hk_cfma_lane.sv hk_cfma.sv hk_sfu_recip.sv hk_sfu_mul.sv hk_sfu_round.sv hk_sfu_solver.sv hk_sfu.sv hk_iqc_moments.sv hk_iqc.sv hk_ctl_regs.sv hk_ctl_queue.sv hk_ctl_writer.sv hk_ctl.sv hk_snap_reader.sv hk_snap_table.sv hk_snap_cal.sv hk_snap_rows.sv hk_snap.sv hk_fp_round.sv hk_cov_fadd.sv hk_cov_fmul.sv hk_cov_fb.sv hk_cov.sv hk_chol_factor.sv hk_chol_chains.sv hk_chol_subst.sv hk_chol.sv hk_spec_peaks.sv hk_spec.sv hk_rsp.sv fv_top_check.sv fv_top.sv --top fv_top
hierarchy -top fv_top
cutpoint -blackbox
cutpoint w:u_dut.u_sfu.u_recip.res_o w:u_dut.u_snap.u_cal.x_o w:u_dut.u_snap.u_cal.nonfinite_o
cutpoint w:u_dut.u_spec.u_peaks.peak_valid_o w:u_dut.u_spec.u_peaks.peak_angle_o w:u_dut.u_spec.u_peaks.peak_den_o w:u_dut.u_spec.u_peaks.den_nan_o
prep -top fv_top

[files]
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
rtl/hk_assert.svh
dv/formal/fv_top_check.sv
dv/formal/fv_top.sv
