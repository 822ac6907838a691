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

# -----------------------------------------------------------------------------
# Simulator builds
# -----------------------------------------------------------------------------
# Verilator writes each simulator's C++ and makefile, and the recipe compiles
# them with a recursive make, so that every build shares this make's job slots.
VL_SIM     := --main --exe --timing

# A dry run (make -n) still runs every line that calls make, but a simulator's
# makefile only exists once Verilator has run, so there the compile is skipped.
VL_DRY     := $(if $(findstring n,$(firstword -$(MAKEFLAGS))),: ,)
VL_LOG      = $(if $(VL_DRY),,>> $(1) 2>&1 || { tail -40 $(1); exit 1; })

# One compiler cache serves every build, the mutant copies included. It only
# saves time, so a machine without ccache builds the same objects anyway.
OBJCACHE   ?= $(shell command -v ccache)
export OBJCACHE
ifneq ($(OBJCACHE),)
export CCACHE_DIR      ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_MAXSIZE  ?= 4G
export CCACHE_NOHASHDIR = true
endif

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
include dv/cov/cov.mk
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
-include dv/formal/formal.mk

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# Continuous integration: the README's test command
# -----------------------------------------------------------------------------
# Lint, elaboration and every test run under one make, sized from nproc, with
# the longest jobs named first so that they start first. Each top-level suite
# runs half as many tests at once as there are processors. The simulators are
# built with coverage in a folder of their own, so that the one test run also
# gives the coverage report. The proofs take job slots beside them.
.PHONY: ci ci-checks
CI_JOBS  := $(NPROC)
TOP_HALF := $(shell n=$$(( $(NPROC) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)

ci:
	rm -rf $(COV_BUILD)/cov-data $(COV_BUILD)/cov-report $(COV_BUILD)/dv/top_*/logs
	TOP_JOBS=$(TOP_HALF) $(MAKE) -j$(CI_JOBS) -k --output-sync=target COVERAGE=1 \
	  BUILD_DIR=$(COV_BUILD) ci-checks
	$(MAKE) COVERAGE=1 BUILD_DIR=$(COV_BUILD) coverage-report
	$(MAKE) mutants-ci

ci-checks: elab-main top-sim-main top-sim-edge elab-edge lint test formal
