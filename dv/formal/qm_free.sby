# Free list at 16 cells and three ports
[tasks]
proof
cover
deep
deep_cover

[options]
proof: mode bmc
cover: mode cover
proof: depth 9
cover: depth 9
deep: mode bmc
deep_cover: mode cover
deep: depth 11
deep_cover: depth 11

[engines]
proof: abc bmc3
deep: abc bmc3
cover: smtbmc yices
deep_cover: smtbmc yices

[script]
proof: read_slang -DFORMAL --top zt_qm_free_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_free_fv.sv
cover: read_slang -DFORMAL --top zt_qm_free_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_free_fv.sv
deep: read_slang -DFORMAL -DFORMAL_DEEP --top zt_qm_free_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_free_fv.sv
deep_cover: read_slang -DFORMAL -DFORMAL_DEEP --top zt_qm_free_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_free_fv.sv
prep -top zt_qm_free_fv

[files]
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/qm/zt_qm_rr.sv
../../rtl/qm/zt_qm_free.sv
zt_qm_free_fv.sv
