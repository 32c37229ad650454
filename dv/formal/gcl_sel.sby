# Selection progress and order of one port, unbounded by k-induction
[options]
mode prove
depth 8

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
