# =============================================================================
# ptp.mk : transparent clock tests and their capture checks
# =============================================================================

# tc_rollover runs about 4 million cycles, because the residence counter
# cannot be set and reaches its seconds rollover only through a raised addend.
DV_PTP_TESTS   := tc_accuracy tc_lock_phase tc_freq_step tc_bad_fcs tc_tod_step tc_b2b_l2 tc_modes tc_phy_rr tc_phy_rr_change pps_capture
DV_PTP_RELEASE := tc_rollover
DV_PTP_PCAP    := tc_accuracy tc_lock_phase tc_freq_step tc_bad_fcs tc_tod_step tc_b2b_l2 tc_modes tc_phy_rr tc_phy_rr_change tc_rollover

PTP_CHECK      ?= python3 dv/scripts/check_pcap.py

# Every PTP egress frame goes to a capture beside the log, and tshark decodes it
# after the run
$(foreach t,$(DV_PTP_PCAP),$(eval DV_PLUS_$(t) += +PTP_PCAP=$(DV_BUILD)/$(t).pcap))
$(foreach t,$(DV_PTP_PCAP),$(eval DV_POST_$(t) := $(PTP_CHECK) $(DV_BUILD)/$(t).pcap))

# =============================================================================
# Regeneration of the stimulus frames
# =============================================================================

.PHONY: dv-ptp-cases
dv-ptp-cases:
	python3 dv/tests/gen_ptp.py --out dv/tests/cases
