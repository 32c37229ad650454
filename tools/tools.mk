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
	@$(POPPY) sim $(SIM_FLAGS) --seed $(DV_SEED) $(SIM_OPTS_$*) +TEST=$* +SEED=$(DV_SEED) +SPAN=$(DV_SPAN) $(SIM_PLUS_$*) \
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
	@$(POPPY) sim $(SIM_CHAIN_FLAGS) --seed $(DV_SEED) +TEST=$* +SEED=$(DV_SEED) $(SIM_PLUS_$*) > $(SIM_BUILD)/$*.log 2>&1; rc=$$?; \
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

# =============================================================================
# Unit testbenches in the simulator
# =============================================================================

# The mutant rows of these units run their testbenches here, because the
# simulator builds one in seconds where Verilator takes minutes. Each unit
# names its sources, its seeds, its cases (one plusarg each) and its pass line.
# Each log starts with a TEST line once the testbench has elaborated, which
# tells the mutant runner that it built.
SIM_UNITS            := parse mac qm qm_adm corr corr_top gcl psf fdb csr ts pdly

SIM_UNIT_parse       := rtl/zt_pkg.sv $(shell cat rtl/parse/parse.f) rtl/fdb/zt_fdb_rr.sv rtl/fdb/zt_fdb_arb.sv \
                        dv/unit/parse/tb_parse.sv
SIM_UNIT_SEEDS_parse := 1 2 3 4

SIM_UNIT_mac         := --timescale 1ns/1fs rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/mac/mac.f \
                        dv/unit/mac/tb_zt_mac.sv
SIM_UNIT_TOP_mac     := tb
SIM_UNIT_CASES_mac   := +phase=5.3 +phase=11.9

SIM_UNIT_qm          := -f dv/unit/qm/tb_qm.f
SIM_UNIT_CASES_qm    := $(addprefix +test=,unicast multicast lockstep broadcast burst65 host_b2b errors \
                        host_long full reserve reserve_raise reserve_all sof_storm limit reset runt_late runt_close pop_close \
                        bank_lag)
SIM_UNIT_PASS_qm     := ^tb_qm: PASS

SIM_UNIT_qm_adm      := rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/sram/sram.f rtl/qm/zt_qm_pkg.sv \
                        rtl/qm/zt_qm_rr.sv rtl/qm/zt_qm_ecnt.sv rtl/qm/zt_qm_desc.sv rtl/qm/zt_qm_rsv.sv \
                        rtl/qm/zt_qm_pool.sv rtl/qm/zt_qm_admit.sv rtl/qm/zt_qm_adm.sv dv/unit/qm/tb_qm_adm.sv
SIM_UNIT_PASS_qm_adm := ^tb_qm_adm: PASS

SIM_UNIT_corr        := rtl/zt_pkg.sv $(shell cat rtl/common/common.f rtl/sram/sram.f rtl/corr/corr.f) \
                        dv/unit/corr/tb_corr_lane.sv dv/unit/corr/corr_model.c -sv_lib $(basename $(SIM_LIBZ))
SIM_UNIT_TOP_corr    := tb_corr_lane
SIM_UNIT_SEEDS_corr  := 1 2 3

SIM_UNIT_corr_top    := $(subst tb_corr_lane,tb_corr,$(SIM_UNIT_corr))
SIM_UNIT_TOP_corr_top := tb_corr
SIM_UNIT_SEEDS_corr_top := 1 2 3

SIM_UNIT_gcl         := -f dv/unit/gcl/tb_gcl.f
SIM_UNIT_SEEDS_gcl   := 1 2
SIM_UNIT_CASES_gcl   := $(addprefix +test=,open basic short tiny past late ext tod tod_pending requests cbs held \
                        held_refused cycle_short local reset cbs_short cbs_equal cbs_late local_defer)
SIM_UNIT_PASS_gcl    := ^tb_gcl: PASS

SIM_UNIT_psf         := --timescale 1ns/1ps -Idv/unit/psf rtl/zt_pkg.sv -f rtl/common/common.f \
                        -f rtl/sram/sram.f -f rtl/psf/psf.f dv/unit/psf/tb_psf.sv
SIM_UNIT_SEEDS_psf   := 1 2 3 4 5 6
SIM_UNIT_CASES_psf   := $(addprefix +test=,filters meters line_rate regs sched reset idle ended runts \
                        sg_admin sg_short sdu_count sg_cover sg_ro sg_phase alternate churn \
                        runt_churn runt_late runt_least host_lookup dec_hold dec_offer)
