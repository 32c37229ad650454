# =============================================================================
# release.mk : runt, pool, stream gate and octet counter tests
# =============================================================================

DV_REL_TESTS  := runt_storm dresp_pool_late sgate_pending octet_counters psf_churn sg_short_run qcfg_reserve_full \
                 host_lookup_mix dresp_runt_wait
DV_REL_PCAP   := runt_storm dresp_pool_late dresp_runt_wait

$(foreach t,$(DV_REL_PCAP),$(eval DV_PLUS_$(t) += +PTP_PCAP=$(DV_BUILD)/$(t).pcap))
$(foreach t,$(DV_REL_PCAP),$(eval DV_POST_$(t) := $(PTP_CHECK) $(DV_BUILD)/$(t).pcap))
$(foreach t,$(DV_REL_PCAP),$(eval SIM_PLUS_$(t) = +PTP_PCAP=$$(SIM_BUILD)/$(t).pcap))
$(foreach t,$(DV_REL_PCAP),$(eval SIM_POST_$(t) = $$(PTP_CHECK) $$(SIM_BUILD)/$(t).pcap))
