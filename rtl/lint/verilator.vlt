`verilator_config
// Every build package declares sf_build_pkg, so the file list picks the build.
lint_off -rule DECLFILENAME -file "*sf_build_main_pkg.sv"
lint_off -rule DECLFILENAME -file "*sf_build_edge_pkg.sv"
lint_off -rule DECLFILENAME -file "*sf_build_small_pkg.sv"
// Packages describe the whole build; each unit imports them and uses a part.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// Helpers in the common package read only some fields of a micro-op.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/sf_pkg.sv"
// Free-list head counts and the snapshot thread and sequence are read only
// by the bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sf_rename_if.sv" -match "*'int_avail'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sf_rename_if.sv" -match "*'fp_avail'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sf_ckpt_if.sv" -match "*'snap_tid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sf_ckpt_if.sv" -match "*'snap_seq'*"
// The ROB takes a branch's checkpoint from its resolution, so the checkpoint
// fields of the dispatch write are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sf_rob_ds_if.sv" -match "*'ckpt_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sf_rob_ds_if.sv" -match "*'ckpt'*"
// The dispatch interface keeps the architecture's field name "queue"; the
// generated C++ mangles it, so the clash with the C++ word is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/if/sf_iq_ds_if.sv" -match "*queue*"
// Builds without a store data queue drive the store data lanes to zero and
// read none of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sf_iq_ds_if.sv" -match "*'std_*"
// Only the integer queues hold one-cycle producers, so the grant vectors of
// the other queues wake nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sf_iq.sv" -match "*'grant'*"
// The configuration port accepts every protection type, so pprot is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sf_cfg.sv" -match "*'pprot'*"
// Thread select and dispatch name their allowance port after the field it
// carries most.
lint_off -rule VARHIDDEN -file "*rtl/if/sf_allow_if.sv" -match "*'allow'*"
// The group register keeps the architecture's field name "queue" as well.
lint_off -rule SYMRSVDWORD -file "*rtl/if/sf_ts_if.sv" -match "*queue*"
// The select package serves thread select and dispatch, and its decode
// helpers read only the fields of a decoded op that they need.
lint_off -rule UNUSEDPARAM -file "*rtl/units/sf_thread_sel_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sf_thread_sel_pkg.sv"
// The second pass of thread select reports its use like the first, but only
// the first thread's use sets the room left for the second.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sf_thread_sel.sv" -match "*'used'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sf_thread_sel.sv" -match "*'lanes_used'*"
// The issue-queue checker tests the spare source fields of queues with fewer
// than three sources, so the FP queue's instance reads none of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/sf_iq_chk.sv" -match "*'ds_src'*"
// Refills come only for live loads and carry no sequence number, so sf_busy
// broadcasts them without a kill check and has no use for their thread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sf_busy.sv" -match "*refill_tid*"
// The FP ready table keeps no producer entries, because only one-cycle
// integer ops record one, so its banks leave those fields unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sf_busy_bank.sv" -match "*'dst_prod_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/units/sf_busy.sv" -match "*'src_prod_*"
