# =============================================================================
# cov.mk : line, branch and cover-point coverage of the suites
# =============================================================================

COVERAGE       ?= 0
COV_BUILD      := $(BUILD_DIR)/cov
COV_DATA        = $(abspath $(BUILD_DIR))/cov-data
COV_OUT         = $(BUILD_DIR)/cov-report
COV_EXCLUSIONS := dv/cov/exclusions.list
COV_KNOWN      := dv/cov/known_shortfalls.list
COV_TARGET     := 90

# -----------------------------------------------------------------------------
# Instrumented simulators
# -----------------------------------------------------------------------------
# With COVERAGE=1 every unit and top-level simulator is built with line,
# branch and user coverage of the RTL, and the top-level testbench gets the
# cover points. A simulation loop of the project's own writes one file per
# run into the folder of its test target, so that parallel runs never share
# a file. It names the model class from the simulator makefile, which is why
# the make reference is passed through unexpanded.
ifeq ($(COVERAGE),1)
VL_SIM := --cc --exe --timing --coverage-line --coverage-user \
          -CFLAGS -DSF_COV_MODEL='$$(VM_PREFIX)' $(abspath dv/cov/sf_cov_main.cpp) \
          $(abspath dv/cov/sf_cov.vlt)
TB_COV := $(wildcard dv/cov/*.sv)
$(shell mkdir -p $(COV_DATA))
test-%: export SF_COV_DIR = $(COV_DATA)/$@
top-run-%: export SF_COV_DIR = $(COV_DATA)/test-top-$*
$(foreach build,$(BUILDS),$(BUILD_DIR)/dv/top_$(build)/Vtb_top): \
  dv/cov/sf_cov.vlt dv/cov/sf_cov_main.cpp dv/cov/cov.mk
endif

# Every suite of both builds leaves data in its own folder
COV_RUNS = $(foreach unit,$(UNIT_TESTS),$(unit)-main $(unit)-edge) $(TOP_TESTS)

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# make coverage builds and runs every suite instrumented in a folder of its
# own and reports. coverage-report reads the data of an instrumented run
# made before, as CI does after its test run.
.PHONY: coverage coverage-report

coverage:
	rm -rf $(COV_BUILD)/cov-data $(COV_BUILD)/cov-report $(COV_BUILD)/dv/top_*/logs
	status=0; \
	$(MAKE) -k COVERAGE=1 BUILD_DIR=$(COV_BUILD) test || status=1; \
	$(MAKE) COVERAGE=1 BUILD_DIR=$(COV_BUILD) coverage-report || status=1; \
	exit $$status

coverage-report:
	@mkdir -p $(COV_OUT)
	python3 dv/cov/sf_cov_report.py --data $(COV_DATA) --exclusions $(COV_EXCLUSIONS) --known $(COV_KNOWN) \
	  --target $(COV_TARGET) --out $(COV_OUT) --runs $(COV_RUNS) \
	  --logs $(foreach build,$(BUILDS),test-top-$(build)=$(BUILD_DIR)/dv/top_$(build)/logs)
