# =============================================================================
# formal.mk : formal proof jobs and their pass check
# =============================================================================

FORMAL_BUILD   ?= build/formal
FORMAL_DIR     := dv/formal
FORMAL_OPEN    := qm_pool
FORMAL_JOBS    := $(filter-out $(FORMAL_OPEN),$(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))
FORMAL_TIMEOUT ?= 1800
FORMAL_PAR     ?= 2
SBY            ?= sby

# Jobs whose proof does not hold are listed in FORMAL_OPEN. They are not run,
# and the targets name them as not run.

# Tasks of one job, as listed under [tasks] in its .sby file
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[options\]/{/^[a-z0-9_]*$$/p}' $(FORMAL_DIR)/$(1).sby)

# A job has a proof task and a cover or witness task, which make formal runs.
# Tasks whose names start with deep take longer and run only in make
# formal-full. A witness task holds one cover written as an assertion named
# w_*, with every other assertion removed, and the assertion must fail,
# because abc bmc3 finds a deep trace far sooner than the cover search.
# Tasks named proof_*, cover_* and witness_* run the same harness again with
# another parameter or guide, such as the lane it follows.
FORMAL_RUNS    := $(foreach j,$(FORMAL_JOBS),$(addprefix $(j).,$(filter proof proof_% cover cover_% witness witness_%,$(call formal_tasks,$(j)))))
FORMAL_DEEP    := $(foreach j,$(FORMAL_JOBS),$(addprefix $(j).,$(filter deep deep_cover deep_witness,$(call formal_tasks,$(j)))))

# ============================================================================
# Targets
# ============================================================================

# Jobs run from their own folder, where the paths in the .sby files start.
# Every task must end with PASS in its status file, and a witness task with
# FAIL on w_* assertions alone. A missing tool, an error, an undecided proof,
# an unreached cover or a time-out fails the target, and so does a job
# without a proof and a cover task, a cover task that leaves any of its
# covers unreached, a bounded proof shorter than its covers or a unit input
# left without a connection.
.PHONY: formal formal-full formal-depth formal-summary $(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_DEEP))
formal:
	@test -n "$(FORMAL_JOBS)" || (echo "FAIL formal: no proof jobs found"; exit 1)
	@for j in $(FORMAL_JOBS); do \
	  t=" $$(sed -n '/^\[tasks\]/,/^\[options\]/{/^[a-z0-9_]*$$/p}' $(FORMAL_DIR)/$$j.sby | tr '\n' ' ') "; \
	  has() { case "$$t" in *" $$1 "*) return 0;; esac; return 1; }; \
	  { has proof && { has cover || has witness; }; } || { echo "FAIL formal $$j: no proof and cover task"; exit 1; }; \
	  { ! has deep || has deep_cover || has deep_witness; } || { echo "FAIL formal $$j: deep without its covers"; exit 1; }; \
	done
	@test -n "$(FORMAL_RUNS)" || (echo "FAIL formal: no proof and cover tasks found"; exit 1)
	@rm -f $(FORMAL_BUILD)/*.time $(FORMAL_BUILD)/*.step
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PAR) $(addprefix formal-,$(FORMAL_RUNS))
	@$(MAKE) --no-print-directory formal-depth FORMAL_SUM="$(FORMAL_RUNS)"
	@$(MAKE) --no-print-directory formal-summary FORMAL_SUM="$(FORMAL_RUNS)"
	@echo "PASS formal: $(FORMAL_RUNS)"
	@for j in $(FORMAL_OPEN); do echo "NOT RUN formal $$j: open item, not counted as a pass"; done

formal-full:
	@test -n "$(FORMAL_DEEP)" || (echo "FAIL formal-full: no deep tasks found"; exit 1)
	@rm -f $(FORMAL_BUILD)/*.time $(FORMAL_BUILD)/*.step
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PAR) $(addprefix formal-,$(FORMAL_DEEP))
	@$(MAKE) --no-print-directory formal-depth FORMAL_SUM="$(FORMAL_DEEP)"
	@$(MAKE) --no-print-directory formal-summary FORMAL_SUM="$(FORMAL_DEEP)"
	@echo "PASS formal-full: $(FORMAL_DEEP)"

# A bounded proof must check every step up to its deepest cover, so its depth
# must exceed the last step reached by the cover and witness tasks of its
# level (deep against deep_cover and deep_witness, the others against cover
# and witness). A proof by induction is unbounded and skips this check.
formal-depth:
	@for run in $(FORMAL_SUM); do \
	  job=$${run%%.*}; task=$${run#*.}; \
	  case $$task in proof|proof_*|deep) ;; *) continue;; esac; \
	  mode=$$(sed -n "s/^$$task: *mode *//p" $(FORMAL_DIR)/$$job.sby); \
	  [ "$$mode" = bmc ] || continue; \
	  depth=$$(sed -n "s/^$$task: *depth *//p" $(FORMAL_DIR)/$$job.sby); \
	  case $$task in deep) peers="deep_cover deep_witness";; *) peers="cover cover_* witness witness_*";; esac; \
	  step=$$(for p in $$peers; do cat $(FORMAL_BUILD)/$$job.$$p.step 2>/dev/null; done | sort -n | tail -n 1); \
	  if [ -z "$$step" ] || [ -z "$$depth" ]; then echo "FAIL formal $$run: no depth or cover step"; exit 1; fi; \
	  if [ "$$depth" -le "$$step" ]; then echo "FAIL formal $$run: depth $$depth does not reach cover step $$step"; exit 1; fi; \
	  echo "formal $$run: $$depth steps, covers reached by step $$step"; \
	done

