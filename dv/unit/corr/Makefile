# =============================================================================
# Makefile : unit test of the egress editor lane
# =============================================================================

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_corr
SEED  ?= 1
SEEDS ?= 1 2 3

RTL   := $(ROOT)/rtl/zt_pkg.sv \
         $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common/common.f $(ROOT)/rtl/sram/sram.f $(ROOT)/rtl/corr/corr.f))
TB    := $(CURDIR)/tb_corr_lane.sv
MODEL := $(CURDIR)/corr_model.c

VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
          --top-module tb_corr_lane -CFLAGS -O1 -LDFLAGS -lz $(UNIT_VFLAGS)

.PHONY: run seeds coverage clean

$(BUILD)/sim/Vtb_corr_lane: $(RTL) $(TB) $(MODEL)
	mkdir -p $(BUILD)/sim
	verilator $(VFLAGS) --Mdir $(BUILD)/sim $(RTL) $(TB) $(MODEL)

$(BUILD)/cov/Vtb_corr_lane: $(RTL) $(TB) $(MODEL)
	mkdir -p $(BUILD)/cov
	verilator $(VFLAGS) --coverage-line --Mdir $(BUILD)/cov $(RTL) $(TB) $(MODEL)

$(BUILD)/top/Vtb_corr: $(RTL) $(CURDIR)/tb_corr.sv $(MODEL)
	mkdir -p $(BUILD)/top
	verilator $(subst tb_corr_lane,tb_corr,$(VFLAGS)) --Mdir $(BUILD)/top $(RTL) $(CURDIR)/tb_corr.sv $(MODEL)

run: $(BUILD)/sim/Vtb_corr_lane
	$< +seed=$(SEED)

seeds: $(BUILD)/sim/Vtb_corr_lane $(BUILD)/top/Vtb_corr
	set -e; for s in $(SEEDS); do $< +seed=$$s; $(BUILD)/top/Vtb_corr +seed=$$s; done

coverage: $(BUILD)/cov/Vtb_corr_lane
	cd $(BUILD)/cov && ./Vtb_corr_lane +seed=$(SEED) && \
	verilator_coverage --annotate annotated --annotate-min 1 coverage.dat | tail -3

clean:
	rm -rf $(BUILD)
