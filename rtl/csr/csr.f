rtl/csr/zt_csr_cnt.sv
rtl/csr/zt_csr_tsf.sv
rtl/csr/zt_csr_port.sv
rtl/csr/zt_csr_win.sv
rtl/csr/zt_csr_fdb.sv
rtl/csr/zt_csr.sv