# Wall and process seconds of each task, as sby reports them, and their sums
formal-summary:
	@cat $(addprefix $(FORMAL_BUILD)/,$(addsuffix .time,$(FORMAL_SUM))) | \
	  awk '{ wall += $$2; cpu += $$3 } END { printf "formal: %d s wall and %d s process time summed over the tasks\n", wall, cpu }'

$(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_DEEP)): formal-%:
	@command -v $(SBY) > /dev/null || (echo "FAIL formal $*: $(SBY) not found"; exit 1)
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*.time $(FORMAL_BUILD)/$*.step
	@job=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); log=$(FORMAL_BUILD)/$*.log; \
	  start=$$(date +%s); \
	  (cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$* $$job.sby $$task) \
	  > $$log 2>&1; rc=$$?; \
	  wall=$$(( $$(date +%s) - start )); \
	  status=$$(cat $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	  case $$task in *witness|*witness_*) want=FAIL;; *) want=PASS;; esac; \
	  if [ $$rc -ne 0 ] || [ "$${status%% *}" != "$$want" ]; then \
	    echo "FAIL formal $* (exit $$rc, status '$${status:-none}', $$want expected)"; \
	    grep -E "summary|ERROR|failed|Unreached" $$log | head -12; exit 1; fi; \
	  model=$(FORMAL_BUILD)/$*/model/design.log; \
	  if [ ! -f $$model ] || grep -q "unconnected-input-port" $$model; then \
	    echo "FAIL formal $*: an input of a unit is left open, or no model log"; \
	    grep "unconnected-input-port" $$model; exit 1; fi; \
	  cpu=$$(sed -n 's/.*summary: Elapsed process time.*(\([0-9]*\)).*/\1/p' $$log | tail -n 1); \
	  if [ -z "$$cpu" ]; then echo "FAIL formal $*: no process time in the log"; exit 1; fi; \
	  echo "$* $$wall $$cpu" > $(FORMAL_BUILD)/$*.time; \
	  case $$task in \
	    *cover|*cover_*) \
	      steps=$$(sed -n 's/.*summary: *reached cover statement .* step \([0-9]*\)$$/\1/p' $$log | sort -n); \
	      if [ -z "$$steps" ]; then echo "FAIL formal $*: no cover reached"; exit 1; fi; \
	      want=$$(grep -c 'parameter .FLAVOR "cover"' $(FORMAL_BUILD)/$*/model/design.il); \
	      if [ "$$(echo $$steps | wc -w)" -ne "$$want" ] || grep -q "Unreached cover" $$log; then \
	        echo "FAIL formal $*: $$(echo $$steps | wc -w) of $$want covers reached"; \
	        grep "Unreached cover" $$log | sed 's/.*statement at /  unreached /'; exit 1; fi; \
	      echo "$$steps" | tail -n 1 > $(FORMAL_BUILD)/$*.step; \
	      echo "PASS formal $* ($$wall s, $$cpu s process, $$(echo $$steps | wc -w) covers reached by step $$(echo "$$steps" | tail -n 1))"; \
	      sed -n 's/.*summary: *reached cover statement [^.]*\.\([^ ]*\) .* step \([0-9]*\)$$/  \1 step \2/p' $$log;; \
	    *witness|*witness_*) \
	      hits=$$(sed -n 's/.*summary: *failed assertion [^ ]*\.\([^. ]*\) .* step \([0-9]*\)$$/\1 \2/p' $$log); \
	      if [ -z "$$hits" ] || echo "$$hits" | grep -qv '^w_'; then \
	        echo "FAIL formal $*: no witness reached, or a property failed: $$hits"; exit 1; fi; \
	      echo "$$hits" | sed 's/^[^ ]* //' | sort -n | tail -n 1 > $(FORMAL_BUILD)/$*.step; \
	      echo "PASS formal $* ($$wall s, $$cpu s process, witness reached)"; \
	      echo "$$hits" | sed 's/^\([^ ]*\) \(.*\)/  \1 step \2/';; \
	    *) \
	      echo "PASS formal $* ($$wall s, $$cpu s process)";; \
	  esac
