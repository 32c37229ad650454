rtl/pdly/zt_pdly_pkg.sv
rtl/pdly/zt_pdly_arith.sv
rtl/pdly/zt_pdly_fmt.sv
rtl/pdly/zt_pdly_port.sv
rtl/pdly/zt_pdly_rr.sv
rtl/pdly/zt_pdly_regs.sv
rtl/pdly/zt_pdly.sv
