# =============================================================================
# mutants.mk : one-line RTL faults against the tests
# =============================================================================

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_COUNT ?= 30

.PHONY: mutants mutants-draw mutants-check mutants-relocate

# MUTANT_UNITS="iq rat" runs only the rows of those units
mutants:
	scripts/mutants.sh run $(MUTANT_TABLE)

# Adds rows to the table, never rewrites the rows already drawn.
# MUTANT_SINCE=<rev> draws from the lines changed since that revision only,
# and MUTANT_UNITS="iq cfg" from the files of those units only (sf_iq and
# every sf_iq_* file, for example).
mutants-draw:
	scripts/mutants.sh draw $(MUTANT_TABLE) $(MUTANT_COUNT)

# Finds every row's line in seconds, without a build
mutants-check:
	scripts/mutants.sh check $(MUTANT_TABLE)

# Brings the line column up to date after the RTL has moved
mutants-relocate:
	scripts/mutants.sh relocate $(MUTANT_TABLE)

# Units whose own tests pass; their rows run in CI on the main build
MUTANT_CI_UNITS ?= sf_cfg sf_ckpt sf_rat sf_freelist sf_iq sf_rob sf_busy sf_replay sf_thread_sel sf_dispatch
MUTANT_CI_JOBS  ?= $(NPROC)

.PHONY: mutants-ci
mutants-ci:
	MUTANT_UNITS="$(MUTANT_CI_UNITS)" MUTANT_SUFFIX=-main MUTANT_JOBS=$(MUTANT_CI_JOBS) \
	  scripts/mutants.sh run $(MUTANT_TABLE)
