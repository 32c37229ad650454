# =============================================================================
# Makefile : lint, test and elaboration of Zanzibar-TSN
# =============================================================================

SHELL        := /bin/bash
TOP          := zt_top
RTL_F        := rtl/zt.f
SRAM_F       := rtl/sram/sram.f

include dv/dv.mk
include dv/mutants/mutants.mk
include tools/tools.mk
include dv/formal/formal.mk

.PHONY: all lint lint-verilator lint-slang test test-verilator clean
all: lint test elab

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(RTL_F) -f $(SRAM_F)

lint-slang:
	slang --quiet --top $(TOP) -f $(RTL_F) -f $(SRAM_F)

# One unit on its own, for example make lint-unit UNIT=servo
.PHONY: lint-unit
lint-unit:
	verilator --lint-only -Wall --top-module zt_$(UNIT) rtl/lint.vlt rtl/unit.vlt rtl/zt_pkg.sv \
	  -f rtl/common/common.f -f $(SRAM_F) -f rtl/$(UNIT)/$(UNIT).f
	slang --quiet --top zt_$(UNIT) rtl/zt_pkg.sv -f rtl/common/common.f -f $(SRAM_F) -f rtl/$(UNIT)/$(UNIT).f
# The gate engines alone, with the package sizes of other units waived
GCL_LINT_F := rtl/zt_pkg.sv rtl/common/zt_ram_plan_pkg.sv rtl/common/zt_ram_col.sv rtl/common/zt_ram_sp.sv rtl/common/zt_sram_macro.sv -f rtl/gcl/gcl.f

.PHONY: lint-gcl
lint-gcl:
	verilator --lint-only -Wall --top-module zt_gcl rtl/lint.vlt rtl/gcl/gcl.vlt $(GCL_LINT_F) -f $(SRAM_F)
	slang --quiet --top zt_gcl $(GCL_LINT_F) -f $(SRAM_F)

# =============================================================================
# Test
# =============================================================================

# Unit testbenches of the hardest units, each in its own build folder
UNIT_BUILD   := build/unit
UNIT_TESTS   := mac parse fdb csr corr ts qm pdly servo psf gcl

.PHONY: unit-test $(addprefix unit-,$(UNIT_TESTS))
unit-mac:
	dv/unit/mac/run.sh $(CURDIR)/$(UNIT_BUILD)/mac > /dev/null
	@echo "PASS unit mac"
unit-parse:
	dv/unit/parse/run.sh $(CURDIR)/$(UNIT_BUILD)/parse 1 2 3 4 > /dev/null
	@echo "PASS unit parse"
unit-fdb:
	dv/unit/fdb/run.sh $(CURDIR)/$(UNIT_BUILD)/fdb 1 > /dev/null
	@echo "PASS unit fdb"
unit-csr:
	dv/unit/csr/run.sh $(CURDIR)/$(UNIT_BUILD)/csr 1 > /dev/null
	@echo "PASS unit csr"
unit-corr:
	$(MAKE) --no-print-directory -C dv/unit/corr seeds SEEDS="1 2" BUILD=$(CURDIR)/$(UNIT_BUILD)/corr > /dev/null
	@echo "PASS unit corr"
unit-ts:
	dv/unit/ts/run.sh $(CURDIR)/$(UNIT_BUILD)/ts 1 2 > /dev/null
	@echo "PASS unit ts"
unit-qm:
	dv/unit/qm/run.sh $(CURDIR)/$(UNIT_BUILD)/qm > /dev/null
	@echo "PASS unit qm"
unit-pdly:
	dv/unit/pdly/run.sh $(CURDIR)/$(UNIT_BUILD)/pdly 1 > /dev/null
	@echo "PASS unit pdly"
unit-servo:
	dv/unit/servo/run.sh $(CURDIR)/$(UNIT_BUILD)/servo ci > /dev/null
	@echo "PASS unit servo"
unit-psf:
	dv/unit/psf/run.sh $(CURDIR)/$(UNIT_BUILD)/psf 1 2 > /dev/null
	@echo "PASS unit psf"
unit-gcl:
	dv/unit/gcl/run.sh $(CURDIR)/$(UNIT_BUILD)/gcl 1 2 > /dev/null
	@echo "PASS unit gcl"

# Line and branch coverage of the stream filter unit from its own testbench
# under Verilator, every case on six seeds, reported apart from the top-level
# figure of make coverage
PSF_COV_BUILD  ?= build/unit/psf_cov
PSF_COV_SEEDS  ?= 1 2 3 4 5 6

.PHONY: coverage-unit-psf
coverage-unit-psf:
	@mkdir -p $(PSF_COV_BUILD)
	@rm -f $(PSF_COV_BUILD)/*.dat $(PSF_COV_BUILD)/unit.failed
	@dv/unit/psf/run.sh $(CURDIR)/$(PSF_COV_BUILD) $(PSF_COV_SEEDS) > $(PSF_COV_BUILD)/run.log 2>&1 || \
	  touch $(PSF_COV_BUILD)/unit.failed
	@grep -c "^PASS" $(PSF_COV_BUILD)/run.log | sed 's/$$/ unit runs passed/'
	@grep "^FAIL" $(PSF_COV_BUILD)/run.log || true
	@ls $(PSF_COV_BUILD)/coverage_*.dat > /dev/null 2>&1 || { echo "FAIL coverage-unit-psf: no coverage data"; exit 1; }
	verilator_coverage -write $(PSF_COV_BUILD)/merged.dat $(PSF_COV_BUILD)/coverage_*.dat
	python3 dv/scripts/coverage.py $(PSF_COV_BUILD)/merged.dat --unit psf --target $(COV_TARGET) \
	  --exclude $(COV_EXCLUDE) --uncovered $(PSF_COV_BUILD)/uncovered.txt
	@[ ! -e $(PSF_COV_BUILD)/unit.failed ] || { echo "FAIL coverage-unit-psf: unit cases failed"; exit 1; }

# The unit testbenches are independent, so they run side by side
UNIT_JOBS    ?= $(shell nproc)

unit-test:
	@$(MAKE) --no-print-directory -j $(UNIT_JOBS) $(addprefix unit-,$(UNIT_TESTS))

# In make test the unit testbenches run in the simulator, which builds each one
# in seconds where Verilator takes minutes. The servo's lock cases run there in
# seconds too.
.PHONY: unit-test-sim
unit-test-sim:
	@$(MAKE) --no-print-directory -j $(UNIT_JOBS) $(addprefix sim-unit-,$(SIM_UNITS) servo)

# The top-level suite runs once, under Verilator with line and branch coverage
# (make coverage), and its long tests run their CI span. The simulator runs
# random_init, whose random start state it gives to the design alone, and the
# two-switch chain, which has its own top. The coverage build comes first,
# because the suite waits on it.
test: coverage unit-test-sim sim-run-random_init sim-chain-test

test-verilator: dv-test

# Long runs kept out of the per-change checks, and the whole top-level suite
# under the simulator, which runs it faster than Verilator. Its tests run their
# full span (DV_SPAN=full), which gives the figures of the README.
.PHONY: release-test unit-servo-release
release-test: $(addprefix sim-run-,$(DV_PTP_RELEASE) $(DV_TS_RELEASE) $(CHAIN_RELEASE)) unit-servo-release \
              sim-test unit-test

# Servo lock at the full 128 Syncs per second
unit-servo-release:
	dv/unit/servo/run.sh $(CURDIR)/$(UNIT_BUILD)/servo_release release > /dev/null
	@echo "PASS unit servo release"

clean:
	rm -rf build
