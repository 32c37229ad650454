# =============================================================================
# mutants.mk : mutant rows of the listed units
# =============================================================================

MUTANT_UNITS ?=
MUTANT_JOBS  ?= 4
MUTANT_TABLE ?= dv/mutants/mutants.tsv

# Rows of the listed units, at most four at a time
.PHONY: mutants
mutants:
	@test -n "$(strip $(MUTANT_UNITS))" || { echo "mutants: MUTANT_UNITS is empty"; exit 2; }
	dv/mutants/run.sh -t $(MUTANT_TABLE) -j $(MUTANT_JOBS) -u "$(MUTANT_UNITS)"
