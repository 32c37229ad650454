rtl/zt_pkg.sv
-f rtl/common/common.f
-f rtl/sram/sram.f
-f rtl/qm/qm.f
dv/unit/qm/tb_qm.sv
