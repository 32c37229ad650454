# Rounds and lane wait of the decision arbiter, unbounded by k-induction
[tasks]
proof
cover
witness

[options]
proof: mode prove
proof: depth 8
cover: mode cover
cover: depth 12
witness: mode bmc
witness: depth 60
witness: expect fail

[engines]
proof: smtbmc bitwuzla
cover: smtbmc bitwuzla
witness: abc bmc3

[script]
proof: read_slang -DFORMAL -DSYNTHESIS --top zt_fdb_arb_fv zt_pkg.sv zt_fdb_rr.sv zt_fdb_arb.sv zt_fdb_arb_fv.sv
cover: read_slang -DFORMAL -DSYNTHESIS --top zt_fdb_arb_fv zt_pkg.sv zt_fdb_rr.sv zt_fdb_arb.sv zt_fdb_arb_fv.sv
witness: read_slang -DFORMAL -DFORMAL_WITNESS -DFORMAL_GUIDE -DSYNTHESIS --top zt_fdb_arb_fv zt_pkg.sv zt_fdb_rr.sv zt_fdb_arb.sv zt_fdb_arb_fv.sv
prep -top zt_fdb_arb_fv
witness: chformal -assert -remove */a_*

[files]
../../rtl/zt_pkg.sv
../../rtl/fdb/zt_fdb_rr.sv
../../rtl/fdb/zt_fdb_arb.sv
zt_fdb_arb_fv.sv
