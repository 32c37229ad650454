# =============================================================================
# gcl.mk : gate, shaper, stream filter, counter and table tests
# =============================================================================

DV_GCL_TESTS  := ptp_trap vid0 sp_order latency_gated gcl_edges gcl_swap_mid_frame gcl_base_past gcl_cte \
                 gcl_short_entries gcl_tod_set gcl_late_change cbs_share cbs_lower qmaxsdu_trunc \
                 psf_filter psf_oversize psf_meter psf_ipv stats apb_tables

DV_C          += dv/model/zt_model_gcl.c dv/model/zt_model_psf.c

