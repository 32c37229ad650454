// =============================================================================
// zt_tb_tests_frame.svh : frame forwarding tests
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

localparam bit [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;

string cases_dir = "dv/tests/cases";

task automatic send_eth(input int port, input bit [47:0] da, input bit [47:0] sa, input int len,
                        input int vid = -1, input int pcp = 0, input int gap = 6, input bit wait_done = 1'b0,
                        input int hints = 0);
  zt_rx_frame f = new();
  f.port = port;
  f.data = make_frame(da, sa, len, vid, pcp, $urandom);
  f.gap_beats = gap;
  f.hints = hints;
  if (wait_done)
    phy_send_wait(f);
  else
    phy_send(f);
endtask

task automatic send_host(input bytes_t data, input bit lookup, input int port_mask, input int tc,
                         input int gap = 0);
  zt_host_frame h = new();
  h.data = data;
  h.lookup = lookup;
  h.port_mask = port_mask;
  h.tc = tc;
  h.gap_cycles = gap;
  host_send(h);
endtask

// Host frame body without FCS
function automatic bytes_t host_body(bit [47:0] da, bit [47:0] sa, int len, int vid = -1, int pcp = 0);
  bytes_t full = make_frame(da, sa, len + 4, vid, pcp, $urandom);
  bytes_t body = new[full.size() - 4](full);
  return body;
endfunction

// Every port sends one broadcast from each of its stations
task automatic learn_stations(input int per_port);
  for (int s = 0; s < per_port; s++)
    for (int p = 0; p < NUM_PORTS; p++)
      send_eth(p, BROADCAST, station_mac(p, s), 64, -1, 0, 40);
  tb_drain();
endtask

// Frame file: "port gap lane phy_er_pos hexbytes" per line, # for comments
task automatic load_cases(input string file, ref zt_rx_frame list[$]);
  int    fd;
  string line;
  string path = {cases_dir, "/", file};
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(line, fd)) begin
    int    port, gap, lane, er_pos;
    string hex;
    zt_rx_frame f;
    if (line.len() < 2 || line[0] == "#")
      continue;
    if ($sscanf(line, "%d %d %d %d %s", port, gap, lane, er_pos, hex) != 5) begin
      tb_error($sformatf("%s: unparsed line '%s'", path, line));
      continue;
    end
    f = new();
    f.port = port;
    f.gap_beats = gap;
    f.lane = lane;
    f.phy_er_pos = er_pos;
    f.data = new[hex.len() / 2];
    foreach (f.data[i])
      f.data[i] = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
    list.push_back(f);
  end
  $fclose(fd);
  if (list.size() == 0)
    tb_error($sformatf("%s holds no frames", path));
endtask

task automatic send_cases(input string file, input int hints = 0);
  zt_rx_frame list[$];
  load_cases(file, list);
  foreach (list[i]) begin
    list[i].hints |= hints;
    phy_send(list[i]);
  end
endtask

