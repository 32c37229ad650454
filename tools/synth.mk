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
SIGNOFF_TCL      ?= syn/signoff.tcl
LAYOUT_CORNERS   := slow fast

# Units whose equivalence check is too large in one piece keep these modules
# in synthesis, with the ports of the source and each place built where it
# stands, so that eq-unit can check module by module
SYNTH_KEEP_zt_pdly := zt_pdly_regs zt_pdly_arith zt_pdly_port zt_pdly_fmt zt_pdly_rr
SYNTH_KEEP_zt_csr  := zt_csr_port zt_csr_cnt zt_csr_fdb zt_csr_tsf zt_csr_win
SYNTH_KEEP_zt_gcl  := zt_gcl_regs zt_gcl_sched zt_gcl_sel zt_gcl_calc zt_gcl_open
SYNTH_KEEP_zt_corr := zt_corr_lane zt_corr_ts zt_corr_sum zt_corr_lkp zt_corr_form zt_corr_out \
                      zt_corr_field zt_corr_calc zt_corr_evt
SYNTH_KEEP_zt_qm   := zt_qm_htx zt_qm_hrx zt_qm_wr zt_qm_bank zt_qm_free zt_qm_link zt_qm_desc \
                      zt_qm_adm zt_qm_pool zt_qm_admit zt_qm_ecnt zt_qm_rd
SYNTH_KEEP       = $(SYNTH_KEEP_$(UNIT))
SYNTH_KEEP_ARGS  = $(if $(SYNTH_KEEP),$(addprefix --keep ,$(SYNTH_KEEP)) --in-place)

# The macros of a unit are those that its netlist instantiates
UNIT_MACROS      = $$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(SYNTH_UNIT_NETLIST) | sort -u | tr '\n' ' ')
FLOW_ARGS        := -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
                    OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(SYNTH_THREADS)
UNIT_FLOW        = make -C $(SYNTH_UNIT_DIR) $(FLOW_ARGS) DESIGN_NAME=$(UNIT) \
                    SYNTH_NETLIST_FILES=$(abspath $(SYNTH_UNIT_NETLIST)) SDC_FILE=$(abspath $(UNIT_SDC)) \
                    SRAM_MACROS="$(UNIT_MACROS)"

# Sign-off of a layout in folder $(1) of design $(2) for target $(3): the
# router's DRC count and report, then the routed nets, supply grid, gaps in
# the constraints, cells and the worst setup and hold slack of each corner from
# the signoff script. A design with receive clocks must also have, at each
# corner, crossing endpoints under the crossing bound, none outside it, no
# negative slack against it, and no bound above the receive period. A missing
# or unparsed line fails.
define LAYOUT_CHECK
dir=$(1); base=reports/ihp-sg13g2/$(2)/base; logs=logs/ihp-sg13g2/$(2)/base; \
grep -q '"detailedroute__route__drc_errors": 0,' $$dir/$$logs/5_2_route.json || \
  { echo "FAIL $(3): router DRC violations, or no route metrics in $$dir/$$logs/5_2_route.json"; exit 1; }; \
test -e $$dir/$$base/5_route_drc.rpt -a ! -s $$dir/$$base/5_route_drc.rpt || \
  { echo "FAIL $(3): router DRC report missing or not empty"; exit 1; }; \
rm -f $$dir/signoff.txt; \
$(4) run RUN_SCRIPT=$(abspath $(SIGNOFF_TCL)) RUN_LOG_NAME_STEM=signoff SIGNOFF_FILE=$(abspath $(1))/signoff.txt \
  > $$dir/signoff.log 2>&1 || { tail -20 $$dir/signoff.log; echo "FAIL $(3): signoff script"; exit 1; }; \
