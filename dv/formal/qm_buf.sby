# Free list, links and egress counts together at 16 cells and three ports
[tasks]
proof
cover
deep_witness

[options]
proof: mode bmc
proof: depth 7
cover: mode cover
cover: depth 7
deep_witness: mode bmc
deep_witness: depth 28
deep_witness: expect fail

[engines]
proof: abc bmc3
cover: smtbmc yices
deep_witness: abc bmc3 -S 16

[script]
proof: read_slang -DFORMAL --top zt_qm_buf_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_buf_fv.sv
cover: read_slang -DFORMAL --top zt_qm_buf_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_buf_fv.sv
deep_witness: read_slang -DFORMAL -DFORMAL_WITNESS -DFORMAL_GUIDE --top zt_qm_buf_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_free.sv zt_qm_link.sv zt_qm_ecnt.sv zt_qm_buf_fv.sv
prep -top zt_qm_buf_fv
deep_witness: chformal -assert -remove */a_*

[files]
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/qm/zt_qm_rr.sv
../../rtl/qm/zt_qm_free.sv
../../rtl/qm/zt_qm_link.sv
../../rtl/qm/zt_qm_ecnt.sv
zt_qm_buf_fv.sv
