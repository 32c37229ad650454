[options]
mode prove
depth 12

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