test -s $$dir/signoff.txt || { echo "FAIL $(3): no signoff figures"; exit 1; }; \
cat $$dir/signoff.txt; \
awk -v corners="$(LAYOUT_CORNERS)" ' \
  $$1 == "unrouted_nets" && NF == 2 { unrouted = $$2; seen["unrouted"] = 1; next } \
  $$1 == "open_supplies" && NF == 2 { supplies = $$2; seen["supplies"] = 1; next } \
  $$1 == "constraint_gaps" && NF == 2 { gaps = $$2; seen["gaps"] = 1; next } \
  ($$1 == "cells" || $$1 == "cell_area_um2" || $$1 == "utilization_pct") && NF == 2 { seen[$$1] = 1; next } \
  NF == 3 && $$2 ~ /^(setup|hold)_(ws|tns)$$/ { \
    seen[$$1 " " $$2] = 1; \
    if (($$2 ~ /_ws$$/ && $$3 ~ /^-/) || $$3 < 0) { print "negative " $$1 " " $$2; bad++ } next } \
  $$1 == "rx_clocks" && NF == 2 && $$2 ~ /^[0-9]+$$/ { rx_clocks = $$2; seen["rx_clocks"] = 1; next } \
  $$1 == "rx_period" && NF == 2 && $$2 ~ /^[0-9.]+$$/ { rx_period = $$2; seen["rx_period"] = 1; next } \
  NF == 3 && $$2 ~ /^cross_(ends|open|ws|bound)$$/ { seen[$$1 " " $$2] = 1; cross[$$1 " " $$2] = $$3; next } \
  { print "unparsed: " $$0; bad++ } \
  END { \
    if (unrouted != 0) { print "unrouted nets: " unrouted; bad++ } \
    if (supplies != 0) { print "supplies not joined: " supplies; bad++ } \
    if (gaps != 0) { print "constraint gaps: " gaps; bad++ } \
    split("unrouted supplies gaps cells cell_area_um2 utilization_pct", keys, " "); \
    for (k in keys) if (!(keys[k] in seen)) { print "missing " keys[k]; bad++ } \
    n = split(corners, corner, " "); \
    split("setup_ws setup_tns hold_ws hold_tns", items, " "); \
    for (c = 1; c <= n; c++) for (i in items) \
      if (!((corner[c] " " items[i]) in seen)) { print "missing " corner[c] " " items[i]; bad++ } \
    if (!("rx_clocks" in seen)) { print "missing rx_clocks"; bad++ } \
    if (rx_clocks > 0 && !("rx_period" in seen)) { print "missing rx_period"; bad++ } \
    split("ends open ws bound", kinds, " "); \
    for (c = 1; c <= n && rx_clocks > 0; c++) { \
      key = corner[c] " cross_"; \
      for (i in kinds) if (!((key kinds[i]) in seen)) { print "missing " key kinds[i]; bad++ } \
      if (cross[key "ends"] !~ /^[0-9]+$$/ || cross[key "ends"] == 0) { print "no crossing under its bound at " corner[c]; bad++ } \
      if (cross[key "open"] != "0") { print "crossings without bound at " corner[c] ": " cross[key "open"]; bad++ } \
      if (cross[key "ws"] !~ /^[0-9.]+$$/) { print "crossing slack at " corner[c] ": " cross[key "ws"]; bad++ } \
      if (cross[key "bound"] !~ /^[0-9.]+$$/ || cross[key "bound"] + 0 > rx_period + 0) { \
        print "crossing bound at " corner[c] ": " cross[key "bound"] ", receive period " rx_period; bad++ } } \
    exit (bad > 0) }' $$dir/signoff.txt || { echo "FAIL $(3): see above, paths in $$dir/signoff.log"; exit 1; }; \
echo "PASS $(3): $$dir/results, routed, supplies joined, ports constrained, no router DRC violation, slack met at $(LAYOUT_CORNERS), crossings bounded"
endef

