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

# =============================================================================
# Test
# =============================================================================

# Unit testbenches of the hardest units, each in its own build folder
UNIT_BUILD   := build/unit
UNIT_TESTS   := mac parse fdb csr corr qm

.PHONY: unit-test $(addprefix unit-,$(UNIT_TESTS))
unit-mac:
	dv/unit/mac/run.sh $(CURDIR)/$(UNIT_BUILD)/mac > /dev/null
	@echo "PASS unit mac"
unit-parse:
	dv/unit/parse/run.sh $(CURDIR)/$(UNIT_BUILD)/parse 1 2 > /dev/null
	@echo "PASS unit parse"
unit-fdb:
	dv/unit/fdb/run.sh 1 $(UNIT_BUILD)/fdb > /dev/null
	@echo "PASS unit fdb"
unit-csr:
	dv/unit/csr/run.sh 1 $(UNIT_BUILD)/csr > /dev/null
	@echo "PASS unit csr"
unit-corr:
	$(MAKE) --no-print-directory -C dv/unit/corr seeds SEEDS="1 2" BUILD=$(CURDIR)/$(UNIT_BUILD)/corr > /dev/null
	@echo "PASS unit corr"
unit-qm:
	dv/unit/qm/run.sh $(CURDIR)/$(UNIT_BUILD)/qm > /dev/null
	@echo "PASS unit qm"

unit-test: $(addprefix unit-,$(UNIT_TESTS))

# The top-level suite runs under the simulator. The same testbench builds and
# runs under Verilator (make test-verilator), which also measures coverage
test: unit-test sim-test

test-verilator: dv-test

# Long runs kept out of the per-change checks
.PHONY: release-test
release-test: $(addprefix sim-run-,$(DV_PTP_RELEASE))

clean:
	rm -rf build
