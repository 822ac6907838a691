# =============================================================================
# unit.mk : free list unit test, both builds
# =============================================================================

UNIT_TESTS += test-freelist

FREELIST_SEED ?= 1234
FREELIST_SRC  := rtl/units/sf_freelist_read.sv \
                 rtl/units/sf_freelist_count.sv \
                 rtl/units/sf_freelist_bank.sv \
                 rtl/units/sf_freelist_file.sv \
                 rtl/units/sf_freelist.sv \
                 rtl/chk/sf_freelist_chk.sv \
                 rtl/chk/sf_freelist_prop_chk.sv \
                 dv/bind/sf_freelist_bind.sv \
                 dv/bind/sf_freelist_prop_bind.sv \
                 dv/unit/freelist/tb_freelist.sv

# Light C++ optimization keeps the build and the run each well under a minute.
# Flops start at zero unless a run asks for random values.
FREELIST_VFLAGS := $(VL_SIM) --assert --timescale 1ns/1ps --unroll-count 4 --x-initial unique

# Power-up resets of one and two cycles from random flop values
FREELIST_POWERUP_SEEDS ?= 11 12 13 14
FREELIST_OPT    := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: test-freelist
test-freelist: $(addprefix test-freelist-,$(BUILDS))

test-freelist-%:
	@mkdir -p $(BUILD_DIR)/unit/freelist/$*
	$(VERILATOR) $(FREELIST_VFLAGS) --top-module tb_freelist \
	  -Mdir $(BUILD_DIR)/unit/freelist/$* -o tb_freelist \
	  rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv rtl/if/*.sv $(FREELIST_SRC) \
	  > $(BUILD_DIR)/unit/freelist/$*/build.log
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/freelist/$* -f Vtb_freelist.mk $(FREELIST_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/freelist/$*/build.log)
	$(BUILD_DIR)/unit/freelist/$*/tb_freelist +seed=$(FREELIST_SEED) +cycles=12000
	@for n in 1 2; do for s in $(FREELIST_POWERUP_SEEDS); do \
	  $(BUILD_DIR)/unit/freelist/$*/tb_freelist +seed=$$s +cycles=2000 +reset_cycles=$$n \
	    +verilator+rand+reset+2 +verilator+seed+$$s > $(BUILD_DIR)/unit/freelist/$*/powerup_$${n}_$${s}.log 2>&1 \
	    || { tail -20 $(BUILD_DIR)/unit/freelist/$*/powerup_$${n}_$${s}.log; exit 1; }; \
	  grep -h "^tb_freelist: seed" $(BUILD_DIR)/unit/freelist/$*/powerup_$${n}_$${s}.log; \
	done; done
