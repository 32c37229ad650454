rtl/csr/zt_csr_cnt.sv
rtl/csr/zt_csr_tsf.sv
rtl/csr/zt_csr.sv
