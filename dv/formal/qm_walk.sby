# Link walker and egress counts at 16 cells and three ports, bounded to 9 steps
[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top zt_qm_walk_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_walk_fv.sv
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