.PHONY: synth-unit layout-unit signoff-unit eq-unit eq-whole eq-split pnr
synth-unit:
	@mkdir -p $(SYNTH_UNIT_DIR)
	@rm -rf $(SYNTH_UNIT_NETLIST) $(SYNTH_UNIT_DIR)/stages
	@test -s $(UNIT_SDC) || { echo "FAIL synth-unit: $(UNIT_SDC) missing"; exit 1; }
	@$(GATESYN) --top $(UNIT) $(addprefix --lib ,$(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS)) --lef $(SYNTH_TECH_LEF) \
	  $(addprefix --dont-use ,$(SYNTH_DONT_USE)) --same-polarity --no-loops --threads $(SYNTH_THREADS) \
	  $(SYNTH_KEEP_ARGS) --sdc $(UNIT_SDC) --stat $(SYNTH_UNIT_DIR)/stat.txt --stages $(SYNTH_UNIT_DIR)/stages -o $(SYNTH_UNIT_NETLIST) -f $(SYNTH_RTL_F) \
	  > $(SYNTH_UNIT_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_UNIT_DIR)/synth.log; echo "FAIL synth-unit $(UNIT)"; exit 1; }
	@test -s $(SYNTH_UNIT_NETLIST) || { echo "FAIL synth-unit: no netlist"; exit 1; }
	@! grep -E "^(Warning|ERROR).*($(SYNTH_FATAL))" $(SYNTH_UNIT_DIR)/synth.log || { echo "FAIL synth-unit $(UNIT)"; exit 1; }
	@grep "\[FLOW-04[0-6]\]" $(SYNTH_UNIT_DIR)/synth.log
	@echo "PASS synth-unit: $(SYNTH_UNIT_NETLIST)"

# The databases of the steps before the final one take some 14 GB for the
# buffer alone, so they are removed once the flow has finished. The sign-off
# and the proof read only the final layout, its netlist and parasitics.
LAYOUT_RESULTS     = results/ihp-sg13g2/$(UNIT)/base
LAYOUT_STAGE_FILES := [1-5]_*.odb 6_1_fill.odb 6_1_fill.v 6_1_merged.gds route.guide

# The flow takes the netlist as it is, and laypnr runs every step of OpenROAD.
# The layout's results are cleared first, because the flow would otherwise
# keep the stages of an older netlist.
layout-unit: synth-unit
	@test -x "$(LAYPNR_EXE)" || { echo "FAIL layout-unit: laypnr not found"; exit 1; }
	@rm -rf $(addprefix $(SYNTH_UNIT_DIR)/,results logs reports objects signoff.txt eq)
	@start=$$(date +%s); \
	$(UNIT_FLOW) finish > $(SYNTH_UNIT_DIR)/flow.log 2>&1 || \
	  { tail -30 $(SYNTH_UNIT_DIR)/flow.log; echo "FAIL layout-unit $(UNIT)"; exit 1; }; \
	echo "layout_s $$(( $$(date +%s) - start ))" > $(SYNTH_UNIT_DIR)/runtime.txt; cat $(SYNTH_UNIT_DIR)/runtime.txt
	@rm -f $(addprefix $(SYNTH_UNIT_DIR)/$(LAYOUT_RESULTS)/,$(LAYOUT_STAGE_FILES))
	@$(call LAYOUT_CHECK,$(SYNTH_UNIT_DIR),$(UNIT),layout-unit $(UNIT),$(UNIT_FLOW))

# The same checks on a layout that is already there
signoff-unit:
	@test -s $(SYNTH_UNIT_DIR)/results/ihp-sg13g2/$(UNIT)/base/6_final.odb || \
	  { echo "FAIL signoff-unit $(UNIT): no layout, run make layout-unit first"; exit 1; }
	@$(call LAYOUT_CHECK,$(SYNTH_UNIT_DIR),$(UNIT),signoff-unit $(UNIT),$(UNIT_FLOW))

# -----------------------------------------------------------------------------
# Equivalence of a routed unit with its RTL
# -----------------------------------------------------------------------------

# eqcheck refuses inputs in its working folder and paths through links, so the
# job runs in eq/ of the unit with its inputs copied into eq/in. The hints are
# the stages of the synthesis run whose netlist was laid out.

