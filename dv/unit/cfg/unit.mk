# =============================================================================
# unit.mk : configuration unit test, both builds
# =============================================================================

UNIT_TESTS += test-cfg

# The test runs for seconds, so its C++ is compiled without optimization.
# Flops start at zero unless a run asks for random values.
CFG_VFLAGS := $(VL_SIM) --assert --x-initial unique
CFG_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Power-up resets of one and two cycles from random flop values
CFG_POWERUP_SEEDS ?= 11 12 13 14

CFG_UNIT_SRC := rtl/if/*.sv rtl/units/sf_cfg_apb.sv rtl/units/sf_cfg_thread.sv \
                rtl/units/sf_cfg_limits.sv rtl/units/sf_cfg_counters.sv rtl/units/sf_cfg.sv \
                rtl/chk/sf_cfg_chk.sv dv/bind/sf_cfg_bind.sv \
                rtl/chk/sf_cfg_prop_chk.sv dv/bind/sf_cfg_prop_bind.sv \
                dv/unit/cfg/tb_cfg_model.sv dv/unit/cfg/tb_cfg.sv

.PHONY: test-cfg test-cfg-main test-cfg-edge
test-cfg: test-cfg-main test-cfg-edge

test-cfg-main test-cfg-edge: test-cfg-%:
	@mkdir -p $(BUILD_DIR)/unit/cfg/$*
	$(VERILATOR) $(CFG_VFLAGS) -Mdir $(BUILD_DIR)/unit/cfg/$* \
	  rtl/lint/verilator.vlt rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv $(CFG_UNIT_SRC) \
	  --top-module tb_cfg -o Vtb_cfg > $(BUILD_DIR)/unit/cfg/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/unit/cfg/$*/build.log; exit 1; }
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/cfg/$* -f Vtb_cfg.mk $(CFG_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/cfg/$*/build.log)
	$(BUILD_DIR)/unit/cfg/$*/Vtb_cfg +seed=1
	@for n in 1 2; do for s in $(CFG_POWERUP_SEEDS); do \
	  $(BUILD_DIR)/unit/cfg/$*/Vtb_cfg +seed=$$s +reset_cycles=$$n \
	    +verilator+rand+reset+2 +verilator+seed+$$s > $(BUILD_DIR)/unit/cfg/$*/powerup_$${n}_$${s}.log 2>&1 \
	    || { tail -20 $(BUILD_DIR)/unit/cfg/$*/powerup_$${n}_$${s}.log; exit 1; }; \
	  echo "power-up reset of $$n cycles, seed $$s: $$(grep -h '^PASS' $(BUILD_DIR)/unit/cfg/$*/powerup_$${n}_$${s}.log)"; \
	done; done
