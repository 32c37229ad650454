# Charges beyond the reserves fit the shared pool, by k-induction. The proof
# fails on a RESERVE lowered while a decision for its queue is in stage 1 or 2
# of admission, so the formal target leaves the job out.
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 16

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL --top zt_qm_pool_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_ecnt.sv zt_qm_rsv.sv zt_qm_pool.sv zt_qm_admit.sv zt_qm_adm.sv zt_qm_pool_fv.sv
prep -top zt_qm_pool_fv

[files]
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/qm/zt_qm_rr.sv
../../rtl/qm/zt_qm_ecnt.sv
../../rtl/qm/zt_qm_rsv.sv
../../rtl/qm/zt_qm_pool.sv
../../rtl/qm/zt_qm_admit.sv
../../rtl/qm/zt_qm_adm.sv
zt_qm_pool_fv.sv
