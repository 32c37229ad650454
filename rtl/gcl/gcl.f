rtl/gcl/zt_gcl_pkg.sv
rtl/gcl/zt_gcl_calc.sv
rtl/gcl/zt_gcl_open.sv
rtl/gcl/zt_gcl_sched.sv
rtl/gcl/zt_gcl_sel.sv
rtl/gcl/zt_gcl_regs.sv
rtl/gcl/zt_gcl.sv
