pkg/sf_build_edge_pkg.sv
pkg/sf_pkg.sv
if/sf_allow_if.sv
if/sf_busy_ds_if.sv
if/sf_ckpt_if.sv
if/sf_ctl_if.sv
if/sf_iq_ds_if.sv
if/sf_kill_if.sv
if/sf_recov_if.sv
if/sf_regcnt_if.sv
if/sf_release_if.sv
if/sf_rename_if.sv
if/sf_rn_if.sv
if/sf_rob_ds_if.sv
if/sf_sched_if.sv
if/sf_stat_if.sv
if/sf_thr_if.sv
if/sf_ts_if.sv
units/sf_busy.sv
units/sf_cfg.sv
units/sf_ckpt.sv
units/sf_dispatch.sv
units/sf_freelist.sv
units/sf_iq.sv
units/sf_rat.sv
units/sf_replay.sv
units/sf_rob.sv
units/sf_thread_sel.sv
top/sf_engine.sv
