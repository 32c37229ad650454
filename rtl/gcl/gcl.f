rtl/gcl/zt_gcl.sv
