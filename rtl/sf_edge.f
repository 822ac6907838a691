// sf_edge.f : edge build file list, paths from the repository root
rtl/pkg/sf_build_edge_pkg.sv
rtl/pkg/sf_pkg.sv
rtl/if/sf_allow_if.sv
rtl/if/sf_busy_ds_if.sv
rtl/if/sf_ckpt_if.sv
rtl/if/sf_ctl_if.sv
rtl/if/sf_iq_ds_if.sv
rtl/if/sf_kill_if.sv
rtl/if/sf_recov_if.sv
rtl/if/sf_regcnt_if.sv
rtl/if/sf_release_if.sv
rtl/if/sf_rename_if.sv
rtl/if/sf_rn_if.sv
rtl/if/sf_rob_ds_if.sv
rtl/if/sf_sched_if.sv
rtl/if/sf_stat_if.sv
rtl/if/sf_thr_if.sv
rtl/if/sf_ts_if.sv
rtl/units/sf_thread_sel_pkg.sv
rtl/units/sf_busy_bank.sv
rtl/units/sf_busy_read.sv
rtl/units/sf_busy_table.sv
rtl/units/sf_busy_port.sv
rtl/units/sf_busy_div.sv
rtl/units/sf_busy_slots.sv
rtl/units/sf_busy.sv
rtl/units/sf_cfg_apb.sv
rtl/units/sf_cfg_counters.sv
rtl/units/sf_cfg_limits.sv
rtl/units/sf_cfg_thread.sv
rtl/units/sf_cfg.sv
rtl/units/sf_ckpt.sv
rtl/units/sf_dispatch.sv
rtl/units/sf_dispatch_ds.sv
rtl/units/sf_partition.sv
rtl/units/sf_freelist_read.sv
rtl/units/sf_freelist_count.sv
rtl/units/sf_freelist_bank.sv
rtl/units/sf_freelist_file.sv
rtl/units/sf_freelist.sv
rtl/units/sf_iq_age.sv
rtl/units/sf_iq_pick.sv
rtl/units/sf_iq_free.sv
rtl/units/sf_iq_lane.sv
rtl/units/sf_iq_src.sv
rtl/units/sf_iq_queue.sv
rtl/units/sf_iq.sv
rtl/units/sf_rat_table.sv
rtl/units/sf_rat.sv
rtl/units/sf_replay.sv
rtl/units/sf_rob_read.sv
rtl/units/sf_rob_bank.sv
rtl/units/sf_rob_entries.sv
rtl/units/sf_rob_segs.sv
rtl/units/sf_rob_retire.sv
rtl/units/sf_rob_cmt.sv
rtl/units/sf_rob_recov.sv
rtl/units/sf_rob_walk.sv
rtl/units/sf_rob_tags.sv
rtl/units/sf_rob.sv
rtl/units/sf_thread_sel.sv
rtl/units/sf_thread_sel_prio.sv
rtl/units/sf_thread_sel_run.sv
rtl/units/sf_thread_sel_stage.sv
rtl/top/sf_engine.sv
