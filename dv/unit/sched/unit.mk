# =============================================================================
# unit.mk : busy table and replay unit test, both builds
# =============================================================================

UNIT_TESTS += test-sched

SCHED_RTL   := rtl/units/sf_busy_wake_pkg.sv rtl/units/sf_busy_bank.sv rtl/units/sf_busy_read.sv rtl/units/sf_busy_table.sv \
               rtl/units/sf_busy_port.sv rtl/units/sf_busy_div.sv rtl/units/sf_busy_slots.sv \
               rtl/units/sf_busy.sv rtl/units/sf_replay.sv
SCHED_DV    := rtl/chk/sf_busy_chk.sv rtl/chk/sf_replay_chk.sv dv/bind/sf_busy_bind.sv \
               dv/bind/sf_replay_bind.sv dv/unit/sched/sched_ref_pkg.sv dv/unit/sched/tb_sched.sv
SCHED_FLAGS := $(VL_SIM) --assert \
               +incdir+dv/unit/sched --top-module tb_sched -o Vtb_sched \
               --output-split-cfuncs 500
SCHED_OPT   := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# second run from random flop values, with a reset of one cycle
SCHED_RAND  := +verilator+rand+reset+2 +verilator+seed+11 +reset_cycles=1

.PHONY: test-sched test-sched-main test-sched-edge
test-sched: test-sched-main test-sched-edge

# The testbench drives packets of its own making, not those of an issue
# queue, so the replay checker's re-issue rules are turned off here, except
# in the one case that issues as a queue would. They are checked wherever
# sf_replay runs behind sf_iq.
test-sched-main test-sched-edge: test-sched-%:
	@mkdir -p $(BUILD_DIR)/unit/sched/$*
	$(VERILATOR) $(SCHED_FLAGS) -Mdir $(BUILD_DIR)/unit/sched/$* \
	  rtl/lint/verilator.vlt dv/tb/sf_tb.vlt rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv rtl/if/*.sv \
	  $(SCHED_RTL) $(SCHED_DV) > $(BUILD_DIR)/unit/sched/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/unit/sched/$*/build.log; exit 1; }
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/sched/$* -f Vtb_sched.mk $(SCHED_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/sched/$*/build.log)
	$(BUILD_DIR)/unit/sched/$*/Vtb_sched +replay_free_packets
	$(BUILD_DIR)/unit/sched/$*/Vtb_sched +replay_free_packets $(SCHED_RAND)
