# Ended frames of one stream filter lane, with the filter's units cut
[tasks]
proof
witness
deep_witness
deep_cover

[options]
proof: mode prove
proof: depth 4
witness: mode bmc
witness: depth 36
witness: expect fail
deep_witness: mode bmc
deep_witness: depth 136
deep_witness: expect fail
deep_cover: mode cover
deep_cover: depth 164

[engines]
proof: smtbmc yices
witness: abc bmc3
deep_witness: abc bmc3
deep_cover: smtbmc yices

[script]
proof: read_slang -DFORMAL --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
deep_cover: read_slang -DFORMAL -DFORMAL_GUIDE --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
witness: read_slang -DFORMAL -DFORMAL_WITNESS -DFORMAL_GUIDE --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
deep_witness: read_slang -DFORMAL -DFORMAL_WITNESS -DFORMAL_DEEP -DFORMAL_GUIDE --top zt_psf_dec_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_pin.sv zt_psf_filter.sv zt_psf_meter.sv zt_psf_sgate.sv zt_psf_cnt.sv zt_psf_reg.sv zt_psf.sv zt_psf_dec_fv.sv
# The filter, meter, gate, counter and register units are cut at their
# outputs, so the lane logic is proven for any answer they give
cutpoint w:u_psf.slot_ok w:u_psf.slot_sh w:u_psf.slot_flt w:u_psf.view w:u_psf.gates w:u_psf.cnt_full w:u_psf.blocked_r w:u_psf.mark_red_r w:u_psf.ipv_r w:u_psf.flt_init_done w:u_psf.meter_init_done w:u_psf.sgate_init_done w:u_psf.cnt_init_done
prep -top zt_psf_dec_fv
witness: chformal -assert -remove */a_*
deep_witness: chformal -assert -remove */a_*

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
../../rtl/psf/zt_psf_meter.sv
../../rtl/psf/zt_psf_sgate.sv
../../rtl/psf/zt_psf_cnt.sv
../../rtl/psf/zt_psf_reg.sv
../../rtl/psf/zt_psf.sv
zt_psf_dec_fv.sv
