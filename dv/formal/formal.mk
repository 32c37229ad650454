# =============================================================================
# formal.mk : formal proof jobs and their pass check
# =============================================================================

FORMAL_BUILD   ?= build/formal
FORMAL_DIR     := dv/formal
FORMAL_JOBS    := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
# The receive FIFO's 72-step proof took 650 s on a loaded machine
FORMAL_TIMEOUT ?= 1800
FORMAL_PAR     ?= 2
SBY            ?= sby

# Jobs run from their own folder, where the paths in the .sby files start.
# Every job must end with PASS in its status file. A missing tool, an error,
# an undecided proof or a time-out fails the target.
.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))
formal:
	@test -n "$(FORMAL_JOBS)" || (echo "FAIL formal: no proof jobs found"; exit 1)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PAR) $(addprefix formal-,$(FORMAL_JOBS))
	@echo "PASS formal: $(FORMAL_JOBS)"

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@command -v $(SBY) > /dev/null || (echo "FAIL formal $*: $(SBY) not found"; exit 1)
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@start=$$(date +%s); \
	  (cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$* $*.sby) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; rc=$$?; \
	  status=$$(cat $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	  if [ $$rc -ne 0 ] || [ "$${status%% *}" != "PASS" ]; then \
	    echo "FAIL formal $* (exit $$rc, status '$${status:-none}')"; \
	    grep -E "summary|ERROR|failed" $(FORMAL_BUILD)/$*.log | head -10; exit 1; fi; \
	  echo "PASS formal $* ($$(( $$(date +%s) - start )) s)"
