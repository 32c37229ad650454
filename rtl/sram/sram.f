rtl/sram/zt_sram_model.sv
rtl/sram/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_1024x8_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_256x8_c3_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_256x16_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
rtl/sram/RM_IHPSG13_1P_512x8_c3_bm_bist.sv
