rtl/parse/zt_parse_pkg.sv
rtl/parse/zt_parse_act.sv
rtl/parse/zt_parse_hdr.sv
rtl/parse/zt_parse_dec.sv
rtl/parse/zt_parse_lane.sv
rtl/parse/zt_parse.sv
