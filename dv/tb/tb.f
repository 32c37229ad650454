+incdir+dv/tb
dv/tb/zt_tb_pkg.sv
dv/tb/zt_tb_cover.sv
dv/tb/zt_tb_gm.sv
dv/tb/zt_tb_peer.sv
dv/tb/zt_tb_phy.sv
dv/tb/zt_tb_apb.sv
dv/tb/zt_tb_host.sv
dv/tb/zt_tb_latency.sv
dv/tb/tb_top.sv
