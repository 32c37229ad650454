# =============================================================================
# zt_unit.sdc : timing constraints of one unit laid out alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set core_period      16.0
set core_uncertainty 0.30
set rx_period        15.998

create_clock -name core_clk -period $core_period [get_ports i_clk]
set_clock_uncertainty $core_uncertainty [get_clocks core_clk]

# Port delays count from the clock at the registers of the unit across the
# port, and those sit as deep in the whole design's tree as this unit's own.
# Synthesis takes the virtual port clock for that clock, because its edge is
# the one at the registers. The layout sets PORT_CLOCK_REFERENCE, and the
# delays then refer to the clock pin of one register of the unit, so that
# after clock tree synthesis they start with the unit's own insertion delay
# at every corner. The skew between that register and the others is within
# the uncertainty.
if {[info exists ::env(PORT_CLOCK_REFERENCE)]} {
  set port_reference [lindex [all_registers -clock core_clk -clock_pins] 0]
  set port_clock     [list -clock core_clk -reference_pin $port_reference]
} else {
  create_clock -name port_clk -period $core_period
  set_clock_uncertainty $core_uncertainty [get_clocks port_clk]
  set port_clock     [list -clock port_clk]
}

# The MAC also has the receive clock of its port
set rx_clock [get_ports -quiet i_rx_clk]
if {[llength $rx_clock] > 0} {
  create_clock -name rx_clk -period $rx_period $rx_clock
  set_clock_uncertainty $core_uncertainty [get_clocks rx_clk]
}

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------

# Each path between a receive clock and the core clock gets at most one
# receive period of data delay, clock latency left out, and no hold check.
# The FIFO's Gray pointers, its restart handshake and the SFD toggle are
# taken by synchronizers, so each bit must settle within one receive period,
# and a FIFO word must reach the core before the pointer that announces it.
if {[llength $rx_clock] > 0} {
  set core_clocks [get_clocks -quiet {core_clk port_clk}]
  set_max_delay $rx_period -ignore_clock_latency -from [get_clocks rx_clk] -to $core_clocks
  set_max_delay $rx_period -ignore_clock_latency -from $core_clocks -to [get_clocks rx_clk]
  set_false_path -hold -from [get_clocks rx_clk] -to $core_clocks
  set_false_path -hold -from $core_clocks -to [get_clocks rx_clk]
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Inputs come from registers of other units and outputs go to registers of
# other units, so each side gets a quarter of the period for its wires
set unit_max_delay 4.0
set unit_min_delay 0.5

# Only zt_tod takes the capture pins of the chip. The capture input of zt_csr
# carries the stamp that zt_tod registered and is timed like the others.
set design [current_design]
catch {set design [get_name $design]}
set capture_inputs {}
if {$design eq "zt_tod"} {
  set capture_inputs [get_ports -quiet i_capture*]
}
set rx_inputs      [get_ports -quiet {i_rx_rst_n i_rx_data* i_rx_dv* i_rx_er*}]
set unit_inputs    [delete_from_list [all_inputs] \
                     [concat [get_ports i_clk] $rx_clock $capture_inputs $rx_inputs]]
set unit_outputs   [all_outputs]

set_input_delay  -max $unit_max_delay {*}$port_clock $unit_inputs
set_input_delay  -min $unit_min_delay {*}$port_clock $unit_inputs
set_output_delay -max $unit_max_delay {*}$port_clock $unit_outputs
set_output_delay -min $unit_min_delay {*}$port_clock $unit_outputs

# Every path between units, also one that crosses a unit combinationally,
# must fit in the port delays that one of its units is laid out with. make
# boundary checks this with unit_wire_delay for the wires of each connection.
set unit_wire_delay 1.0

# The capture pins are asynchronous and pass a synchronizer
if {[llength $capture_inputs] > 0} {
  set_input_delay  -max $unit_max_delay -clock core_clk $capture_inputs
  set_input_delay  -min $unit_min_delay -clock core_clk $capture_inputs
  set_false_path -from $capture_inputs
}

# Receive inputs come from the chip's pins, with the delays of the whole design
set rx_max_delay 6.0
set rx_min_delay 1.0

if {[llength $rx_inputs] > 0} {
  set_input_delay -max $rx_max_delay -clock rx_clk $rx_inputs
  set_input_delay -min $rx_min_delay -clock rx_clk $rx_inputs
}

# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
