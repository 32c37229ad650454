# =============================================================================
# ts.mk : two-step, peer-delay, servo and chain tests
# =============================================================================

DV_C           += dv/model/zt_model_ts.c dv/model/zt_model_servo.c

# Per-change tests, each stating its simulated length in the test plan
DV_TS_TESTS    := ts_accuracy ts_flood_dresp ts_mode_switch ts_cut_key ts_mcast_miss ts_aging \
                  runt_after_dresp dresp_pool_full pdly_resp pdly_init rr_track p2p_sync \
                  servo_lock_short servo_phase_resident servo_limits rr_windows servo_flush


# Release runs, with their own target
DV_TS_RELEASE  := ts_accuracy_full servo_lock

DV_TS_PCAP     := ts_accuracy ts_flood_dresp ts_mode_switch ts_cut_key ts_mcast_miss ts_aging \
                  runt_after_dresp dresp_pool_full \
                  pdly_resp pdly_init p2p_sync servo_lock_short servo_phase_resident servo_limits \
                  ts_accuracy_full servo_lock

$(foreach t,$(DV_TS_PCAP),$(eval DV_PLUS_$(t) += +PTP_PCAP=$(DV_BUILD)/$(t).pcap))
$(foreach t,$(DV_TS_PCAP),$(eval DV_POST_$(t) := $(PTP_CHECK) $(DV_BUILD)/$(t).pcap))

# The same under the simulator, expanded once its build folder is known
$(foreach t,$(DV_TS_PCAP),$(eval SIM_PLUS_$(t) = +PTP_PCAP=$$(SIM_BUILD)/$(t).pcap))
$(foreach t,$(DV_TS_PCAP),$(eval SIM_POST_$(t) = $$(PTP_CHECK) $$(SIM_BUILD)/$(t).pcap))

# =============================================================================
# Two-switch chain, its own testbench top
# =============================================================================

CHAIN_BUILD    ?= build/chain
CHAIN_TB_F     := dv/tb/tb_chain.f
CHAIN_BIN      := $(CHAIN_BUILD)/obj/Vtb_chain
CHAIN_TESTS    := chain_short
CHAIN_RELEASE  := chain_full

# Span of chain_full in Syncs at 128 per second: Syncs to lock from a warm
# start, then Syncs measured idle and again loaded, for each mode run (both,
# e2e or p2p). One Sync interval is about 3 CPU minutes in the simulator.
CHAIN_LOCK_SYNCS    ?= 3
CHAIN_MEASURE_SYNCS ?= 4
CHAIN_MODES         ?= both
CHAIN_FULL_PLUS     := +LOCK_SYNCS=$(CHAIN_LOCK_SYNCS) +MEASURE_SYNCS=$(CHAIN_MEASURE_SYNCS) +CHAIN_MODES=$(CHAIN_MODES)
DV_PLUS_chain_full  += $(CHAIN_FULL_PLUS)
SIM_PLUS_chain_full += $(CHAIN_FULL_PLUS)

# Cases of servo_lock, by number: E2E +100 ppm, E2E -100 ppm, P2P +100 ppm,
# P2P -100 ppm. SERVO_LOCK_SYNCS below 40 ends each case early, so its lock is
# held for fewer Syncs than the requirement's 40 intervals.
SERVO_LOCK_CASES    ?= 1234
SERVO_LOCK_SYNCS    ?= 40
SERVO_LOCK_PLUS     := +SERVO_CASES=$(SERVO_LOCK_CASES) +SERVO_SYNCS=$(SERVO_LOCK_SYNCS)
DV_PLUS_servo_lock  += $(SERVO_LOCK_PLUS)
SIM_PLUS_servo_lock += $(SERVO_LOCK_PLUS)

# The build rules of dv.mk follow this file, so the prerequisites are
# expanded a second time
.SECONDEXPANSION:
$(CHAIN_BIN): $$(DV_SOURCES) $$(DV_MODEL_LIB) $(CHAIN_TB_F) $$(shell sed -e '/^\s*[-+\#]/d' $(CHAIN_TB_F))
	@mkdir -p $(CHAIN_BUILD)
	$(VERILATOR) $(subst --top-module tb_top,--top-module tb_chain,$(DV_VFLAGS)) --Mdir $(CHAIN_BUILD)/obj \
	  $(addprefix -f ,$(DV_RTL_F)) -f $(CHAIN_TB_F) > $(CHAIN_BUILD)/build.log 2>&1 || \
	  (tail -40 $(CHAIN_BUILD)/build.log; exit 1)

.PHONY: dv-chain-build $(addprefix dv-run-,$(CHAIN_TESTS) $(CHAIN_RELEASE))
dv-chain-build: $(CHAIN_BIN)

$(addprefix dv-run-,$(CHAIN_TESTS) $(CHAIN_RELEASE)): dv-run-%: $(CHAIN_BIN)
	@$(CHAIN_BIN) +TEST=$* +SEED=$(DV_SEED) $(DV_PLUS_$*) > $(CHAIN_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^SUMMARY.* : PASS" $(CHAIN_BUILD)/$*.log; then echo "PASS $*"; \
	  else echo "FAIL $*"; grep -E "^ERROR|%Error|SUMMARY" $(CHAIN_BUILD)/$*.log | head -20; exit 1; fi
	@grep -h "^MEASURE" $(CHAIN_BUILD)/$*.log || true

# Release runs of this file: make dv-ts-release
.PHONY: dv-ts-release
dv-ts-release: $(addprefix dv-run-,$(DV_TS_RELEASE) $(CHAIN_RELEASE))

# The shortened chain in the per-change suite, under the simulator
.PHONY: sim-chain-test
sim-chain-test:
	@if $(MAKE) --no-print-directory sim-run-chain_short; then :; else \
	  case " $(TESTS_KNOWN_FAIL) " in *" chain_short "*) echo "known issue chain_short fails as listed";; \
	  *) exit 1;; esac; fi
