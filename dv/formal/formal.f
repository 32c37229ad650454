rtl/zt_pkg.sv
rtl/parse/zt_parse_pkg.sv
rtl/common/zt_sync.sv
rtl/common/zt_cdc_fifo.sv
rtl/fdb/zt_fdb_rr.sv
dv/formal/zt_cdc_fifo_fv.sv
dv/formal/zt_fdb_rr_fv.sv
rtl/parse/zt_parse_dec.sv
dv/formal/zt_parse_dec_fv.sv
dv/formal/tb_formal.sv
