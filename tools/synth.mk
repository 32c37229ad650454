# =============================================================================
# synth.mk : gatesyn synthesis of zt_top at the slow corner
# =============================================================================

GATESYN          ?= gatesyn
SYNTH_TOP        ?= zt_top
SYNTH_RTL_F      ?= rtl/zt.f
SYNTH_SDC        ?= syn/zt_top.sdc
SYNTH_BUILD      ?= build/synth
SYNTH_THREADS    ?= 3
SYNTH_PDK        ?= $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# The macros are those that the SRAM binding can instantiate
SYNTH_MACROS     := $(sort $(shell grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' rtl/common/zt_sram_macro.sv))
SYNTH_CELL_LIB   := $(SYNTH_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_MACRO_LIBS := $(foreach m,$(SYNTH_MACROS),$(SYNTH_PDK)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
SYNTH_TECH_LEF   := $(SYNTH_PDK)/sg13g2_stdcell/lef/sg13g2_tech.lef
SYNTH_DONT_USE   := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# Unit name and the pattern of its cells in the flat netlist
SYNTH_UNITS      := zt_mac   g_mac*.u_mac/* \
                    zt_parse u_parse/*      \
                    zt_fdb   u_fdb/*        \
                    zt_psf   u_psf/*        \
                    zt_qm    u_qm/*         \
                    zt_gcl   u_gcl/*        \
                    zt_corr  u_corr/*       \
                    zt_pdly  u_pdly/*       \
                    zt_servo u_servo/*      \
                    zt_tod   u_tod/*        \
                    zt_csr   u_csr/*

SYNTH_ARGS       := top=$(SYNTH_TOP) flist=$(SYNTH_RTL_F) sdc=$(SYNTH_SDC) out=$(SYNTH_BUILD) \
                    threads=$(SYNTH_THREADS) lef=$(SYNTH_TECH_LEF) \
                    'dont_use=$(SYNTH_DONT_USE)' 'units=$(SYNTH_UNITS)' \
                    $(addprefix lib=,$(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS))

SYNTH_NETLIST    := $(SYNTH_BUILD)/$(SYNTH_TOP).v
SYNTH_LOG        := $(SYNTH_BUILD)/synth.log
SYNTH_SUMMARY    := $(SYNTH_BUILD)/summary.txt
SYNTH_TIMING     := $(SYNTH_BUILD)/timing.txt

# Messages that leave the result untrustworthy: a constraint that was not
# applied, registers without a clock, a latch inferred from always_comb
SYNTH_FATAL      := SDC-002|SDC-003|SV-226
SYNTH_LATCHES    := sg13g2_dl[hl]

# Clocks that the constraints create: the core clock and eight receive clocks
SYNTH_CLOCKS     := 9

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_BUILD)
	@rm -f $(SYNTH_NETLIST) $(SYNTH_SUMMARY) $(SYNTH_TIMING) $(SYNTH_LOG)
	@test -n "$(SYNTH_MACROS)" || { echo "FAIL synth: no SRAM macro found in the binding"; exit 1; }
	@for f in $(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS) $(SYNTH_TECH_LEF) $(SYNTH_SDC); do \
	  test -s $$f || { echo "FAIL synth: $$f missing"; exit 1; }; \
	done
	@$(GATESYN) tools/synth.tcl $(SYNTH_ARGS) > $(SYNTH_LOG) 2>&1 || \
	  { tail -30 $(SYNTH_LOG); echo "FAIL synth: gatesyn stopped, see $(SYNTH_LOG)"; exit 1; }
	@test -s $(SYNTH_NETLIST) || { echo "FAIL synth: no netlist"; exit 1; }
	@grep -q "^module $(SYNTH_TOP)\b" $(SYNTH_NETLIST) || { echo "FAIL synth: $(SYNTH_TOP) not in netlist"; exit 1; }
	@! grep -E "^(Warning|ERROR).*($(SYNTH_FATAL))" $(SYNTH_LOG) || \
	  { echo "FAIL synth: see the messages above in $(SYNTH_LOG)"; exit 1; }
	@! grep -E "^ *$(SYNTH_LATCHES)" $(SYNTH_NETLIST) | head -5 | grep . || \
	  { echo "FAIL synth: latch cells in the netlist"; exit 1; }
	@$(SYNTH_CHECK_SUMMARY)
	@grep -E "\[FLOW-04[0-6]\]" $(SYNTH_LOG) > $(SYNTH_BUILD)/notes.txt || true
	@grep -q "\[FLOW-040\]" $(SYNTH_BUILD)/notes.txt || { echo "FAIL synth: no FLOW-040 result note"; exit 1; }
	@{ echo "# notes"; sed 's/^Note: //' $(SYNTH_BUILD)/notes.txt; cat $(SYNTH_SUMMARY); } > $(SYNTH_TIMING)
	@grep -q "\[FLOW-042\]" $(SYNTH_BUILD)/notes.txt && echo "NOTE synth: clock out of reach, relaxed (FLOW-042)" || true
	@echo "PASS synth: $(SYNTH_NETLIST), summary in $(SYNTH_TIMING)"

# Every section must be there with its expected number of rows: at least one
# estimated path, one per clock, one per unit and twenty paths, each row with
# all of its columns
define SYNTH_CHECK_SUMMARY
awk -F '\t' -v want_clocks=$(SYNTH_CLOCKS) -v want_units=$(words $(SYNTH_UNITS)) ' \
  /^# / { section = substr($$0, 3); next } \
  section == "design"  { design++;  if (NF != 2) bad++ } \
  section == "estimate" { estimate++; if (NF != 3) bad++ } \
  section == "clocks"  { clocks++;  if (NF != 5) bad++ } \
  section == "units"   { units++;   if (NF != 7) bad++ } \
  section == "paths"   { paths++;   if (NF != 5) bad++ } \
  END { \
    if (design != 4 || estimate < 2 || clocks != want_clocks + 1 || units != want_units / 2 + 1 || paths != 21 || bad) { \
      printf "FAIL synth: summary incomplete (design %d, estimate %d, clocks %d, units %d, paths %d, bad rows %d)\n", \
             design, estimate, clocks, units, paths, bad; exit 1 } }' $(SYNTH_SUMMARY)
endef

# -----------------------------------------------------------------------------
# One unit, synthesized and laid out alone
# -----------------------------------------------------------------------------

LAYPNR_EXE       ?= $(shell command -v $(or $(LAYPNR),laypnr))
FLOW_HOME        ?= /opt/orfs/flow
UNIT             ?= zt_tod
SYNTH_UNIT_DIR   := $(SYNTH_BUILD)/$(UNIT)
SYNTH_UNIT_NETLIST := $(SYNTH_BUILD)/$(UNIT).v
UNIT_SDC         ?= syn/zt_unit.sdc
UNIT_FLOW        := make -C $(SYNTH_UNIT_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
                    DESIGN_NAME=$(UNIT) SYNTH_NETLIST_FILES=$(abspath $(SYNTH_UNIT_NETLIST)) SDC_FILE=$(abspath $(UNIT_SDC)) SRAM_MACROS= \
                    OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(SYNTH_THREADS)

# Final timing of a layout: worst setup slack, TNS, periods and the counts of
# setup and hold violations, any of which fails the target
define LAYOUT_TIMING
grep -A12 -E "^finish (report_(worst_slack|tns|clock_min_period)|(setup|hold)_violation_count)" \
  $(1)/reports/ihp-sg13g2/$(2)/base/6_finish.rpt | \
  grep -E "^(tns max|worst slack max|\S+ period_min|(setup|hold) violation count)" > $(1)/timing.txt || true; \
cat $(1)/timing.txt; \
test $$(grep -c "violation count" $(1)/timing.txt) -eq 2 -a $$(grep -c period_min $(1)/timing.txt) -ge 1 || \
  { echo "FAIL $(3): no final timing"; exit 1; }; \
! grep -E "violation count [1-9]" $(1)/timing.txt > /dev/null || { echo "FAIL $(3): timing violations"; exit 1; }; \
echo "PASS $(3): $(1)/results"
endef

.PHONY: synth-unit layout-unit
synth-unit:
	@mkdir -p $(SYNTH_UNIT_DIR)
	@rm -f $(SYNTH_UNIT_NETLIST)
	@test -s $(UNIT_SDC) || { echo "FAIL synth-unit: $(UNIT_SDC) missing"; exit 1; }
	@$(GATESYN) --top $(UNIT) $(addprefix --lib ,$(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS)) --lef $(SYNTH_TECH_LEF) \
	  $(addprefix --dont-use ,$(SYNTH_DONT_USE)) --same-polarity --no-loops --threads $(SYNTH_THREADS) \
	  --sdc $(UNIT_SDC) --stat $(SYNTH_UNIT_DIR)/stat.txt -o $(SYNTH_UNIT_NETLIST) -f $(SYNTH_RTL_F) \
	  > $(SYNTH_UNIT_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_UNIT_DIR)/synth.log; echo "FAIL synth-unit $(UNIT)"; exit 1; }
	@test -s $(SYNTH_UNIT_NETLIST) || { echo "FAIL synth-unit: no netlist"; exit 1; }
	@! grep -E "^(Warning|ERROR).*($(SYNTH_FATAL))" $(SYNTH_UNIT_DIR)/synth.log || { echo "FAIL synth-unit $(UNIT)"; exit 1; }
	@grep "\[FLOW-04[0-6]\]" $(SYNTH_UNIT_DIR)/synth.log
	@echo "PASS synth-unit: $(SYNTH_UNIT_NETLIST)"

# The flow takes the netlist as it is, and laypnr runs every step of OpenROAD
layout-unit: synth-unit
	@test -x "$(LAYPNR_EXE)" || { echo "FAIL layout-unit: laypnr not found"; exit 1; }
	@$(UNIT_FLOW) finish > $(SYNTH_UNIT_DIR)/flow.log 2>&1 || \
	  { tail -30 $(SYNTH_UNIT_DIR)/flow.log; echo "FAIL layout-unit $(UNIT)"; exit 1; }
	@$(call LAYOUT_TIMING,$(SYNTH_UNIT_DIR),$(UNIT),layout-unit)

# -----------------------------------------------------------------------------
# Whole design laid out from the netlist of synth
# -----------------------------------------------------------------------------

# LAYOUT_DEADLINE (seconds since 1970) ends long steps early
LAYOUT_BUILD     := $(SYNTH_BUILD)/layout
LAYOUT_DEADLINE  ?=
TOP_FLOW         := make -C $(LAYOUT_BUILD) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
                    DESIGN_NAME=$(SYNTH_TOP) SYNTH_NETLIST_FILES=$(abspath $(SYNTH_NETLIST)) \
                    OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(SYNTH_THREADS) \
                    $(if $(LAYOUT_DEADLINE),PNR_DEADLINE=$(LAYOUT_DEADLINE))

.PHONY: layout-top
layout-top:
	@test -s $(SYNTH_NETLIST) || { echo "FAIL layout-top: no netlist, run make synth first"; exit 1; }
	@test -x "$(LAYPNR_EXE)" || { echo "FAIL layout-top: laypnr not found"; exit 1; }
	@mkdir -p $(LAYOUT_BUILD)
	@$(TOP_FLOW) finish > $(LAYOUT_BUILD)/flow.log 2>&1 || \
	  { tail -30 $(LAYOUT_BUILD)/flow.log; echo "FAIL layout-top"; exit 1; }
	@$(call LAYOUT_TIMING,$(LAYOUT_BUILD),$(SYNTH_TOP),layout-top)
