# Selection progress and top class of one port, unbounded by k-induction
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top zt_gcl_sel_fv zt_pkg.sv zt_gcl_pkg.sv zt_gcl_sel.sv zt_gcl_sel_fv.sv
prep -top zt_gcl_sel_fv

[files]
../../rtl/zt_pkg.sv
../../rtl/gcl/zt_gcl_pkg.sv
../../rtl/gcl/zt_gcl_sel.sv
zt_gcl_sel_fv.sv
