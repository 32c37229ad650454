rtl/fdb/zt_fdb_pkg.sv
rtl/fdb/zt_fdb_hash.sv
rtl/fdb/zt_fdb_rr.sv
rtl/fdb/zt_fdb_learnq.sv
rtl/fdb/zt_fdb_arb.sv
rtl/fdb/zt_fdb_update.sv
rtl/fdb/zt_fdb.sv