SIM_UNIT_PASS_psf    := ^tb_psf: PASS

SIM_UNIT_fdb         := rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/sram/sram.f -f rtl/fdb/fdb.f \
                        dv/unit/fdb/tb_fdb.sv dv/unit/fdb/zt_fdb_ref.c -sv_lib $(basename $(SIM_LIBZ))

SIM_UNIT_csr         := -f dv/unit/csr/tb.f
SIM_UNIT_TOP_csr     := tb_zt_csr

SIM_UNIT_ts          := rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/sram/sram.f rtl/corr/zt_corr_pkg.sv \
                        rtl/corr/zt_corr_rr.sv rtl/corr/zt_corr_ts.sv dv/unit/ts/tb_ts.sv dv/unit/ts/ts_model.c
SIM_UNIT_SEEDS_ts    := 1 2

SIM_UNIT_pdly        := -Idv/unit/pdly rtl/zt_pkg.sv -f rtl/pdly/pdly.f dv/unit/pdly/tb_pdly.sv
SIM_UNIT_CASES_pdly  := +phase=all

.PHONY: $(addprefix sim-unit-,$(SIM_UNITS))
$(addprefix sim-unit-,$(SIM_UNITS)): sim-unit-%:
	@mkdir -p $(SIM_BUILD)
	@$(POPPY) elab $(SIM_UNIT_$*) --top $(or $(SIM_UNIT_TOP_$*),tb_$*) > $(SIM_BUILD)/elab_unit_$*.txt 2>&1 || \
	  { cat $(SIM_BUILD)/elab_unit_$*.txt; echo "unit $* did not elaborate (simulator)"; exit 2; }
	@for seed in $(or $(SIM_UNIT_SEEDS_$*),1); do for case in $(or $(SIM_UNIT_CASES_$*),+none); do \
	  log=$(SIM_BUILD)/unit_$*_$${case#+}_$$seed.log; \
	  echo "TEST unit $* $$case seed $$seed" > $$log; \
	  $(POPPY) sim $(SIM_UNIT_$*) --top $(or $(SIM_UNIT_TOP_$*),tb_$*) --seed $$seed \
	    --cache $(SIM_BUILD)/cache_unit_$* $$case +seed=$$seed >> $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '$(or $(SIM_UNIT_PASS_$*),^PASS)' $$log; then \
	    echo "FAIL unit $* $$case seed $$seed (simulator, exit $$rc)"; tail -n 20 $$log; exit 1; fi; \
	  echo "PASS unit $* $$case seed $$seed (simulator)"; \
	done; done

# The servo's cases are the lines of a list under dv/unit/servo, each a name
# and its plusargs. SIM_SERVO_CASES picks some of them by name, and a pick that
# matches no line fails.
SIM_UNIT_servo       := rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/tod/tod.f -f rtl/servo/servo.f \
                        dv/unit/servo/tb_servo.sv dv/unit/servo/servo_model.c
SIM_SERVO_LIST       ?= dv/unit/servo/ci.list
SIM_SERVO_CASES      ?=

.PHONY: sim-unit-servo
sim-unit-servo:
	@mkdir -p $(SIM_BUILD)
	@$(POPPY) elab $(SIM_UNIT_servo) --top tb_servo > $(SIM_BUILD)/elab_unit_servo.txt 2>&1 || \
	  { cat $(SIM_BUILD)/elab_unit_servo.txt; echo "unit servo did not elaborate (simulator)"; exit 2; }
	@grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$$' $(SIM_SERVO_LIST) | { count=0; while read -r name args; do \
	  case " $(strip $(SIM_SERVO_CASES)) " in "  "|*" $$name "*) ;; *) continue ;; esac; \
	  log=$(SIM_BUILD)/unit_servo_$$name.log; \
	  echo "TEST unit servo $$name" > $$log; \
	  $(POPPY) sim $(SIM_UNIT_servo) --top tb_servo --seed 1 --cache $(SIM_BUILD)/cache_unit_servo \
	    +test=$${name%%.*} $$args >> $$log 2>&1 < /dev/null; \
	  rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log; then \
	    echo "FAIL unit servo $$name (simulator, exit $$rc)"; tail -n 20 $$log; exit 1; fi; \
	  echo "PASS unit servo $$name (simulator)"; count=$$((count + 1)); \
	done; [ $$count -gt 0 ] || { echo "FAIL unit servo: no case of $(SIM_SERVO_LIST) run"; exit 1; }; }

include tools/gls.mk
