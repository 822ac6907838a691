# =============================================================================
# Makefile : lint, test, elaboration, model and synthesis entry points
# =============================================================================

SHELL      := /bin/bash
BUILDS     := main edge
BUILD_DIR  ?= build
NPROC      := $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

.PHONY: all lint elab test model synth pnr mutants programs clean
all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/sf_$*.f --top-module sf_engine
	$(SLANG) -q -f rtl/sf_$*.f --top sf_engine -Wunassigned-variable -Werror

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	scripts/elab.sh $* $(BUILD_DIR)/elab

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_TESTS :=
TOP_TESTS  :=
-include dv/unit/*/unit.mk
-include dv/tb/top.mk

test: $(UNIT_TESTS) $(TOP_TESTS)
	@echo "all tests passed: $(UNIT_TESTS) $(TOP_TESTS)"

# -----------------------------------------------------------------------------
# Outside CI
# -----------------------------------------------------------------------------
-include model/model.mk
-include syn/syn.mk
-include scripts/mutants.mk

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# Continuous integration: the README's test command
# -----------------------------------------------------------------------------
.PHONY: ci
CI_JOBS := $(shell n=$$(( $(NPROC) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)

ci:
	$(MAKE) lint
	TOP_JOBS=$(CI_JOBS) $(MAKE) -j$(CI_JOBS) --output-sync=target test
	$(MAKE) -j2 --output-sync=target elab
	$(MAKE) mutants-ci
