// =============================================================================
// zt_tb_tests_ptp.svh : transparent clock tests
// =============================================================================

  import zt_tb_gm_pkg::*;

  import "DPI-C" function void zt_ptp_syntonized_range(input longint in_fs, input longint out_fs,
                                                       input int rx_lat_ns, input int tx_lat_ns,
                                                       input real rx_lat_true_ns, input real tx_lat_true_ns,
                                                       output real low_ns, output real high_ns);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int  PTP_CLASS          = 2;
  localparam int  PTP_BURST_CLASS    = 7;
  localparam int  PTP_VID            = 100;
  localparam int  PTP_BURST_BYTES    = 1518;
  localparam int  PTP_MAX_LEN        = 1522;
  localparam real PTP_ERR_LIMIT_NS   = 16.0;
  localparam real PTP_MEAN_LIMIT_NS  = 4.0;

  localparam int  PTP_REG_TOD_SEC_LO = 'h0104;
  localparam int  PTP_REG_RC_NS      = 'h010C;
  localparam int  PTP_REG_RC_SEC_LO  = 'h0110;
  localparam int  PTP_REG_SET_NS     = 'h0118;
  localparam int  PTP_REG_SET_SEC_LO = 'h011C;
  localparam int  PTP_REG_SET_SEC_HI = 'h0120;
  localparam int  PTP_REG_TIME_CMD   = 'h0124;
  localparam int  PTP_REG_ADDEND_NS  = 'h0128;
  localparam int  PTP_REG_ADDEND_FR  = 'h012C;
  localparam int  PTP_REG_SLEW       = 'h0130;
  localparam int  PTP_REG_PPS_WIDTH  = 'h0134;
  localparam int  PTP_REG_CAP_NS     = 'h0138;
  localparam int  PTP_REG_CAP_SEC_LO = 'h013C;
  localparam int  PTP_CAP_STRIDE     = 'h000C;

  localparam int  PTP_TIME_SET       = 'h1;
  localparam int  PTP_TIME_STEP      = 'h2;
  localparam int  PTP_TIME_NEG       = 'h4;

  localparam int  PTP_CNT_CORRECTED   = 12;
  localparam int  PTP_CNT_UNCORRECTED = 13;
  localparam int  PTP_CNT_DISCARDED   = 14;

  localparam string PTP_ENCAPS [6] = '{"l2", "vlan", "ipv4", "ipv4_vlan", "ipv6", "ipv6_vlan"};

  int       ptp_sequence [NUM_PORTS];
  int       ptp_corrected_sent;
  bit       ptp_pcap_open;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  task automatic ptp_fdb_static(input int da_index, input int vid, input int mask);
    int value;
    apb_write(REG_FDB_MAC_LO, 32'h5400_0000 | da_index);
    apb_write(REG_FDB_MAC_HI, (vid << 16) | 'h025A);
    apb_write(REG_FDB_DATA, (1 << 17) | (1 << 16) | mask);
    apb_write(REG_FDB_CMD, 1);
    apb_read(REG_FDB_CMD, value);
    if (value[31])
      tb_error($sformatf("static entry for DA index %0d VID %0d refused", da_index, vid));
  endtask

  // The core clock of the testbench is fixed at 16 ns, so the switch's counters
  // are put at ppm from the grandmaster (simulation time) through the addend.
  // RR_EPS comes from the known rates, because the rate-ratio estimator is not
  // built yet. Call it only while no PTP frame is resident.
  task automatic ptp_set_rate(input real ppm);
    longint addend = longint'(16.0 * (1.0 + ppm * 1.0e-6) * 4294967296.0 + 0.5);
    real    ratio  = real'(addend) / (16.0 * 4294967296.0);
    int     eps    = int'((1.0 / ratio - 1.0) * 2199023255552.0);
    apb_write(PTP_REG_ADDEND_FR, int'(addend[31:0]));
    apb_write(PTP_REG_ADDEND_NS, int'(addend >> 32));
    apb_write(REG_RR_EPS, eps);
    $display("PTP rate %0.1f ppm: addend 0x%0h, RR_EPS %0d", ppm, addend, eps);
  endtask

  function automatic int ptp_rx_lat_ns(int p);
    return 96 + 8 * p + p % 3;
  endfunction

  function automatic int ptp_tx_lat_ns(int p);
    return 64 + 5 * p;
  endfunction

  function automatic int ptp_link_delay(int p);
    return (250 + 13 * p) * 65536 + 'h4A3 * (p + 1);
  endfunction

  task automatic ptp_setup(input int mode, input real ppm);
    for (int p = 0; p < NUM_PORTS; p++) begin
      phy_rx_lat_ps[p] = 1000.0 * ptp_rx_lat_ns(p);
      phy_tx_lat_ps[p] = 1000.0 * ptp_tx_lat_ns(p);
      apb_write(port_reg(p, PR_CTRL), 'h3);
      apb_write(port_reg(p, PR_MAX_LEN), PTP_MAX_LEN);
      apb_write(port_reg(p, PR_VLAN), (PTP_BURST_CLASS << 16) | 1);
      apb_write(port_reg(p, PR_PTP_TC), PTP_CLASS);
      apb_write(port_reg(p, PR_RX_PHY_LAT), ptp_rx_lat_ns(p));
      apb_write(port_reg(p, PR_TX_PHY_LAT), ptp_tx_lat_ns(p));
      apb_write(port_reg(p, PR_LINK_DELAY), ptp_link_delay(p));
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      ptp_fdb_static(q, 1, 1 << q);
      ptp_fdb_static(q, PTP_VID, 1 << q);
    end
    ptp_set_rate(ppm);
    apb_write(REG_TC_MODE, mode);
    foreach (ptp_sequence[p])
      ptp_sequence[p] = 0;
    ptp_corrected_sent = 0;
    zt_ptp_stats_clear();
  endtask

  task automatic ptp_pcap(input string name);
    string path;
    if (!$value$plusargs("PTP_PCAP=%s", path))
      path = {name, ".pcap"};
    ptp_pcap_open = zt_ptp_pcap_open(path) != 0;
    if (!ptp_pcap_open)
      tb_error($sformatf("cannot open capture %s", path));
  endtask

  task automatic ptp_pcap_done();
    if (ptp_pcap_open)
      zt_ptp_pcap_close();
    ptp_pcap_open = 1'b0;
  endtask

  task automatic ptp_counter(input int port, input int index, output int value);
    apb_read(port_reg(port, PR_COUNTER + 4 * index), value);
  endtask

  task automatic ptp_counter_sum(input int index, output int total);
    int value;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ptp_counter(p, index, value);
      total += value;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic bytes_t ptp_da_mac_frame(int src, int dst, int len, int seq);
    return make_frame({8'h02, 8'h5A, 8'h54, 8'h00, 8'h00, 8'(dst)}, station_mac(src, 1), len, -1, 0,
                      seq);
  endfunction

  // One PTP message from port src to port dst, queued on the PHY
  task automatic ptp_send(input int src, input int dst, input string encap, input string name,
                          input int mode, input int gap_beats = 6, input bit bad_fcs = 1'b0,
                          input int pad_to = 0, input int hints = 0, output zt_rx_frame f,
                          input realtime start_ps = 0.0, input int lane = -1);
    longint correction = longint'({$urandom, $urandom}) >>> 24;
    f = new();
    f.port = src;
    f.data = ptp_frame(encap, name, dst, ptp_sequence[src], src + 1, correction, bad_fcs, pad_to);
    f.gap_beats = gap_beats;
    f.lane = lane >= 0 ? lane : $urandom_range(0, 1);
    f.hints = hints;
    f.start_ps = start_ps;
    ptp_sequence[src] = (ptp_sequence[src] + 1) & 'hFFFF;
    if (ptp_action(f.data, mode) == ACT_CORRECT)
      ptp_corrected_sent++;
    phy_send(f);
  endtask

  task automatic ptp_burst(input int src, input int dst, input int frames);
    for (int i = 0; i < frames; i++) begin
      zt_rx_frame f = new();
      f.port = src;
      f.data = ptp_da_mac_frame(src, dst, PTP_BURST_BYTES, i);
      f.gap_beats = 6;
      phy_send(f);
    end
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================

  // Statistics of the corrected frames that the model checked
  task automatic ptp_results(input string prefix, input int min_count, input bit check_mean,
                             output int count);
    int  failures;
    real max_ns, mean_ns, stamp_ns, residence_ns;
    zt_ptp_stats(count, failures, max_ns, mean_ns, stamp_ns, residence_ns);
    $display("MEASURE %s_err_max_ns %0.3f", prefix, max_ns);
    $display("MEASURE %s_err_mean_ns %0.3f", prefix, mean_ns);
    $display("MEASURE %s_stamp_err_max_ns %0.3f", prefix, stamp_ns);
    $display("MEASURE %s_residence_max_us %0.3f", prefix, residence_ns / 1000.0);
    $display("MEASURE %s_messages %0d", prefix, count);
    if (count < min_count)
      tb_error($sformatf("%s: %0d corrected messages checked, %0d expected", prefix, count, min_count));
    if (max_ns > PTP_ERR_LIMIT_NS)
      tb_error($sformatf("%s: correction error up to %0.3f ns", prefix, max_ns));
    if (check_mean && (mean_ns > PTP_MEAN_LIMIT_NS || mean_ns < -PTP_MEAN_LIMIT_NS))
      tb_error($sformatf("%s: mean correction error %0.3f ns", prefix, mean_ns));
  endtask

  task automatic ptp_check_corrected_counter(input int expected);
    int total;
    ptp_counter_sum(PTP_CNT_CORRECTED, total);
    if (total != expected)
      tb_error($sformatf("PTP_CORRECTED sums to %0d over the ports, %0d corrected messages sent", total,
                         expected));
  endtask

  task automatic ptp_cycles(input string name, input longint unsigned start);
    $display("MEASURE %s_cycles %0d", name, cycle - start);
  endtask

  // ===========================================================================
  // tc_accuracy
  // ===========================================================================

  // Every port sends event messages to the other seven in turn. Two ports
  // burst best-effort frames in a higher class into one egress port at line
  // rate, so PTP frames to that port wait up to about 1 ms.
  task automatic ptp_accuracy_phase(input int mode, input real ppm, input int messages,
                                    input int congested);
    string names_e2e [5] = '{"sync", "sync_two_step", "delay_req", "pdelay_req", "pdelay_resp"};
    string names_p2p [2] = '{"sync", "sync_two_step"};
    int    per_port = (messages + NUM_PORTS - 1) / NUM_PORTS;
    int    source_a = (congested + 3) % NUM_PORTS;
    int    source_b = (congested + 5) % NUM_PORTS;

    ptp_set_rate(ppm);
    apb_write(REG_TC_MODE, mode);
    ptp_burst(source_a, congested, 41);
    ptp_burst(source_b, congested, 41);

    for (int k = 0; k < per_port; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        zt_rx_frame f;
        int    dst = (p + 1 + (k + p) % 7) % NUM_PORTS;
        string encap = PTP_ENCAPS[(k + 2 * p) % 6];
        string name = (mode & MODE_P2P) ? names_p2p[(k + p) % 2] : names_e2e[(k + p) % 5];
        ptp_send(p, dst, encap, name, mode, $urandom_range(30, 160), 1'b0, 0, 0, f);
      end
    end
    tb_drain(200000);
  endtask

  task automatic test_tc_accuracy();
    longint unsigned start = cycle;
    int  messages = $test$plusargs("SPAN=ci") ? 4000 : 20000;
    int  count, total;
    int  count_plus, count_minus;
    int  failures;
    real max_plus, mean_plus, max_minus, mean_minus, stamp_ns, residence_ns, residence_max;

    void'($value$plusargs("PTP_MESSAGES=%d", messages));
    tb_budget(1000000);
    ptp_pcap("tc_accuracy");
    ptp_setup(0, 100.0);

    ptp_accuracy_phase(0, 100.0, (messages + 3) / 4, 1);
    ptp_accuracy_phase(MODE_P2P, 100.0, (messages + 3) / 4, 4);
    zt_ptp_stats(count_plus, failures, max_plus, mean_plus, stamp_ns, residence_max);
    zt_ptp_stats_clear();
    ptp_accuracy_phase(0, -100.0, (messages + 3) / 4, 6);
    ptp_accuracy_phase(MODE_P2P, -100.0, (messages + 3) / 4, 3);
    zt_ptp_stats(count_minus, failures, max_minus, mean_minus, stamp_ns, residence_ns);
    if (residence_ns > residence_max)
      residence_max = residence_ns;

    $display("MEASURE tc_err_max_ns_plus100ppm %0.3f", max_plus);
    $display("MEASURE tc_err_mean_ns_plus100ppm %0.3f", mean_plus);
    $display("MEASURE tc_err_max_ns_minus100ppm %0.3f", max_minus);
    $display("MEASURE tc_err_mean_ns_minus100ppm %0.3f", mean_minus);
    $display("MEASURE tc_err_max_ns %0.3f", max_plus > max_minus ? max_plus : max_minus);
    $display("MEASURE tc_err_mean_ns %0.3f", (mean_plus * count_plus + mean_minus * count_minus) /
             (count_plus + count_minus > 0 ? count_plus + count_minus : 1));
    $display("MEASURE tc_residence_max_us %0.3f", residence_max / 1000.0);
    $display("MEASURE tc_messages %0d", count_plus + count_minus);

    if (count_plus + count_minus != ptp_corrected_sent)
      tb_error($sformatf("%0d corrected messages checked, %0d sent", count_plus + count_minus,
                         ptp_corrected_sent));
    if (count_plus < messages / 2 || count_minus < messages / 2)
      tb_error($sformatf("%0d corrected messages at +100 ppm and %0d at -100 ppm, %0d required at each",
                         count_plus, count_minus, messages / 2));
    if (max_plus > PTP_ERR_LIMIT_NS || max_minus > PTP_ERR_LIMIT_NS)
      tb_error("correction error beyond 16 ns");
    if (mean_plus > PTP_MEAN_LIMIT_NS || mean_plus < -PTP_MEAN_LIMIT_NS)
      tb_error($sformatf("mean correction error %0.3f ns at +100 ppm", mean_plus));
    if (mean_minus > PTP_MEAN_LIMIT_NS || mean_minus < -PTP_MEAN_LIMIT_NS)
      tb_error($sformatf("mean correction error %0.3f ns at -100 ppm", mean_minus));
    if (residence_max < 800000.0)
      tb_error($sformatf("longest residence %0.1f us, the stimulus must reach about 1 ms",
                         residence_max / 1000.0));

    ptp_check_corrected_counter(ptp_corrected_sent);
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_accuracy", start);
  endtask

  // ===========================================================================
  // tc_lock_phase
  // ===========================================================================

  // Receive clocks are set by hierarchy, because the PHY reads rx_ppm once
  task automatic ptp_rx_ppm_all(input real ppm);
    rx_ppm_drift = 0.0;
    g_phy[0].u_phy.ppm = ppm;
    g_phy[1].u_phy.ppm = ppm;
    g_phy[2].u_phy.ppm = ppm;
    g_phy[3].u_phy.ppm = ppm;
    g_phy[4].u_phy.ppm = ppm;
    g_phy[5].u_phy.ppm = ppm;
    g_phy[6].u_phy.ppm = ppm;
    g_phy[7].u_phy.ppm = ppm;
  endtask

  function automatic realtime ptp_rx_edge(int p);
    case (p)
      0: return g_phy[0].u_phy.next_rise_ps;
      1: return g_phy[1].u_phy.next_rise_ps;
      2: return g_phy[2].u_phy.next_rise_ps;
      3: return g_phy[3].u_phy.next_rise_ps;
      4: return g_phy[4].u_phy.next_rise_ps;
      5: return g_phy[5].u_phy.next_rise_ps;
      6: return g_phy[6].u_phy.next_rise_ps;
      default: return g_phy[7].u_phy.next_rise_ps;
    endcase
  endfunction

  task automatic ptp_port_means(input string label);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int  count;
      real mean_ns;
      zt_ptp_port_stats(p, count, mean_ns);
      $display("MEASURE %s_port%0d_err_mean_ns %0.3f (%0d messages)", label, p, mean_ns, count);
      if (count == 0)
        tb_error($sformatf("%s: no corrected message from port %0d", label, p));
      if (mean_ns > PTP_MEAN_LIMIT_NS || mean_ns < -PTP_MEAN_LIMIT_NS)
        tb_error($sformatf("%s: mean error %0.3f ns on messages from port %0d", label, mean_ns, p));
    end
  endtask

  task automatic test_tc_lock_phase();
    longint unsigned start = cycle;
    int      count;
    int      interval_rx = 10001;
    real     locked_ppm = (10000.0 / 10001.0 - 1.0) * 1.0e6;
    realtime rx_edge_ps [NUM_PORTS];

    tb_budget(400000);
    ptp_pcap("tc_lock_phase");
    ptp_setup(0, 0.0);

    // Same frequency, each port at its own fixed phase
    ptp_rx_ppm_all(0.0);
    tb_wait_cycles(300);
    for (int k = 0; k < 40; k++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        zt_rx_frame f;
        ptp_send(p, (p + 1 + k % 7) % NUM_PORTS, PTP_ENCAPS[k % 6], "sync", 0,
                 $urandom_range(20, 90), 1'b0, 0, 0, f);
      end
    tb_drain(100000);
    ptp_port_means("tc_lock_zero");
    ptp_results("tc_lock_zero", 320, 1'b1, count);
    zt_ptp_stats_clear();

    // 10,001 receive cycles are exactly 10,000 core cycles, so every message
    // meets the core clock at one phase
    ptp_rx_ppm_all(locked_ppm);
    tb_wait_cycles(300);
    for (int p = 0; p < NUM_PORTS; p++)
      rx_edge_ps[p] = ptp_rx_edge(p);
    for (int k = 0; k < 12; k++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        zt_rx_frame f;
        realtime period = CYCLE_PS * (1.0 + locked_ppm * 1.0e-6);
        ptp_send(p, (p + 1 + k % 7) % NUM_PORTS, PTP_ENCAPS[(k + p) % 6], "sync", 0, 6, 1'b0, 0, 0, f,
                 rx_edge_ps[p] + (real'(k + 1) * interval_rx + 0.5) * period, 0);
      end
    tb_drain(200000);
    ptp_port_means("tc_lock_whole");
    ptp_results("tc_lock_whole", 96, 1'b1, count);

    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_lock_phase", start);
  endtask

  // Messages that entered before a time and left port egress_port after it,
  // from the egress frames collected in that port's mailbox
  task automatic ptp_count_across(input zt_rx_frame sent[$], input int egress_port, input realtime at_ps,
                                  output int across);
    zt_tx_frame egress;
    realtime    egress_ps [bit [31:0]];
    across = 0;
    tx_mbx_en[egress_port] = 1'b0;
    while (tx_mbx[egress_port].try_get(egress)) begin
      zt_ptp_msg msg = ptp_parse(egress.data);
      if (msg.found)
        egress_ps[{egress.data[msg.offset + 28], egress.data[msg.offset + 29], 16'(msg.sequence_id)}] =
            egress.sfd_ps;
    end
    foreach (sent[i]) begin
      zt_ptp_msg msg = ptp_parse(sent[i].data);
      bit [31:0] key = {sent[i].data[msg.offset + 28], sent[i].data[msg.offset + 29],
                        16'(msg.sequence_id)};
      if (sent[i].sfd_ps < at_ps && egress_ps.exists(key) && egress_ps[key] > at_ps)
        across++;
    end
  endtask

  // ===========================================================================
  // tc_rollover
  // ===========================================================================

  task automatic ptp_read_rc(output longint ns, output longint seconds);
    int value;
    apb_read(PTP_REG_RC_NS, value);
    ns = value & 'h3FFF_FFFF;
    apb_read(PTP_REG_RC_SEC_LO, value);
    seconds = longint'(unsigned'(value));
  endtask

  task automatic test_tc_rollover();
    longint unsigned start = cycle;
    longint rc_ns, rc_sec, wait_cycles;
    realtime roll_ps;
    zt_rx_frame syncs[$];
    int crossing;
    int count;

    tb_budget(4500000);
    ptp_pcap("tc_rollover");
    ptp_setup(0, 0.0);

    // The RC cannot be set. The addend is raised to 255 ns until the RC is
    // 60 us short of a second, then put back to 16 ns with nothing resident.
    ptp_read_rc(rc_ns, rc_sec);
    apb_write(PTP_REG_ADDEND_FR, 0);
    apb_write(PTP_REG_ADDEND_NS, 255);
    wait_cycles = (1000000000 - 60000 - rc_ns) / 255 - 10;
    if (wait_cycles > 0)
      tb_wait_cycles(int'(wait_cycles));
    apb_write(PTP_REG_ADDEND_NS, 16);
    ptp_read_rc(rc_ns, rc_sec);
    roll_ps = $realtime + real'(1000000000 - rc_ns) * 1000.0;
    $display("PTP RC %0d.%09d s, rollover in %0.3f us", rc_sec, rc_ns, (roll_ps - $realtime) / 1.0e6);
    if (rc_ns < 999000000 || rc_ns > 999990000)
      tb_error($sformatf("RC at %0d ns, the rollover window was missed", rc_ns));

    // ToD rolls over in the same window
    apb_write(PTP_REG_SET_SEC_HI, 0);
    apb_write(PTP_REG_SET_SEC_LO, 7);
    apb_write(PTP_REG_SET_NS, 1000000000 - 40000);
    apb_write(PTP_REG_TIME_CMD, PTP_TIME_SET);

    // Syncs queue behind two bursts and leave across the rollover
    tx_mbx_en[0] = 1'b1;
    ptp_burst(1, 0, 5);
    ptp_burst(2, 0, 5);
    for (int k = 0; k < 24; k++) begin
      zt_rx_frame f;
      ptp_send(3 + k % 4, 0, PTP_ENCAPS[k % 6], k % 2 ? "sync" : "delay_req", 0, 200, 1'b0, 0, 0, f);
      syncs.push_back(f);
    end
    tb_drain(100000);

    ptp_count_across(syncs, 0, roll_ps, crossing);
    ptp_results("tc_rollover", 24, 1'b0, count);
    if (crossing == 0)
      tb_error("no message was resident across the RC rollover");
    $display("MEASURE tc_rollover_crossing %0d", crossing);
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_rollover", start);
  endtask

  // ===========================================================================
  // tc_freq_step
  // ===========================================================================

  // The rate moves from +100 ppm to +30 ppm while Syncs are resident, with
  // RR_EPS moved with it, so the counters still give grandmaster time. Both
  // rates keep ADDEND_NS at 16, so only ADDEND_FRAC and RR_EPS are written.
  task automatic test_tc_freq_step();
    longint unsigned start = cycle;
    int count;

    tb_budget(400000);
    ptp_pcap("tc_freq_step");
    ptp_setup(0, 100.0);

    for (int round = 0; round < 2; round++) begin
      zt_rx_frame sent[$];
      realtime    change_ps;
      int         across;
      tx_mbx_en[0] = 1'b1;
      ptp_burst(1, 0, 41);
      ptp_burst(2, 0, 41);
      for (int k = 0; k < 24; k++) begin
        zt_rx_frame f;
        ptp_send(3 + k % 5, 0, PTP_ENCAPS[k % 6], k % 3 ? "sync" : "delay_req", 0, 600, 1'b0, 0, 0, f);
        sent.push_back(f);
      end
      tb_wait_cycles(20000 + 7 * round);
      change_ps = $realtime;
      ptp_set_rate(round ? 100.0 : 30.0);
      tb_drain(200000);
      ptp_count_across(sent, 0, change_ps, across);
      $display("MEASURE tc_freq_step_across_%0d %0d", round, across);
      if (across == 0)
        tb_error("no message was resident across the rate change");
    end

    ptp_results("tc_freq_step", 48, 1'b0, count);
    if (count != ptp_corrected_sent)
      tb_error($sformatf("%0d messages checked, %0d sent", count, ptp_corrected_sent));
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_freq_step", start);
  endtask

  // ===========================================================================
  // tc_bad_fcs
  // ===========================================================================

  task automatic test_tc_bad_fcs();
    longint unsigned start = cycle;
    int count;

    tb_budget(200000);
    ptp_pcap("tc_bad_fcs");
    ptp_setup(0, 100.0);

    // Long Syncs with a bad FCS into idle ports, so egress starts first
    foreach (PTP_ENCAPS[i]) begin
      zt_rx_frame f;
      ptp_send(i % 4, 4 + i % 4, PTP_ENCAPS[i], "sync", 0, 6, 1'b1, 400, HINT_IDLE_EGRESS, f);
      tb_wait_cycles(600);
      ptp_send(4 + i % 4, i % 4, PTP_ENCAPS[i], "delay_req", 0, 6, 1'b1, 600, HINT_IDLE_EGRESS, f);
      tb_wait_cycles(800);
    end

    // A short one is known bad before its decision and is dropped
    begin
      zt_rx_frame f;
      ptp_send(0, 1, "l2", "sync", 0, 6, 1'b1, 0, HINT_IDLE_EGRESS, f);
      ptp_corrected_sent--;
    end
    tb_drain(50000);

    ptp_results("tc_bad_fcs", 12, 1'b0, count);
    if (count != ptp_corrected_sent)
      tb_error($sformatf("%0d bad-FCS messages checked, %0d cut through", count, ptp_corrected_sent));
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_bad_fcs", start);
  endtask

  // ===========================================================================
  // tc_tod_step
  // ===========================================================================

  task automatic test_tc_tod_step();
    longint unsigned start = cycle;
    int count;
    int before_ns, before_sec, after_ns, after_sec;
    real stepped_ns;
    realtime read_ps;

    tb_budget(200000);
    ptp_pcap("tc_tod_step");
    ptp_setup(0, -100.0);

    // Syncs resident behind bursts while the ToD is stepped and slewed
    ptp_burst(1, 0, 20);
    ptp_burst(2, 0, 20);
    for (int k = 0; k < 12; k++) begin
      zt_rx_frame f;
      ptp_send(3 + k % 3, 0, PTP_ENCAPS[k % 6], "sync", 0, 300, 1'b0, 0, 0, f);
    end
    tb_wait_cycles(4000);

    apb_read(REG_TOD_NS, before_ns);
    read_ps = $realtime;
    apb_read(PTP_REG_TOD_SEC_LO, before_sec);
    apb_write(PTP_REG_SET_SEC_HI, 0);
    apb_write(PTP_REG_SET_SEC_LO, 1);
    apb_write(PTP_REG_SET_NS, 500000000);
    apb_write(PTP_REG_TIME_CMD, PTP_TIME_STEP);
    tb_wait_cycles(40);
    apb_read(REG_TOD_NS, after_ns);
    apb_read(PTP_REG_TOD_SEC_LO, after_sec);
    stepped_ns = (real'(after_sec) - real'(before_sec)) * 1.0e9 + real'(after_ns) - real'(before_ns) -
                 ($realtime - read_ps) / 1000.0;
    $display("MEASURE tc_tod_step_ns %0.1f", stepped_ns);
    if (stepped_ns < 1.5e9 - 100.0 || stepped_ns > 1.5e9 + 100.0)
      tb_error($sformatf("ToD step of 1.5 s moved the ToD by %0.1f ns", stepped_ns));

    tb_wait_cycles(2000);
    apb_write(PTP_REG_SLEW, 32'h4000_0000);
    tb_wait_cycles(3000);
    apb_write(PTP_REG_SLEW, 32'hC000_0000);
    tb_wait_cycles(3000);
    apb_write(PTP_REG_SLEW, 0);
    apb_write(PTP_REG_SET_SEC_LO, 0);
    apb_write(PTP_REG_SET_NS, 250000000);
    apb_write(PTP_REG_TIME_CMD, PTP_TIME_STEP | PTP_TIME_NEG);
    tb_drain(100000);

    ptp_results("tc_tod_step", 12, 1'b0, count);
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_tod_step", start);
  endtask

  // ===========================================================================
  // tc_b2b_l2
  // ===========================================================================

  task automatic test_tc_b2b_l2();
    longint unsigned start = cycle;
    int count;

    tb_budget(200000);
    ptp_pcap("tc_b2b_l2");
    ptp_setup(0, 100.0);

    // Three ports into one keep its egress busy with back-to-back Syncs, and
    // one port into another passes them through at line rate
    for (int k = 0; k < 150; k++) begin
      zt_rx_frame f;
      ptp_send(1, 0, "l2", "sync", 0, 6, 1'b0, 0, 0, f);
      ptp_send(2, 0, "l2", "sync", 0, 6, 1'b0, 0, 0, f);
      ptp_send(3, 0, "l2", "sync", 0, 6, 1'b0, 0, 0, f);
      ptp_send(5, 4, "l2", "sync", 0, 6, 1'b0, 0, 0, f);
    end
    tb_drain(100000);

    ptp_results("tc_b2b_l2", 600, 1'b1, count);
    ptp_check_corrected_counter(600);
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_b2b_l2", start);
  endtask

  // ===========================================================================
  // tc_modes
  // ===========================================================================

  task automatic test_tc_modes();
    longint unsigned start = cycle;
    int count;
    int count_before, count_after, expected;
    zt_tb_gm    gm;
    zt_tb_slave slave;
    string general [4] = '{"follow_up", "delay_resp", "pdelay_resp_fu", "announce"};
    string others [4] = '{"ptp_version1", "ipv4_options", "udp_port_1319", "ipv6_hop_by_hop"};
    int    others_counted [4] = '{1, 1, 0, 0};
    string nocomp [2] = '{"ipv6_nocomp", "ipv6_vlan_nocomp"};
    string events [4] = '{"sync", "delay_req", "pdelay_req", "pdelay_resp"};

    tb_budget(300000);
    ptp_pcap("tc_modes");
    ptp_setup(MODE_TWO_STEP, 100.0);
    zt_ts_enable(1);
    zt_ts_lookahead(64'd3000000000000);
    zt_ts_gm_port(0);

    // Two-step mode. A two-step Sync and a Delay_Req leave unchanged with
    // their corrections in the two-step table. Each Follow_Up and Delay_Resp
    // here carries another sequenceId, so it misses and the model of the
    // table predicts that its copy is dropped.
    foreach (PTP_ENCAPS[i]) begin
      zt_rx_frame f;
      ptp_send(0, 1, PTP_ENCAPS[i], "sync_two_step", MODE_TWO_STEP, 40, 1'b0, 0, 0, f);
      ptp_send(0, 1, PTP_ENCAPS[i], "follow_up", MODE_TWO_STEP, 40, 1'b0, 0, 0, f);
      ptp_send(1, 0, PTP_ENCAPS[i], "delay_req", MODE_TWO_STEP, 40, 1'b0, 0, 0, f);
      ptp_send(0, 1, PTP_ENCAPS[i], "delay_resp", MODE_TWO_STEP, 40, 1'b0, 0, 0, f);
      ptp_send(0, 1, PTP_ENCAPS[i], "sync", MODE_TWO_STEP, 40, 1'b0, 0, 0, f);
    end
    tb_drain(50000);
    ptp_results("tc_modes_two_step", 6, 1'b0, count);
    if (count != 6)
      tb_error($sformatf("two-step mode: %0d messages corrected in-line, 6 Syncs without twoStepFlag sent",
                         count));

    // One-step mode with a two-step grandmaster on port 2 and a slave on port 3
    apb_write(REG_TC_MODE, 0);
    for (int round = 0; round < 2; round++) begin
      gm = new(2, 3, round ? "ipv4" : "l2", round == 0, 1234.5e12 + 0.3e3);
      slave = new(3, 2, round ? "ipv4" : "l2", gm);
      add_tx_listener(gm);
      add_tx_listener(slave);
      fork
        gm.serve();
      join_none
      for (int k = 0; k < 24; k++) begin
        if (k % 4 == 1)
          slave.send_delay_req();
        ptp_burst(5, 3, k % 3);
        gm.send_sync();
        tb_wait_cycles(400);
      end
      tb_drain(50000);
      $display("MEASURE tc_modes_slave%0d_offset_err_max_ns %0.3f (%0d offsets, %0d responses)", round,
               slave.offset_error_max_ns, slave.offsets, slave.responses);
      if (slave.offsets < 12 || slave.responses < 3)
        tb_error($sformatf("slave computed %0d offsets from %0d delay responses", slave.offsets,
                           slave.responses));
      if (slave.offset_error_max_ns > PTP_ERR_LIMIT_NS)
        tb_error($sformatf("slave offset error up to %0.3f ns", slave.offset_error_max_ns));
      disable fork;
      gm.port = -1;
      slave.port = -1;
    end
    zt_ptp_stats_clear();

    // P2P: Delay_Req and Delay_Resp are discarded and counted on ingress
    apb_write(REG_TC_MODE, MODE_P2P);
    ptp_counter(4, PTP_CNT_DISCARDED, count_before);
    expected = 0;
    foreach (PTP_ENCAPS[i]) begin
      zt_rx_frame f;
      ptp_send(4, 5, PTP_ENCAPS[i], "delay_req", MODE_P2P, 40, 1'b0, 0, 0, f);
      ptp_send(4, 5, PTP_ENCAPS[i], "delay_resp", MODE_P2P, 40, 1'b0, 0, 0, f);
      ptp_send(4, 5, PTP_ENCAPS[i], "sync", MODE_P2P, 40, 1'b0, 0, 0, f);
      expected += 2;
    end
    tb_drain(50000);
    ptp_counter(4, PTP_CNT_DISCARDED, count_after);
    if (count_after - count_before != expected)
      tb_error($sformatf("PTP_DISCARDED of port 4 rose by %0d, %0d messages discarded", count_after - count_before,
                         expected));
    ptp_results("tc_modes_p2p", 6, 1'b0, count);

    // IPv6 without room for the compensation bytes leaves uncorrected
    apb_write(REG_TC_MODE, 0);
    ptp_counter(7, PTP_CNT_UNCORRECTED, count_before);
    expected = 0;
    foreach (nocomp[i])
      foreach (events[j]) begin
        zt_rx_frame f;
        ptp_send(6, 7, nocomp[i], events[j], 0, 40, 1'b0, 0, 0, f);
        expected++;
      end

    tb_drain(50000);
    ptp_counter(7, PTP_CNT_UNCORRECTED, count_after);
    if (count_after - count_before != expected)
      tb_error($sformatf("PTP_UNCORRECTED of port 7 rose by %0d, %0d IPv6 event messages without room",
                         count_after - count_before, expected));

    // General messages pass unchanged and uncounted. Of the other frames, a
    // version 1 Sync and a Sync over IPv4 with options are recognized as PTP
    // and counted, while UDP port 1319 and PTP behind an IPv6 extension header
    // are not recognized.
    foreach (general[j]) begin
      zt_rx_frame f;
      ptp_send(6, 7, "ipv6", general[j], 0, 40, 1'b0, 0, 0, f);
      ptp_send(6, 7, "vlan", general[j], 0, 40, 1'b0, 0, 0, f);
    end
    tb_drain(50000);
    ptp_counter(7, PTP_CNT_UNCORRECTED, count_before);
    if (count_before != count_after)
      tb_error($sformatf("PTP_UNCORRECTED of port 7 rose by %0d on general messages",
                         count_before - count_after));
    foreach (others[j]) begin
      zt_rx_frame f;
      ptp_send(6, 7, "other", others[j], 0, 40, 1'b0, 0, 0, f);
      tb_drain(20000);
      ptp_counter(7, PTP_CNT_UNCORRECTED, count_after);
      if (count_after - count_before != others_counted[j])
        tb_error($sformatf("PTP_UNCORRECTED of port 7 rose by %0d on %s, expected %0d",
                           count_after - count_before, others[j], others_counted[j]));
      count_before = count_after;
    end

    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_modes", start);
  endtask

  // ===========================================================================
  // pps_capture
  // ===========================================================================

  // The snapshot is the counter as sampled by the edge that ends the first
  // cycle of the access phase, which holds the value loaded at the edge
  // before it. That value is
  // the ToD of its load edge, two cycles before the read completes.
  task automatic ptp_tod_reference(output realtime ref_ps, output real ref_ns);
    int ns, sec;
    apb_read(REG_TOD_NS, ns);
    ref_ps = $realtime - 2 * CYCLE_PS;
    apb_read(PTP_REG_TOD_SEC_LO, sec);
    ref_ns = real'(sec) * 1.0e9 + real'(ns & 'h3FFF_FFFF);
  endtask

  task automatic test_pps_capture();
    longint unsigned start = cycle;
    realtime ref_ps;
    real     ref_ns;
    int      width = 100;

    tb_budget(150000);
    apb_write(PTP_REG_PPS_WIDTH, width);

    for (int round = 0; round < 2; round++) begin
      realtime rise_ps, fall_ps, expect_ps;
      real     to_second;

      apb_write(PTP_REG_SET_SEC_HI, 0);
      apb_write(PTP_REG_SET_SEC_LO, 41 + round);
      apb_write(PTP_REG_SET_NS, 1000000000 - 100000 - 1234 * round);
      apb_write(PTP_REG_TIME_CMD, PTP_TIME_SET);
      tb_wait_cycles(20);
      ptp_tod_reference(ref_ps, ref_ns);
      to_second = (real'(42 + round) * 1.0e9 - ref_ns);
      expect_ps = ref_ps + $ceil(to_second / 16.0) * CYCLE_PS;

      // o_pps may rise in that cycle or in the next one

      fork
        begin
          @(posedge pps);
          rise_ps = $realtime;
          @(negedge pps);
          fall_ps = $realtime;
        end
        begin
          tb_wait_cycles(int'(to_second / 16.0) + 400);
        end
      join_any
      disable fork;
      $display("MEASURE pps_rise_err_ns_%0d %0.3f", round, (rise_ps - expect_ps) / 1000.0);
      if (rise_ps == 0.0 || rise_ps < expect_ps || rise_ps - expect_ps > CYCLE_PS)
        tb_error($sformatf("PPS rose at %0.1f ns, expected %0.1f ns", rise_ps / 1000.0, expect_ps / 1000.0));
      if (fall_ps - rise_ps != width * CYCLE_PS)
        tb_error($sformatf("PPS high for %0.1f ns, PPS_WIDTH %0d cycles", (fall_ps - rise_ps) / 1000.0, width));
    end

    // Captures at phases spread over the core cycle
    for (int k = 0; k < 8; k++) begin
      int      input_index = k % 2;
      int      ns, sec, status;
      realtime edge_ps;
      real     expect_ns, seen_ns;

      ptp_tod_reference(ref_ps, ref_ns);
      #(real'(2000 + 137 * k) * 1000.0 + real'(k) * 1999.0);
      capture[input_index] = 1'b1;
      edge_ps = $realtime;
      #(200000.0);
      capture[input_index] = 1'b0;
      tb_wait_cycles(20);
      apb_read(REG_IRQ_STATUS, status);
      if (!status[input_index])
        tb_error($sformatf("capture %0d did not set its IRQ_STATUS bit", input_index));
      apb_read(PTP_REG_CAP_NS + PTP_CAP_STRIDE * input_index, ns);
      apb_read(PTP_REG_CAP_SEC_LO + PTP_CAP_STRIDE * input_index, sec);
      seen_ns = real'(sec) * 1.0e9 + real'(ns & 'h3FFF_FFFF);
      expect_ns = ref_ns + (edge_ps - ref_ps) / 1000.0;
      $display("MEASURE capture%0d_err_ns_%0d %0.3f", input_index, k, seen_ns - expect_ns);
      if (seen_ns - expect_ns > 16.0 || expect_ns - seen_ns > 16.0)
        tb_error($sformatf("capture %0d latched %0.1f ns, edge at %0.1f ns", input_index, seen_ns,
                           expect_ns));
      apb_write(REG_IRQ_STATUS, 1 << input_index);
      apb_read(REG_IRQ_STATUS, status);
      if (status[input_index])
        tb_error($sformatf("IRQ_STATUS bit %0d not cleared by a write of one", input_index));
    end
    ptp_cycles("pps_capture", start);
  endtask

  // ===========================================================================
  // tc_phy_rr
  // ===========================================================================

  localparam int  PTP_PHY_LAT_MAX     = 'hFFFF;
  localparam real PTP_RR_UNIT         = 1.0 / 2199023255552.0;

  // The stamp bound, plus 8 ns of lane offset at each end times an RR_EPS of
  // up to 2^-10, which the model scales and a stamp need not
  localparam real PTP_PHY_RR_LIMIT_NS = 4.02;

  task automatic ptp_take_copies(input int port, output zt_tx_frame copies[$]);
    zt_tx_frame f;
    copies.delete();
    while (tx_mbx[port].try_get(f))
      copies.push_back(f);
  endtask

  function automatic zt_tx_frame ptp_copy_of(zt_tx_frame copies[$], int msg_type, int sequence_id);
    foreach (copies[i]) begin
      zt_ptp_msg msg = ptp_parse(copies[i].data);
      if (msg.found && msg.msg_type == msg_type && msg.sequence_id == sequence_id)
        return copies[i];
    end
    return null;
  endfunction

  // Correction added between two wire times against the model's residence
  // from stamp to stamp times RR. The model gives a range when RR_EPS was
  // written within the commit window, and a single value otherwise.
  task automatic ptp_phy_rr_check(input string label, input realtime in_ps, input realtime out_ps,
                                  input longint corr_in, input longint corr_out, input int rx_lat_ns,
                                  input int tx_lat_ns, output real expect_ns);
    real added_ns = real'(corr_out - corr_in) / 65536.0;
    real low_ns, high_ns, error_ns;
    zt_ptp_syntonized_range(to_fs(in_ps), to_fs(out_ps), rx_lat_ns, tx_lat_ns, real'(rx_lat_ns), real'(tx_lat_ns),
                            low_ns, high_ns);
    expect_ns = 0.5 * (low_ns + high_ns);
    error_ns = added_ns < low_ns ? added_ns - low_ns : added_ns > high_ns ? added_ns - high_ns : 0.0;
    if (high_ns - low_ns > 0.001)
      $display("MEASURE %s_err_ns %0.3f (added %0.3f ns, model %0.3f to %0.3f ns)", label, error_ns, added_ns,
               low_ns, high_ns);
    else
      $display("MEASURE %s_err_ns %0.3f (added %0.3f ns, model %0.3f ns)", label, error_ns, added_ns, low_ns);
    if (error_ns > PTP_PHY_RR_LIMIT_NS || error_ns < -PTP_PHY_RR_LIMIT_NS)
      tb_error($sformatf("%s: added %0.3f ns, residence from stamp to stamp times RR is %0.3f to %0.3f ns", label,
                         added_ns, low_ns, high_ns));
  endtask

  // Port 0 receives and port 1 sends with the longest PHY latency, at RR_EPS
  // of either sign. One flooded Sync in E2E one-step mode, one two-step Sync
  // with its Follow_Up, and a Pdelay_Req to each of the two ports in P2P
  // one-step mode. The added value of each port 1 copy and each turnaround is
  // checked here, and every copy by the model.
  task automatic test_tc_phy_rr();
    longint unsigned start = cycle;
    int        eps_values [2] = '{32'h7FFF_FFFF, 32'h8000_0001};
    int        rx_lat [2] = '{PTP_PHY_LAT_MAX, 0};
    int        tx_lat [2] = '{0, PTP_PHY_LAT_MAX};
    int        count, ts_count, hits, misses;
    real       ts_max, ts_mean, ts_stamp, ts_residence;
    bit [63:0] clock = ts_clock_of(0, 1);
    zt_tb_peer_pkg::zt_tb_peer peers [2];

    tb_budget(30000);
    ptp_pcap("tc_phy_rr");
    zt_ptp_stats_clear();
    zt_ts_enable(1);
    zt_ts_lookahead(64'd3000000000000);
    zt_ts_gm_port(0);
    zt_ts_stats_clear();

    phy_rx_lat_ps[0] = 1000.0 * PTP_PHY_LAT_MAX;
    phy_tx_lat_ps[1] = 1000.0 * PTP_PHY_LAT_MAX;
    apb_write(port_reg(0, PR_RX_PHY_LAT), PTP_PHY_LAT_MAX);
    apb_write(port_reg(1, PR_TX_PHY_LAT), PTP_PHY_LAT_MAX);
    tx_mbx_en[1] = 1'b1;
    foreach (peers[p]) begin
      peers[p] = new(p, 0.0, 300.0e3, 1'b0);
      add_tx_listener(peers[p]);
    end

    foreach (eps_values[round]) begin
      string      sign = round ? "minus" : "plus";
      int         sequence_id;
      real        expect_ns;
      zt_rx_frame sync, two_step, follow;
      zt_tx_frame copies[$];
      zt_tx_frame sync_out, two_step_out, follow_out;

      // E2E one-step
      tb_tc_mode(0);
      apb_write(REG_RR_EPS, eps_values[round]);
      zt_ptp_gm_ppm(real'(eps_values[round]) * PTP_RR_UNIT * 1.0e6);
      ptp_send(0, -1, "l2", "sync", 0, 6, 1'b0, 0, 0, sync);
      tb_drain();
      ptp_take_copies(1, copies);
      sequence_id = ptp_parse(sync.data).sequence_id;
      sync_out = ptp_copy_of(copies, MSG_SYNC, sequence_id);
      if (sync_out == null)
        tb_error($sformatf("RR_EPS 0x%08h: no Sync copy on port 1", eps_values[round]));
      else
        ptp_phy_rr_check({"tc_phy_rr_sync_", sign}, sync.sfd_ps, sync_out.sfd_ps, ptp_parse(sync.data).correction,
                         ptp_parse(sync_out.data).correction, PTP_PHY_LAT_MAX, PTP_PHY_LAT_MAX, expect_ns);

      // E2E two-step, the value carried by the Follow_Up
      tb_tc_mode(MODE_TWO_STEP);
      sequence_id = ptp_sequence[0];
      ts_send(0, ts_frame("l2", "sync_two_step", -1, sequence_id, clock, 1), 6, 0, two_step);
      ts_send(0, ts_frame("l2", "follow_up", -1, sequence_id, clock, 1), 6, 0, follow);
      ptp_sequence[0] = (sequence_id + 1) & 'hFFFF;
      tb_drain();
      ptp_take_copies(1, copies);
      two_step_out = ptp_copy_of(copies, MSG_SYNC, sequence_id);
      follow_out = ptp_copy_of(copies, MSG_FOLLOW_UP, sequence_id);
      if (two_step_out == null || follow_out == null)
        tb_error($sformatf("RR_EPS 0x%08h: two-step Sync or Follow_Up copy missing on port 1", eps_values[round]));
      else
        ptp_phy_rr_check({"tc_phy_rr_follow_up_", sign}, two_step.sfd_ps, two_step_out.sfd_ps,
                         ptp_parse(follow.data).correction, ptp_parse(follow_out.data).correction, PTP_PHY_LAT_MAX,
                         PTP_PHY_LAT_MAX, expect_ns);

      // P2P one-step, the responder's turnaround on each port
      sv_identity(0, 1'b0);
      tb_tc_mode(MODE_P2P);
      foreach (peers[p]) begin
        zt_rx_frame request;
        zt_tx_frame answer;
        zt_ptp_msg  request_msg;
        peers[p].answers.delete();
        peers[p].send_request(100 * round + p, request);
        request_msg = ptp_parse(request.data);
        tb_wait_cycles(600);
        if (peers[p].answers.size() != 1) begin
          tb_error($sformatf("port %0d: %0d answers to Pdelay_Req %0d", p, peers[p].answers.size(),
                             request_msg.sequence_id));
          continue;
        end
        answer = peers[p].answers[0];
        pd_check_format(answer, p, MSG_PDELAY_RESP, request);
        ptp_phy_rr_check($sformatf("tc_phy_rr_turnaround%0d_%s", p, sign), request.sfd_ps, answer.sfd_ps,
                         request_msg.correction, ptp_parse(answer.data).correction, rx_lat[p], tx_lat[p],
                         expect_ns);
        sv_pcap(answer, 1'b1, request_msg.correction + longint'(expect_ns * 65536.0));
      end
      tb_drain();
    end

    ptp_results("tc_phy_rr", 14, 1'b0, count);
    if (count != 14)
      tb_error($sformatf("%0d one-step Sync copies checked, 14 expected", count));
    zt_ts_stats(ts_count, ts_max, ts_mean, ts_stamp, ts_residence, hits, misses);
    $display("MEASURE tc_phy_rr_two_step_err_max_ns %0.3f", ts_max);
    $display("MEASURE tc_phy_rr_two_step_stamp_err_max_ns %0.3f", ts_stamp);
    if (hits != 14 || misses != 0)
      tb_error($sformatf("%0d Follow_Up copies hit and %0d missed, 14 hits expected", hits, misses));
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_phy_rr", start);
  endtask

  // ===========================================================================
  // tc_phy_rr_change
  // ===========================================================================

  localparam int  PTP_GCL_BASE       = 'h2000;
  localparam int  PTP_GCL_STRIDE     = 'h100;
  localparam int  PTP_GCL_CTRL       = 'h00;
  localparam int  PTP_GCL_STATUS     = 'h04;
  localparam int  PTP_GCL_BASE_NS    = 'h08;
  localparam int  PTP_GCL_BASE_LO    = 'h0C;
  localparam int  PTP_GCL_BASE_HI    = 'h10;
  localparam int  PTP_GCL_CYCLE      = 'h14;
  localparam int  PTP_GCL_CYCLE_EXT  = 'h18;
  localparam int  PTP_GCL_LEN        = 'h1C;
  localparam int  PTP_GCL_INDEX      = 'h44;
  localparam int  PTP_GCL_GATES      = 'h48;
  localparam int  PTP_GCL_INTERVAL   = 'h4C;
  localparam int  PTP_GCL_OPER_VALID = 1;

  // PTP_TC at reset, and the gate list that holds it back
  localparam int  PTP_TC_RESET       = 7;
  localparam int  PTP_CLOSED_NS      = 40000;
  localparam int  PTP_OPEN_NS        = 20000;
  localparam int  PTP_GATE_CYCLE_NS  = PTP_CLOSED_NS + PTP_OPEN_NS;
  localparam int  PTP_ARRIVE_NS      = 1000;

  // Port p runs the list PTP_STAGGER_NS p later than port 0, so that no two
  // ports open at once and the egress port's SFD follows its gate opening by a
  // fixed number of cycles
  localparam int  PTP_STAGGER_NS     = 2000;

  // On the receive side RR_EPS is last written longer than the largest PHY
  // latency before the event reaches the MAC
  localparam int  PTP_SETTLE_NS      = 66000;
  localparam int  PTP_LEAD_NS        = 3000;

  // The MAC commits to a frame at most 7 cycles before its SFD, and the
  // transmit-side writes land 8 to 15 cycles before it
  localparam int  PTP_COMMIT_CYCLES  = 7;
  localparam int  PTP_PLACE_MAX      = 15;

  localparam int  PTP_KIND_SYNC      = 0;
  localparam int  PTP_KIND_FOLLOW_UP = 1;
  localparam int  PTP_KIND_PDELAY    = 2;

  localparam string PTP_KIND_NAMES [3] = '{"sync", "follow_up", "pdelay"};

  zt_tb_peer_pkg::zt_tb_peer ptp_peers [NUM_PORTS];
  int                        ptp_open_to_sfd [3];
  int                        ptp_rr_mode;
  realtime                   ptp_rr_written_ps;

  task automatic ptp_gcl_write(input int port, input int offset, input int data);
    int rdata, waits;
    bit slverr;
    apb_access(1'b1, PTP_GCL_BASE + PTP_GCL_STRIDE * port + offset, data, 'hF, rdata, slverr, waits);
    if (slverr)
      tb_error($sformatf("port %0d: gate register 0x%02x refused 0x%08x", port, offset, data));
  endtask

  // Class PTP_TC_RESET closed for PTP_CLOSED_NS and every gate open for
  // PTP_OPEN_NS
  task automatic ptp_gate_lists();
    int status;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ptp_gcl_write(p, PTP_GCL_INDEX, 0);
      ptp_gcl_write(p, PTP_GCL_GATES, 'hFF & ~(1 << PTP_TC_RESET));
      ptp_gcl_write(p, PTP_GCL_INTERVAL, PTP_CLOSED_NS);
      ptp_gcl_write(p, PTP_GCL_GATES, 'hFF);
      ptp_gcl_write(p, PTP_GCL_INTERVAL, PTP_OPEN_NS);
      ptp_gcl_write(p, PTP_GCL_BASE_NS, PTP_STAGGER_NS * p);
      ptp_gcl_write(p, PTP_GCL_BASE_LO, 0);
      ptp_gcl_write(p, PTP_GCL_BASE_HI, 0);
      ptp_gcl_write(p, PTP_GCL_CYCLE, PTP_GATE_CYCLE_NS);
      ptp_gcl_write(p, PTP_GCL_CYCLE_EXT, 0);
      ptp_gcl_write(p, PTP_GCL_LEN, 2);
      ptp_gcl_write(p, PTP_GCL_CTRL, 1);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int polls = 0;
      do begin
        tb_wait_cycles(200);
        apb_read(PTP_GCL_BASE + PTP_GCL_STRIDE * p + PTP_GCL_STATUS, status);
        polls++;
      end while (!status[PTP_GCL_OPER_VALID] && polls < 100);
      if (!status[PTP_GCL_OPER_VALID])
        tb_error($sformatf("port %0d: gate list not in operation after %0d polls", p, polls));
    end
  endtask

  // Only the PHY latency under test is set, so that no other term can hide
  // its error
  task automatic ptp_phy_lat_only(input int rx_port, input int tx_port);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int rx = p == rx_port ? PTP_PHY_LAT_MAX : 0;
      int tx = p == tx_port ? PTP_PHY_LAT_MAX : 0;
      phy_rx_lat_ps[p] = 1000.0 * rx;
      phy_tx_lat_ps[p] = 1000.0 * tx;
      apb_write(port_reg(p, PR_RX_PHY_LAT), rx);
      apb_write(port_reg(p, PR_TX_PHY_LAT), tx);
    end
  endtask

  task automatic ptp_rr_mode_set(input int mode);
    ptp_rr_mode = mode;
    tb_tc_mode(mode);
  endtask

  task automatic ptp_rr_write(input int eps);
    apb_write(REG_RR_EPS, eps);
    ptp_rr_written_ps = $realtime;
  endtask

  // One event held at the closed gate of port dst while RR_EPS changes to eps.
  // On the receive side RX_PHY_LAT of src is the longest and the write
  // completes place cycles after the SFD reaches the MAC. On the transmit side
  // TX_PHY_LAT of dst is the longest and the write completes place cycles
  // before the SFD leaves the MAC, as foreseen from the gate opening. A
  // Pdelay_Req comes in and its Pdelay_Resp goes out on one port.
  task automatic ptp_rr_round(input int kind, input bit tx_side, input int src, input int dst, input int place,
                              input int eps, input int index);
    string      label = $sformatf("tc_phy_rr_change_%s_%s%0d", PTP_KIND_NAMES[kind], tx_side ? "tx" : "rx", index);
    int         sequence_id;
    int         sfd_cycles;
    realtime    ref_ps, arrive_ps, open_ps, mac_in_ps, mac_out_ps, write_ps, earliest_ps;
    real        ref_ns, earliest_ns, cycle_ns, expect_ns;
    zt_rx_frame event_in, follow_in;
    zt_tx_frame event_out, follow_out;
    zt_tx_frame copies[$];

    ptp_phy_lat_only(tx_side ? -1 : src, tx_side ? dst : -1);

    // First closed window of dst that the event can reach in time
    ptp_tod_reference(ref_ps, ref_ns);
    earliest_ps = $realtime + PTP_LEAD_NS * 1000.0;
    if (!tx_side && ptp_rr_written_ps + PTP_SETTLE_NS * 1000.0 > earliest_ps)
      earliest_ps = ptp_rr_written_ps + PTP_SETTLE_NS * 1000.0;
    earliest_ns = ref_ns + (earliest_ps - ref_ps) / 1000.0 - PTP_ARRIVE_NS - PTP_STAGGER_NS * dst;
    cycle_ns = $ceil(earliest_ns / PTP_GATE_CYCLE_NS) * PTP_GATE_CYCLE_NS + PTP_STAGGER_NS * dst;
    arrive_ps = ref_ps + (cycle_ns + PTP_ARRIVE_NS - ref_ns) * 1000.0;
    open_ps = ref_ps + $ceil((cycle_ns + PTP_CLOSED_NS - ref_ns) / 16.0) * CYCLE_PS;

    case (kind)
      PTP_KIND_SYNC: begin
        ptp_send(src, -1, "l2", "sync", ptp_rr_mode, 6, 1'b0, 0, 0, event_in, arrive_ps - 160000.0);
        sequence_id = ptp_parse(event_in.data).sequence_id;
      end
      PTP_KIND_FOLLOW_UP: begin
        bit [63:0] clock = ts_clock_of(src, 1);
        sequence_id = ptp_sequence[src];
        ptp_sequence[src] = (sequence_id + 1) & 'hFFFF;
        event_in = new();
        event_in.port = src;
        event_in.data = ts_frame("l2", "sync_two_step", -1, sequence_id, clock, src + 1);
        event_in.lane = $urandom_range(0, 1);
        event_in.start_ps = arrive_ps - 160000.0;
        follow_in = new();
        follow_in.port = src;
        follow_in.data = ts_frame("l2", "follow_up", -1, sequence_id, clock, src + 1);
        follow_in.lane = $urandom_range(0, 1);
        phy_send(event_in);
        phy_send(follow_in);
      end
      default: begin
        sequence_id = 1000 + index;
        ptp_peers[src].answers.delete();
        wait_sim(arrive_ps - 400000.0);
        ptp_peers[src].send_request(sequence_id, event_in);
      end
    endcase

    while (event_in.sfd_ps == 0.0)
      @(posedge clk);
    mac_in_ps = event_in.sfd_ps + phy_rx_lat_ps[src];

    // The write is issued between edges, so that it completes on the third
    // edge after the next one
    if (tx_side)
      write_ps = open_ps + (ptp_open_to_sfd[kind] - place) * CYCLE_PS;
    else
      write_ps = ref_ps + ($ceil((mac_in_ps - ref_ps) / CYCLE_PS) + place) * CYCLE_PS;
    wait_sim(write_ps - 3 * CYCLE_PS - 4000.0);
    ptp_rr_write(eps);
    if ($realtime != write_ps)
      $display("%s: RR_EPS write completed at %0.1f ns, planned for %0.1f ns", label, $realtime / 1000.0,
               write_ps / 1000.0);
    write_ps = $realtime;
    if (!tx_side && (write_ps - mac_in_ps < 600 * CYCLE_PS || write_ps - mac_in_ps > 1400 * CYCLE_PS ||
                     write_ps >= open_ps))
      tb_error($sformatf("%s: RR_EPS written %0.1f ns after the SFD, the gate opens %0.1f ns after it", label,
                         (write_ps - mac_in_ps) / 1000.0, (open_ps - mac_in_ps) / 1000.0));

    // Copies on dst
    if (kind == PTP_KIND_PDELAY) begin
      int waited = 0;
      while (ptp_peers[src].answers.size() == 0 && waited < 8000) begin
        repeat (16) @(posedge clk);
        waited += 16;
      end
      event_out = ptp_peers[src].answers.size() == 1 ? ptp_peers[src].answers[0] : null;
      if (event_out != null)
        pd_check_format(event_out, src, MSG_PDELAY_RESP, event_in);
      tb_wait_cycles(400);
    end else begin
      tb_drain();
      ptp_take_copies(dst, copies);
      event_out = ptp_copy_of(copies, MSG_SYNC, sequence_id);
      if (kind == PTP_KIND_FOLLOW_UP)
        follow_out = ptp_copy_of(copies, MSG_FOLLOW_UP, sequence_id);
    end
    for (int p = 0; p < NUM_PORTS; p++)
      ptp_take_copies(p, copies);
    if (event_out == null || (kind == PTP_KIND_FOLLOW_UP && follow_out == null)) begin
      tb_error($sformatf("%s: copy missing on port %0d", label, dst));
      return;
    end

    // Where the write fell against the SFD at the sending MAC
    mac_out_ps = event_out.sfd_ps - phy_tx_lat_ps[dst];
    sfd_cycles = int'($floor((mac_out_ps - open_ps) / CYCLE_PS));
    if (!tx_side) begin
      if (ptp_open_to_sfd[kind] == 0)
        ptp_open_to_sfd[kind] = sfd_cycles;
      else if (ptp_open_to_sfd[kind] != sfd_cycles)
        $display("%s: SFD left the MAC %0d cycles after the gate opened, %0d in an earlier round", label,
                 sfd_cycles, ptp_open_to_sfd[kind]);
    end else begin
      int ahead = int'($floor((mac_out_ps - write_ps) / CYCLE_PS));
      $display("MEASURE %s_write_to_sfd_cycles %0d", label, ahead);
      if (ahead <= PTP_COMMIT_CYCLES || ahead > PTP_PLACE_MAX)
        tb_error($sformatf("%s: RR_EPS written %0d cycles before the SFD left the MAC, %0d planned", label, ahead,
                           place));
    end

    if (kind == PTP_KIND_FOLLOW_UP)
      ptp_phy_rr_check(label, event_in.sfd_ps, event_out.sfd_ps, ptp_parse(follow_in.data).correction,
                       ptp_parse(follow_out.data).correction, tx_side ? 0 : PTP_PHY_LAT_MAX,
                       tx_side ? PTP_PHY_LAT_MAX : 0, expect_ns);
    else
      ptp_phy_rr_check(label, event_in.sfd_ps, event_out.sfd_ps, ptp_parse(event_in.data).correction,
                       ptp_parse(event_out.data).correction, tx_side ? 0 : PTP_PHY_LAT_MAX,
                       tx_side ? PTP_PHY_LAT_MAX : 0, expect_ns);
    if (kind == PTP_KIND_PDELAY)
      sv_pcap(event_out, 1'b1, ptp_parse(event_in.data).correction + longint'(expect_ns * 65536.0));
  endtask

  // RR_EPS of 68 to 100 ppm, every write a change of sign. The model's
  // grandmaster runs at 0 ppm, near the mean rate, so its accuracy check is
  // loose here, and the check that counts is the one against the counters.
  task automatic test_tc_phy_rr_change();
    longint unsigned start = cycle;
    int        ppm_68  = 149533581;
    int        ppm_71  = 156079162;
    int        ppm_77  = 168863114;
    int        ppm_82  = 180319907;
    int        ppm_100 = 219902326;
    int        count, ts_count, hits, misses;
    real       ts_max, ts_mean, ts_stamp, ts_residence;

    tb_budget(250000);
    ptp_pcap("tc_phy_rr_change");
    zt_ptp_stats_clear();
    zt_ptp_gm_ppm(0.0);
    zt_ts_enable(1);
    zt_ts_lookahead(64'd3000000000000);
    zt_ts_gm_port(0);
    zt_ts_stats_clear();
    for (int p = 0; p < NUM_PORTS; p++)
      tx_mbx_en[p] = 1'b1;
    foreach (ptp_open_to_sfd[k])
      ptp_open_to_sfd[k] = 0;
    ptp_rr_write(ppm_71);
    ptp_gate_lists();

    // E2E one-step Syncs, flooded. The transmit side is placed from the
    // latency of the first receive-side round.
    ptp_rr_mode_set(0);
    ptp_rr_round(PTP_KIND_SYNC,      1'b0, 0, 1, 900,  -ppm_71,  0);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 2, 5, 8,     ppm_77,  0);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 4, 0, 9,    -ppm_77,  1);
    ptp_rr_round(PTP_KIND_SYNC,      1'b0, 3, 6, 600,   ppm_68,  1);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 6, 3, 10,   -ppm_100, 2);
    ptp_rr_round(PTP_KIND_SYNC,      1'b0, 5, 2, 1390,  ppm_82,  2);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 1, 7, 11,   -ppm_82,  3);
    ptp_rr_round(PTP_KIND_SYNC,      1'b0, 7, 4, 1150,  ppm_100, 3);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 0, 2, 12,   -ppm_68,  4);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 3, 1, 13,    ppm_71,  5);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 5, 6, 14,   -ppm_100, 6);
    ptp_rr_round(PTP_KIND_SYNC,      1'b1, 7, 5, 15,    ppm_82,  7);

    // E2E two-step, the value carried by the Follow_Up
    ptp_rr_mode_set(MODE_TWO_STEP);
    ptp_rr_round(PTP_KIND_FOLLOW_UP, 1'b0, 1, 4, 1000, -ppm_71,  0);
    ptp_rr_round(PTP_KIND_FOLLOW_UP, 1'b1, 2, 7, 9,     ppm_77,  0);
    ptp_rr_round(PTP_KIND_FOLLOW_UP, 1'b0, 6, 0, 700,  -ppm_100, 1);
    ptp_rr_round(PTP_KIND_FOLLOW_UP, 1'b1, 4, 3, 14,    ppm_68,  1);

    // P2P one-step, the responder's turnaround
    sv_identity(0, 1'b0);
    ptp_rr_mode_set(MODE_P2P);
    foreach (ptp_peers[p]) begin
      ptp_peers[p] = new(p, 0.0, 300.0e3, 1'b0);
      add_tx_listener(ptp_peers[p]);
    end
    ptp_rr_round(PTP_KIND_PDELAY,    1'b0, 3, 3, 800,  -ppm_71,  0);
    ptp_rr_round(PTP_KIND_PDELAY,    1'b1, 0, 0, 10,    ppm_77,  0);
    ptp_rr_round(PTP_KIND_PDELAY,    1'b0, 6, 6, 1300, -ppm_100, 1);
    ptp_rr_round(PTP_KIND_PDELAY,    1'b1, 5, 5, 13,    ppm_82,  1);
    tb_drain();

    foreach (ptp_open_to_sfd[k])
      $display("MEASURE tc_phy_rr_change_%s_open_to_sfd_cycles %0d", PTP_KIND_NAMES[k], ptp_open_to_sfd[k]);
    ptp_results("tc_phy_rr_change", 84, 1'b0, count);
    if (count != 84)
      tb_error($sformatf("%0d one-step Sync copies checked, 84 expected", count));
    zt_ts_stats(ts_count, ts_max, ts_mean, ts_stamp, ts_residence, hits, misses);
    $display("MEASURE tc_phy_rr_change_two_step_err_max_ns %0.3f", ts_max);
    $display("MEASURE tc_phy_rr_change_two_step_stamp_err_max_ns %0.3f", ts_stamp);
    if (hits != 28 || misses != 0)
      tb_error($sformatf("%0d Follow_Up copies hit and %0d missed, 28 hits expected", hits, misses));
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_phy_rr_change", start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_ptp_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "tc_accuracy":   test_tc_accuracy();
      "tc_lock_phase": test_tc_lock_phase();
      "tc_rollover":   test_tc_rollover();
      "tc_freq_step":  test_tc_freq_step();
      "tc_bad_fcs":    test_tc_bad_fcs();
      "tc_tod_step":   test_tc_tod_step();
      "tc_b2b_l2":     test_tc_b2b_l2();
      "tc_modes":      test_tc_modes();
      "pps_capture":   test_pps_capture();
      "tc_phy_rr":     test_tc_phy_rr();
      "tc_phy_rr_change": test_tc_phy_rr_change();
      default:         found = 1'b0;
    endcase
  endtask
