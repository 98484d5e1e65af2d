+incdir+rtl
rtl/hk_pkg.sv
rtl/hk_rst_sync.sv
rtl/hk_ram_1p.sv
rtl/hk_ram_1r1w.sv
rtl/hk_cfma.sv
rtl/hk_sfu.sv
rtl/hk_iqc.sv
rtl/hk_ctl.sv
rtl/hk_snap.sv
rtl/hk_cov.sv
rtl/hk_chol.sv
rtl/hk_spec.sv
rtl/hk_rsp.sv
