# =============================================================================
# mutants.mk : one-line RTL faults against the tests
# =============================================================================

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_COUNT ?= 30

.PHONY: mutants mutants-draw

# MUTANT_UNITS="iq rat" runs only the rows of those units
mutants:
	scripts/mutants.sh run $(MUTANT_TABLE)

# Adds rows to the table, never rewrites the rows already drawn
mutants-draw:
	scripts/mutants.sh draw $(MUTANT_TABLE) $(MUTANT_COUNT)
