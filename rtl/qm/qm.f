rtl/qm/zt_qm_pkg.sv
rtl/qm/zt_qm_rr.sv
rtl/qm/zt_qm_bank.sv
rtl/qm/zt_qm_free.sv
rtl/qm/zt_qm_link.sv
rtl/qm/zt_qm_desc.sv
rtl/qm/zt_qm_store.sv
rtl/qm/zt_qm_stage.sv
rtl/qm/zt_qm_end.sv
rtl/qm/zt_qm_late.sv
rtl/qm/zt_qm_wr.sv
rtl/qm/zt_qm_rd.sv
rtl/qm/zt_qm_ecnt.sv
rtl/qm/zt_qm_rsv.sv
rtl/qm/zt_qm_pool.sv
rtl/qm/zt_qm_admit.sv
rtl/qm/zt_qm_adm.sv
rtl/qm/zt_qm_htx.sv
rtl/qm/zt_qm_hrx.sv
rtl/qm/zt_qm.sv
