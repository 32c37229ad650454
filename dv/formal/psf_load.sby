# Slot load bound of the stream filter and meter units
[tasks]
proof
cover

[options]
proof: mode bmc
proof: depth 14
cover: mode cover
cover: depth 12

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL --top zt_psf_load_fv zt_sram_model.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv RM_IHPSG13_1P_256x32_c2_bm_bist.sv zt_pkg.sv zt_ram_plan_pkg.sv zt_ram_col.sv zt_sram_macro.sv zt_ram_sp.sv zt_psf_pkg.sv zt_psf_filter.sv zt_psf_loadq.sv zt_psf_meter.sv zt_psf_load_fv.sv
# The table contents and the bucket arithmetic are cut, so the bound is
# proven for any filter and meter the RAMs return. Both units start with
# their tables already cleared.
cutpoint w:u_filter.flt_rdata w:u_meter.ram_rdata w:u_meter.cycle_r w:u_meter.age_r w:u_meter.bucket_r w:u_meter.cfg_r w:u_meter.s2_bucket_r w:u_meter.s2_cfg_r w:u_meter.s3_bucket_r w:u_meter.s3_cfg_r w:u_meter.s2_elapsed_r w:u_meter.s3_add_c_r w:u_meter.s3_add_e_r w:u_meter.init_r w:u_filter.init_r
prep -top zt_psf_load_fv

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
../../rtl/psf/zt_psf_filter.sv
../../rtl/psf/zt_psf_loadq.sv
../../rtl/psf/zt_psf_meter.sv
zt_psf_load_fv.sv
