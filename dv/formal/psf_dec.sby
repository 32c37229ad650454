# Ended frames of each stream filter lane, with the filter's units cut
[tasks]
proof
proof_lane1
proof_lane2
proof_lane3
proof_lane4
proof_lane5
proof_lane6
proof_lane7
proof_lane8
witness
witness_lane8
deep_cover

[options]
proof: mode prove
proof: depth 4
proof_lane1: mode prove
proof_lane1: depth 4
proof_lane2: mode prove
proof_lane2: depth 4
proof_lane3: mode prove
proof_lane3: depth 4
proof_lane4: mode prove
proof_lane4: depth 4
proof_lane5: mode prove
proof_lane5: depth 4
proof_lane6: mode prove
proof_lane6: depth 4
proof_lane7: mode prove
proof_lane7: depth 4
proof_lane8: mode prove
proof_lane8: depth 4
witness: mode bmc
witness: depth 136
witness: expect fail
witness_lane8: mode bmc
witness_lane8: depth 136
witness_lane8: expect fail
deep_cover: mode cover
deep_cover: depth 164

[engines]
proof: smtbmc yices
proof_lane1: smtbmc yices
proof_lane2: smtbmc yices
proof_lane3: smtbmc yices
proof_lane4: smtbmc yices
proof_lane5: smtbmc yices
proof_lane6: smtbmc yices
proof_lane7: smtbmc yices
proof_lane8: smtbmc yices
witness: abc bmc3
witness_lane8: abc bmc3
deep_cover: smtbmc yices

[script]
proof: read_slang -DFORMAL --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane1: read_slang -DFORMAL -G LANE=1 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane2: read_slang -DFORMAL -G LANE=2 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane3: read_slang -DFORMAL -G LANE=3 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane4: read_slang -DFORMAL -G LANE=4 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane5: read_slang -DFORMAL -G LANE=5 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane6: read_slang -DFORMAL -G LANE=6 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane7: read_slang -DFORMAL -G LANE=7 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
proof_lane8: read_slang -DFORMAL -G LANE=8 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
witness: read_slang -DFORMAL -DFORMAL_WITNESS -DFORMAL_GUIDE --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
witness_lane8: read_slang -DFORMAL -DFORMAL_WITNESS -DFORMAL_GUIDE -G LANE=8 --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
deep_cover: read_slang -DFORMAL -DFORMAL_GUIDE --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
# The filter, meter, gate, counter and register units are cut at their
# outputs, so the lane logic is proven for any answer they give
cutpoint w:u_psf.slot_ok w:u_psf.slot_sh w:u_psf.slot_flt w:u_psf.view w:u_psf.gates w:u_psf.cnt_full w:u_psf.blocked_r w:u_psf.mark_red_r w:u_psf.ipv_r w:u_psf.flt_init_done w:u_psf.meter_init_done w:u_psf.sgate_init_done w:u_psf.cnt_init_done
prep -top zt_psf_dec_fv
witness: chformal -assert -remove */a_*
witness_lane8: chformal -assert -remove */a_*

[files]
../../rtl/sram/zt_sram_model.sv
../../rtl/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
../../rtl/sram/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
../../rtl/zt_pkg.sv
../../rtl/common/zt_ram_plan_pkg.sv
../../rtl/common/zt_ram_col.sv
../../rtl/common/zt_sram_macro.sv
../../rtl/common/zt_ram_sp.sv
../../rtl/psf/zt_psf_pkg.sv
../../rtl/psf/zt_psf_pin.sv
../../rtl/psf/zt_psf_filter.sv
../../rtl/psf/zt_psf_loadq.sv
../../rtl/psf/zt_psf_meter.sv
../../rtl/psf/zt_psf_sgate.sv
../../rtl/psf/zt_psf_cnt.sv
../../rtl/psf/zt_psf_reg.sv
../../rtl/psf/zt_psf.sv
zt_psf_dec_fv.sv
