# =============================================================================
# syn.mk : unit and full-design synthesis, timing and layout
# =============================================================================

SYN_DIR        ?= $(BUILD_DIR)/syn
PNR_DIR        ?= $(BUILD_DIR)/pnr
SYN_CLOCK_PS   := 2500
SYN_CORNER     := slow (RVT SS, 0.63 V, 100 C, NLDM)
SYN_UNITS      := thread_sel rat freelist ckpt dispatch rob iq iq_loop busy replay cfg
STA            ?= sta

# Packages, interfaces and units of the main build, without the top
SYN_RTL        := $(filter-out rtl/top/sf_engine.sv,$(shell grep -v '^//' rtl/sf_main.f))

# Slow-corner RVT libraries, unpacked once
SYN_LIB_DIR    := $(SYN_DIR)/lib
SYN_LIB_NAMES  := asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120 \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123
SYN_LIBS       := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_LIB_NAMES)))
SYN_DFF_LIB    := $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# End flops of the wakeup-select loop, a regular expression on flop names
SYN_LOOP_TO_sf_iq   := u_src\.ready_q\[
SYN_LOOP_FROM_sf_iq :=
SYN_LOOP_TO_sf_iq_loop   := u_src\.ready_q\[
SYN_LOOP_FROM_sf_iq_loop :=

.PHONY: synth synth-unit pnr $(addprefix synth-,$(SYN_UNITS)) syn-check-flow

syn-check-flow:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -d "$(FLOW_HOME)/platforms/asap7/lib" || { echo "synth: no asap7 platform under FLOW_HOME" >&2; exit 1; }
	@command -v yosys >/dev/null || { echo "synth: yosys not found" >&2; exit 1; }
	@command -v $(STA) >/dev/null || { echo "synth: $(STA) not found" >&2; exit 1; }

$(SYN_LIB_DIR)/%.lib: | syn-check-flow
	@mkdir -p $(@D)
	@src=$(FLOW_HOME)/platforms/asap7/lib/NLDM/$*.lib; \
	if [ -f $$src.gz ]; then zcat $$src.gz > $@.tmp; else cp $$src $@.tmp; fi; \
	mv $@.tmp $@

# -----------------------------------------------------------------------------
# One unit alone, or the whole engine
# -----------------------------------------------------------------------------
# A unit whose ports are interface modports is read through its wrapper.
SYN_TOP = $(if $(wildcard syn/$(UNIT)_syn_top.sv),$(UNIT)_syn_top,$(UNIT))
SYN_SRC = $(if $(filter sf_engine,$(UNIT)),$(SYN_RTL) rtl/top/sf_engine.sv,\
            $(SYN_RTL) $(wildcard syn/$(UNIT)_syn_top.sv))

synth-unit: syn-check-flow $(SYN_LIBS)
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<module>" >&2; exit 1; }
	@rm -rf $(SYN_DIR)/$(UNIT) && mkdir -p $(SYN_DIR)/$(UNIT)
	@echo "synth: $(UNIT) (top $(SYN_TOP))"
	@TMPDIR=/tmp SYN_TOP=$(SYN_TOP) SYN_OUT=$(SYN_DIR)/$(UNIT) \
	  SYN_SOURCES="$(SYN_SRC)" SYN_LIBS="$(SYN_LIBS)" SYN_DFF_LIB=$(SYN_DFF_LIB) \
	  SYN_DELAY_PS=$(SYN_CLOCK_PS) \
	  yosys -q -l $(SYN_DIR)/$(UNIT)/yosys.log -c syn/sf_synth.tcl >/dev/null || \
	  { echo "synth: yosys failed, see $(SYN_DIR)/$(UNIT)/yosys.log" >&2; \
	    grep -m5 -iE '^(error|.*error:)' $(SYN_DIR)/$(UNIT)/yosys.log >&2; exit 1; }
	@if [ -s $(SYN_DIR)/$(UNIT)/latches.txt ]; then \
	  echo "synth: $(UNIT) infers latches:" >&2; cat $(SYN_DIR)/$(UNIT)/latches.txt >&2; exit 1; fi
	@if grep -qi 'logic loop' $(SYN_DIR)/$(UNIT)/check.txt; then \
	  echo "synth: $(UNIT) has a combinational loop:" >&2; \
	  grep -i -A3 'logic loop' $(SYN_DIR)/$(UNIT)/check.txt >&2; exit 1; fi
	@TMPDIR=/tmp STA_TOP=$(SYN_TOP) STA_UNIT=$(UNIT) STA_OUT=$(SYN_DIR)/$(UNIT) \
	  STA_LIBS="$(SYN_LIBS)" STA_SDC=syn/sf_unit.sdc STA_CORNER="$(SYN_CORNER)" \
	  STA_LOOP_TO='$(SYN_LOOP_TO_$(UNIT))' STA_LOOP_FROM='$(SYN_LOOP_FROM_$(UNIT))' \
	  $(STA) -no_init -no_splash -exit syn/sf_sta.tcl > $(SYN_DIR)/$(UNIT)/sta.log 2>&1 || \
	  { echo "synth: sta failed, see $(SYN_DIR)/$(UNIT)/sta.log" >&2; tail -5 $(SYN_DIR)/$(UNIT)/sta.log >&2; exit 1; }
	@grep -q '^worst setup slack' $(SYN_DIR)/$(UNIT)/report.txt || \
	  { echo "synth: no setup result in $(SYN_DIR)/$(UNIT)/report.txt" >&2; exit 1; }
	@if [ -n '$(SYN_LOOP_TO_$(UNIT))' ]; then grep -q '^wakeup-select loop' $(SYN_DIR)/$(UNIT)/report.txt || \
	  { echo "synth: no loop result in $(SYN_DIR)/$(UNIT)/report.txt" >&2; exit 1; }; fi
	@sed -n '/^worst setup path/q;p' $(SYN_DIR)/$(UNIT)/report.txt

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@$(MAKE) --no-print-directory synth-unit UNIT=sf_$*

synth:
	@$(MAKE) --no-print-directory synth-unit UNIT=sf_engine

# -----------------------------------------------------------------------------
# Layout, one unit at a time
# -----------------------------------------------------------------------------
pnr: syn-check-flow
	@test -n "$(UNIT)" || { echo "pnr: set UNIT=<module>" >&2; exit 1; }
	@mkdir -p $(PNR_DIR)/$(UNIT)
	TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) --no-print-directory \
	  DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
	  SF_ROOT=$(CURDIR) SF_UNIT=$(UNIT) SF_TOP=$(SYN_TOP) \
	  SF_SOURCES="$(addprefix $(CURDIR)/,$(SYN_SRC))" \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(UNIT))
