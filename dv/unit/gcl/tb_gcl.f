rtl/zt_pkg.sv
rtl/common/zt_ram_plan_pkg.sv
rtl/common/zt_ram_col.sv
rtl/common/zt_ram_sp.sv
rtl/common/zt_sram_macro.sv
-f rtl/sram/sram.f
-f rtl/gcl/gcl.f
dv/unit/gcl/tb_gcl.sv
