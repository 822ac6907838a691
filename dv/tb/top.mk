# =============================================================================
# top.mk : top-level testbench build and tests
# =============================================================================

include dv/tb/programs.mk

TB_DIR       := $(BUILD_DIR)/dv
TB_SV        := dv/tb/sf_tb_if.sv dv/tb/sf_tb_pkg.sv dv/tb/tb_top.sv
TB_SVH       := $(wildcard dv/tb/*.svh)
TB_C         := dv/model/sf_model.c dv/model/sf_rv.c dv/model/sf_regs_dpi.c
TB_H         := $(wildcard dv/model/*.h) include/sf_regs.h
TB_KNOWN     := dv/tb/known_failures.list
TB_LISTS      = $(sort $(wildcard dv/tb/tests*.list))

# Bound checkers are picked up as they land
TB_CHECKERS   = $(wildcard rtl/chk/*.sv) $(wildcard dv/bind/*.sv) $(TB_COV)

# Every warning is an error. Those raised in RTL are waived line by line.
TB_WAIVERS   := rtl/lint/verilator.vlt dv/tb/sf_tb.vlt

# The generated C++ of the whole engine is large. Its fast path is built at
# -O1, which runs the suites about seven times faster than -O0 for a third
# more compile time, and the rest at -O0 because -Os takes far longer.
#
# Variables without an initial value start at zero unless a run asks for
# random values with +verilator+rand+reset+2, as the power-up reset tests do.
TB_VFLAGS    := $(VL_SIM) --assert --top-module tb_top +incdir+dv/tb -O2 --x-initial unique
TB_OPT       := OPT_FAST=-O1 OPT_SLOW=-O0

.PHONY: test-top-main test-top-edge top-sim-main top-sim-edge
TOP_TESTS += test-top-main test-top-edge

# -----------------------------------------------------------------------------
# Reference model library, compiled as C
# -----------------------------------------------------------------------------
$(TB_DIR)/libsfm.a: $(TB_C) $(TB_H)
	@mkdir -p $(TB_DIR)/obj
	$(HOST_CC) -std=gnu11 -O2 -Wall -fPIC -Idv/model -c dv/model/sf_model.c -o $(TB_DIR)/obj/sf_model.o
	$(HOST_CC) -std=gnu11 -O2 -Wall -fPIC -Idv/model -c dv/model/sf_rv.c -o $(TB_DIR)/obj/sf_rv.o
	$(HOST_CC) -std=gnu11 -O2 -Wall -fPIC -Iinclude -c dv/model/sf_regs_dpi.c -o $(TB_DIR)/obj/sf_regs_main.o
	$(HOST_CC) -std=gnu11 -O2 -Wall -fPIC -Iinclude -DSF_EDGE_BUILD -c dv/model/sf_regs_dpi.c -o $(TB_DIR)/obj/sf_regs_edge.o
	ar rcs $@ $(TB_DIR)/obj/sf_model.o $(TB_DIR)/obj/sf_rv.o $(TB_DIR)/obj/sf_regs_main.o \
	  $(TB_DIR)/obj/sf_regs_edge.o

# -----------------------------------------------------------------------------
# Simulators, one per build
# -----------------------------------------------------------------------------
# The simulator's own makefile does not relink when only the model library
# changed, so the old binary is removed first.
TB_RTL        = $(wildcard rtl/*/*.sv rtl/*.f dv/bind/*.sv) $(TB_COV)

$(foreach build,$(BUILDS),$(TB_DIR)/top_$(build)/Vtb_top): $(TB_DIR)/top_%/Vtb_top: $(TB_DIR)/libsfm.a $(TB_SV) $(TB_SVH) $(TB_RTL) $(TB_WAIVERS) dv/tb/top.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(@D) $(TB_WAIVERS) -f rtl/sf_$*.f $(TB_CHECKERS) $(TB_SV) \
	  $(abspath $(TB_DIR)/libsfm.a) -LDFLAGS -lm > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }
	@rm -f $@
	$(VL_DRY)$(MAKE) -C $(@D) -f Vtb_top.mk $(TB_OPT) $(call VL_LOG,$(@D)/build.log)

top-sim-main: $(TB_DIR)/top_main/Vtb_top
top-sim-edge: $(TB_DIR)/top_edge/Vtb_top

# -----------------------------------------------------------------------------
# Tests, TOP_FILTER=regex runs a subset
# -----------------------------------------------------------------------------
TOP_RUN = dv/scripts/sf_run_top.sh $* $(TB_DIR)/top_$*/Vtb_top $(PROG_DIR) $(TB_DIR)/top_$*/logs \
          $(TB_KNOWN) $(TB_LISTS)

test-top-main test-top-edge: test-top-%: programs $(TB_DIR)/top_%/Vtb_top
	@mkdir -p $(TB_DIR)/top_$*/logs
	$(TOP_RUN)

# Same suites on a simulator and programs built before. With nothing left to
# build, make starts them at once instead of after every other ready target,
# and the runner fails a test whose simulator or trace is missing.
.PHONY: top-run-main top-run-edge
top-run-main top-run-edge: top-run-%:
	@mkdir -p $(TB_DIR)/top_$*/logs
	$(TOP_RUN)
