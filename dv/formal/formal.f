rtl/zt_pkg.sv
rtl/common/zt_ram_plan_pkg.sv
rtl/common/zt_ram_col.sv
rtl/common/zt_sram_macro.sv
rtl/common/zt_ram_sp.sv
rtl/parse/zt_parse_pkg.sv
rtl/common/zt_sync.sv
rtl/common/zt_cdc_fifo.sv
rtl/fdb/zt_fdb_rr.sv
rtl/fdb/zt_fdb_arb.sv
dv/formal/zt_cdc_fifo_fv.sv
dv/formal/zt_fdb_rr_fv.sv
dv/formal/zt_fdb_arb_fv.sv
rtl/qm/zt_qm_pkg.sv
rtl/qm/zt_qm_rr.sv
rtl/qm/zt_qm_free.sv
rtl/qm/zt_qm_link.sv
rtl/qm/zt_qm_ecnt.sv
dv/formal/zt_qm_free_fv.sv
dv/formal/zt_qm_walk_fv.sv
dv/formal/zt_qm_buf_fv.sv
rtl/qm/zt_qm_rsv.sv
rtl/qm/zt_qm_pool.sv
rtl/qm/zt_qm_admit.sv
rtl/qm/zt_qm_adm.sv
dv/formal/zt_qm_order_fv.sv
rtl/qm/zt_qm_bank.sv
dv/formal/zt_qm_bank_fv.sv
rtl/gcl/zt_gcl_pkg.sv
rtl/gcl/zt_gcl_sel.sv
dv/formal/zt_gcl_sel_fv.sv
rtl/parse/zt_parse_dec.sv
dv/formal/zt_parse_dec_fv.sv
rtl/sram/zt_sram_model.sv
rtl/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/psf/zt_psf_pkg.sv
rtl/psf/zt_psf_pin.sv
rtl/psf/zt_psf_filter.sv
rtl/psf/zt_psf_loadq.sv
rtl/psf/zt_psf_meter.sv
rtl/psf/zt_psf_sgate.sv
rtl/psf/zt_psf_cnt.sv
rtl/psf/zt_psf_reg.sv
rtl/psf/zt_psf.sv
dv/formal/zt_psf_dec_fv.sv
dv/formal/tb_formal.sv
