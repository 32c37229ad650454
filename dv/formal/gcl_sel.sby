# Selection progress and top class of one port, unbounded by k-induction
[tasks]
proof
cover
cover_defer

[options]
proof: mode prove
proof: depth 8
cover: mode cover
cover: depth 16
cover_defer: mode cover
cover_defer: depth 24

[engines]
smtbmc yices

[script]
proof: read_slang -DFORMAL --top zt_gcl_sel_fv zt_pkg.sv zt_gcl_pkg.sv zt_gcl_sel.sv zt_gcl_sel_fv.sv
cover: read_slang -DFORMAL -G COVERS=1 --top zt_gcl_sel_fv zt_pkg.sv zt_gcl_pkg.sv zt_gcl_sel.sv zt_gcl_sel_fv.sv
cover_defer: read_slang -DFORMAL -G COVERS=2 --top zt_gcl_sel_fv zt_pkg.sv zt_gcl_pkg.sv zt_gcl_sel.sv zt_gcl_sel_fv.sv
prep -top zt_gcl_sel_fv

[files]
../../rtl/zt_pkg.sv
../../rtl/gcl/zt_gcl_pkg.sv
../../rtl/gcl/zt_gcl_sel.sv
zt_gcl_sel_fv.sv
