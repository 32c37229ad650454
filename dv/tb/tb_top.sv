// =============================================================================
// tb_top.sv : Zanzibar-TSN top-level testbench
// =============================================================================

module tb_top;

  timeunit 1ps;
  timeprecision 1fs;

  import zt_pkg::HTX_USER_W;
  import zt_pkg::HRX_USER_W;
  import zt_tb_pkg::*;


  // ===========================================================================
  // Clocks, resets and DUT signals
  // ===========================================================================

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic [NUM_PORTS-1:0]            rx_clk;
  logic [NUM_PORTS-1:0]            rx_rst_n;
  logic [NUM_PORTS-1:0][15:0]      rx_data;
  logic [NUM_PORTS-1:0][1:0]       rx_dv;
  logic [NUM_PORTS-1:0][1:0]       rx_er;
  logic [NUM_PORTS-1:0][15:0]      tx_data;
  logic [NUM_PORTS-1:0][1:0]       tx_en;
  logic [NUM_PORTS-1:0][1:0]       tx_er;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [15:0]                     paddr;
  logic [31:0]                     pwdata;
  logic [3:0]                      pstrb;
  logic [2:0]                      pprot;
  logic                            pready;
  logic [31:0]                     prdata;
  logic                            pslverr;
  logic                            htx_tvalid;
  logic                            htx_tready;
  logic [31:0]                     htx_tdata;
  logic [3:0]                      htx_tkeep;
  logic                            htx_tlast;
  logic [HTX_USER_W-1:0]           htx_tuser;
  logic                            hrx_tvalid;
  logic                            hrx_tready;
  logic [31:0]                     hrx_tdata;
  logic [3:0]                      hrx_tkeep;
  logic                            hrx_tlast;
  logic [HRX_USER_W-1:0]           hrx_tuser;
  logic                            pps;
  logic [1:0]                      capture = '0;
  logic                            irq;

  always #(CYCLE_PS / 2.0) clk = ~clk;

  longint unsigned cycle;

  always @(posedge clk)
    cycle <= cycle + 1;

  // Assertions are held off through the first clock edge. Until that edge the
  // reset copies of the design keep their start values, and a random start
  // state can show a unit released with random contents.
  initial begin
    $assertoff;
    @(posedge clk);
    #1 $asserton;
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  zt_top u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_rx_clk     (rx_clk),
    .i_rx_rst_n   (rx_rst_n),
    .i_rx_data    (rx_data),
    .i_rx_dv      (rx_dv),
    .i_rx_er      (rx_er),
    .o_tx_data    (tx_data),
    .o_tx_en      (tx_en),
    .o_tx_er      (tx_er),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pprot      (pprot),
    .o_pready     (pready),
    .o_prdata     (prdata),
    .o_pslverr    (pslverr),
    .i_htx_tvalid (htx_tvalid),
    .o_htx_tready (htx_tready),
    .i_htx_tdata  (htx_tdata),
    .i_htx_tkeep  (htx_tkeep),
    .i_htx_tlast  (htx_tlast),
    .i_htx_tuser  (htx_tuser),
    .o_hrx_tvalid (hrx_tvalid),
    .i_hrx_tready (hrx_tready),
    .o_hrx_tdata  (hrx_tdata),
    .o_hrx_tkeep  (hrx_tkeep),
    .o_hrx_tlast  (hrx_tlast),
    .o_hrx_tuser  (hrx_tuser),
    .o_pps        (pps),
    .i_capture    (capture),
    .o_irq        (irq)
  );

  // Stage latency of the cut-through test, port 0 to port 7 in class 7. The
  // probes read internal nets, so a run on the synthesized netlist leaves them out.
