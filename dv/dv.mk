# =============================================================================
# dv.mk : testbench build and run rules
# =============================================================================

# =============================================================================
# Settings
# =============================================================================

DV_BUILD      ?= build/verilator
DV_RTL_F      ?= rtl/zt.f rtl/sram/sram.f
DV_TB_F       := dv/tb/tb.f
DV_C          := dv/model/zt_model.c dv/model/zt_model_ptp.c $(wildcard dv/model/zt_pcap.c)
DV_SEED       ?= 1
DV_JOBS       ?= 8
VERILATOR     ?= verilator
DV_BIN        := $(DV_BUILD)/obj/Vtb_top

TESTS         := fwd_basic fwd_order line_rate_64 line_rate_65 latency_ct errors \
                 reserved_class reset_rx reset_core random_init host_pause mcast_reserve id_reuse

# Transparent clock tests and their checks
include dv/ptp.mk
TESTS         += $(DV_PTP_TESTS)

# Two-step table, peer delay, servo and chain tests
include dv/ts.mk
TESTS         += $(DV_TS_TESTS)
# Time-triggered egress, stream filter, counter and table tests
include dv/gcl.mk
TESTS         += $(DV_GCL_TESTS)
# Runt storm, pool, stream gate and octet counter tests
include dv/release.mk
TESTS         += $(DV_REL_TESTS)

# Time base state after a core reset
TESTS         += tod_reset_state

# Message actions, guard band, runt and line-rate tests
include dv/msg.mk
TESTS         += $(DV_MSG_TESTS)

# Tests that fail on the current design, each listed in the known issues of the
# README. They run and report, but do not fail the suite.
TESTS_KNOWN_FAIL ?=

# Tests that pass in the simulator but fail under Verilator, each listed in the
# known issues of the README. They count as known failures of dv-test and
# coverage only.
TESTS_KNOWN_FAIL_VERILATOR ?=
DV_KNOWN_FAIL := $(TESTS_KNOWN_FAIL) $(TESTS_KNOWN_FAIL_VERILATOR)

# Warnings left on but not fatal, each with its reason
#   WIDTHTRUNC, WIDTHEXPAND  the testbench packs int fields into narrow ports
#   UNUSEDSIGNAL             monitors read only part of some buses
#   INITIALDLY               drivers start in initial blocks with delayed writes
DV_WAIVERS    := -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-INITIALDLY

# The C model is built apart at -O2, so that the generated code keeps the
# cheaper levels of dv/scripts/tb_cxx.mk and the build stays short.
DV_CC         ?= gcc
DV_MODEL_LIB  := $(DV_BUILD)/model/libztmodel.a

