+incdir+dv/tb
dv/tb/zt_tb_pkg.sv
dv/tb/zt_tb_gm.sv
dv/tb/zt_tb_peer.sv
dv/tb/zt_tb_phy.sv
dv/tb/zt_tb_link.sv
dv/tb/tb_chain.sv
