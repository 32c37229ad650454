# Decision order of one parser lane, unbounded by k-induction
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top zt_parse_dec_fv zt_pkg.sv zt_parse_pkg.sv zt_parse_dec.sv zt_parse_dec_fv.sv
prep -top zt_parse_dec_fv

[files]
../../rtl/zt_pkg.sv
../../rtl/parse/zt_parse_pkg.sv
../../rtl/parse/zt_parse_dec.sv
zt_parse_dec_fv.sv