task automatic fdb_insert(input bit [47:0] mac, input int vid, input int mask);
  int status;
  apb_write(REG_FDB_MAC_LO, mac[31:0]);
  apb_write(REG_FDB_MAC_HI, {4'h0, 12'(vid), mac[47:32]});
  apb_write(REG_FDB_DATA, (1 << 16) | (1 << 17) | (mask & 'h1FF));
  apb_write(REG_FDB_CMD, 1);
  apb_read(REG_FDB_CMD, status);
  if (status[31])
    tb_error($sformatf("static insert of %012x failed", mac));
endtask

// Look a key up over APB and compare with the model
task automatic fdb_check(input bit [47:0] mac, input int vid, input string what);
  int status, data, state, mask;
  apb_write(REG_FDB_MAC_LO, mac[31:0]);
  apb_write(REG_FDB_MAC_HI, {4'h0, 12'(vid), mac[47:32]});
  apb_write(REG_FDB_CMD, 2);
  apb_read(REG_FDB_CMD, status);
  apb_read(REG_FDB_DATA, data);
  zt_model_fdb_expect(int'(mac[47:32]), int'(mac[31:0]), vid, to_fs($realtime), state, mask);
  if (state == 2) begin
    $display("NOTE %s: lookup of %012x not checked, the model allows either outcome", what, mac);
    return;
  end
  if (status[30] != state[0])
    tb_error($sformatf("%s: lookup of %012x VID %0d FOUND=%0d, model %0d", what, mac, vid, status[30], state));
  else if (state == 1 && (data & 'h1FF) != mask)
    tb_error($sformatf("%s: lookup of %012x port mask 0x%03x, model 0x%03x", what, mac, data & 'h1FF, mask));
endtask

task automatic report_drop_no_cell();
  string text = "DROP_NO_CELL per port:";
  for (int p = 0; p < NUM_PORTS; p++) begin
    int value;
    apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
    text = {text, $sformatf(" %0d", value)};
  end
  $display("NOTE %s", text);
endtask

// Common traffic used by fwd_basic and random_init
task automatic basic_traffic();
  learn_stations(2);
  for (int i = 0; i < 40; i++) begin
    int src = $urandom_range(0, NUM_PORTS - 1);
    int dst = $urandom_range(0, NUM_PORTS - 1);
    int len = $urandom_range(64, 600);
    if (i % 7 == 0)
      send_eth(src, BROADCAST, station_mac(src, 0), len);
    else
      send_eth(src, station_mac(dst, i % 2), station_mac(src, i % 2), len, (i % 3 == 0) ? 1 : -1, i % 8);
  end
  send_host(host_body(station_mac(3, 0), station_mac(8, 1), 80), 1'b1, 0, 0);
  send_host(host_body(BROADCAST, station_mac(8, 1), 40), 1'b0, 'h81, 2);
  tb_drain();
endtask

// =============================================================================
// fwd_basic, about 75,000 cycles
// =============================================================================

task automatic test_fwd_basic();
  bit [47:0] group_static = 48'h0100_5E00_0001;
  bit [47:0] group_other  = 48'h0100_5E00_0002;
  bit [47:0] same_set[$];
  int        target_set;
  tb_budget(120000);

  // flooding and learning
  send_eth(0, station_mac(5, 1), station_mac(0, 1), 64, -1, 0, 6, 1'b1);
  tb_drain();
  send_eth(5, station_mac(0, 1), station_mac(5, 1), 100, -1, 0, 6, 1'b1);
  tb_drain();
  send_eth(0, station_mac(5, 1), station_mac(0, 1), 200, -1, 0, 6, 1'b1);
  tb_drain();
  fdb_check(station_mac(0, 1), 1, "learned");
  fdb_check(station_mac(5, 1), 1, "learned");
  fdb_check(station_mac(6, 9), 1, "never seen");

  // broadcast, static multicast, unknown group
  send_eth(3, BROADCAST, station_mac(3, 1), 64);
  fdb_insert(group_static, 1, 'h126);
  tb_wait_cycles(100);
  send_eth(7, group_static, station_mac(7, 1), 128);
  send_eth(7, group_other, station_mac(7, 1), 128);
  tb_drain();
  fdb_check(group_static, 1, "static");

  // VLAN keys: the same DA on another VID is a miss
  send_eth(2, station_mac(0, 1), station_mac(2, 1), 90, 5, 3);
  send_eth(2, station_mac(0, 1), station_mac(2, 1), 90, 1, 6);
  tb_drain();

  // generated cases
  send_cases("unicast.hex");
  send_cases("multicast.hex");
  send_cases("broadcast.hex");
  send_cases("vlan.hex");
  tb_drain();

  // host frames, direct and looked up, never learned
  send_host(host_body(BROADCAST, station_mac(8, 1), 40), 1'b0, 'h0C, 5);
  send_host(host_body(station_mac(0, 1), station_mac(8, 1), 100), 1'b1, 0, 0);
  tb_drain();
  send_eth(1, station_mac(8, 1), station_mac(1, 1), 64);
  apb_write(port_reg(4, PR_FLOOD), 'h1FF);
  send_eth(4, station_mac(9, 9), station_mac(4, 1), 64);
  tb_drain();
  apb_write(port_reg(4, PR_FLOOD), 'h0FF);

  // five learned addresses in one set, the fifth refused
  target_set = zt_model_fdb_set(16'h0200, 32'h7700_0000, 1);
  for (int i = 0; same_set.size() < 5 && i < 200000; i++) begin
    bit [47:0] mac = {16'h0200, 8'h77, 24'(i)};
    if (zt_model_fdb_set(int'(mac[47:32]), int'(mac[31:0]), 1) == target_set)
      same_set.push_back(mac);
  end
  foreach (same_set[i]) begin
    send_eth(6, BROADCAST, same_set[i], 64, -1, 0, 6, 1'b1);
    tb_wait_cycles(150);
  end
  tb_drain();
  foreach (same_set[i])
    fdb_check(same_set[i], 1, $sformatf("full set way %0d", i));
  send_eth(1, same_set[4], station_mac(1, 1), 64);
  send_eth(1, same_set[0], station_mac(1, 1), 64);
  tb_drain();
  tb_check_counters();

  // aging with the shortest legal period
  apb_write(REG_AGE_PERIOD, 8192);
  apb_write(REG_CTRL, 1);
  send_eth(6, BROADCAST, station_mac(6, 7), 64, -1, 0, 6, 1'b1);
  tb_wait_cycles(8192);
  fdb_check(station_mac(6, 7), 1, "aging, one period");
  tb_wait_cycles(3 * 8192);
  fdb_check(station_mac(6, 7), 1, "aging, four periods");
  send_eth(2, station_mac(6, 7), station_mac(2, 1), 64);
  tb_drain();
  tb_check_counters();

  // unlisted addresses, strobes
  begin
    int rdata, waits;
    bit slverr;
    apb_access(1'b0, 'h0018, 0, 0, rdata, slverr, waits);
    if (!slverr)
      tb_error("read of unlisted address 0x0018 completed without PSLVERR");
    apb_access(1'b1, 'h0800, 32'hFFFF_FFFF, 'hF, rdata, slverr, waits);
    if (!slverr)
      tb_error("write of unlisted address 0x0800 completed without PSLVERR");
    apb_write_strb(port_reg(5, PR_VLAN), 32'h0006_0123, 'h1);
    apb_write_strb(port_reg(5, PR_FLOOD), 32'h0000_01FE, 'h2);
  end
  tb_check_config();
endtask

// =============================================================================
// fwd_order, about 71,000 cycles
// =============================================================================

task automatic test_fwd_order();
  tb_budget(150000);
  learn_stations(4);
  send_cases("random_sizes.hex");
  for (int i = 0; i < 90; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int dst = $urandom_range(0, NUM_PORTS - 1);
      int len = $urandom_range(64, 1000);
      int kind = $urandom_range(0, 9);
      bit [47:0] da = (kind == 0) ? BROADCAST : station_mac(dst, $urandom_range(0, 3));
      int vid = (kind < 5) ? 1 : -1;
      send_eth(p, da, station_mac(p, $urandom_range(0, 3)), len, vid, $urandom_range(0, 7),
               $urandom_range(100, 700));
    end
    if (i % 4 == 0)
      send_host(host_body(station_mac($urandom_range(0, 7), 0), station_mac(8, 2), $urandom_range(40, 500)),
                1'b0, $urandom_range(1, 255), $urandom_range(0, 7), $urandom_range(0, 200));
  end
  tb_drain(40000);
  tb_check_counters();
endtask

// =============================================================================
// line_rate_64 and line_rate_65, about 21,000 cycles each
// =============================================================================

task automatic test_line_rate(input int len);
  zt_rx_frame list[$];
  int         frames_per_port = 0;
  realtime    start_ps;
  bit [47:0]  host_station = station_mac(8, 1);
  tb_budget(60000);

  learn_stations(1);
  fdb_insert(host_station, 1, 'h100);
  tb_wait_cycles(100);

  // p to p+1, port 7 to the host, host to port 0
  load_cases(len == 64 ? "lockstep64.hex" : "lockstep65.hex", list);
  foreach (list[i])
    if (list[i].port == 0)
      frames_per_port++;
  start_ps = $realtime + 200 * CYCLE_PS;
  for (int round = 0; round < 2; round++) begin
    int index[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++)
      index[p] = 0;
    foreach (list[i]) begin
      zt_rx_frame f = new();
      int p = list[i].port;
      f.port = p;
      f.data = list[i].data;
      f.lane = (len == 65) ? index[p] % 2 : 0;
      f.gap_beats = (len == 65) ? ((index[p] % 2) ? 5 : 6) : 6;
      if (index[p] == 0) begin
        f.start_ps = start_ps;
        f.gap_beats = 0;
      end
      index[p]++;
      phy_send(f);
    end
    for (int k = 0; k < frames_per_port; k++) begin
      zt_host_frame h = new();
      h.data = host_body(station_mac(0, 0), host_station, len - 4);
      h.port_mask = 'h01;
      h.gap_cycles = (k == 0) ? 200 : ((len == 65 && k % 2) ? 26 : 27) - 1;
      host_send(h);
    end
    if (round == 0) begin
      tb_drain(30000);

      // broadcast into every reader at once, then every port at once
      apb_write(port_reg(0, PR_FLOOD), 'h1FF);
      tb_wait_cycles(50);
      begin
        zt_rx_frame b = new();
        b.port = 0;
        b.data = make_frame(BROADCAST, station_mac(0, 0), len);
        b.start_ps = $realtime + 100 * CYCLE_PS;
        b.gap_beats = 0;
        phy_send(b);
        start_ps = b.start_ps + 42 * CYCLE_PS;
      end
    end
  end
  tb_drain(30000);
  for (int p = 0; p < NUM_PORTS; p++)
    if (sb.seen_tx_er[p] != 0)
      tb_error($sformatf("port %0d sent %0d frames with tx_er", p, sb.seen_tx_er[p]));
  tb_check_counters();
endtask

// =============================================================================
// latency_ct, about 19,000 cycles
// =============================================================================

task automatic test_latency_ct();
  realtime    worst_ps = 0.0;
  zt_rx_frame probes[$];
  int         sizes[4] = '{64, 128, 512, 1518};
  tb_budget(60000);

  learn_stations(1);
  apb_write(REG_QCFG + 4 * (8 * 7 + 7), (2047 << 16) | 64);
  tx_mbx_en[7] = 1'b1;

  for (int round = 0; round < 12; round++) begin
    realtime    t0 = $realtime + 100 * CYCLE_PS;
    zt_rx_frame probe = new();
    zt_tx_frame out;

    // best effort in lock step on every other port: ring 1..6, 7 to 0
    for (int p = 1; p < NUM_PORTS; p++) begin
      int dst = (p == 7) ? 0 : (p % 6) + 1;
      for (int k = 0; k < 20; k++) begin
        zt_rx_frame f = new();
        f.port = p;
        f.data = make_frame(station_mac(dst, 0), station_mac(p, 0), 64, -1, 0, k);
        f.gap_beats = (k == 0) ? 0 : 6;
        f.start_ps = (k == 0) ? t0 : 0.0;
        phy_send(f);
      end
    end

    // scheduled probe to the idle port 7, aligned to the same beat
    probe.port = 0;
    probe.data = make_frame(station_mac(7, 0), station_mac(0, 0), sizes[round % 4], 1, 7, round);
    probe.start_ps = t0 + (round % 3) * 21 * CYCLE_PS;
    probe.gap_beats = 0;
    phy_send(probe);
    tx_mbx[7].get(out);
    if (out.first_ps - probe.first_ps > worst_ps)
      worst_ps = out.first_ps - probe.first_ps;
    tb_drain();
  end
  $display("MEASURE latency_ct_ns %0.1f", worst_ps / 1000.0);
  if (worst_ps > 1.0e6)
    tb_error($sformatf("cut-through latency %0.1f ns exceeds 1000 ns", worst_ps / 1000.0));
  tx_mbx_en[7] = 1'b0;
  tb_check_counters();
endtask

// =============================================================================
// errors, about 10,000 cycles
// =============================================================================

task automatic test_errors();
  zt_rx_frame f;
  tb_budget(60000);
  learn_stations(1);

  // generated bad FCS, runt and jabber frames from port 1 to the idle port 2
  send_cases("bad_fcs.hex", HINT_IDLE_EGRESS);
  tb_drain();
  send_cases("runt.hex");
  tb_drain();
  apb_write(port_reg(1, PR_MAX_LEN), 1000);
  send_cases("jabber.hex", HINT_IDLE_EGRESS);
  tb_drain();
  apb_write(port_reg(1, PR_MAX_LEN), 2000);

  // PHY errors early and late in the frame
  f = new();
  f.port = 1;
  f.data = make_frame(station_mac(2, 0), station_mac(1, 0), 300);
  f.phy_er_pos = 20;
  phy_send(f);
  f = new();
  f.port = 1;
  f.data = make_frame(station_mac(2, 0), station_mac(1, 0), 1500);
  f.phy_er_pos = 900;
  f.hints = HINT_IDLE_EGRESS;
  phy_send(f);
  send_eth(1, station_mac(2, 0), station_mac(1, 0), 64);
  tb_drain();

  // a long bad FCS frame flooded, the host never gets it
  apb_write(port_reg(3, PR_FLOOD), 'h1FF);
  f = new();
  f.port = 3;
  f.data = make_frame(BROADCAST, station_mac(3, 0), 1200);
  begin
    int last = f.data.size() - 1;
    f.data[last] = f.data[last] ^ 8'hFF;
  end
  f.hints = HINT_IDLE_EGRESS;
  phy_send(f);
  tb_drain();
  tb_check_counters();
endtask

// =============================================================================
// reserved_class, about 118,000 cycles
// =============================================================================

task automatic test_reserved_class();
  zt_rx_frame sync_list[$];
  realtime    stop_ps;
  tb_budget(200000);

  learn_stations(1);
  apb_write(REG_QCFG + 4 * (8 * 0 + 6), (2047 << 16) | 96);
  apb_write(port_reg(7, PR_PTP_TC), 6);
  zt_model_set_lossy(0, 'h01);
  load_cases("ptp_sync_ipv6_vlan.hex", sync_list);

  // 600% best effort into port 0, class 0
  stop_ps = $realtime + 45000 * CYCLE_PS;
  fork
    for (int p = 1; p <= 6; p++) begin
      automatic int port = p;
      fork
        while ($realtime < stop_ps)
          send_eth(port, station_mac(0, 0), station_mac(port, 0), 1518, -1, 0, 6, 1'b1);
      join_none
    end
  join

  // scheduled class 6 from port 7, with the IPv6 Sync among it
  tb_wait_cycles(12000);
  for (int i = 0; i < 60; i++) begin
    send_eth(7, station_mac(0, 0), station_mac(7, 0), $urandom_range(64, 1518), 1, 6, 200);
    if (i % 10 == 5)
      foreach (sync_list[k]) begin
        zt_rx_frame s = new();
        s.port = 7;
        s.data = sync_list[k].data;
        s.gap_beats = 100;
        phy_send(s);
      end
  end
  tb_drain(100000);
  begin
    int value;
    apb_read(port_reg(0, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
    if (value != sb.skipped[0])
      tb_error($sformatf("DROP_NO_CELL of port 0 is %0d, %0d best-effort copies missing", value, sb.skipped[0]));
    report_drop_no_cell();
    if (sb.skipped[0] == 0)
      tb_error("overload dropped no best-effort copy, the reserve was not exercised");
  end
  tb_check_counters();
endtask

// =============================================================================
// reset_rx, about 15,000 cycles
// =============================================================================

task automatic test_reset_rx();
  zt_rx_frame cut;
  zt_rx_frame next;
  realtime    release_ps;
  tb_budget(80000);
  learn_stations(1);

  // background on every port but 3, which carries only the test frames
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != 3)
      for (int k = 0; k < 40; k++)
        send_eth(p, station_mac((p + 1) % NUM_PORTS, 0), station_mac(p, 0), $urandom_range(64, 700), -1, 0, 80);
  tb_wait_cycles(1000);

  // reset in the middle of a long frame, released before its end
  cut = new();
  cut.port = 3;
  cut.data = make_frame(station_mac(4, 0), station_mac(3, 0), 1500);
  cut.start_ps = $realtime + 100 * CYCLE_PS;
  rx_reset_plan(3, cut.start_ps + 300 * CYCLE_PS, cut.start_ps + 320 * CYCLE_PS);
  phy_send(cut);
  send_eth(3, station_mac(4, 0), station_mac(3, 0), 200);
  wait (rx_pending[3] == 0);
  tb_wait_cycles(200);
  begin
    int lo, hi;
    zt_model_counter(3, CNT_RX_RESET, lo, hi);
    if (lo != 1)
      tb_error("the planned receive reset did not fall inside the long frame");
  end

  // reset while idle, then a frame, an APB access and a host frame right after it
  release_ps = $realtime + 300 * CYCLE_PS;
  rx_reset_plan(3, $realtime + 100 * CYCLE_PS, release_ps);
  next = new();
  next.port = 3;
  next.data = make_frame(station_mac(5, 0), station_mac(3, 0), 300);
  next.start_ps = release_ps;
  next.gap_beats = 0;
  phy_send(next);
  wait (rx_reset_done_ps[3] >= release_ps);
  fork
    begin
      int rdata, waits;
      bit slverr;
      apb_access(1'b0, REG_ID, 0, 0, rdata, slverr, waits);
      if (rdata != 32'h5A540001 || slverr || waits != APB_WAITS)
        tb_error("APB read after the receive reset failed");
    end
    send_host(host_body(station_mac(2, 0), station_mac(8, 1), 100), 1'b1, 0, 0);
  join
  tb_drain(30000);
  tb_check_counters();
endtask

// =============================================================================
// reset_core, about 17,000 cycles
// =============================================================================

task automatic test_reset_core();
  zt_host_frame probe = new();
  tb_budget(80000);
  learn_stations(1);

  for (int p = 0; p < NUM_PORTS; p++)
    if (p != 2)
      for (int k = 0; k < 40; k++)
        send_eth(p, station_mac((p + 1) % NUM_PORTS, 0), station_mac(p, 0), $urandom_range(64, 128), -1, 0, 300);
  tb_wait_cycles(3000);

  // a frame on the idle port 2 timed to reach the core in cycle 0
  begin
    zt_rx_frame f = new();
    f.port = 2;
    f.data = make_frame(station_mac(6, 0), station_mac(2, 0), 200);
    f.start_ps = $realtime + 10 * CYCLE_PS;
    f.gap_beats = 0;
    phy_send(f);
  end
  probe.data = host_body(station_mac(1, 0), station_mac(8, 1), 64);
  probe.port_mask = 'h02;
  tb_reset_core(10, 1'b1, probe);
  tb_drain(40000);
  tb_check_counters();
  tb_check_config();
endtask

// =============================================================================
// random_init, about 6,000 cycles
// =============================================================================

task automatic test_random_init();
  tb_budget(40000);
  basic_traffic();
  tb_check_counters();
endtask

// =============================================================================
// host_pause, about 4,000 cycles
// =============================================================================

task automatic test_host_pause();
  zt_host_frame h = new();
  tb_budget(20000);
  learn_stations(1);
  h.data = host_body(station_mac(3, 0), station_mac(8, 1), 996);
  h.port_mask = 'h08;
  h.tc = 0;
  h.pause_beat = 15;
  h.pause_cycles = 100;
  host_send(h);
  h = new();
  h.data = host_body(station_mac(3, 0), station_mac(8, 1), 500);
  h.lookup = 1'b1;
  h.pause_beat = 3;
  h.pause_cycles = 40;
  host_send(h);
  tb_drain();
  tb_check_counters();
endtask

// =============================================================================
// mcast_reserve, about 92,000 cycles
// =============================================================================

task automatic test_mcast_reserve();
  bit [47:0] group = 48'h0100_5E00_0077;
  realtime   stop_ps;
  int        value;
  tb_budget(200000);

  learn_stations(1);
  apb_write(REG_QCFG + 4 * (8 * 1 + 7), (2047 << 16) | 256);
  fdb_insert(group, 1, 'h006);
  zt_model_set_lossy(2, 'h81);
  tb_wait_cycles(100);

  // best effort from five ports into port 2 fills the shared pool
  stop_ps = $realtime + 30000 * CYCLE_PS;
  for (int p = 3; p <= 7; p++) begin
    automatic int port = p;
    fork
      while ($realtime < stop_ps)
        send_eth(port, station_mac(2, 0), station_mac(port, 0), 1518, -1, 0, 6, 1'b1);
    join_none
  end
  tb_wait_cycles(15000);

  for (int i = 0; i < 4; i++) begin
    send_eth(0, group, station_mac(0, 0), 1000, 1, 7, 6, 1'b1);
    tb_wait_cycles(1500);
  end
  tb_drain(100000);
  apb_read(port_reg(2, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
  if (value != sb.skipped[2])
    tb_error($sformatf("DROP_NO_CELL of port 2 is %0d, %0d copies missing", value, sb.skipped[2]));
  report_drop_no_cell();
  tb_check_counters();
endtask

// =============================================================================
// id_reuse, about 102,000 cycles
// =============================================================================

task automatic test_id_reuse();
  realtime stop_ps;
  tb_budget(200000);

  learn_stations(1);
  apb_write(REG_QCFG + 4 * (8 * 2 + 0), (1800 << 16));
  zt_model_set_lossy(2, 'h01);
  tb_wait_cycles(100);

  // best effort into port 2 up to its limit, the pool stays nearly full
  stop_ps = $realtime + 40000 * CYCLE_PS;
  for (int p = 3; p <= 7; p++) begin
    automatic int port = p;
    fork
      while ($realtime < stop_ps)
        send_eth(port, station_mac(2, 0), station_mac(port, 0), $urandom_range(600, 1518), -1, 0, 6, 1'b1);
    join_none
  end
  tb_wait_cycles(12000);

  // long unicast frames cutting through to idle ports 0 and 1
  for (int i = 0; i < 30; i++) begin
    send_eth(0, station_mac(1, 0), station_mac(0, 0), $urandom_range(1000, 1518), -1, 0, 20);
    send_eth(1, station_mac(0, 0), station_mac(1, 0), $urandom_range(1000, 1518), -1, 0, 20, 1'b1);
  end
  tb_drain(100000);
  begin
    int value;
    apb_read(port_reg(2, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
    if (value != sb.skipped[2])
      tb_error($sformatf("DROP_NO_CELL of port 2 is %0d, %0d copies missing", value, sb.skipped[2]));
    report_drop_no_cell();
  end
  tb_check_counters();
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_frame_test(input string name, output bit found);
  string dir;
  if ($value$plusargs("CASES=%s", dir))
    cases_dir = dir;
  found = 1'b1;
  case (name)
    "fwd_basic":      test_fwd_basic();
    "fwd_order":      test_fwd_order();
    "line_rate_64":   test_line_rate(64);
    "line_rate_65":   test_line_rate(65);
    "latency_ct":     test_latency_ct();
    "errors":         test_errors();
    "reserved_class": test_reserved_class();
    "reset_rx":       test_reset_rx();
    "reset_core":     test_reset_core();
    "random_init":    test_random_init();
    "host_pause":     test_host_pause();
    "mcast_reserve":  test_mcast_reserve();
    "id_reuse":       test_id_reuse();
    default:          found = 1'b0;
  endcase
endtask
