# =============================================================================
# msg.mk : message action, guard band, runt and line-rate tests
# =============================================================================

DV_MSG_TESTS  := tc_msg_cross gb_hold psf_meter_pass runt_sweep mixed_line_rate ingress_waits
DV_MSG_PCAP   := tc_msg_cross runt_sweep mixed_line_rate ingress_waits

$(foreach t,$(DV_MSG_PCAP),$(eval DV_PLUS_$(t) += +PTP_PCAP=$(DV_BUILD)/$(t).pcap))
$(foreach t,$(DV_MSG_PCAP),$(eval DV_POST_$(t) := $(PTP_CHECK) $(DV_BUILD)/$(t).pcap))
$(foreach t,$(DV_MSG_PCAP),$(eval SIM_PLUS_$(t) = +PTP_PCAP=$$(SIM_BUILD)/$(t).pcap))
$(foreach t,$(DV_MSG_PCAP),$(eval SIM_POST_$(t) = $$(PTP_CHECK) $$(SIM_BUILD)/$(t).pcap))
