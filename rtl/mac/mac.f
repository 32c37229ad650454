rtl/mac/zt_mac_crc.sv
rtl/mac/zt_mac_rx.sv
rtl/mac/zt_mac_rx_core.sv
rtl/mac/zt_mac_tx.sv
rtl/mac/zt_mac.sv
