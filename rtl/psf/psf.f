rtl/psf/zt_psf_pkg.sv
rtl/psf/zt_psf_pin.sv
rtl/psf/zt_psf_filter.sv
rtl/psf/zt_psf_loadq.sv
rtl/psf/zt_psf_meter.sv
rtl/psf/zt_psf_sgate.sv
rtl/psf/zt_psf_cnt.sv
rtl/psf/zt_psf_reg.sv
rtl/psf/zt_psf.sv
