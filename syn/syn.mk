# =============================================================================
# syn.mk : unit and whole-engine synthesis, timing and layout
# =============================================================================

SYN_DIR        ?= $(BUILD_DIR)/syn
PNR_DIR        ?= $(BUILD_DIR)/pnr
SYN_CLOCK_PS   := 2500
SYN_CORNER     := slow (RVT SS, 0.63 V, 100 C, NLDM)
SYN_UNITS      := thread_sel rat freelist ckpt dispatch rob iq iq_loop busy replay cfg
SYN_CORES      ?= 2
STA            ?= sta

# Build whose sizes are synthesized: main, edge or the reduced layout build
SYN_BUILD      ?= main

# Packages, interfaces and units of the build, without the top
SYN_RTL         = $(filter-out rtl/top/sf_engine.sv,$(shell grep -v '^//' rtl/sf_$(SYN_BUILD).f))

# Slow-corner RVT libraries of the platform's WC corner, unpacked for OpenSTA
SYN_LIB_DIR    := $(SYN_DIR)/lib
SYN_LIB_NAMES  := asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120 \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123
SYN_LIBS       := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_LIB_NAMES)))

# Ready flops of queued sources, start and end of the wakeup-select loop
SYN_LOOP_TO_sf_iq        := u_src[./]ready_q\[
SYN_LOOP_FROM_sf_iq      := u_src[./]ready_q\[
SYN_LOOP_TO_sf_iq_loop   := u_src[./]ready_q\[
SYN_LOOP_FROM_sf_iq_loop := u_src[./]ready_q\[
SYN_LOOP_SIDE_sf_iq      := u_queue[./](issued_r|valid_r)\[
SYN_LOOP_SIDE_sf_iq_loop := u_queue[./](issued_r|valid_r)\[

# Layout utilization of a unit whose die is set by its port count. The pin
# slots grow with the die edge, so the 3,264 ports of the reduced dispatch
# unit need about 24%, and 20% leaves the margin that the replay unit places at.
PNR_UTIL_sf_replay   := 20
PNR_UTIL_sf_dispatch := 20

# Hold buffers of the checkpoint store, whose flops capture inputs through a
# mux and so need about 22% of the cells as hold buffers once the clock tree
# is built (Implementation Data Sheet, section 10)
PNR_HOLD_sf_ckpt := 40

# Hierarchical mapping everywhere, because flat mapping of the larger units
# does not finish in reasonable time
SYN_HIERARCHICAL ?= 1

# Wall-clock limit of the synthesis step in seconds, none when empty. A run
# stopped by it fails and leaves its flow log for inspection. Each line of the
# flow log starts with the seconds since the start of the run, so the time of
# every pass and of every abc call can be read from it.
SYN_TIME_LIMIT ?=

.PHONY: synth synth-unit syn-time pnr pnr-check gl-reset $(addprefix synth-,$(SYN_UNITS)) syn-check-flow

syn-check-flow:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: no flow Makefile under FLOW_HOME" >&2; exit 1; }
	@test -d "$(FLOW_HOME)/platforms/asap7/lib" || { echo "synth: no asap7 platform under FLOW_HOME" >&2; exit 1; }
	@command -v $(STA) >/dev/null || { echo "synth: $(STA) not found" >&2; exit 1; }

# Two runs may unpack the same library at once, so each writes its own copy.
$(SYN_LIB_DIR)/%.lib: | syn-check-flow
	@mkdir -p $(@D)
	@src=$(FLOW_HOME)/platforms/asap7/lib/NLDM/$*.lib; \
	tmp=$@.$$$$.tmp; \
	if [ -f $$src.gz ]; then zcat $$src.gz > $$tmp; else cp $$src $$tmp; fi; \
	mv $$tmp $@

# -----------------------------------------------------------------------------
# One unit alone, or the whole engine
# -----------------------------------------------------------------------------
# A unit whose ports are interface modports is read through its wrapper.
SYN_TOP  = $(if $(wildcard syn/$(UNIT)_syn_top.sv),$(UNIT)_syn_top,$(UNIT))
SYN_SRC  = $(if $(filter sf_engine,$(UNIT)),$(SYN_RTL) rtl/top/sf_engine.sv,\
             $(SYN_RTL) $(wildcard syn/$(UNIT)_syn_top.sv))
SYN_SDC  = $(if $(filter sf_engine,$(UNIT)),syn/sf_engine.sdc,syn/sf_unit.sdc)
PNR_SDC  = $(if $(filter sf_engine,$(UNIT)),syn/sf_engine.sdc,syn/orfs/constraint.sdc)
SYN_TAG  = $(if $(filter main,$(SYN_BUILD)),$(UNIT),$(SYN_BUILD)/$(UNIT))
SYN_WORK = $(abspath $(SYN_DIR)/$(SYN_TAG))
SYN_BASE = asap7/$(UNIT)/base
SYN_NET  = $(SYN_WORK)/results/$(SYN_BASE)/1_2_yosys.v

SYN_FLOW_VARS = DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
  SF_ROOT=$(CURDIR) SF_UNIT=$(UNIT) SF_TOP=$(SYN_TOP) \
  SF_SOURCES="$(addprefix $(CURDIR)/,$(SYN_SRC))" \
  SDC_FILE=$(CURDIR)/$(SYN_SDC) \
  SYNTH_HIERARCHICAL=$(SYN_HIERARCHICAL) NUM_CORES=$(SYN_CORES) \
  WORK_HOME=$(SYN_WORK)

SYN_LIMIT_CMD = $(if $(strip $(SYN_TIME_LIMIT)),timeout -k 60 $(SYN_TIME_LIMIT))

# The flow is called through a variable, so that a dry run of a synthesis
# target prints the call instead of running the flow's own dry run.
SYN_FLOW_MAKE = $(MAKE) -C $(FLOW_HOME) --no-print-directory

synth-unit: syn-check-flow $(SYN_LIBS)
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<module>" >&2; exit 1; }
	@rm -rf $(SYN_WORK) && mkdir -p $(SYN_WORK)
	@echo "synth: $(UNIT) (top $(SYN_TOP), flow synthesis step)"
	@set -o pipefail; start=$$(date +%s); status=0; \
	TMPDIR=/tmp $(SYN_LIMIT_CMD) $(SYN_FLOW_MAKE) $(SYN_FLOW_VARS) synth 2>&1 | \
	  while IFS= read -r line; do printf '%6d %s\n' $$(( SECONDS )) "$$line"; done \
	  > $(SYN_WORK)/flow.log || status=$$?; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo "synth: $(UNIT) stopped at the limit of $(SYN_TIME_LIMIT) s, see $(SYN_WORK)/flow.log" >&2; \
	  grep -E '^ *[0-9]+ [0-9.]+ (Executing|Extracting)' $(SYN_WORK)/flow.log | tail -1 >&2; exit 1; fi; \
	if [ $$status -ne 0 ]; then \
	  echo "synth: flow synthesis failed, see $(SYN_WORK)/flow.log" >&2; \
	  grep -m5 -iE '^ *[0-9]+ (error|.*error:)' $(SYN_WORK)/flow.log >&2; exit 1; fi; \
	echo $$(( $$(date +%s) - start )) > $(SYN_WORK)/synth_seconds
	@test -s $(SYN_NET) || { echo "synth: no netlist $(SYN_NET)" >&2; exit 1; }
	@stat=$(SYN_WORK)/reports/$(SYN_BASE)/synth_stat.txt; \
	test -s $$stat || { echo "synth: no cell statistics $$stat" >&2; exit 1; }; \
	if grep -qE 'D[HL]Lx[0-9]' $$stat; then \
	  echo "synth: $(UNIT) infers latches:" >&2; grep -E 'D[HL]Lx[0-9]' $$stat >&2; exit 1; fi
	@if grep -qi 'logic loop' $(SYN_WORK)/reports/$(SYN_BASE)/synth_check.txt; then \
	  echo "synth: $(UNIT) has a combinational loop:" >&2; \
	  grep -i -A3 'logic loop' $(SYN_WORK)/reports/$(SYN_BASE)/synth_check.txt >&2; exit 1; fi
	@$(MAKE) --no-print-directory syn-time UNIT=$(UNIT) SYN_BUILD=$(SYN_BUILD)

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@$(MAKE) --no-print-directory synth-unit UNIT=sf_$*

# -----------------------------------------------------------------------------
# Whole engine, bottom up
# -----------------------------------------------------------------------------
# Each part elaborates the whole engine, keeps one unit and turns the others
# into black boxes (syn/sf_part.tcl), so that every part's netlist links under
# the same sf_engine. The part "top" holds the logic of sf_engine alone.
# Parts are listed longest first, because make starts them in that order.
ENG_UNITS      := busy iq rob thread_sel freelist rat dispatch ckpt cfg replay
ENG_PARTS      := $(addprefix sf_,$(ENG_UNITS)) top
ENG_DIR         = $(abspath $(SYN_DIR)/engine_$(SYN_BUILD))
ENG_RTL         = $(addprefix $(CURDIR)/,$(shell grep -v '^//' rtl/sf_$(SYN_BUILD).f))
ENG_LIMIT      ?= $(or $(SYN_TIME_LIMIT),3600)

# Parallel parts, from the cores and the memory available now. A part holds
# the elaborated engine (about 1.2 GB) besides its own unit.
SYN_JOB_GB     ?= 6
SYN_JOBS       ?= $(shell cores=$$(( $$(nproc) / $(SYN_CORES) )); \
                    mem=$$(( $$(awk '/^MemAvailable/ {print int($$2 / 1048576)}' /proc/meminfo) / $(SYN_JOB_GB) )); \
                    jobs=$$(( cores < mem ? cores : mem )); echo $$(( jobs > 0 ? jobs : 1 )))

# The move-elimination count path of RN2: instance of the launching flops,
# pins it passes in order and instance of the capturing flops. It is a named
# path, which only the main build has (MOVE_ELIM)
ENG_CHAIN_NAME := move-elimination count
ENG_CHAIN       = $(if $(filter main,$(SYN_BUILD)),u_rat u_freelist:rename.rc_tag u_rat:rename.rc_extra u_freelist:rename.alloc_ u_freelist)

ENG_PART_DIR   = $(ENG_DIR)/$(PART)
ENG_NET_OF     = $(ENG_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
ENG_PART_NET   = $(call ENG_NET_OF,$(PART))
ENG_PART_STAT  = $(ENG_PART_DIR)/reports/asap7/$(PART)/base/synth_stat.txt

ENG_FLOW_VARS = DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
  SF_ROOT=$(CURDIR) SF_UNIT=$(PART) SF_TOP=sf_engine \
  SF_SOURCES="$(ENG_RTL)" \
  SDC_FILE=$(CURDIR)/syn/sf_engine.sdc \
  SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/sf_part.tcl \
  SF_PART=$(PART) SF_ENGINE_UNITS="$(ENG_UNITS)" \
  SYNTH_HIERARCHICAL=$(SYN_HIERARCHICAL) NUM_CORES=$(SYN_CORES) \
  WORK_HOME=$(ENG_PART_DIR)

.PHONY: synth-edge eng-parts eng-part eng-part-time eng-time eng-report $(addprefix eng-part-,$(ENG_PARTS))

synth:
	@rm -rf $(ENG_DIR) && mkdir -p $(ENG_DIR)
	@echo "synth: $(SYN_BUILD) build bottom up, $(SYN_JOBS) parts at a time, $(ENG_LIMIT) s limit each"
	@date +%s > $(ENG_DIR)/start_seconds
	@$(MAKE) --no-print-directory -k -j$(SYN_JOBS) eng-parts || true
	@$(MAKE) --no-print-directory eng-time || true
	@$(MAKE) --no-print-directory eng-report

synth-edge:
	@$(MAKE) --no-print-directory synth SYN_BUILD=edge

eng-parts: $(addprefix eng-part-,$(ENG_PARTS))

$(addprefix eng-part-,$(ENG_PARTS)): eng-part-%: syn-check-flow $(SYN_LIBS)
	@$(MAKE) --no-print-directory eng-part PART=$*

# One part: the flow's synthesis step, then the unit alone with the unit SDC.
# The part's status file says how it ended.
eng-part:
	@rm -rf $(ENG_PART_DIR) && mkdir -p $(ENG_PART_DIR)
	@echo "synth: $(SYN_BUILD) part $(PART) started"
	@set -o pipefail; start=$$(date +%s); status=0; \
	TMPDIR=/tmp timeout -k 60 $(ENG_LIMIT) $(SYN_FLOW_MAKE) $(ENG_FLOW_VARS) $(ENG_PART_NET) 2>&1 | \
	  while IFS= read -r line; do printf '%6d %s\n' $$(( SECONDS )) "$$line"; done \
	  > $(ENG_PART_DIR)/flow.log || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(ENG_PART_DIR)/synth_seconds; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo "stopped at the limit of $(ENG_LIMIT) s" > $(ENG_PART_DIR)/status; \
	  echo "synth: $(SYN_BUILD) part $(PART) stopped at the limit of $(ENG_LIMIT) s" >&2; exit 1; fi; \
	if [ $$status -ne 0 ] || [ ! -s $(ENG_PART_NET) ] || [ ! -s $(ENG_PART_STAT) ]; then \
	  echo "failed in synthesis" > $(ENG_PART_DIR)/status; \
	  echo "synth: $(SYN_BUILD) part $(PART) failed, see $(ENG_PART_DIR)/flow.log" >&2; exit 1; fi
	@if grep -qE 'D[HL]Lx[0-9]' $(ENG_PART_STAT); then \
	  echo "failed: latches" > $(ENG_PART_DIR)/status; \
	  echo "synth: $(SYN_BUILD) part $(PART) infers latches" >&2; exit 1; fi
	@if grep -qi 'logic loop' $(ENG_PART_DIR)/reports/asap7/$(PART)/base/synth_check.txt; then \
	  echo "failed: combinational loop" > $(ENG_PART_DIR)/status; \
	  echo "synth: $(SYN_BUILD) part $(PART) has a combinational loop" >&2; exit 1; fi
	@if [ "$(PART)" != top ]; then $(MAKE) --no-print-directory eng-part-time PART=$(PART); fi
	@echo finished > $(ENG_PART_DIR)/status
	@echo "synth: $(SYN_BUILD) part $(PART) finished in $$(cat $(ENG_PART_DIR)/synth_seconds) s"

# A line that calls make runs in a dry run as well, so the status files are
# written only by lines without one.
eng-part-time:
	@TMPDIR=/tmp STA_TOP=$(PART) STA_UNIT=$(PART) STA_OUT=$(ENG_PART_DIR) STA_NETLIST=$(ENG_PART_NET) \
	  STA_LIBS="$(SYN_LIBS)" STA_SDC=syn/sf_unit.sdc STA_CORNER="$(SYN_CORNER)" \
	  STA_SYNTH_SECONDS=$$(cat $(ENG_PART_DIR)/synth_seconds) \
	  $(STA) -no_init -no_splash -exit syn/sf_sta.tcl > $(ENG_PART_DIR)/sta.log 2>&1 || \
	  { echo "failed in timing" > $(ENG_PART_DIR)/status; \
	    echo "synth: sta failed on $(PART), see $(ENG_PART_DIR)/sta.log" >&2; exit 1; }
	@if grep -E '^(Error|Warning)' $(ENG_PART_DIR)/sta.log | grep -qv '^Warning 1212:'; then \
	  echo "failed in timing" > $(ENG_PART_DIR)/status; \
	  echo "synth: sta reported problems on $(PART), see $(ENG_PART_DIR)/sta.log" >&2; exit 1; fi

# The engine netlist is the top part's sf_engine with every unit part's
# modules. A unit part's own copy of sf_engine is left out. With ENG_PARTIAL
# set, a unit whose part did not finish is linked as a black box, so that the
# paths between the other units can be read. Such a run fails like any other
# and is marked partial in the report.
ENG_PARTIAL ?=

eng-time: syn-check-flow $(SYN_LIBS)
	@rm -rf $(ENG_DIR)/engine && mkdir -p $(ENG_DIR)/engine
	@missing=; for part in $(ENG_PARTS); do grep -qx finished $(ENG_DIR)/$$part/status 2>/dev/null || \
	  missing="$$missing $$part"; done; \
	if [ -n "$$missing" ] && [ -z "$(ENG_PARTIAL)" ]; then \
	  echo "synth: parts$$missing did not finish, the engine is not timed" >&2; exit 1; fi; \
	case " $$missing " in *" top "*) echo "synth: the top part did not finish" >&2; exit 1;; esac; \
	echo $$missing > $(ENG_DIR)/engine/missing
	@cp $(call ENG_NET_OF,top) $(ENG_DIR)/engine/engine.v
	@for unit in $(ENG_UNITS); do grep -qx finished $(ENG_DIR)/sf_$$unit/status 2>/dev/null || continue; \
	  awk '/^module sf_engine[ (]/ {skip = 1} !skip {print} skip && /^endmodule/ {skip = 0}' \
	    $(call ENG_NET_OF,sf_$$unit) >> $(ENG_DIR)/engine/engine.v; done
	@for part in $(ENG_PARTS); do grep -qx finished $(ENG_DIR)/$$part/status 2>/dev/null && \
	  cat $(ENG_DIR)/$$part/synth_seconds; done | awk '{sum += $$1} END {print sum}' > $(ENG_DIR)/engine/synth_seconds
	@TMPDIR=/tmp STA_TOP=sf_engine STA_UNIT=sf_engine STA_OUT=$(ENG_DIR)/engine \
	  STA_NETLIST=$(ENG_DIR)/engine/engine.v \
	  STA_LIBS="$(SYN_LIBS)" STA_SDC=syn/sf_engine.sdc STA_CORNER="$(SYN_CORNER)" \
	  STA_SYNTH_SECONDS=$$(cat $(ENG_DIR)/engine/synth_seconds) \
	  STA_CHAIN_NAME='$(ENG_CHAIN_NAME)' \
	  STA_CHAIN="$$(chain='$(ENG_CHAIN)'; for part in $$(cat $(ENG_DIR)/engine/missing); do \
	    case " $$chain " in *" u_$${part#sf_}"[:\ ]*) chain=;; esac; done; echo $$chain)" \
	  $(STA) -no_init -no_splash -exit syn/sf_sta.tcl > $(ENG_DIR)/engine/sta.log 2>&1 || \
	  { echo "synth: sta failed on the engine, see $(ENG_DIR)/engine/sta.log" >&2; exit 1; }
	@allowed='^Warning 1212:'; for part in $$(cat $(ENG_DIR)/engine/missing); do \
	  allowed="$$allowed|^Warning 198: .* module $$part not found"; done; \
	if grep -E '^(Error|Warning)' $(ENG_DIR)/engine/sta.log | grep -qvE "$$allowed"; then \
	  echo "synth: sta reported problems on the engine, see $(ENG_DIR)/engine/sta.log" >&2; exit 1; fi
	@if [ -n "$$(tr -d ' \n' < $(ENG_DIR)/engine/missing)" ]; then \
	  echo "partial, without $$(cat $(ENG_DIR)/engine/missing)" > $(ENG_DIR)/engine/status; \
	  echo "synth: engine timed without $$(cat $(ENG_DIR)/engine/missing), not a figure" >&2; exit 1; \
	else echo finished > $(ENG_DIR)/engine/status; fi

eng-report:
	@python3 scripts/syn_report.py --dir $(ENG_DIR) --build $(SYN_BUILD) \
	  --parts "$(ENG_PARTS)" $(if $(ENG_CHAIN),--chain '$(ENG_CHAIN_NAME)')

# Timing of the synthesized netlist alone. Warning 1212 is the ASAP7 libraries'
# own timing groups on output pins, which OpenSTA ignores.
syn-time: syn-check-flow $(SYN_LIBS)
	@test -n "$(UNIT)" || { echo "syn-time: set UNIT=<module>" >&2; exit 1; }
	@test -s $(SYN_NET) || { echo "syn-time: no netlist $(SYN_NET)" >&2; exit 1; }
	@test -s $(SYN_WORK)/synth_seconds || { echo "syn-time: no synthesis time in $(SYN_WORK)" >&2; exit 1; }
	@TMPDIR=/tmp STA_TOP=$(SYN_TOP) STA_UNIT=$(UNIT) STA_OUT=$(SYN_WORK) STA_NETLIST=$(SYN_NET) \
	  STA_LIBS="$(SYN_LIBS)" STA_SDC=$(SYN_SDC) STA_CORNER="$(SYN_CORNER)" \
	  STA_SYNTH_SECONDS=$$(cat $(SYN_WORK)/synth_seconds) \
	  STA_LOOP_TO='$(SYN_LOOP_TO_$(UNIT))' STA_LOOP_FROM='$(SYN_LOOP_FROM_$(UNIT))' \
	  STA_LOOP_SIDE='$(SYN_LOOP_SIDE_$(UNIT))' \
	  $(STA) -no_init -no_splash -exit syn/sf_sta.tcl > $(SYN_WORK)/sta.log 2>&1 || \
	  { echo "synth: sta failed, see $(SYN_WORK)/sta.log" >&2; tail -5 $(SYN_WORK)/sta.log >&2; exit 1; }
	@if grep -E '^(Error|Warning)' $(SYN_WORK)/sta.log | grep -qv '^Warning 1212:'; then \
	  echo "synth: sta reported problems, see $(SYN_WORK)/sta.log" >&2; \
	  grep -E '^(Error|Warning)' $(SYN_WORK)/sta.log | grep -v '^Warning 1212:' | head -5 >&2; exit 1; fi
	@for key in 'cells' 'flops' 'worst setup slack' 'setup in-to-reg' 'setup reg-to-out' \
	            'setup reg-to-reg' 'setup in-to-out' 'synthesis time' 'timing time'; do \
	  grep -q "^$$key " $(SYN_WORK)/report.txt || \
	    { echo "synth: no '$$key' line in $(SYN_WORK)/report.txt" >&2; exit 1; }; done
	@if [ -n '$(SYN_LOOP_TO_$(UNIT))' ]; then grep -q '^wakeup-select loop ' $(SYN_WORK)/report.txt || \
	  { echo "synth: no loop result in $(SYN_WORK)/report.txt" >&2; exit 1; }; fi
	@sed -n '/^worst setup path/q;p' $(SYN_WORK)/report.txt

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Every unit is laid out from the reduced layout build, because the engine and
# its larger units are far past the size that the stock flow routes on one
# machine. PNR_BUILD=main (or SYN_BUILD on the command line) lays out the
# unit of another build. Without UNIT, make pnr lays out every unit.
PNR_BUILD ?= $(if $(filter command line,$(origin SYN_BUILD)),$(SYN_BUILD),small)
PNR_UNITS := sf_replay sf_dispatch sf_cfg sf_freelist sf_ckpt sf_rat sf_thread_sel sf_busy sf_iq sf_rob

PNR_WORK = $(abspath $(PNR_DIR)/$(SYN_TAG))
PNR_ALL  = $(abspath $(PNR_DIR)/$(if $(filter main,$(PNR_BUILD)),,$(PNR_BUILD)/))

PNR_FLOW_VARS = DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
  SF_ROOT=$(CURDIR) SF_UNIT=$(UNIT) SF_TOP=$(SYN_TOP) \
  SF_SOURCES="$(addprefix $(CURDIR)/,$(SYN_SRC))" \
  SDC_FILE=$(CURDIR)/$(PNR_SDC) \
  SYNTH_HIERARCHICAL=$(SYN_HIERARCHICAL) NUM_CORES=$(PNR_CORES) \
  $(if $(PNR_UTIL_$(UNIT)),SF_UTILIZATION=$(PNR_UTIL_$(UNIT))) \
  $(if $(PNR_HOLD_$(UNIT)),SF_HOLD_BUFFER_PERCENT=$(PNR_HOLD_$(UNIT))) \
  $(if $(PNR_CELL_PAD_$(UNIT)),SF_CELL_PAD=$(PNR_CELL_PAD_$(UNIT))) \
  WORK_HOME=$(PNR_WORK)

# Hold buffers allowed at the clock tree step in percent of the cells, the
# flow's 20% when empty
PNR_HOLD_BUFFERS ?=
PNR_HOLD_$(UNIT) ?= $(PNR_HOLD_BUFFERS)

# Wall-clock limit of one unit's layout run in seconds, none when empty
PNR_TIME_LIMIT ?=
PNR_LIMIT_CMD   = $(if $(strip $(PNR_TIME_LIMIT)),timeout -k 60 $(PNR_TIME_LIMIT))

# Units are started smallest first, so that the figures of the small units
# are in before the routers of the large ones take the memory.
# Units laid out at once, and the cores of each. The detailed router of the
# largest unit holds up to PNR_JOB_GB, so the job count follows the memory as
# well as the cores.
PNR_JOB_GB ?= 11
PNR_JOBS   ?= $(shell cores=$$(( $$(nproc) / 2 )); \
                mem=$$(( $$(awk '/^MemAvailable/ {print int($$2 / 1048576)}' /proc/meminfo) / $(PNR_JOB_GB) )); \
                jobs=$$(( cores < mem ? cores : mem )); echo $$(( jobs > 0 ? jobs : 1 )))
PNR_CORES  ?= $(if $(filter command line,$(origin SYN_CORES)),$(SYN_CORES),$(shell \
                cores=$$(( $$(nproc) / $(if $(UNIT),1,$(PNR_JOBS)) )); echo $$(( cores > 0 ? cores : 1 ))))

.PHONY: pnr pnr-unit pnr-units pnr-report $(addprefix pnr-unit-,$(PNR_UNITS))

pnr: syn-check-flow
	@if [ -n "$(UNIT)" ]; then \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT) SYN_BUILD=$(PNR_BUILD) PNR_CORES=$(PNR_CORES); \
	else \
	  echo "pnr: every unit of the $(PNR_BUILD) build, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"; \
	  mkdir -p $(PNR_ALL); date +%s > $(PNR_ALL)/start_seconds; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-units PNR_CORES=$(PNR_CORES) || true; \
	  $(MAKE) --no-print-directory pnr-report; \
	fi

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

$(addprefix pnr-unit-,$(PNR_UNITS)): pnr-unit-%: syn-check-flow
	@$(MAKE) --no-print-directory pnr-unit UNIT=$* SYN_BUILD=$(PNR_BUILD)

pnr-unit: syn-check-flow
	@test -n "$(UNIT)" || { echo "pnr: set UNIT=<module>" >&2; exit 1; }
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	@echo "pnr: $(UNIT) of the $(SYN_BUILD) build (top $(SYN_TOP)) started"
	@set -o pipefail; start=$$(date +%s); status=0; \
	TMPDIR=/tmp $(PNR_LIMIT_CMD) $(SYN_FLOW_MAKE) $(PNR_FLOW_VARS) finish 2>&1 | \
	  while IFS= read -r line; do printf '%6d %s\n' $$(( SECONDS )) "$$line"; done \
	  > $(PNR_WORK)/flow.log || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_WORK)/pnr_seconds; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo "pnr: $(UNIT) stopped at the limit of $(PNR_TIME_LIMIT) s, see $(PNR_WORK)/flow.log" >&2; exit 1; fi; \
	if [ $$status -ne 0 ]; then \
	  echo "pnr: $(UNIT) layout flow failed, see $(PNR_WORK)/flow.log" >&2; \
	  grep -m5 -E '\[ERROR' $(PNR_WORK)/flow.log >&2; exit 1; fi
	@$(MAKE) --no-print-directory pnr-check UNIT=$(UNIT) SYN_BUILD=$(SYN_BUILD)

# Figures and pass rule of a finished layout run
pnr-check:
	@test -n "$(UNIT)" || { echo "pnr-check: set UNIT=<module>" >&2; exit 1; }
	python3 scripts/pnr_check.py --work $(PNR_WORK) --unit $(UNIT) --top $(SYN_TOP)

# Figures of every unit, failing when a unit has none or fails its check
pnr-report:
	@python3 scripts/pnr_report.py --dir $(PNR_ALL) --build $(PNR_BUILD) --units "$(PNR_UNITS)"

# -----------------------------------------------------------------------------
# Gate level
# -----------------------------------------------------------------------------
# The netlist of one part of the bottom-up run (UNIT=sf_<unit>), or of the
# whole engine (UNIT=sf_engine), started from unknown flop values in Icarus.
GL_DIR    = $(abspath $(BUILD_DIR)/gl/$(SYN_BUILD)/$(UNIT))
GL_NET    = $(strip $(if $(filter sf_engine,$(UNIT)),$(ENG_DIR)/engine/engine.v,\
              $(ENG_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v))
GL_CELLS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
IVERILOG ?= iverilog
VVP      ?= vvp

gl-reset:
	@test -n "$(UNIT)" || { echo "gl-reset: set UNIT=<module>" >&2; exit 1; }
	@test -s "$(GL_NET)" || { echo "gl-reset: no netlist $(GL_NET), run make synth first" >&2; exit 1; }
	@test -n "$(GL_CELLS)" || { echo "gl-reset: no ASAP7 cell models under FLOW_HOME" >&2; exit 1; }
	@command -v $(IVERILOG) >/dev/null || { echo "gl-reset: $(IVERILOG) not found" >&2; exit 1; }
	@rm -rf $(GL_DIR) && mkdir -p $(GL_DIR)
	python3 dv/gl/gl_reset_tb.py --netlist $(GL_NET) --module $(UNIT) --out $(GL_DIR)/sf_gl_reset_tb.v
	$(IVERILOG) -g2012 -o $(GL_DIR)/sim -s sf_gl_reset_tb $(GL_DIR)/sf_gl_reset_tb.v $(GL_NET) $(GL_CELLS) \
	  > $(GL_DIR)/compile.log 2>&1 || { tail -20 $(GL_DIR)/compile.log >&2; exit 1; }
	$(VVP) -n $(GL_DIR)/sim > $(GL_DIR)/run.log 2>&1 || { tail -20 $(GL_DIR)/run.log >&2; exit 1; }
	@grep '^gl-reset:' $(GL_DIR)/run.log | tail -20
	@grep -q '^gl-reset: pass' $(GL_DIR)/run.log

# -----------------------------------------------------------------------------
# Gate level, one unit netlist under the top-level testbench
# -----------------------------------------------------------------------------
# The netlist of make synth-<unit> replaces the unit's RTL. A generated shim
# gives it the unit's own interface ports, and every checker bound to the unit
# that reads only its ports is kept. Every flop of the netlist and of the rest
# of the engine starts from a random value, with a fixed seed (GL_SEED) so
# that a run can be repeated. The generated netlist raises lint warnings of
# its own, so warnings do not stop this build.
GL_TOP_DIR     = $(abspath $(BUILD_DIR)/gl-top/$(SYN_BUILD)/$(UNIT))
GL_TOP_SIM     = $(GL_TOP_DIR)/obj/Vtb_top
GL_TOP_RTL     = $(filter-out rtl/units/$(UNIT).sv,$(shell grep -v '^//' rtl/sf_$(SYN_BUILD).f))
GL_TOP_VFLAGS  = $(TB_VFLAGS) -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique
GL_SEED       ?= 1

# A gate-level test runs several times slower than on the RTL, so it gets a
# longer wall-clock limit than the suites.
GL_TIME_LIMIT ?= 1800

# Named tests of each unit, TEST=<names> picks others
GL_TESTS_sf_replay := mt_miss10 mem_harsh mt_miss_flush
GL_TESTS_sf_cfg    := regs_map regs_errors regs_live regs_reset \
                      reconf_mode reconf_park reconf_off_drain reconf_fence reconf_irq
TEST          ?= $(GL_TESTS_$(UNIT))
GL_EMPTY      :=
GL_TOP_FILTER  = ^($(subst $(GL_EMPTY) $(GL_EMPTY),|,$(strip $(TEST))))$$

.PHONY: gl-top gl-top-sim gl-top-check

gl-top-check: syn-check-flow
	@test -n "$(UNIT)" || { echo "gl-top: set UNIT=<module>" >&2; exit 1; }
	@case "$(SYN_BUILD)" in main|edge) ;; *) echo "gl-top: no testbench for build $(SYN_BUILD)" >&2; exit 1;; esac
	@test -f rtl/units/$(UNIT).sv || { echo "gl-top: no RTL unit rtl/units/$(UNIT).sv" >&2; exit 1; }
	@test -f syn/$(UNIT)_syn_top.sv || { echo "gl-top: no synthesis wrapper syn/$(UNIT)_syn_top.sv" >&2; exit 1; }
	@test -s $(SYN_NET) || { echo "gl-top: no netlist $(SYN_NET), run make synth-unit UNIT=$(UNIT) first" >&2; exit 1; }
	@test -n "$(GL_CELLS)" || { echo "gl-top: no ASAP7 cell models under FLOW_HOME" >&2; exit 1; }
	@command -v $(VERILATOR) >/dev/null || { echo "gl-top: $(VERILATOR) not found" >&2; exit 1; }

# The simulator is rebuilt when the netlist, the RTL or the testbench changed.
# Its compile takes the job slots of this make (make -j4 gl-top).
$(GL_TOP_SIM): $(TB_DIR)/libsfm.a $(TB_SV) $(TB_SVH) $(TB_RTL) dv/tb/top.mk dv/gl/gl_shim.py \
               $(wildcard $(SYN_NET) syn/$(UNIT)_syn_top.sv) | gl-top-check
	@rm -rf $(GL_TOP_DIR)/src $(GL_TOP_DIR)/obj && mkdir -p $(GL_TOP_DIR)/src $(GL_TOP_DIR)/obj
	python3 dv/gl/gl_shim.py --unit $(UNIT) --rtl rtl/units/$(UNIT).sv \
	  --wrapper syn/$(UNIT)_syn_top.sv --top $(SYN_TOP) --netlist $(SYN_NET) \
	  --cells $(GL_CELLS) --binds $(wildcard dv/bind/*.sv) \
	  --out $(GL_TOP_DIR)/src/$(UNIT).sv --binds-out $(GL_TOP_DIR)/src/binds.f
	@cp $(SYN_NET) $(GL_TOP_DIR)/src/netlist.v
	$(VERILATOR) $(GL_TOP_VFLAGS) -Mdir $(GL_TOP_DIR)/obj $(GL_TOP_RTL) $(GL_TOP_DIR)/src/$(UNIT).sv \
	  $(GL_TOP_DIR)/src/netlist.v $(wildcard rtl/chk/*.sv) $$(cat $(GL_TOP_DIR)/src/binds.f) $(TB_SV) \
	  $(GL_CELLS) $(abspath $(TB_DIR)/libsfm.a) -LDFLAGS -lm > $(GL_TOP_DIR)/build.log 2>&1 || \
	  { tail -40 $(GL_TOP_DIR)/build.log; exit 1; }
	@rm -f $@
	$(VL_DRY)$(MAKE) -C $(GL_TOP_DIR)/obj -f Vtb_top.mk $(TB_OPT) $(call VL_LOG,$(GL_TOP_DIR)/build.log)

gl-top-sim: gl-top-check $(GL_TOP_SIM)

# A name that is in no test list fails here, because a filter that matches
# nothing would quietly run fewer tests.
gl-top: programs gl-top-sim
	@test -n "$(strip $(TEST))" || { echo "gl-top: no tests named for $(UNIT), set TEST=<names>" >&2; exit 1; }
	@for name in $(TEST); do awk '!/^#/ {print $$1}' $(TB_LISTS) | grep -qx "$$name" || \
	  { echo "gl-top: no test $$name in $(TB_LISTS)" >&2; exit 1; }; done
	@mkdir -p $(GL_TOP_DIR)/logs
	TOP_FILTER='$(GL_TOP_FILTER)' TOP_TIME_LIMIT=$(GL_TIME_LIMIT) \
	  TOP_ARGS='+verilator+rand+reset+2 +verilator+seed+$(GL_SEED) $(TOP_ARGS)' \
	  dv/scripts/sf_run_top.sh $(SYN_BUILD) $(GL_TOP_SIM) $(PROG_DIR) $(GL_TOP_DIR)/logs $(TB_KNOWN) $(TB_LISTS)

# The same reset check on the netlist of make synth-<unit>, whose top is the
# unit's synthesis wrapper
GL_UNIT_DIR = $(abspath $(BUILD_DIR)/gl-unit/$(SYN_BUILD)/$(UNIT))

.PHONY: gl-reset-unit

gl-reset-unit:
	@test -n "$(UNIT)" || { echo "gl-reset-unit: set UNIT=<module>" >&2; exit 1; }
	@test -s "$(SYN_NET)" || { echo "gl-reset-unit: no netlist $(SYN_NET), run make synth-unit UNIT=$(UNIT) first" >&2; exit 1; }
	@test -n "$(GL_CELLS)" || { echo "gl-reset-unit: no ASAP7 cell models under FLOW_HOME" >&2; exit 1; }
	@command -v $(IVERILOG) >/dev/null || { echo "gl-reset-unit: $(IVERILOG) not found" >&2; exit 1; }
	@rm -rf $(GL_UNIT_DIR) && mkdir -p $(GL_UNIT_DIR)
	python3 dv/gl/gl_reset_tb.py --netlist $(SYN_NET) --module $(SYN_TOP) --out $(GL_UNIT_DIR)/sf_gl_reset_tb.v
	$(IVERILOG) -g2012 -o $(GL_UNIT_DIR)/sim -s sf_gl_reset_tb $(GL_UNIT_DIR)/sf_gl_reset_tb.v $(SYN_NET) $(GL_CELLS) \
	  > $(GL_UNIT_DIR)/compile.log 2>&1 || { tail -20 $(GL_UNIT_DIR)/compile.log >&2; exit 1; }
	$(VVP) -n $(GL_UNIT_DIR)/sim > $(GL_UNIT_DIR)/run.log 2>&1 || { tail -20 $(GL_UNIT_DIR)/run.log >&2; exit 1; }
	@grep '^gl-reset:' $(GL_UNIT_DIR)/run.log | tail -20
	@grep -q '^gl-reset: pass' $(GL_UNIT_DIR)/run.log
