rtl/zt_pkg.sv
-f rtl/common/common.f
-f rtl/sram/sram.f
-f rtl/gcl/gcl.f
dv/unit/gcl/tb_gcl.sv