# An x of the reference (the default of a case that covers every reachable
# value) stays free, so the netlist must agree whatever value it takes. The
# reference's findings are listed, and only a refused reference stops here.
EQ_GOLDEN_X      ?= $(or $(EQ_GOLDEN_X_$(UNIT)),free)
EQ_DIR           := $(SYNTH_UNIT_DIR)/eq
EQ_NETLIST       := $(SYNTH_UNIT_DIR)/results/ihp-sg13g2/$(UNIT)/base/6_final.v

# Synthesis may keep a register constant or merge it with another from what
# the reset leaves there, so the check starts from a reset held the 4 cycles
# that the specification requires
EQ_CLOCKS        ?= $(or $(EQ_CLOCKS_$(UNIT)),i_clk)
EQ_RESET         ?= $(or $(EQ_RESET_$(UNIT)),i_rst_n: 0)
EQ_RESET_CYCLES  ?= 4

# The MAC has the receive clock and reset of its port besides the core's
EQ_CLOCKS_zt_mac := i_clk i_rx_clk
EQ_RESET_zt_mac  := i_rst_n: 0, i_rx_rst_n: 0

EQ_BUDGET_S      ?= 3600
EQ_FINDINGS_OK   := wire|memory|module|file|box

eq-unit: $(if $(SYNTH_KEEP),eq-split,eq-whole)

eq-whole:
	@test -s $(EQ_NETLIST) || { echo "FAIL eq-unit $(UNIT): no routed netlist, run make layout-unit first"; exit 1; }
	@test -d $(SYNTH_UNIT_DIR)/stages || { echo "FAIL eq-unit $(UNIT): no synthesis stages"; exit 1; }
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/in
	@$(GATESYN) ref --top $(UNIT) $(addprefix --lib ,$(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS)) \
	  --findings $(EQ_DIR)/in/findings.txt -o $(EQ_DIR)/in/ref.v -f $(SYNTH_RTL_F) > $(EQ_DIR)/ref.log 2>&1 || \
	  { tail -20 $(EQ_DIR)/ref.log; echo "FAIL eq-unit $(UNIT): no reference"; exit 1; }
	@grep -Ev "^($(EQ_FINDINGS_OK)) " $(EQ_DIR)/in/findings.txt | sed 's/^/NOTE eq-unit $(UNIT): reference finding /' || true
	@! grep -q "^stop" $(EQ_DIR)/in/findings.txt || { echo "FAIL eq-unit $(UNIT): reference refused"; exit 1; }
	@cp $(EQ_NETLIST) $(EQ_DIR)/in/net.v
	@cp -r $(SYNTH_UNIT_DIR)/stages $(EQ_DIR)/in/stages
	@libs="'$(SYNTH_CELL_LIB)'"; clocks=$$(printf "'%s', " $(EQ_CLOCKS)); \
	for m in $$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(EQ_DIR)/in/net.v | sort -u); do \
	  libs="$$libs, '$(SYNTH_PDK)/sg13g2_sram/lib/$${m}_slow_1p08V_125C.lib'"; \
	done; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$$libs]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(EQ_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$${clocks%, }]"; \
	  $(if $(word 2,$(EQ_CLOCKS)),echo "control_rule: off";) \
	  echo "reset: {$(EQ_RESET)}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "threads: $(SYNTH_THREADS)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eq.log"; } > $(EQ_DIR)/job.yaml
	@start=$$(date +%s); \
	cd $(EQ_DIR) && $(EQCHECK) --config job.yaml > eq.out 2>&1; rc=$$?; \
	echo "eq_s $$(( $$(date +%s) - start )) exit $$rc" > runtime.txt; cat runtime.txt; \
	grep "Verdict:" eq.out | tail -1; \
	test $$rc -eq 0 || { echo "FAIL eq-unit $(UNIT): exit $$rc, see $(EQ_DIR)/eq.out"; exit 1; }
	@echo "PASS eq-unit $(UNIT): routed netlist equal to the RTL"