`ifndef ZT_GLS
  logic latency_probe_en;

  initial latency_probe_en = $test$plusargs("TEST=latency_ct");

  zt_tb_latency u_latency (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_enable  (latency_probe_en),
    .i_rx_dv   (rx_dv[0][0] | rx_dv[0][1]),
    .i_rx_beat (u_dut.rx_beat[0]),
    .i_dec     (u_dut.dec),
    .i_qhead   (u_dut.qhead[7][7]),
    .i_grant   (u_dut.grant[7]),
    .i_eg_word (u_dut.eg_word[7]),
    .i_tx_beat (u_dut.tx_beat[7]),
    .i_tx_en   (tx_en[7][0] | tx_en[7][1])
  );
`endif

  // ===========================================================================
  // PHYs, APB master and host streams
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_phy
    zt_tb_phy #(
      .PORT (p)
    ) u_phy (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_rx_clk   (rx_clk[p]),
      .o_rx_rst_n (rx_rst_n[p]),
      .o_rx_data  (rx_data[p]),
      .o_rx_dv    (rx_dv[p]),
      .o_rx_er    (rx_er[p]),
      .i_tx_data  (tx_data[p]),
      .i_tx_en    (tx_en[p]),
      .i_tx_er    (tx_er[p])
    );
  end

  zt_tb_apb u_apb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  zt_tb_host u_host (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .o_htx_tvalid (htx_tvalid),
    .i_htx_tready (htx_tready),
    .o_htx_tdata  (htx_tdata),
    .o_htx_tkeep  (htx_tkeep),
    .o_htx_tlast  (htx_tlast),
    .o_htx_tuser  (htx_tuser),
    .i_hrx_tvalid (hrx_tvalid),
    .o_hrx_tready (hrx_tready),
    .i_hrx_tdata  (hrx_tdata),
    .i_hrx_tkeep  (hrx_tkeep),
    .i_hrx_tlast  (hrx_tlast),
    .i_hrx_tuser  (hrx_tuser)
  );

  // ===========================================================================
  // Cover points
  // ===========================================================================

  zt_tb_cover u_cover (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_rx_rst_n   (rx_rst_n),
    .i_rx_dv      (rx_dv),
    .i_tx_en      (tx_en),
    .i_psel       (psel),
    .i_htx_tvalid (htx_tvalid),
    .i_htx_tready (htx_tready),
    .i_hrx_tvalid (hrx_tvalid)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  string           test_name = "";
  int              seed = 1;
  longint unsigned budget_cycles = 0;
  longint unsigned budget_start = 0;

  task automatic tb_budget(input longint unsigned cycles);
    budget_cycles = cycles;
    budget_start  = cycle;
  endtask

  always @(posedge clk) begin
    if (budget_cycles != 0 && cycle - budget_start > budget_cycles) begin
      tb_error($sformatf("cycle budget of %0d exceeded", budget_cycles));
      finish_test();
    end
  end

  // ===========================================================================
  // Common tasks
  // ===========================================================================

  task automatic tb_wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Poll STATUS from cycle 0 until INIT_DONE
  task automatic tb_wait_init();
    int      status;
    bit      late = 1'b0;
    realtime limit_ps = core_reset_end_ps + 1100 * CYCLE_PS;
    forever begin
      apb_read(REG_STATUS, status);
      if (status[0]) begin
        init_hi_ps = $realtime;
        break;
      end
      init_lo_ps = $realtime;
      if (init_lo_ps > limit_ps + 4 * CYCLE_PS && !late) begin
        tb_error("INIT_DONE not set within 1,100 cycles of the end of reset");
        late = 1'b1;
      end
      if (init_lo_ps > limit_ps + 100000 * CYCLE_PS) begin
        tb_error("INIT_DONE never set");
        finish_test();
      end
    end
    if (late)
      $display("NOTE INIT_DONE seen %0d cycles after the end of reset", int'((init_hi_ps - core_reset_end_ps) / CYCLE_PS));
    core_pending = 1'b0;
    if (u_host.first_tready_ps >= 0.0 && u_host.first_tready_ps < init_lo_ps - 2 * CYCLE_PS)
      tb_error($sformatf("o_htx_tready high %0d cycles after reset, INIT_DONE still clear %0d cycles after reset",
                         int'((u_host.first_tready_ps - core_reset_end_ps) / CYCLE_PS),
                         int'((init_lo_ps - core_reset_end_ps) / CYCLE_PS)));
    if (u_host.first_tvalid_ps >= 0.0 && u_host.first_tvalid_ps < init_lo_ps - 2 * CYCLE_PS)
      tb_error($sformatf("o_hrx_tvalid high %0d cycles after reset, INIT_DONE still clear %0d cycles after reset",
                         int'((u_host.first_tvalid_ps - core_reset_end_ps) / CYCLE_PS),
                         int'((init_lo_ps - core_reset_end_ps) / CYCLE_PS)));
  endtask

  // Core reset; an optional APB read and host frame meet cycle 0
  task automatic tb_reset_core(input int hold_cycles = 8, input bit probe = 1'b0,
                               input zt_host_frame probe_frame = null);
    int id_value;
    core_pending = 1'b1;
    core_reset_start_ps = $realtime;
    @(posedge clk);
    rst_n <= 1'b0;
    sb.flush();
    sb.clear_counts();
    repeat (hold_cycles - 1) @(posedge clk);
    if (probe) begin
      fork
        begin
          int rdata, waits;
          bit slverr;
          apb_access(1'b0, REG_ID, 0, 0, rdata, slverr, waits);
          if (rdata != 32'h5A540001 || slverr)
            tb_error($sformatf("ID read in cycle 0 returned 0x%08x, PSLVERR %0d", rdata, slverr));
          if (waits != APB_RESET_WAITS)
            tb_error($sformatf("ID read set up in cycle 0 took %0d wait states, expected %0d",
                               waits, APB_RESET_WAITS));
        end
      join_none
      if (probe_frame != null)
        host_send(probe_frame);
    end
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    core_reset_end_ps = $realtime;
    init_lo_ps = $realtime;
    init_hi_ps = $realtime + 1.0e12;
    zt_model_reset(to_fs($realtime));
    tb_wait_init();
  endtask

  // Wait for every queued frame to be sent and every expected copy to leave
  task automatic tb_drain(input int max_cycles = 20000, input int quiet_cycles = 3000);
    int waited = 0;
    int busy;
    do begin
      busy = htx_pending;
      for (int p = 0; p < NUM_PORTS; p++)
        busy += rx_pending[p];
      if (busy != 0)
        @(posedge clk);
    end while (busy != 0);
    while (sb.outstanding() != 0 && waited < max_cycles) begin
      repeat (16) @(posedge clk);
      waited += 16;
    end

    // Optional copies may still sit in a congested queue; wait for the
    // egress side to fall quiet before they are counted as dropped. Under a
    // gate list a port can stay quiet for most of a cycle, so the caller may
    // ask for a longer quiet time.
    while (sb.optional_outstanding() != 0 && waited < max_cycles &&
           $realtime - sb.last_frame_ps < quiet_cycles * CYCLE_PS) begin
      repeat (16) @(posedge clk);
      waited += 16;
    end
    repeat (400) @(posedge clk);
    sb.report_missing();
    sb.close_optional();
    sb.flush();
    zt_model_sync(to_fs($realtime));
  endtask

  // Compare the port counters with the model and the monitors
  task automatic tb_check_counters(input int port_mask = 'hFF);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int value;
      if (!port_mask[p])
        continue;
      check_counter(p, CNT_RX_FRAME, "RX_FRAME");
      check_counter(p, CNT_RX_FCS, "RX_FCS");
      check_counter(p, CNT_RX_RUNT, "RX_RUNT");
      check_counter(p, CNT_RX_JABBER, "RX_JABBER");
      check_counter(p, CNT_RX_PHY, "RX_PHY");
      check_counter(p, CNT_RX_RESET, "RX_RESET");
      check_counter(p, CNT_DROP_DEST, "DROP_DEST");
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_TX_FRAME), value);
      if (value > sb.seen_frames[p] + sb.truncated[p] || value < sb.seen_frames[p] - sb.seen_bad_fcs[p])
        tb_error($sformatf("TX_FRAME of port %0d is %0d, %0d frames seen (%0d with bad FCS)", p, value,
                           sb.seen_frames[p], sb.seen_bad_fcs[p]));
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_TX_BAD_FCS), value);
      if (value != sb.seen_bad_fcs[p])
        tb_error($sformatf("TX_BAD_FCS of port %0d is %0d, %0d seen", p, value, sb.seen_bad_fcs[p]));
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_TX_UNDERRUN), value);
      if (value != sb.seen_tx_er[p])
        tb_error($sformatf("TX_UNDERRUN of port %0d is %0d, %0d frames with tx_er seen", p, value,
                           sb.seen_tx_er[p]));
    end
    check_counter(-1, GCNT_LEARN_REFUSED, "LEARN_REFUSED");
    check_counter(-1, GCNT_LEARN_NEW, "LEARN_NEW");
    check_counter(-1, GCNT_AGE_REMOVED, "AGE_REMOVED");
  endtask

  // Read back every mirrored configuration register of the model
  task automatic tb_check_config();
    int addrs[$];
    addrs.push_back(REG_ID);
    addrs.push_back(REG_CTRL);
    addrs.push_back(REG_AGE_PERIOD);
    for (int p = 0; p <= HOST; p++) begin
      addrs.push_back(port_reg(p, PR_CTRL));
      addrs.push_back(port_reg(p, PR_MAX_LEN));
      addrs.push_back(port_reg(p, PR_VLAN));
      addrs.push_back(port_reg(p, PR_PTP_TC));
      addrs.push_back(port_reg(p, PR_FLOOD));
    end
    foreach (addrs[i]) begin
      int value, expect_value, mask;
      apb_read(addrs[i], value);
      if (zt_model_reg_expect(addrs[i], expect_value, mask) && ((value ^ expect_value) & mask) != 0)
        tb_error($sformatf("register 0x%04x reads 0x%08x, expected 0x%08x", addrs[i], value, expect_value));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "zt_tb_tests_frame.svh"
  `include "zt_tb_tests_ptp.svh"
  `include "zt_tb_tests_ts.svh"
  `include "zt_tb_tests_servo.svh"
  `include "zt_tb_tests_gcl.svh"
  `include "zt_tb_tests_psf.svh"
  `include "zt_tb_tests_release.svh"
  `include "zt_tb_tests_tod.svh"
  `include "zt_tb_tests_msg.svh"
  `include "zt_tb_tests_mix.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  task automatic finish_test();
    $display("SUMMARY test %s seed %0d cycles %0d errors %0d : %s", test_name, seed, cycle, tb_error_count,
             tb_error_count == 0 ? "PASS" : "FAIL");
    if (tb_error_count != 0)
      $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  initial begin
    bit found;
    tb_pkg_init();
    if (!$value$plusargs("TEST=%s", test_name))
      test_name = "";
    if (!$value$plusargs("SEED=%d", seed))
      seed = 1;
    tb_seed_main(seed);
    for (int p = 0; p < NUM_PORTS; p++)
      rx_ppm[p] = (real'($urandom_range(0, 1800)) - 900.0) / 10.0;
    $display("TEST %s seed %0d", test_name, seed);

    tb_reset_core(20);
    found = 1'b0;
    run_frame_test(test_name, found);
    if (!found)
      run_ptp_test(test_name, found);
    if (!found)
      run_ts_test(test_name, found);
    if (!found)
      run_servo_test(test_name, found);
    if (!found)
      run_gcl_test(test_name, found);
    if (!found)
      run_psf_test(test_name, found);
    if (!found)
      run_release_test(test_name, found);
    if (!found)
      run_tod_test(test_name, found);
    if (!found)
      run_msg_test(test_name, found);
    if (!found)
      run_mix_test(test_name, found);
    if (!found)
      tb_error($sformatf("unknown test '%s'", test_name));
    finish_test();
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Control outputs known from the first cycle after each core reset, also
  // when the design starts from unknown state
  logic rst_n_q = 1'b0;

  always @(posedge clk)
    rst_n_q <= rst_n;

  a_control_known :
  assert property (@(posedge clk) rst_n_q |->
    !$isunknown({tx_en, tx_er, pready, htx_tready, hrx_tvalid, pps, irq}))
  else tb_error($sformatf("control output unknown: tx_en %b, tx_er %b, pready %b, htx_tready %b, hrx_tvalid %b, pps %b, irq %b",
                          tx_en, tx_er, pready, htx_tready, hrx_tvalid, pps, irq));

  a_pslverr_known :
  assert property (@(posedge clk) rst_n_q && psel && penable && pready |-> !$isunknown(pslverr))
  else tb_error("PSLVERR is unknown in an access phase");

endmodule
