// =============================================================================
// coverage.vlt : testbench files left out of line and branch coverage
// =============================================================================

`verilator_config

// Only rtl/ is reported, so the testbench carries no counters. They made the
// test coroutines an eighth larger and cost run time on every cycle. The cover
// points of zt_tb_cover.sv keep their own file on.
coverage_off -file "*dv/tb/tb_top.sv"
coverage_off -file "*dv/tb/zt_tb_tests_*.svh"
coverage_off -file "*dv/tb/zt_tb_pkg.sv"
coverage_off -file "*dv/tb/zt_tb_gm.sv"
coverage_off -file "*dv/tb/zt_tb_peer.sv"
coverage_off -file "*dv/tb/zt_tb_phy.sv"
coverage_off -file "*dv/tb/zt_tb_apb.sv"
coverage_off -file "*dv/tb/zt_tb_host.sv"
coverage_off -file "*dv/tb/zt_tb_latency.sv"
