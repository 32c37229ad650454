# Writer stage against banks that grant within the bound, bounded past its covers
[tasks]
proof
cover
cover_behind
deep_witness

[options]
proof: mode bmc
proof: depth 40
cover: mode cover
cover: depth 40
cover_behind: mode cover
cover_behind: depth 40
deep_witness: mode bmc
deep_witness: depth 110
deep_witness: expect fail

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices
cover_behind: smtbmc yices
deep_witness: abc bmc3

[script]
proof: read_slang -DFORMAL -DFORMAL_APART --top zt_qm_stage_fv zt_pkg.sv zt_qm_pkg.sv zt_qm_stage.sv zt_qm_stage_fv.sv
cover: read_slang -DFORMAL -DFORMAL_APART --top zt_qm_stage_fv zt_pkg.sv zt_qm_pkg.sv zt_qm_stage.sv zt_qm_stage_fv.sv
cover_behind: read_slang -DFORMAL --top zt_qm_stage_fv zt_pkg.sv zt_qm_pkg.sv zt_qm_stage.sv zt_qm_stage_fv.sv
deep_witness: read_slang -DFORMAL -DFORMAL_WITNESS --top zt_qm_stage_fv zt_pkg.sv zt_qm_pkg.sv zt_qm_stage.sv zt_qm_stage_fv.sv
prep -top zt_qm_stage_fv

[files]
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/qm/zt_qm_stage.sv
zt_qm_stage_fv.sv
