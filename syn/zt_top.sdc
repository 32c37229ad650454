# =============================================================================
# zt_top.sdc : timing constraints of zt_top
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set core_period 16.0
set rx_period   15.998

create_clock -name core_clk -period $core_period [get_ports i_clk]
set_clock_uncertainty 0.30 [get_clocks core_clk]

# Receive clocks run at 62.5 MHz +100 ppm at most
for {set p 0} {$p < 8} {incr p} {
  create_clock -name rx_clk_$p -period $rx_period [get_ports "i_rx_clk\[$p\]"]
  set_clock_uncertainty 0.30 [get_clocks rx_clk_$p]
}

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------

# Each path between a receive clock and the core clock gets at most one
# receive period of data delay, clock latency left out, and no hold check.
# The FIFO's Gray pointers, its restart handshake and the SFD toggle are
# taken by synchronizers, so each bit must settle within one receive period,
# and a FIFO word must reach the core before the pointer that announces it.
# No path joins two receive clocks.
for {set p 0} {$p < 8} {incr p} {
  set_max_delay $rx_period -ignore_clock_latency -from [get_clocks rx_clk_$p] -to [get_clocks core_clk]
  set_max_delay $rx_period -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks rx_clk_$p]
  set_false_path -hold -from [get_clocks rx_clk_$p] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks rx_clk_$p]
}

# -----------------------------------------------------------------------------
# Core I/O
# -----------------------------------------------------------------------------

set core_max_in  6.0
set core_min_in  1.0
set core_max_out 6.0
set core_min_out 0.5

# Resets are synchronous, so they reach register data pins only and are timed
# there like any other input. Their fan-out is left unbuffered until placement.
set core_inputs [list i_rst_n i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* \
                      i_htx_tvalid i_htx_tdata* i_htx_tkeep* i_htx_tlast i_htx_tuser* i_hrx_tready]
set core_outputs [list o_tx_data* o_tx_en* o_tx_er* o_pready o_prdata* o_pslverr \
                       o_htx_tready o_hrx_tvalid o_hrx_tdata* o_hrx_tkeep* o_hrx_tlast o_hrx_tuser* \
                       o_pps o_irq]

set_input_delay  -max $core_max_in  -clock core_clk [get_ports $core_inputs]
set_input_delay  -min $core_min_in  -clock core_clk [get_ports $core_inputs]
set_output_delay -max $core_max_out -clock core_clk [get_ports $core_outputs]
set_output_delay -min $core_min_out -clock core_clk [get_ports $core_outputs]

# Capture inputs are asynchronous and pass a synchronizer
set_input_delay  -max $core_max_in -clock core_clk [get_ports i_capture*]
set_input_delay  -min $core_min_in -clock core_clk [get_ports i_capture*]
set_false_path -from [get_ports i_capture*]

# -----------------------------------------------------------------------------
# Receive I/O
# -----------------------------------------------------------------------------

# The receive buses are packed per port and reach the netlist flattened, so
# port p owns i_rx_data[16p+15:16p], i_rx_dv[2p+1:2p] and i_rx_er[2p+1:2p].
# Each bit is named by its index to tie it to its own receive clock.
set rx_data_width 16
set rx_ctrl_width 2
set rx_max_delay  6.0
set rx_min_delay  1.0

for {set p 0} {$p < 8} {incr p} {
  set rx_inputs [list "i_rx_rst_n\[$p\]"]
  for {set b 0} {$b < $rx_data_width} {incr b} {
    lappend rx_inputs "i_rx_data\[[expr {$p * $rx_data_width + $b}]\]"
  }
  for {set b 0} {$b < $rx_ctrl_width} {incr b} {
    set bit [expr {$p * $rx_ctrl_width + $b}]
    lappend rx_inputs "i_rx_dv\[$bit\]" "i_rx_er\[$bit\]"
  }
  set_input_delay -max $rx_max_delay -clock rx_clk_$p [get_ports $rx_inputs]
  set_input_delay -min $rx_min_delay -clock rx_clk_$p [get_ports $rx_inputs]
}

# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 [all_inputs]
