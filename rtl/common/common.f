rtl/common/zt_ram_plan_pkg.sv
rtl/common/zt_ram_col.sv
rtl/common/zt_ram_sp.sv
rtl/common/zt_sram_macro.sv
rtl/common/zt_sync.sv
rtl/common/zt_rst_sync.sv
rtl/common/zt_sync_stamp.sv
rtl/common/zt_cdc_fifo.sv
