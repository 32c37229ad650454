# Link walker and egress counts, unbounded by k-induction
[tasks]
proof
cover
cover_multi

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 9
cover_multi: mode cover
cover_multi: depth 16

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices
cover_multi: smtbmc yices

[script]
proof: read_slang -DFORMAL -DFORMAL_INV -G NB=3 -G CELLS=8 -G PRE=4 -G MAXC=2 -G JOBS=2 --top zt_qm_walk_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_walk_fv.sv
cover: read_slang -DFORMAL -G NB=3 -G CELLS=8 -G PRE=4 -G MAXC=2 -G JOBS=2 --top zt_qm_walk_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_walk_fv.sv
cover_multi: read_slang -DFORMAL -DFORMAL_GUIDE -G NB=3 -G CELLS=8 -G PRE=4 -G MAXC=2 -G JOBS=2 --top zt_qm_walk_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_walk_fv.sv
prep -top zt_qm_walk_fv
proof: memory_map

[files]
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/qm/zt_qm_rr.sv
../../rtl/qm/zt_qm_link.sv
../../rtl/qm/zt_qm_ecnt.sv
zt_qm_walk_fv.sv
