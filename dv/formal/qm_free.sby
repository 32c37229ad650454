# Free list at 16 cells and three ports, unbounded by k-induction
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 11

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL --top zt_qm_free_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_free_fv.sv
prep -top zt_qm_free_fv
proof: memory_map

[files]
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/qm/zt_qm_rr.sv
../../rtl/qm/zt_qm_free.sv
zt_qm_free_fv.sv