# A unit with kept modules is proved in parts, each job as above: every kept
# module against the RTL of its module with the parameters of its place, each
# level with the kept modules below it as boxes, and the routed netlist against
# the netlist of synthesis. Every part must pass.
EQ_SPLIT_BUDGET_S ?= 1800

eq-split:
	@test -s $(EQ_NETLIST) || { echo "FAIL eq-unit $(UNIT): no routed netlist, run make layout-unit first"; exit 1; }
	@test -s $(SYNTH_UNIT_NETLIST) || { echo "FAIL eq-unit $(UNIT): no netlist of synthesis"; exit 1; }
	@test -d $(SYNTH_UNIT_DIR)/stages || { echo "FAIL eq-unit $(UNIT): no synthesis stages"; exit 1; }
	@rm -rf $(EQ_DIR)
	@libs="$(SYNTH_CELL_LIB)"; \
	for m in $$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(SYNTH_UNIT_NETLIST) | sort -u); do \
	  libs="$$libs $(SYNTH_PDK)/sg13g2_sram/lib/$${m}_slow_1p08V_125C.lib"; \
	done; \
	start=$$(date +%s); \
	python3 tools/eq_split.py --unit $(UNIT) --keep "$(SYNTH_KEEP)" --netlist $(SYNTH_UNIT_NETLIST) \
	  --routed $(EQ_NETLIST) --stages $(SYNTH_UNIT_DIR)/stages --flist $(SYNTH_RTL_F) $$(printf -- '--lib %s ' $$libs) \
	  $(addprefix --clock ,$(EQ_CLOCKS)) --reset "$(EQ_RESET)" --reset-cycles $(EQ_RESET_CYCLES) \
	  --golden-x $(EQ_GOLDEN_X) --budget $(EQ_SPLIT_BUDGET_S) --threads $(SYNTH_THREADS) --out $(EQ_DIR) \
	  --gatesyn $(GATESYN) --eqcheck $(EQCHECK); rc=$$?; \
	echo "eq_s $$(( $$(date +%s) - start )) exit $$rc" > $(EQ_DIR)/runtime.txt; cat $(EQ_DIR)/runtime.txt; \
	test $$rc -eq 0 || { echo "FAIL eq-unit $(UNIT): see $(EQ_DIR)/summary.tsv"; exit 1; }
	@echo "PASS eq-unit $(UNIT): routed netlist equal to the RTL, in parts"

# -----------------------------------------------------------------------------
# Release layout
# -----------------------------------------------------------------------------

# Every unit of the design, each laid out and proved alone, and the netlist of
# synth simulated from unknown state (gls). zt_mac is laid out once, for port
# 0, because its PORT parameter changes no logic. PNR_JOBS units run at once,
# the buffer first because it takes longest.
PNR_UNITS        ?= zt_qm zt_gcl zt_corr zt_pdly zt_csr zt_psf zt_parse zt_servo zt_fdb zt_tod zt_mac
PNR_JOBS         ?= 2
PNR_DIR          := $(SYNTH_BUILD)/pnr

.PHONY: $(addprefix pnr-,$(PNR_UNITS)) pnr-gls
pnr:
	@test -s $(SYNTH_NETLIST) || { echo "FAIL pnr: no netlist of the whole design, run make synth first"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) pnr-gls $(addprefix pnr-,$(PNR_UNITS)) || true
	@failed=""; \
	for u in gls $(PNR_UNITS); do test -e $(PNR_DIR)/$$u.pass || failed="$$failed $$u"; done; \
	test -z "$$failed" || { echo "FAIL pnr:$$failed"; exit 1; }; \
	echo "PASS pnr: gls $(PNR_UNITS)"

