# Link walker and egress counts at 16 cells and three ports
[tasks]
proof
cover

[options]
proof: mode bmc
cover: mode cover
proof: depth 9
cover: depth 9

[engines]
proof: abc bmc3
cover: smtbmc yices

[script]
proof: read_slang -DFORMAL --top zt_qm_walk_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_walk_fv.sv
cover: read_slang -DFORMAL --top zt_qm_walk_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_walk_fv.sv
prep -top zt_qm_walk_fv

[files]
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/qm/zt_qm_rr.sv
../../rtl/qm/zt_qm_link.sv
../../rtl/qm/zt_qm_ecnt.sv
zt_qm_walk_fv.sv

