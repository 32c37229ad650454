rtl/tod/zt_tod_counter.sv
rtl/tod/zt_tod_rate.sv
rtl/tod/zt_tod.sv
