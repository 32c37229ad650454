# =============================================================================
# gls.mk : netlist simulation of zt_top from unknown state
# =============================================================================

GLS_BUILD    ?= build/gls
GLS_TEST     ?= tc_modes
GLS_CELL_DIR := $(SYNTH_PDK)/sg13g2_stdcell/verilog
GLS_CELLS    := $(GLS_CELL_DIR)/sg13g2_stdcell.v $(GLS_CELL_DIR)/sg13g2_udp.v
GLS_PKGS     := rtl/zt_pkg.sv rtl/common/zt_ram_plan_pkg.sv

# Every flop and memory word of the netlist starts unknown, as poppy leaves
# them. Timing paths and checks are off, so the run shows logic alone.
GLS_FLAGS    := -nospecify +define+ZT_GLS $(GLS_PKGS) $(SYNTH_NETLIST) -f rtl/sram/sram.f \
                $(addprefix -v ,$(GLS_CELLS)) -f $(DV_TB_F) $(DV_C) --c-include dv/model \
                --top tb_top -sv_lib $(basename $(SIM_LIBZ)) --cache $(GLS_BUILD)/cache

.PHONY: gls
gls:
	@test -s $(SYNTH_NETLIST) || { echo "FAIL gls: no netlist, run make synth first"; exit 1; }
	@for f in $(GLS_CELLS) $(SIM_LIBZ); do test -e $$f || { echo "FAIL gls: $$f missing"; exit 1; }; done
	@mkdir -p $(GLS_BUILD)
	@rm -f $(GLS_BUILD)/$(GLS_TEST).pass
	@start=$$(date +%s); \
	$(POPPY) sim $(GLS_FLAGS) --seed $(DV_SEED) +TEST=$(GLS_TEST) +SEED=$(DV_SEED) +PTP_PCAP=$(GLS_BUILD)/$(GLS_TEST).pcap \
	  > $(GLS_BUILD)/$(GLS_TEST).log 2>&1; rc=$$?; \
	echo "gls_s $$(( $$(date +%s) - start )) exit $$rc" > $(GLS_BUILD)/runtime.txt; cat $(GLS_BUILD)/runtime.txt; \
	if [ $$rc -ne 0 ] || ! grep -q "^SUMMARY.* : PASS" $(GLS_BUILD)/$(GLS_TEST).log; then \
	  echo "FAIL gls $(GLS_TEST) (simulator, exit $$rc)"; \
	  grep -E "ERROR|rror|ssert|SUMMARY" $(GLS_BUILD)/$(GLS_TEST).log | head -20; exit 1; fi
	@touch $(GLS_BUILD)/$(GLS_TEST).pass
	@echo "PASS gls $(GLS_TEST): netlist from unknown state, control outputs known after reset"
