# =============================================================================
# gls.mk : poppy runs of the synthesized zt_top netlist
# =============================================================================

GLS_BUILD    ?= build/gls
GLS_TEST     ?= tc_modes
GLS_CELLS    := $(addprefix $(SYNTH_PDK)/sg13g2_stdcell/verilog/,sg13g2_udp.v sg13g2_stdcell.v)
GLS_NETLIST  ?= $(SYNTH_NETLIST)

# The kit's cell models and the SRAM models run without timing, from the
# unknown state in which poppy starts every flop and RAM word. The testbench
# leaves out its internal stage probes (ZT_GLS) and checks every control
# output after reset (a_control_known in tb_top).
GLS_FLAGS    := -nospecify +define+ZT_GLS --timescale 1ns/1ps $(GLS_CELLS) -f $(SRAM_F) \
                $(GLS_NETLIST) rtl/zt_pkg.sv -f $(DV_TB_F) $(DV_C) --c-include dv/model \
                --top tb_top -sv_lib $(basename $(SIM_LIBZ)) --cache $(GLS_BUILD)/cache

.PHONY: gls
gls:
	@test -s $(GLS_NETLIST) || { echo "FAIL gls: no netlist $(GLS_NETLIST), run make synth first"; exit 1; }
	@for f in $(GLS_CELLS); do test -s $$f || { echo "FAIL gls: cell models $$f missing"; exit 1; }; done
	@mkdir -p $(GLS_BUILD)
	@$(POPPY) sim $(GLS_FLAGS) --seed $(DV_SEED) +TEST=$(GLS_TEST) +SEED=$(DV_SEED) \
	  +PTP_PCAP=$(GLS_BUILD)/$(GLS_TEST).pcap > $(GLS_BUILD)/$(GLS_TEST).log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "^SUMMARY.* : PASS" $(GLS_BUILD)/$(GLS_TEST).log; then \
	    echo "FAIL gls $(GLS_TEST) (netlist, exit $$rc)"; \
	    grep -E "ERROR|rror|ssert|SUMMARY" $(GLS_BUILD)/$(GLS_TEST).log | head -20; exit 1; fi
	@$(PTP_CHECK) $(GLS_BUILD)/$(GLS_TEST).pcap >> $(GLS_BUILD)/$(GLS_TEST).log 2>&1 || \
	  { echo "FAIL gls $(GLS_TEST) (capture check)"; tail -20 $(GLS_BUILD)/$(GLS_TEST).log; exit 1; }
	@echo "PASS gls: $(GLS_TEST) on $(GLS_NETLIST), started from unknown state"