$(DV_MODEL_LIB): $(DV_C) $(wildcard dv/model/*.h)
	@mkdir -p $(DV_BUILD)/model
	cd $(DV_BUILD)/model && for f in $(abspath $(DV_C)); do \
	  $(DV_CC) -O2 -fPIC -I$(CURDIR)/dv/model -c $$f || exit 1; done
	ar rcs $@ $(patsubst %.c,$(DV_BUILD)/model/%.o,$(notdir $(DV_C)))

# Build settings. Verilator's gate optimization takes more than 30 minutes on
# this design, so it is off. Wide-word expansion is off too, because it adds
# an eighth to the C++ and two fifths to the design's fast-path classes, whose
# wide-word helpers the compiler inlines at the -O1 of dv/scripts/tb_cxx.mk.
# Every file is compiled on its own, so that dv/scripts/tb_cxx.mk can build the
# testbench's large initial coroutines at -O0.
DV_OPT        ?= -fno-gate -fno-expand --output-groups 0
DV_CXX_MK     := $(CURDIR)/dv/scripts/tb_cxx.mk

# Unknown initial values are randomized so that random_init can seed them.
# The RTL files set no time unit, so they take 1ns/1ps.
DV_VFLAGS     := --binary --timing --assert --top-module tb_top -j $(DV_JOBS) $(DV_OPT) -MAKEFLAGS "-f $(DV_CXX_MK)" \
                 --x-assign unique --x-initial unique --timescale 1ns/1ps $(DV_WAIVERS) $(DV_COV) \
                 -CFLAGS "-I$(CURDIR)/dv/model" -LDFLAGS "$(abspath $(DV_MODEL_LIB)) -lz -lm"

DV_PLUS_random_init := +verilator+rand+reset+2 +verilator+seed+$(DV_SEED)

# Span of the long tests: full by default, and the shorter CI span in make
# coverage. doc/test_plan.rst gives both spans of each test.
DV_SPAN       ?= full

# Line and branch coverage, for example DV_COV = --coverage-line --coverage-user
DV_COV        ?=

# =============================================================================
# Build
# =============================================================================

DV_SOURCES    := $(shell sed -e '/^\s*[-+#]/d' $(DV_TB_F)) $(wildcard dv/tb/*.svh) \
                 $(DV_C) $(wildcard dv/model/*.h) $(DV_RTL_F) $(wildcard dv/*.vlt)

# The object cache is off, so that every build compiles in full and its time
# is the real one
$(DV_BIN): $(DV_SOURCES) $(DV_MODEL_LIB) $(DV_CXX_MK)
	@mkdir -p $(DV_BUILD)
	OBJCACHE= $(VERILATOR) $(DV_VFLAGS) --Mdir $(DV_BUILD)/obj $(addprefix -f ,$(DV_RTL_F)) -f $(DV_TB_F) \
	  > $(DV_BUILD)/build.log 2>&1 || (tail -40 $(DV_BUILD)/build.log; exit 1)

.PHONY: dv-build
dv-build: $(DV_BIN)

# =============================================================================
# Run
# =============================================================================

# One test by name: make dv-run-fwd_basic. The log holds the SUMMARY line,
# and a test with a DV_POST_<test> command passes only if that check passes too.
.PHONY: $(addprefix dv-run-,$(TESTS) $(DV_PTP_RELEASE) $(DV_TS_RELEASE))
$(addprefix dv-run-,$(TESTS) $(DV_PTP_RELEASE) $(DV_TS_RELEASE)): dv-run-%: $(DV_BIN)
	@rm -f $(DV_BUILD)/$*.result
	@$(DV_BIN) +TEST=$* +SEED=$(DV_SEED) +SPAN=$(DV_SPAN) $(DV_PLUS_$*) $(if $(DV_COV),+verilator+coverage+file+$(DV_BUILD)/$*.dat) \
	  > $(DV_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^SUMMARY.* : PASS" $(DV_BUILD)/$*.log \
	    $(if $(DV_POST_$*),&& $(DV_POST_$*) >> $(DV_BUILD)/$*.log 2>&1); \
	  then echo PASS > $(DV_BUILD)/$*.result; echo "PASS $*"; \
	  else echo FAIL > $(DV_BUILD)/$*.result; echo "FAIL $*"; \
	    grep -E "^ERROR|%Error|SUMMARY" $(DV_BUILD)/$*.log | head -20; exit 1; fi

# Tests with a CI span, longest first. They start ahead of the others, so that
# the last test to finish is a short one.
DV_LONG_TESTS := runt_after_dresp ts_accuracy tc_accuracy cbs_share servo_limits latency_gated servo_lock_short \
                 pdly_init rr_track gcl_swap_mid_frame gcl_edges gcl_late_change gcl_tod_set

# Every test, then a failure if any of them failed
.PHONY: dv-test
dv-test: $(DV_BIN)
	@rm -f $(DV_BUILD)/failed.txt
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(DV_JOBS) \
	  $(addprefix dv-run-,$(filter $(TESTS),$(DV_LONG_TESTS)) $(filter-out $(DV_LONG_TESTS),$(TESTS))) || true
	@for t in $(TESTS); do \
	  if grep -qx PASS $(DV_BUILD)/$$t.result 2>/dev/null; then \
	    case " $(DV_KNOWN_FAIL) " in *" $$t "*) echo "known issue $$t now passes";; esac; \
	  else \
	    case " $(DV_KNOWN_FAIL) " in \
	      *" $$t "*) echo "known issue $$t fails as listed";; \
	      *) echo $$t >> $(DV_BUILD)/failed.txt;; \
	    esac; \
	  fi; \
	done
	@grep -h "^MEASURE" $(addprefix $(DV_BUILD)/,$(addsuffix .log,$(TESTS))) 2>/dev/null || true
	@if [ -s $(DV_BUILD)/failed.txt ]; then echo "failed:"; cat $(DV_BUILD)/failed.txt; exit 1; fi
	@echo "$(words $(TESTS)) tests run, none failed outside the known issues"

# =============================================================================
# Coverage
# =============================================================================

# The whole suite under Verilator with line and branch coverage of the RTL,
# against the 90% target of both. Every test but a listed known failure must
# leave its data file. The files are merged by verilator_coverage, and
# coverage.py sums the merged file by unit, less the exclusions of
# dv/coverage_exclude.tsv. A measure listed in COV_KNOWN_MISS stands in the
# known issues of the README and is reported without failing. Failed tests fail
# the target after the figures are printed.
COV_BUILD      ?= build/coverage
COV_SPAN       ?= ci
# Testbench files kept out of the count
COV_VLT        := dv/coverage.vlt
COV_FLAGS      := --coverage-line --coverage-user $(COV_VLT)
COV_TARGET     ?= 90
COV_KNOWN_MISS ?=
COV_EXCLUDE    := dv/coverage_exclude.tsv

# Cover points of the testbench, each hit or listed with its reason
COV_POINTS_MISS := dv/cover_known_miss.tsv

# The build alone, which .ci/run starts ahead of the rest of make test
.PHONY: coverage-build
coverage-build:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) dv-build DV_BUILD=$(COV_BUILD) \
	  DV_COV="$(COV_FLAGS)"

.PHONY: coverage
coverage:
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/*.dat $(COV_BUILD)/coverage.info $(COV_BUILD)/targets.failed
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) dv-test DV_BUILD=$(COV_BUILD) \
	  DV_COV="$(COV_FLAGS)" DV_SPAN=$(COV_SPAN); echo $$? > $(COV_BUILD)/suite.rc
	@rm -f $(COV_BUILD)/data.txt; missing=""; for t in $(TESTS); do \
	  if [ -s $(COV_BUILD)/$$t.dat ]; then echo $(COV_BUILD)/$$t.dat >> $(COV_BUILD)/data.txt; \
	  else case " $(DV_KNOWN_FAIL) " in \
	    *" $$t "*) echo "known issue $$t left no coverage data and is not counted";; \
	    *) missing="$$missing $$t";; esac; fi; done; \
	  if [ -n "$$missing" ]; then echo "FAIL coverage: no coverage data from$$missing"; exit 1; fi
	verilator_coverage -write $(COV_BUILD)/merged.dat $$(cat $(COV_BUILD)/data.txt)
	verilator_coverage -write-info $(COV_BUILD)/coverage.info $(COV_BUILD)/merged.dat
	python3 dv/scripts/coverage.py $(COV_BUILD)/merged.dat --target $(COV_TARGET) \
	  --exclude $(COV_EXCLUDE) --uncovered $(COV_BUILD)/uncovered.txt --known-miss "$(COV_KNOWN_MISS)" \
	  || touch $(COV_BUILD)/targets.failed
	python3 dv/scripts/cover_points.py $(COV_BUILD)/merged.dat --known-miss $(COV_POINTS_MISS) \
	  || touch $(COV_BUILD)/targets.failed
	@[ ! -e $(COV_BUILD)/targets.failed ] || { echo "FAIL coverage: line, branch or cover point target missed"; exit 1; }
	@[ "$$(cat $(COV_BUILD)/suite.rc)" = 0 ] || { echo "FAIL coverage: tests failed under Verilator"; exit 1; }
