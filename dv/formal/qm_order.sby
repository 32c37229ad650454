# Frame order in the egress queues, unbounded by k-induction
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 16

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top zt_qm_order_fv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_sp.sv zt_qm_rr.sv zt_qm_ecnt.sv zt_qm_rsv.sv zt_qm_pool.sv zt_qm_admit.sv zt_qm_adm.sv zt_qm_order_fv.sv
# Admission's commit comes from the harness, and the decision unit, the
# reserves and the pool, which only feed it, drop out of the model
cutpoint w:u_adm.commit w:u_adm.copy w:u_adm.commit_id w:u_adm.commit_port w:u_adm.commit_tc w:u_adm.commit_cells w:u_adm.next_valid w:u_adm.next_id w:u_adm.next_port w:u_adm.commit_live_r
prep -top zt_qm_order_fv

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
zt_qm_order_fv.sv
