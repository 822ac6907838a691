# =============================================================================
# unit.mk : thread select and dispatch unit test, both builds
# =============================================================================

UNIT_TESTS += test-thread_sel

THREAD_SEL_SRC := rtl/if/*.sv \
                  rtl/units/sf_thread_sel_pkg.sv rtl/units/sf_thread_sel_run.sv \
                  rtl/units/sf_thread_sel_stage.sv rtl/units/sf_thread_sel_fit.sv \
                  rtl/units/sf_thread_sel_prio.sv \
                  rtl/units/sf_thread_sel.sv rtl/units/sf_partition.sv \
                  rtl/units/sf_dispatch_ds.sv rtl/units/sf_dispatch.sv \
                  rtl/chk/sf_thread_sel_chk.sv rtl/chk/sf_dispatch_chk.sv \
                  dv/bind/sf_thread_sel_bind.sv dv/bind/sf_dispatch_bind.sv \
                  dv/unit/thread_sel/tb_thread_sel.sv

# The runs take seconds, so the simulator is built with no optimization. The
# elaboration checks of the units ($error) stay errors under -Wno-fatal.
THREAD_SEL_VFLAGS := $(VL_SIM) --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL
THREAD_SEL_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

THREAD_SEL_TESTS := random_fair random_shared case1_new_reserve case2_move_pin \
                    case4_guard_band case6_limit_sum r6_kill_giveback r7_credit_return \
                    branch_cap serial_ops starve_bound starve_low group_ranks stall_reasons stall_stop \
                    rename_rate kill_rob_limit

# A group of the edge build holds four ops, so the four inserts of a queue
# never end a fit there.
THREAD_SEL_TESTS_main := $(THREAD_SEL_TESTS) stall_inserts
THREAD_SEL_TESTS_edge := $(THREAD_SEL_TESTS)

# Failing tests with their causes, as build:test. A listed test that fails
# is reported as KNOWN and does not fail the run.
THREAD_SEL_KNOWN :=

.PHONY: test-thread_sel test-thread_sel-main test-thread_sel-edge
test-thread_sel: test-thread_sel-main test-thread_sel-edge

test-thread_sel-main test-thread_sel-edge: test-thread_sel-%:
	@mkdir -p $(BUILD_DIR)/unit/thread_sel/$*
	$(VERILATOR) $(THREAD_SEL_VFLAGS) -Mdir $(BUILD_DIR)/unit/thread_sel/$* \
	  rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv $(THREAD_SEL_SRC) \
	  --top-module tb_thread_sel -o Vtb_thread_sel > $(BUILD_DIR)/unit/thread_sel/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/unit/thread_sel/$*/build.log; exit 1; }
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/thread_sel/$* -f Vtb_thread_sel.mk $(THREAD_SEL_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/thread_sel/$*/build.log)
	@failed=""; known=""; \
	for t in $(THREAD_SEL_TESTS_$*); do \
	  if $(BUILD_DIR)/unit/thread_sel/$*/Vtb_thread_sel +test=$$t +seed=1 \
	       > $(BUILD_DIR)/unit/thread_sel/$*/$$t.log 2>&1; then \
	    grep -h "^test \|^rename rate" $(BUILD_DIR)/unit/thread_sel/$*/$$t.log; \
	  else \
	    if echo " $(THREAD_SEL_KNOWN) " | grep -q " $*:$$t "; then \
	      grep -h "^test \|ERROR" $(BUILD_DIR)/unit/thread_sel/$*/$$t.log | head -5; \
	      echo "KNOWN $$t ($*)"; known="$$known $$t"; \
	    else \
	      tail -25 $(BUILD_DIR)/unit/thread_sel/$*/$$t.log; failed="$$failed $$t"; \
	    fi; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "thread_sel $*: failed:$$failed"; exit 1; fi; \
	if [ -n "$$known" ]; then echo "thread_sel $*: passed, known failures:$$known"; \
	else echo "thread_sel $*: all tests passed"; fi
