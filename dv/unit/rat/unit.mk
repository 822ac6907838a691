# =============================================================================
# unit.mk : rename unit test, both builds
# =============================================================================

UNIT_TESTS += test-rat

UNIT_JOBS ?= 2
RAT_SEED  ?= 4321
RAT_SRC   := rtl/units/sf_rat_table.sv \
             rtl/units/sf_rat.sv \
             rtl/chk/sf_rat_chk.sv \
             rtl/chk/sf_rat_table_chk.sv \
             dv/bind/sf_rat_bind.sv \
             dv/bind/sf_rat_table_bind.sv \
             dv/unit/rat/tb_rat.sv

.PHONY: test-rat
test-rat: $(addprefix test-rat-,$(BUILDS))

# The interfaces name a field queue, which is also a C++ word Verilator notes.
# Light C++ optimization keeps the build and the run each well under a minute.
RAT_VFLAGS := --binary --assert --timescale 1ns/1ps --unroll-count 4 -Wno-SYMRSVDWORD \
              -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

test-rat-%:
	@mkdir -p $(BUILD_DIR)/unit/rat/$*
	$(VERILATOR) $(RAT_VFLAGS) -j $(UNIT_JOBS) \
	  --top-module tb_rat -Mdir $(BUILD_DIR)/unit/rat/$* -o tb_rat \
	  rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv rtl/if/*.sv $(RAT_SRC) \
	  > $(BUILD_DIR)/unit/rat/$*/build.log
	$(BUILD_DIR)/unit/rat/$*/tb_rat +seed=$(RAT_SEED) +cycles=12000
