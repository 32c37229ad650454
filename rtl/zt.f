rtl/zt_pkg.sv
rtl/common/zt_ram_plan_pkg.sv
rtl/common/zt_ram_col.sv
rtl/common/zt_ram_sp.sv
rtl/common/zt_sram_macro.sv
rtl/common/zt_sync.sv
rtl/common/zt_rst_sync.sv
rtl/common/zt_sync_stamp.sv
rtl/common/zt_cdc_fifo.sv
-f rtl/mac/mac.f
-f rtl/parse/parse.f
-f rtl/fdb/fdb.f
-f rtl/qm/qm.f
-f rtl/psf/psf.f
-f rtl/gcl/gcl.f
-f rtl/corr/corr.f
-f rtl/tod/tod.f
-f rtl/servo/servo.f
-f rtl/csr/csr.f
-f rtl/pdly/pdly.f
rtl/zt_top.sv
