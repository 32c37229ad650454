# =============================================================================
# tools.mk : simulator, synthesis and checker commands
# =============================================================================

POPPY        ?= poppy
GATESYN      ?= gatesyn
LAYPNR       ?= laypnr
EQCHECK      ?= eqcheck

# =============================================================================
# Simulation
# =============================================================================

SIM_BUILD    ?= build/sim
SIM_LIBZ     ?= /usr/lib/x86_64-linux-gnu/libz.so
SIM_FLAGS    := $(addprefix -f ,$(DV_RTL_F)) -f $(DV_TB_F) $(DV_C) --c-include dv/model \
                --top tb_top -sv_lib $(basename $(SIM_LIBZ)) --cache $(SIM_BUILD)/cache

# Random start state of the design for random_init
SIM_OPTS_random_init := --two-state=random:$(DV_SEED) --two-state-module zt_top

# PTP egress frames go to a capture that tshark decodes after the run
$(foreach t,$(DV_PTP_PCAP),$(eval SIM_PLUS_$(t) := +PTP_PCAP=$(SIM_BUILD)/$(t).pcap))
$(foreach t,$(DV_PTP_PCAP),$(eval SIM_POST_$(t) := $(PTP_CHECK) $(SIM_BUILD)/$(t).pcap))

.PHONY: $(addprefix sim-run-,$(TESTS) $(DV_PTP_RELEASE) $(DV_TS_RELEASE))
$(addprefix sim-run-,$(TESTS) $(DV_PTP_RELEASE) $(DV_TS_RELEASE)): sim-run-%:
	@mkdir -p $(SIM_BUILD)
	@rm -f $(SIM_BUILD)/$*.pass
	@test -e $(SIM_LIBZ) || (echo "FAIL $*: $(SIM_LIBZ) missing"; exit 1)
	@$(POPPY) sim $(SIM_FLAGS) --seed $(DV_SEED) $(SIM_OPTS_$*) +TEST=$* +SEED=$(DV_SEED) $(SIM_PLUS_$*) \
	  > $(SIM_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "^SUMMARY.* : PASS" $(SIM_BUILD)/$*.log; then \
	    echo "FAIL $* (simulator, exit $$rc)"; grep -E "ERROR|rror|ssert|SUMMARY" $(SIM_BUILD)/$*.log | head -20; exit 1; fi
	@$(if $(SIM_POST_$*),$(SIM_POST_$*) >> $(SIM_BUILD)/$*.log 2>&1 || \
	  (echo "FAIL $* (capture check)"; tail -20 $(SIM_BUILD)/$*.log; exit 1))
	@touch $(SIM_BUILD)/$*.pass
	@echo "PASS $* (simulator)"

# The two-switch chain, from its own top
SIM_CHAIN_FLAGS := $(addprefix -f ,$(DV_RTL_F)) -f $(CHAIN_TB_F) $(DV_C) --c-include dv/model \
                   --top tb_chain -sv_lib $(basename $(SIM_LIBZ)) --cache $(SIM_BUILD)/cache_chain

.PHONY: $(addprefix sim-run-,$(CHAIN_TESTS) $(CHAIN_RELEASE))
$(addprefix sim-run-,$(CHAIN_TESTS) $(CHAIN_RELEASE)): sim-run-%:
	@mkdir -p $(SIM_BUILD)
	@$(POPPY) sim $(SIM_CHAIN_FLAGS) --seed $(DV_SEED) +TEST=$* +SEED=$(DV_SEED) > $(SIM_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "^SUMMARY.* : PASS" $(SIM_BUILD)/$*.log; then \
	    echo "FAIL $* (simulator, exit $$rc)"; grep -E "ERROR|rror|ssert|SUMMARY" $(SIM_BUILD)/$*.log | head -20; exit 1; fi
	@grep -h "^MEASURE" $(SIM_BUILD)/$*.log || true
	@echo "PASS $* (simulator)"

# Every test, then a failure if any test outside the known failures failed
.PHONY: sim-test
sim-test:
	@$(MAKE) --no-print-directory -k -j $(DV_JOBS) $(addprefix sim-run-,$(TESTS)) || true
	@grep -h "^MEASURE" $(addprefix $(SIM_BUILD)/,$(addsuffix .log,$(TESTS))) 2>/dev/null || true
	@failed=""; known=""; \
	for t in $(TESTS); do \
	  if [ ! -e $(SIM_BUILD)/$$t.pass ]; then \
	    if echo " $(TESTS_KNOWN_FAIL) " | grep -q " $$t "; then known="$$known $$t"; else failed="$$failed $$t"; fi; \
	  fi; \
	done; \
	[ -z "$$known" ] || echo "known failures (simulator):$$known"; \
	if [ -n "$$failed" ]; then echo "failed (simulator):$$failed"; exit 1; fi; \
	echo "all $(words $(TESTS)) tests run, none failed outside the known failures (simulator)"

# =============================================================================
# Formal harnesses in simulation
# =============================================================================

FSIM_BUILD   ?= build/formal-sim
FSIM_SEEDS   ?= 1 2 3

# The proof harnesses run with random resets of either side, one seed a run
.PHONY: formal-sim
formal-sim:
	@mkdir -p $(FSIM_BUILD)
	@for s in $(FSIM_SEEDS); do \
	  $(POPPY) sim -f dv/formal/formal.f --top tb_formal --seed $$s +SEED=$$s --cache $(FSIM_BUILD)/cache \
	    > $(FSIM_BUILD)/seed_$$s.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "^SUMMARY.* : PASS" $(FSIM_BUILD)/seed_$$s.log; then \
	    echo "FAIL formal-sim seed $$s (simulator, exit $$rc)"; \
	    grep -E "rror|ssert|SUMMARY" $(FSIM_BUILD)/seed_$$s.log | head -20; exit 1; fi; \
	  grep "^SUMMARY" $(FSIM_BUILD)/seed_$$s.log; \
	done
	@echo "PASS formal-sim: seeds $(FSIM_SEEDS) (simulator)"

# =============================================================================
# Elaboration check
# =============================================================================

ELAB_BUILD   ?= build/elab
ELAB_OURS    := $(addprefix --ours ,$(shell cat rtl/sram/sram.f))

# Refuses latches, combinational loops, undriven and multiply driven nets
.PHONY: elab
elab:
	@mkdir -p $(ELAB_BUILD)
	@$(GATESYN) lint --top zt_top --rules chip --no-latches $(ELAB_OURS) -f rtl/zt.f \
	  > $(ELAB_BUILD)/elab.log 2>&1 || (cat $(ELAB_BUILD)/elab.log; echo "FAIL elab"; exit 1)
	@grep -E "^(Error|error)" $(ELAB_BUILD)/elab.log && (echo "FAIL elab"; exit 1) || true
	@echo "PASS elab: no latch, loop, undriven or multiply driven net"

include tools/synth.mk

# ======================================================================include tools/gls.mk
