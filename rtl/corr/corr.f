rtl/corr/zt_corr_pkg.sv
rtl/corr/zt_corr_crc.sv
rtl/corr/zt_corr_calc.sv
rtl/corr/zt_corr_field.sv
rtl/corr/zt_corr_evt.sv
rtl/corr/zt_corr_lkp.sv
rtl/corr/zt_corr_rr.sv
rtl/corr/zt_corr_ts.sv
rtl/corr/zt_corr_sum.sv
rtl/corr/zt_corr_form.sv
rtl/corr/zt_corr_out.sv
rtl/corr/zt_corr_lane.sv
rtl/corr/zt_corr.sv
