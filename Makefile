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
# VL_WARN=-Wno-fatal lets a build finish with warnings. Only the mutant
# copies use it, because a fault can leave a width warning behind.
VL_WARN    ?=

# Verilator writes each simulator's C++ and makefile, and the recipe compiles
# them with a recursive make, so that every build shares this make's job slots.
VL_SIM     := --main --exe --timing $(VL_WARN)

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

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/sf_$*.f --top-module sf_engine
	$(SLANG) -q -f rtl/sf_$*.f --top sf_engine -Wunassigned-variable -Werror

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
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
# Models, synthesis, mutants and proofs
# -----------------------------------------------------------------------------
-include model/model.mk
-include syn/syn.mk
-include scripts/mutants.mk
-include dv/formal/formal.mk

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# Continuous integration and regression
# -----------------------------------------------------------------------------
# make ci is the README's test command. Lint, elaboration, the proofs, the
# unit tests and the top-level tests of dv/tb/ci_tests.list run under make
# sized from nproc. The simulators and the test programs are built first and
# on their own, because make starts a target whose prerequisites were still
# being built only after every other target it could start, which left the
# two longest jobs, the top-level suites, to the end. Each suite runs half as
# many tests at once as there are processors, because both suites run side by
# side and the proofs have a wall-clock limit of their own.
#
# make regress runs every top-level test of both builds with simulators built
# for coverage in a folder of their own, so that the same run gives the
# coverage report, and then the mutants.
.PHONY: ci ci-build ci-checks regress
CI_JOBS   := $(NPROC)
TOP_HALF  := $(shell n=$$(( $(NPROC) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)
CI_TESTS  := dv/tb/ci_tests.list
CI_BUILD  := top-sim-main top-sim-edge programs
CI_CHECKS := top-run-main top-run-edge elab lint $(UNIT_TESTS) formal

ci:
	rm -rf $(BUILD_DIR)/dv/top_*/logs
	@status=0; \
	$(MAKE) -j$(CI_JOBS) -k --output-sync=target ci-build || status=1; \
	TOP_SELECT=$(CI_TESTS) TOP_JOBS=$(TOP_HALF) $(MAKE) -j$(CI_JOBS) -k --output-sync=target \
	  ci-checks || status=1; \
	summary=$$(cat $(foreach build,$(BUILDS),$(BUILD_DIR)/dv/top_$(build)/logs/summary) \
	  2>/dev/null | paste -sd ';' - | sed 's/;/; /g'); \
	if [ -n "$(VL_DRY)" ]; then \
	  echo "ci: dry run, nothing was checked"; \
	elif [ $$status -eq 0 ]; then \
	  echo "ci: passed, lint, elab, formal, unit tests, $$summary"; \
	else \
	  echo "ci: FAILED, see the messages above; $${summary:-no top-level summary}"; \
	fi; \
	exit $$status

ci-build: $(CI_BUILD)
ci-checks: $(CI_CHECKS)

regress:
	rm -rf $(COV_BUILD)/cov-data $(COV_BUILD)/cov-report $(COV_BUILD)/dv/top_*/logs
	@status=0; failed=""; \
	$(MAKE) -j$(CI_JOBS) -k --output-sync=target COVERAGE=1 BUILD_DIR=$(COV_BUILD) \
	  ci-build || { status=1; failed+=" build"; }; \
	TOP_JOBS=$(TOP_HALF) $(MAKE) -j$(CI_JOBS) -k --output-sync=target COVERAGE=1 \
	  BUILD_DIR=$(COV_BUILD) top-run-main top-run-edge $(UNIT_TESTS) || { status=1; failed+=" tests"; }; \
	$(MAKE) COVERAGE=1 BUILD_DIR=$(COV_BUILD) coverage-report || { status=1; failed+=" coverage"; }; \
	$(MAKE) mutants-ci || { status=1; failed+=" mutants"; }; \
	summary=$$(cat $(foreach build,$(BUILDS),$(COV_BUILD)/dv/top_$(build)/logs/summary) \
	  2>/dev/null | paste -sd ';' - | sed 's/;/; /g'); \
	if [ -n "$(VL_DRY)" ]; then \
	  echo "regress: dry run, nothing was checked"; \
	elif [ $$status -eq 0 ]; then \
	  echo "regress: passed, unit tests, $$summary, coverage report, mutants"; \
	else \
	  echo "regress: FAILED in$$failed; $${summary:-no top-level summary}"; \
	fi; \
	exit $$status
