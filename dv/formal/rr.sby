[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top zt_fdb_rr_fv zt_fdb_rr.sv zt_fdb_rr_fv.sv
prep -top zt_fdb_rr_fv

[files]
../../rtl/fdb/zt_fdb_rr.sv
zt_fdb_rr_fv.sv
