# Wait bound of a cell buffer bank at 18 requesters, unbounded by k-induction
[tasks]
proof
cover
witness

[options]
proof: mode prove
proof: depth 2
cover: mode cover
cover: depth 12
witness: mode bmc
witness: depth 30
witness: expect fail

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices
witness: abc bmc3

[script]
proof: read_slang -DFORMAL --top zt_qm_bank_fv zt_sram_model.sv RM_IHPSG13_1P_2048x64_c2_bm_bist.sv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_qm_bank.sv zt_qm_bank_fv.sv
cover: read_slang -DFORMAL --top zt_qm_bank_fv zt_sram_model.sv RM_IHPSG13_1P_2048x64_c2_bm_bist.sv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_qm_bank.sv zt_qm_bank_fv.sv
witness: read_slang -DFORMAL -DFORMAL_WITNESS -DFORMAL_GUIDE --top zt_qm_bank_fv zt_sram_model.sv RM_IHPSG13_1P_2048x64_c2_bm_bist.sv zt_pkg.sv zt_qm_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_qm_bank.sv zt_qm_bank_fv.sv
prep -top zt_qm_bank_fv
witness: chformal -assert -remove */a_*

[files]
../../rtl/sram/zt_sram_model.sv
../../rtl/sram/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
../../rtl/zt_pkg.sv
../../rtl/qm/zt_qm_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_col.sv
../../rtl/common/zt_sram_macro.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/qm/zt_qm_bank.sv
zt_qm_bank_fv.sv
