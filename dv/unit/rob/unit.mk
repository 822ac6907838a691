# =============================================================================
# unit.mk : reorder buffer unit test, both builds
# =============================================================================

UNIT_TESTS += test-rob

ROB_UNIT_SRC := dv/tb/sf_tb.vlt \
                rtl/if/*.sv \
                rtl/units/sf_rob_read.sv \
                rtl/units/sf_rob_bank.sv \
                rtl/units/sf_rob_entries.sv \
                rtl/units/sf_rob_segs.sv \
                rtl/units/sf_rob_retire.sv \
                rtl/units/sf_rob_cmt_table.sv \
                rtl/units/sf_rob_cmt.sv \
                rtl/units/sf_rob_recov.sv \
                rtl/units/sf_rob_walk.sv \
                rtl/units/sf_rob_tags.sv \
                rtl/units/sf_rob.sv \
                rtl/chk/sf_rob_chk.sv \
                rtl/chk/sf_rob_prop_chk.sv \
                rtl/chk/sf_rob_thread_prop_chk.sv \
                dv/bind/sf_rob_bind.sv \
                dv/bind/sf_rob_prop_bind.sv \
                dv/bind/sf_rob_thread_prop_bind.sv \
                dv/unit/rob/rob_tb_pkg.sv \
                dv/unit/rob/tb_rob.sv

# The runs take seconds, so the simulator is built with light optimization.
ROB_VFLAGS := $(VL_SIM) --assert --timescale 1ns/1ps
ROB_OPT    := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# test:seed:cycles
ROB_UNIT_RUNS := random:1:15000 random:2:15000 r3:1:0 r4:1:0 r10:1:0 exc_irq:1:0 offline_turn:1:0 head_hold:1:0 \
                 kill_twice:1:0 kill_online:1:0 stop_idle:1:0 stop_walks:1:0 mispredict_burst:1:0

.PHONY: test-rob test-rob-main test-rob-edge
test-rob: test-rob-main test-rob-edge

test-rob-main test-rob-edge: test-rob-%:
	@mkdir -p $(BUILD_DIR)/unit/rob/$*
	$(VERILATOR) $(ROB_VFLAGS) --top-module tb_rob \
	  -Mdir $(BUILD_DIR)/unit/rob/$* -o Vtb_rob \
	  rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv $(ROB_UNIT_SRC) \
	  > $(BUILD_DIR)/unit/rob/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/unit/rob/$*/build.log; exit 1; }
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/rob/$* -f Vtb_rob.mk $(ROB_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/rob/$*/build.log)
	@fails=0; for run in $(ROB_UNIT_RUNS); do \
	  IFS=: read -r name seed cycles <<< "$$run"; \
	  log=$(BUILD_DIR)/unit/rob/$*/$$name.$$seed.log; \
	  if $(BUILD_DIR)/unit/rob/$*/Vtb_rob +test=$$name +seed=$$seed +cycles=$$cycles > $$log 2>&1 \
	     && grep -q "^PASS $$name" $$log; then \
	    grep "seed $$seed:" $$log; \
	  else \
	    tail -30 $$log; echo "test-rob-$*: $$name seed $$seed FAILED"; fails=$$((fails + 1)); \
	  fi; \
	done; test $$fails -eq 0
	$(VERILATOR) --binary --assert -j 2 --top-module tb_rob_tags \
	  -Mdir $(BUILD_DIR)/unit/rob/$*/tags -o Vtb_rob_tags \
	  rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv rtl/units/sf_rob_tags.sv dv/unit/rob/tb_rob_tags.sv \
	  > $(BUILD_DIR)/unit/rob/$*/tags.build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/unit/rob/$*/tags.build.log; exit 1; }
	$(BUILD_DIR)/unit/rob/$*/tags/Vtb_rob_tags +seed=1 +cycles=20000
