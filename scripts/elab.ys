read_slang -DSYNTHESIS -f rtl/hk_rsp.f --top hk_rsp
script scripts/elab_checks.ys
