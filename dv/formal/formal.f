rtl/common/zt_sync.sv
rtl/common/zt_cdc_fifo.sv
rtl/fdb/zt_fdb_rr.sv
dv/formal/zt_cdc_fifo_fv.sv
dv/formal/zt_fdb_rr_fv.sv
dv/formal/tb_formal.sv
