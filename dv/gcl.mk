# =============================================================================
# gcl.mk : gate, shaper, stream filter, counter and table tests
# =============================================================================

DV_GCL_TESTS  := ptp_trap vid0 sp_order latency_gated gcl_edges gcl_swap_mid_frame gcl_base_past gcl_cte \
                 gcl_short_entries gcl_tod_set gcl_late_change cbs_share qmaxsdu_trunc \
                 psf_filter psf_oversize psf_meter psf_ipv stats apb_tables

DV_C          += dv/model/zt_model_gcl.c dv/model/zt_model_psf.c

# Tests of the stream filters and new counters fail until those units are in
# the design, and vid0 until priority-tagged frames take the PVID. Each stands
# in the known issues of the README.
DV_GCL_PENDING := vid0 psf_filter psf_oversize psf_meter psf_ipv stats apb_tables
TESTS_KNOWN_FAIL += $(DV_GCL_PENDING)
