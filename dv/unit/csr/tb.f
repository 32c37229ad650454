rtl/zt_pkg.sv
rtl/common/zt_ram_plan_pkg.sv
rtl/common/zt_ram_col.sv
rtl/common/zt_ram_sp.sv
rtl/common/zt_sram_macro.sv
-f rtl/sram/sram.f
-f rtl/csr/csr.f
dv/unit/csr/tb_zt_csr.sv
