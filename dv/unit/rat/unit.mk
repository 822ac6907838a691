# =============================================================================
# unit.mk : rename unit test, both builds
# =============================================================================

UNIT_TESTS += test-rat

RAT_SEED  ?= 4321
RAT_SRC   := rtl/units/sf_rat_table.sv \
             rtl/units/sf_rat.sv \
             rtl/chk/sf_rat_chk.sv \
             rtl/chk/sf_rat_table_chk.sv \
             dv/bind/sf_rat_bind.sv \
             dv/bind/sf_rat_table_bind.sv \
             rtl/chk/sf_rat_thread_prop_chk.sv \
             dv/bind/sf_rat_thread_prop_bind.sv \
             dv/unit/rat/tb_rat.sv

.PHONY: test-rat
test-rat: $(addprefix test-rat-,$(BUILDS))

# The interfaces name a field queue, which is also a C++ word Verilator notes.
# Light C++ optimization keeps the build and the run each well under a minute.
RAT_VFLAGS := $(VL_SIM) --assert --timescale 1ns/1ps --unroll-count 4 -Wno-SYMRSVDWORD
RAT_OPT    := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

test-rat-%:
	@mkdir -p $(BUILD_DIR)/unit/rat/$*
	$(VERILATOR) $(RAT_VFLAGS) \
	  --top-module tb_rat -Mdir $(BUILD_DIR)/unit/rat/$* -o tb_rat \
	  rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv rtl/if/*.sv $(RAT_SRC) \
	  > $(BUILD_DIR)/unit/rat/$*/build.log
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/rat/$* -f Vtb_rat.mk $(RAT_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/rat/$*/build.log)
	$(BUILD_DIR)/unit/rat/$*/tb_rat +seed=$(RAT_SEED) +cycles=12000
