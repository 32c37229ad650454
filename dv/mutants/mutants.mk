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

# =============================================================================
# M38 against the original rate unit
# =============================================================================

# The row is applied to a copy of the rate unit, renamed so that both load
# together, and each task must end in a failed witness: differ finds RR_ACC
# apart, drift finds the difference still moving 40 cycles after reset.
M38_BUILD ?= build/mutants/M38_miter

.PHONY: mutant-miter-m38
mutant-miter-m38:
	@command -v $(SBY) > /dev/null || (echo "FAIL mutant-miter-m38: $(SBY) not found"; exit 1)
	@rm -rf $(M38_BUILD) && mkdir -p $(M38_BUILD)
	@IFS=$$'\t' read -r id unit file line kind old new test waiver < <(awk -F'\t' '$$1 == "M38"' $(MUTANT_TABLE)); \
	  OLD=$$old NEW=$$new awk -v n="$$line" ' \
	    NR == n { match($$0, /^[ \t]*/); text = substr($$0, RLENGTH + 1); sub(/[ \t\r]+$$/, "", text); \
	              if (text != ENVIRON["OLD"]) stale = 1; $$0 = substr($$0, 1, RLENGTH) ENVIRON["NEW"] } \
	    /^module zt_tod_rate$$/ { $$0 = "module zt_tod_rate_mutant" } { print } \
	    END { exit (stale || NR < n) }' $$file > $(M38_BUILD)/zt_tod_rate_mutant.sv \
	  || (echo "FAIL mutant-miter-m38: row M38 does not apply"; exit 1)
	@sed -e 's|@ROOT@|$(CURDIR)|' -e 's|@COPY@|$(abspath $(M38_BUILD))|' dv/mutants/m38_miter.sby > $(M38_BUILD)/m38_miter.sby
	@for task in differ drift; do \
	  (cd $(M38_BUILD) && timeout 1800 $(SBY) -f m38_miter.sby $$task) > $(M38_BUILD)/$$task.log 2>&1; \
	  hits=$$(sed -n 's/.*summary: *failed assertion [^ ]*\.\([^. ]*\) .* step \([0-9]*\)$$/\1 step \2/p' $(M38_BUILD)/$$task.log); \
	  if [ -z "$$hits" ] || echo "$$hits" | grep -qv '^w_'; then \
	    echo "FAIL mutant-miter-m38 $$task: no witness"; tail -5 $(M38_BUILD)/$$task.log; exit 1; fi; \
	  echo "mutant-miter-m38 $$task: witness $$hits"; \
	done
