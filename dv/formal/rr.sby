# Round-robin pick, unbounded by k-induction
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top zt_fdb_rr_fv zt_fdb_rr.sv zt_fdb_rr_fv.sv
prep -top zt_fdb_rr_fv

[files]
../../rtl/fdb/zt_fdb_rr.sv
zt_fdb_rr_fv.sv
