rtl/zt_pkg.sv
-f rtl/common/common.f
-f rtl/sram/sram.f
-f rtl/csr/csr.f
dv/unit/csr/tb_zt_csr.sv