# The stock flow is run one step at a time, so a unit's make takes neither
# the job slots nor the keep-going of this one
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@$(MAKE) --no-print-directory -j1 -S layout-unit UNIT=$* > $(PNR_DIR)/$*.log 2>&1 && \
	  $(MAKE) --no-print-directory -j1 -S eq-unit UNIT=$* >> $(PNR_DIR)/$*.log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|NOTE)|^(slow|fast) |^negative|^missing|^unparsed" $(PNR_DIR)/$*.log | sed 's/^/$*: /'; \
	  test $$rc -eq 0 && touch $(PNR_DIR)/$*.pass

pnr-gls:
	@$(MAKE) --no-print-directory -j1 -S gls > $(PNR_DIR)/gls.log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL)" $(PNR_DIR)/gls.log | sed 's/^/gls: /'; \
	  test $$rc -eq 0 && touch $(PNR_DIR)/gls.pass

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
	@$(call LAYOUT_CHECK,$(LAYOUT_BUILD),$(SYNTH_TOP),layout-top,$(TOP_FLOW))

# -----------------------------------------------------------------------------
# Timing between units
# -----------------------------------------------------------------------------

# The logic delay at each port of every unit netlist of synth-unit, by
# OpenSTA at the slow corner without wires, and of every path from an input
# to an output of the unit, joined over the connections of zt_top into pairs
# of units and chains through a unit. A unit without a netlist fails the
# target. The units are timed BOUNDARY_JOBS at a time.
STA              ?= sta
BOUNDARY_DIR     := build/boundary
BOUNDARY_UNITS   := $(filter zt_%,$(SYNTH_UNITS))
BOUNDARY_JOBS    ?= 2

.PHONY: boundary $(addprefix boundary-,$(BOUNDARY_UNITS))
boundary:
	@mkdir -p $(BOUNDARY_DIR)
	@rm -f $(BOUNDARY_DIR)/boundary.tsv
	@$(MAKE) --no-print-directory -k -j $(BOUNDARY_JOBS) $(addprefix boundary-,$(BOUNDARY_UNITS))
	@python3 syn/boundary.py --ports $(BOUNDARY_DIR) > $(BOUNDARY_DIR)/boundary.tsv; rc=$$?; \
	  cat $(BOUNDARY_DIR)/boundary.tsv; \
	  test $$rc -eq 0 || { echo "FAIL boundary: see the lines above"; exit 1; }
	@echo "PASS boundary: $(BOUNDARY_DIR)/boundary.tsv"

$(addprefix boundary-,$(BOUNDARY_UNITS)): boundary-%:
	@mkdir -p $(BOUNDARY_DIR)
	@rm -f $(BOUNDARY_DIR)/$*.ports
	@test -s $(SYNTH_BUILD)/$*.v || { echo "FAIL boundary: no netlist of $*, run make synth-unit UNIT=$*"; exit 1; }
	@libs="$(SYNTH_CELL_LIB)"; \
	  for m in $$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(SYNTH_BUILD)/$*.v | sort -u); do \
	    libs="$$libs $(SYNTH_PDK)/sg13g2_sram/lib/$${m}_slow_1p08V_125C.lib"; \
	  done; \
	  UNIT=$* NETLIST=$(SYNTH_BUILD)/$*.v OUT=$(BOUNDARY_DIR)/$*.ports.tmp LIBS="$$libs" \
	    $(STA) -no_init -no_splash -exit syn/boundary.tcl > $(BOUNDARY_DIR)/$*.log 2>&1 && \
	  ! grep -q "^Error" $(BOUNDARY_DIR)/$*.log && test -s $(BOUNDARY_DIR)/$*.ports.tmp || \
	  { tail -5 $(BOUNDARY_DIR)/$*.log; echo "FAIL boundary: $*"; exit 1; }
	@mv $(BOUNDARY_DIR)/$*.ports.tmp $(BOUNDARY_DIR)/$*.ports
	@echo "boundary $*: $$(grep -c '^through' $(BOUNDARY_DIR)/$*.ports) paths through the unit"
