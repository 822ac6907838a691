# =============================================================================
# unit.mk : checkpoint store unit test, both builds
# =============================================================================

UNIT_TESTS += test-ckpt

# The test runs for seconds, so its C++ is compiled without optimization.
CKPT_VFLAGS := $(VL_SIM) --assert
CKPT_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

CKPT_UNIT_SRC := rtl/if/*.sv rtl/units/sf_ckpt.sv rtl/chk/sf_ckpt_chk.sv \
                 dv/bind/sf_ckpt_bind.sv rtl/chk/sf_ckpt_thread_prop_chk.sv \
                 dv/bind/sf_ckpt_thread_prop_bind.sv dv/unit/ckpt/tb_ckpt.sv

.PHONY: test-ckpt test-ckpt-main test-ckpt-edge
test-ckpt: test-ckpt-main test-ckpt-edge

test-ckpt-main test-ckpt-edge: test-ckpt-%:
	@mkdir -p $(BUILD_DIR)/unit/ckpt/$*
	$(VERILATOR) $(CKPT_VFLAGS) -Mdir $(BUILD_DIR)/unit/ckpt/$* \
	  rtl/lint/verilator.vlt rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv $(CKPT_UNIT_SRC) \
	  --top-module tb_ckpt -o Vtb_ckpt > $(BUILD_DIR)/unit/ckpt/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/unit/ckpt/$*/build.log; exit 1; }
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/ckpt/$* -f Vtb_ckpt.mk $(CKPT_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/ckpt/$*/build.log)
	$(BUILD_DIR)/unit/ckpt/$*/Vtb_ckpt +seed=1
