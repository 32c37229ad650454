// =============================================================================
// zt_tb_tests_release.svh : runt, pool, stream gate and octet tests
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int REG_BUF_FREE      = 'h0040;
  localparam int REG_BUF_LOW       = 'h0044;
  localparam int REG_QDEPTH        = 'h0600;
  localparam int BUF_QUEUES        = 65;

  localparam int RUNT_ROUNDS       = 40;
  localparam int RUNT_MAX          = 63;

  int rel_runts_sent  [NUM_PORTS];
  int rel_runt_length [NUM_PORTS];
  int rel_learn_index;

  // ===========================================================================
  // Buffer status
  // ===========================================================================

  // BUF_FREE, BUF_LOW and QDEPTH are not in the model's register list, so
  // PSLVERR is checked here, with one error for each address
  int rel_refused [int];

  task automatic rel_read(input int addr, input string name, output int value, output bit ok);
    int waits;
    bit slverr;
    apb_access(1'b0, addr, 0, 0, value, slverr, waits);
    ok = !slverr;
    if (slverr) begin
      if (!rel_refused.exists(addr)) begin
        rel_refused[addr] = 0;
        tb_error($sformatf("%s (0x%04x) read completed with PSLVERR", name, addr));
      end
      rel_refused[addr]++;
    end
  endtask

  // BUF_FREE is taken as the free count F of the shared pool (interface
  // specification, section 4.6). Idle, that is every cell less the store of
  // 14 cells of each ingress writer and the reserves that the model holds.
  function automatic int rel_idle_free();
    int total = BUF_CELLS - BUF_PORT_CELLS * EG_PORTS;
    for (int q = 0; q < BUF_QUEUES; q++) begin
      int value, mask;
      void'(zt_model_reg_expect(REG_QCFG + 4 * q, value, mask));
      total -= value & 'hFFF;
    end
    return total;
  endfunction

  // No cell held: BUF_FREE at the idle count, BUF_LOW restarted there and
  // every QDEPTH zero
  task automatic rel_check_idle(input string label);
    int expected = rel_idle_free();
    int value, low;
    int held = 0;
    int refused = 0;
    bit ok;

    rel_read(REG_BUF_FREE, "BUF_FREE", value, ok);
    $display("MEASURE %s_buf_free %0d (idle count %0d)", label, value & 'hFFF, expected);
    if (ok && (value & 'hFFF) != expected)
      tb_error($sformatf("%s: BUF_FREE reads %0d with the switch idle, %0d expected", label, value & 'hFFF,
                         expected));
    rel_read(REG_BUF_LOW, "BUF_LOW", low, ok);
    rel_read(REG_BUF_LOW, "BUF_LOW", low, ok);
    if (ok && (low & 'hFFF) != expected)
      tb_error($sformatf("%s: BUF_LOW reads %0d on a second read with the switch idle, %0d expected", label,
                         low & 'hFFF, expected));

    for (int q = 0; q < BUF_QUEUES; q++) begin
      int waits;
      bit slverr;
      apb_access(1'b0, REG_QDEPTH + 4 * q, 0, 0, value, slverr, waits);
      if (slverr) begin
        refused++;
      end else if ((value & 'h1FFF) != 0) begin
        held++;
        tb_error($sformatf("%s: QDEPTH[%0d] reads %0d with the switch idle", label, q, value & 'h1FFF));
      end
    end
    $display("MEASURE %s_queues_charged %0d", label, held);
    if (refused != 0)
      tb_error($sformatf("%s: %0d of %0d QDEPTH reads completed with PSLVERR", label, refused, BUF_QUEUES));
  endtask

  // ===========================================================================
  // runt_storm
  // ===========================================================================

  // Cut from a frame to a known station, with its own FCS where there is room
  function automatic bytes_t rel_runt(int src, int dst, int len);
    bytes_t full = ptp_da_mac_frame(src, dst, 64, len);
    bytes_t data;
    if (len <= 4) begin
      data = new[len](full);
      return data;
    end
    data = new[len - 4](full);
    fcs_append(data);
    return data;
  endfunction

  // One to three runts behind the frame queued last. The first always has the
  // shortest gap and preamble that a port accepts (one idle beat, two preamble
  // bytes). The driver never sends a gap without an idle beat, which the GMII
  // rules forbid, so the gaps below the MAC's own limit are not reached.
  task automatic rel_runt_burst(input int src, input int dst);
    int count = $urandom_range(1, 3);
    int gaps [4] = '{1, 1, 2, 6};
    int preambles [4] = '{2, 2, 3, 7};
    for (int i = 0; i < count; i++) begin
      zt_rx_frame f = new();
      f.port = src;
      f.data = rel_runt(src, dst, rel_runt_length[src] + 1);
      f.gap_beats = i == 0 ? 1 : gaps[$urandom_range(0, 3)];
      f.preamble_len = i == 0 ? 2 : preambles[$urandom_range(0, 3)];
      f.lane = $urandom_range(0, 1);
      phy_send(f);
      rel_runt_length[src] = (rel_runt_length[src] + 1) % RUNT_MAX;
      rel_runts_sent[src]++;
    end
  endtask

  // Each source address is new, so every frame queues a learn
  task automatic rel_learn_frame(input int src, input int dst);
    zt_rx_frame f = new();
    bit [47:0]  sa = {8'h02, 8'h4C, 8'h45, 8'(src), 8'(rel_learn_index >> 8), 8'(rel_learn_index)};
    f.port = src;
    f.data = make_frame({8'h02, 8'h5A, 8'h54, 8'h00, 8'h00, 8'(dst)}, sa, $urandom_range(64, 160), -1, 0,
                        rel_learn_index);
    f.gap_beats = $urandom_range(6, 40);
    f.lane = $urandom_range(0, 1);
    phy_send(f);
    rel_learn_index++;
  endtask

  // Answers every Delay_Req and puts runts right behind each answer
  task automatic rel_serve_runts(zt_ts_responder r);
    forever begin
      zt_tx_frame request;
      zt_rx_frame f;
      zt_ptp_msg  msg;
      int         requester;
      while (r.requests.size() == 0)
        @(posedge clk);
      request = r.requests.pop_front();
      msg = ptp_parse(request.data);
      requester = request.data[msg.offset + PTP_OFFSET_SOURCE + 5];
      ts_send(r.port, ts_delay_resp(request.data, ts_encap_name(msg), requester, request.sfd_ps), 6, 0, f);
      r.sent.push_back(f);
      r.answered++;
      rel_runt_burst(r.port, requester);
    end
  endtask

  // Traffic of one port for one grandmaster: Delay_Req toward it, Sync and
  // Follow_Up pairs, flooded pairs from one port and new source addresses,
  // each followed by runts
  task automatic rel_storm_port(input int p, input int gm, inout int requests, inout int flooded);
    for (int k = 0; k < RUNT_ROUNDS; k++) begin
      zt_rx_frame f;
      string      encap = PTP_ENCAPS[(k + p) % 6];
      int         dst = (p + 1 + k % 7) % NUM_PORTS;
      int         seq = ptp_sequence[p];
      if (p == gm) begin
        if (k % 2 == 0)
          rel_learn_frame(p, dst);
        else
          continue;
      end else if ((k + p) % 3 == 0) begin
        ts_send(p, ts_frame(encap, "delay_req", gm, seq, ts_clock_of(p, 2), p + 1), $urandom_range(6, 60),
                0, f);
        ptp_sequence[p] = (seq + 1) & 'hFFFF;
        requests++;
        dst = gm;
      end else if ((k + p) % 3 == 1) begin
        if (p == (gm + 4) % NUM_PORTS) begin
          ts_pair(p, -1, encap, $urandom_range(6, 60));
          flooded++;
        end else begin
          ts_pair(p, dst, encap, $urandom_range(6, 60));
        end
      end else begin
        rel_learn_frame(p, dst);
      end
      rel_runt_burst(p, dst);
    end
  endtask

  task automatic test_runt_storm();
    longint unsigned start = cycle;
    int             gm_ports [2] = '{1, 6};
    int             answered = 0;
    int             requests = 0;
    int             flooded = 0;
    int             runts = 0;
    int             count, value, low;
    bit             ok;

    tb_budget(900000);
    ptp_pcap("runt_storm");
    ts_setup(MODE_TWO_STEP, 100.0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(port_reg(p, PR_CTRL), 'h7);
      rel_runts_sent[p] = 0;
      rel_runt_length[p] = p * 7;
    end
    rel_learn_index = 0;
    rel_check_idle("runt_storm_start");

    foreach (gm_ports[g]) begin
      int             gm = gm_ports[g];
      zt_ts_responder master = new(gm);
      tb_gm_port(gm);
      add_tx_listener(master);
      fork
        rel_serve_runts(master);
      join_none

      for (int p = 0; p < NUM_PORTS; p++)
        rel_storm_port(p, gm, requests, flooded);
      tb_drain(200000);
      while (master.requests.size() != 0)
        @(posedge clk);
      tb_drain(20000);
      disable fork;
      master.port = -1;
      answered += master.answered;
      rel_read(REG_BUF_LOW, "BUF_LOW", low, ok);
      $display("MEASURE runt_storm_gm%0d_buf_low %0d", gm, low & 'hFFF);
    end
    tb_gm_port(TS_GM_PORT);

    // Runts counted on their own port, never forwarded
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_RX_RUNT), value);
      runts += rel_runts_sent[p];
      if (value != rel_runts_sent[p])
        tb_error($sformatf("port %0d: %0d runts sent, RX_RUNT is %0d", p, rel_runts_sent[p], value));
    end
    $display("MEASURE runt_storm_runts %0d", runts);
    $display("MEASURE runt_storm_learns %0d", rel_learn_index);
    $display("MEASURE runt_storm_answered %0d of %0d Delay_Req", answered, requests);
    ts_results("runt_storm", ts_pairs_sent + 6 * flooded + answered, 1'b0, count);
    if (answered != requests)
      tb_error($sformatf("%0d Delay_Req sent, %0d reached a grandmaster port and were answered", requests, answered));
    if (count != ts_pairs_sent + 6 * flooded + answered)
      tb_error($sformatf("%0d Follow_Up and Delay_Resp corrected, %0d pairs (%0d flooded to seven ports) and %0d Delay_Resp sent",
                         count, ts_pairs_sent, flooded, answered));
    ts_check_occupancy("runt_storm_end");
    ts_check_counters();
    tb_check_counters();

    // Every cell back once idle, then a burst near the pool size that a held
    // cell would turn into refused copies
    tb_wait_cycles(2000);
    rel_check_idle("runt_storm_idle");
    ts_full_load_burst(2);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
      if (value != 0)
        tb_error($sformatf("DROP_NO_CELL of port %0d is %0d, no copy may be refused", p, value));
    end
    ptp_pcap_done();
    ptp_cycles("runt_storm", start);
  endtask

  // ===========================================================================
  // dresp_pool_late
  // ===========================================================================

  // Padded IPv6 Delay_Resp with a tag into a full pool, as dresp_pool_full
  // does, with the two-step table kept busy at the answer's lookup. Each
  // answer goes out at a set time, and a flooded Sync and Follow_Up from the
  // requester are placed so that the Sync's seven inserts and the Follow_Up's
  // seven lookups fall on the same cycles as the answer's lookup at PTP byte
  // 54. TS_CMD reads run all the while. The top level cannot see the grant
  // cycle, so a late answer is made likely, not shown.
  localparam realtime LATE_FOLLOW_PS = (120 - 46) * LANE_PS;

  // The congestion loops stop on this flag. It is kept out of the task,
  // because Verilator gives a process forked with join_none its own copy of
  // the task's variables, so a flag of the task never reaches the loops.
  bit rel_stop;

  task automatic test_dresp_pool_late();
    longint unsigned start = cycle;
    int             requesters [2] = '{3, 5};
    int             sources [5] = '{0, 2, 4, 6, 7};
    int             drop_before [2];
    int             drop_after [2];
    int             answer_cells = (PTP_MAX_LEN + 63) / 64;
    int             count, value, low;
    int             requests = 0;
    int             flooded = 0;
    int             free_max = 0;
    int             low_max = 0;
    bit             ok;
    zt_ts_responder master = new(TS_GM_PORT);

    rel_stop = 1'b0;

    tb_budget(500000);
    ptp_pcap("dresp_pool_late");
    ts_setup(MODE_TWO_STEP, 100.0);
    for (int p = 0; p < NUM_PORTS; p++)
      apb_write(REG_QCFG + 4 * (8 * p + PTP_CLASS), (2047 << 16) | (p == 3 || p == 5 ? 120 : 32));
    foreach (sources[i]) begin
      apb_write(port_reg(sources[i], PR_VLAN), 1);
      apb_write(port_reg(sources[i], PR_MAX_LEN), 64);
    end
    foreach (requesters[i])
      zt_model_set_lossy(requesters[i], 'h01);
    add_tx_listener(master);

    // Congestion, kept up until every answer has left
    foreach (sources[i])
      fork
        automatic int src = sources[i];
        automatic int n = 0;
        while (!rel_stop) begin
          zt_rx_frame f = new();
          int         token;
          f.port = src;
          f.data = ptp_da_mac_frame(src, requesters[(n + src) % 2], 64, n);
          f.gap_beats = 6;
          f.done = new();
          phy_send(f);
          f.done.get(token);
          n++;
        end
      join_none

    // Register commands on the table
    fork
      while (!rel_stop)
        apb_write(TS_REG_CMD, ($urandom_range(0, 63) << 2) | $urandom_range(0, 3));
    join_none

    tb_wait_cycles(30000);
    foreach (requesters[i]) begin
      ptp_counter(requesters[i], CNT_DROP_NO_CELL, drop_before[i]);
      if (drop_before[i] == 0)
        tb_error($sformatf("port %0d refused no best-effort copy, the shared pool is not full", requesters[i]));
    end
    rel_read(REG_BUF_LOW, "BUF_LOW", low, ok);

    for (int k = 0; k < 24; k++)
      foreach (requesters[i]) begin
        zt_rx_frame f;
        zt_rx_frame answer = new();
        zt_rx_frame sync = new();
        zt_rx_frame follow = new();
        zt_tx_frame request;
        int         p = requesters[i];
        int         seq = ptp_sequence[p];
        bit [63:0]  clock = ts_clock_of(p, 1);
        realtime    t0;
        longint     waited = 0;

        while (rx_pending[p] != 0 || rx_pending[TS_GM_PORT] != 0)
          @(posedge clk);
        ts_send(p, ts_frame("ipv6_vlan", "delay_req", TS_GM_PORT, seq, ts_clock_of(p, 9), p + 1), 20, 0, f);
        ptp_sequence[p] = (seq + 1) & 'hFFFF;
        requests++;
        while (master.requests.size() == 0 && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (master.requests.size() == 0) begin
          tb_error($sformatf("Delay_Req %0d of port %0d never left the grandmaster port", seq, p));
          continue;
        end
        request = master.requests.pop_front();

        // The pool cannot take the answer, so it must come from the reserve
        rel_read(REG_BUF_FREE, "BUF_FREE", value, ok);
        value &= 'hFFF;
        if (value > free_max)
          free_max = value;
        if (ok && value >= answer_cells)
          tb_error($sformatf("BUF_FREE reads %0d before answer %0d, the pool could take its %0d cells", value,
                             requests, answer_cells));
        rel_read(REG_BUF_LOW, "BUF_LOW", low, ok);
        low &= 'hFFF;
        if (low > low_max)
          low_max = low;
        if (ok && low != 0)
          tb_error($sformatf("BUF_LOW reads %0d before answer %0d, the pool was never empty since the last read",
                             low, requests));

        t0 = $realtime + 20 * CYCLE_PS;
        answer.port = TS_GM_PORT;
        answer.data = ts_delay_resp(request.data, "ipv6_vlan", p, request.sfd_ps, 400);
        answer.start_ps = t0;
        answer.gap_beats = 0;
        phy_send(answer);
        master.answered++;

        sync.port = p;
        sync.data = ts_frame("l2", "sync_two_step", -1, ptp_sequence[p], clock, p + 1);
        sync.start_ps = t0 - 2 * CYCLE_PS;
        sync.gap_beats = 0;
        follow.port = p;
        follow.data = ts_frame("l2", "follow_up", -1, ptp_sequence[p], clock, p + 1);
        follow.start_ps = t0 + LATE_FOLLOW_PS;
        follow.gap_beats = 0;
        phy_send(sync);
        phy_send(follow);
        ptp_sequence[p] = (ptp_sequence[p] + 1) & 'hFFFF;
        ts_pairs_sent++;
        flooded++;
      end
    while (rx_pending[TS_GM_PORT] != 0)
      @(posedge clk);
    $display("MEASURE dresp_pool_late_buf_free_max %0d", free_max);
    $display("MEASURE dresp_pool_late_buf_low_max %0d", low_max);
    tb_wait_cycles(4000);
    foreach (requesters[i]) begin
      ptp_counter(requesters[i], CNT_DROP_NO_CELL, drop_after[i]);
      if (drop_after[i] == drop_before[i])
        tb_error($sformatf("port %0d refused no best-effort copy while the answers arrived", requesters[i]));
    end
    rel_stop = 1'b1;
    tb_drain(100000);
    disable fork;
    master.port = -1;

    foreach (requesters[i]) begin
      apb_read(port_reg(requesters[i], PR_COUNTER + 4 * (TS_CNT_DROP_CLASS + PTP_CLASS)), value);
      $display("MEASURE dresp_pool_late_port%0d_best_effort_refused %0d ptp_refused %0d", requesters[i],
               drop_after[i], value);
      if (value != 0)
        tb_error($sformatf("DROP_CLASS[%0d] of port %0d is %0d, no PTP copy may be refused", PTP_CLASS,
                           requesters[i], value));
    end
    ptp_counter(TS_GM_PORT, CNT_DROP_NO_CELL, value);
    if (value != 0)
      tb_error($sformatf("DROP_NO_CELL of port %0d is %0d", TS_GM_PORT, value));
    if (master.answered != requests)
      tb_error($sformatf("%0d Delay_Req sent, %0d answered", requests, master.answered));
    ts_results("dresp_pool_late", requests + ts_pairs_sent + 6 * flooded, 1'b0, count);
    if (count != requests + ts_pairs_sent + 6 * flooded)
      tb_error($sformatf("%0d Follow_Up and Delay_Resp corrected, %0d flooded pairs and %0d Delay_Req sent", count,
                         ts_pairs_sent, requests));
    ts_check_occupancy("dresp_pool_late_end");
    ts_check_counters();
    tb_check_counters();
    tb_wait_cycles(2000);
    rel_check_idle("dresp_pool_late_idle");
    ptp_pcap_done();
    ptp_cycles("dresp_pool_late", start);
  endtask

  // ===========================================================================
  // sgate_pending
  // ===========================================================================

  import "DPI-C" function void zt_psf_model_sg_entry(input int index, input int states, input int interval_ns);
  import "DPI-C" function void zt_psf_model_sg_swap(input int len, input longint cycle_ns, input longint swap_ns);

  localparam int     SG_ADMIN_STATES = 'h104;
  localparam int     SG_ADMIN_LEN    = 'h108;
  localparam int     SG_ADMIN_CYCLE  = 'h10C;
  localparam int     SG_ADMIN_NS     = 'h110;
  localparam int     SG_ADMIN_SEC_LO = 'h114;
  localparam int     SG_ADMIN_SEC_HI = 'h118;
  localparam int     SG_OPER_LEN     = 'h124;
  localparam int     SG_OPER_CYCLE   = 'h128;
  localparam int     SG_GATE         = 4;
  localparam int     SG_HANDLE       = 30;
  localparam longint SG_LEAD_NS      = 120000;
  localparam longint SG_CYCLE_NS     = 10000;

  int     sg_states [$];
  int     sg_intervals [$];
  longint sg_base_ns;
  longint sg_cycle_ns = SG_CYCLE_NS;

  // A write that must complete with PSLVERR while the change is pending
  task automatic sg_refused(input int offset, input int data, input string what);
    int rdata, waits;
    bit slverr;
    apb_access(1'b1, PSF_BASE + offset, data, 'hF, rdata, slverr, waits);
    if (!slverr)
      tb_error($sformatf("%s written while the change is pending, without PSLVERR", what));
  endtask

  task automatic sg_refused_entry(input int index, input int states, input int interval);
    win_write(PSF_BASE + PSF_TBL_DATA, states);
    win_write(PSF_BASE + PSF_TBL_DATA + 4, interval);
    sg_refused(PSF_TBL_CMD, index | (TBL_SG_ADMIN << 8) | (1 << 12), $sformatf("admin entry %0d", index));
  endtask

  task automatic sg_expect(input int offset, input int mask, input int expected, input string what);
    int value;
    win_read(PSF_BASE + offset, value);
    if ((value & mask) != (expected & mask))
      tb_error($sformatf("%s reads 0x%08x, 0x%08x written before the change", what, value & mask,
                         expected & mask));
  endtask

  // Every entry of table 2 or 3 against the list as written
  task automatic sg_expect_list(input int table_index, input string what);
    foreach (sg_states[i]) begin
      int data [6];
      psf_table(table_index, i, 1'b0, 1'b0, data);
      if (data[0] != sg_states[i] || (data[1] & 'h3FFF_FFFF) != sg_intervals[i])
        tb_error($sformatf("%s entry %0d reads 0x%08x for %0d ns, written 0x%08x for %0d ns", what, i, data[0],
                           data[1] & 'h3FFF_FFFF, sg_states[i], sg_intervals[i]));
    end
  endtask

  // Admin list, length, cycle and a base time far enough ahead that the swap
  // falls on it, then the change request
  task automatic sg_program(input string label);
    int status;
    sg_base_ns = (tod_at($realtime) + SG_LEAD_NS) / 1000 * 1000;
    foreach (sg_states[i]) begin
      int data [6] = '{0, 0, 0, 0, 0, 0};
      data[0] = sg_states[i];
      data[1] = sg_intervals[i];
      psf_table(TBL_SG_ADMIN, i, 1'b1, 1'b0, data);
      zt_psf_model_sg_entry(i, sg_states[i], sg_intervals[i]);
    end
    win_write(PSF_BASE + SG_ADMIN_LEN, sg_states.size());
    win_write(PSF_BASE + SG_ADMIN_CYCLE, int'(sg_cycle_ns));
    win_write(PSF_BASE + SG_ADMIN_NS, int'(sg_base_ns % NS_PER_S));
    win_write(PSF_BASE + SG_ADMIN_SEC_LO, int'((sg_base_ns / NS_PER_S) & 'hFFFF_FFFF));
    win_write(PSF_BASE + SG_ADMIN_SEC_HI, int'((sg_base_ns / NS_PER_S) >> 32));
    win_write(PSF_BASE + PSF_SG_CTRL, 3);
    zt_psf_model_sg_swap(sg_states.size(), sg_cycle_ns, sg_base_ns);
    win_read(PSF_BASE + PSF_STATUS, status);
    if (!status[1])
      tb_error($sformatf("%s: STATUS.SG_PENDING clear after the change request", label));
  endtask

  // Wait for the swap at the base time, then the oper list as written
  task automatic sg_after_swap(input string label);
    int     value;
    longint swap_seen;
    int     polls = 0;
    do begin
      win_read(PSF_BASE + PSF_IRQ_STATUS, value);
      polls++;
    end while (!value[1] && tod_at($realtime) < sg_base_ns + 20000);
    swap_seen = tod_at($realtime);
    if (!value[1])
      tb_error($sformatf("%s: IRQ_STATUS.SWAP not set 20 us after the base time", label));
    else if (swap_seen < sg_base_ns)
      tb_error($sformatf("%s: swap seen at %s, before the base time %s", label, tod_text(swap_seen),
                         tod_text(sg_base_ns)));
    win_write(PSF_BASE + PSF_IRQ_STATUS, 2);
    win_read(PSF_BASE + PSF_SG_CTRL, value);
    if (value[1])
      tb_error($sformatf("%s: SG_CTRL.CHANGE still set after the swap", label));
    sg_expect(SG_OPER_LEN, 'h7F, sg_states.size(), $sformatf("%s: SG_OPER_LEN", label));
    sg_expect(SG_OPER_CYCLE, 'h3FFF_FFFF, int'(sg_cycle_ns), $sformatf("%s: SG_OPER_CYCLE", label));
    sg_expect_list(TBL_SG_OPER, $sformatf("%s: oper list", label));
    sg_expect_list(TBL_SG_ADMIN, $sformatf("%s: admin list", label));
  endtask

  // Frames of the stream from one port, paced, until a ToD
  task automatic sg_stream(input bit [47:0] mac, input longint until_ns, inout int sent);
    while (tod_at($realtime) < until_ns) begin
      psf_send(2, mac, 0, 64, $urandom_range(20, 60), 0, 1'b1);
      sent++;
    end
  endtask

  task automatic test_sgate_pending();
    longint unsigned start = cycle;
    bit [47:0]       stream = 48'h0200_00CC_0501;
    int              closed = ~(1 << SG_GATE);
    int              sent = 0;
    int              first [3] = '{0, 32, 16};
    int              sgate, meter, sdu;

    tb_budget(400000);
    psf_setup();
    psf_stream(stream, 1, 1 << 6, SG_HANDLE);
    psf_filter(SG_HANDLE, 1'b1, 0, SG_GATE);
    psf_gates('hFFFF_FFFF);

    for (int change = 0; change < 3; change++) begin
      string label = $sformatf("sgate_pending change %0d", change);
      sg_states.delete();
      sg_intervals.delete();
      if (change == 0) begin
        sg_states = '{'hFFFF_FFFF, closed, 'hFFFF_FFFF};
        sg_intervals = '{3000, 4000, 3000};
      end else begin
        // a first entry of 32 ns or less, below the 48 ns an entry may be stretched to
        sg_states = '{'hFFFF_FFFF, closed, 'hFFFF_FFFF};
        sg_intervals = '{first[change], 5000 - first[change] - 1000 * change, 5000 + 1000 * change};
      end
      sg_program(label);

      fork
        sg_stream(stream, sg_base_ns + 3 * SG_CYCLE_NS, sent);
        begin
          // refused while pending, each with a value the frames would show
          if (change == 0) begin
            sg_refused(SG_ADMIN_STATES, closed, "SG_ADMIN_STATES");
            sg_refused(SG_ADMIN_LEN, 1, "SG_ADMIN_LEN");
            sg_refused(SG_ADMIN_CYCLE, 7000, "SG_ADMIN_CYCLE");
            sg_refused(SG_ADMIN_NS, int'((sg_base_ns + 2500) % NS_PER_S), "SG_ADMIN_BASE_NS");
            sg_refused(SG_ADMIN_SEC_LO, int'((sg_base_ns / NS_PER_S + 1) & 'hFFFF_FFFF), "SG_ADMIN_SEC_LO");
            sg_refused(SG_ADMIN_SEC_HI, 1, "SG_ADMIN_SEC_HI");
            sg_refused_entry(1, 'hFFFF_FFFF, 4000);
          end
          sg_refused_entry(0, closed, 5000);
          sg_expect(SG_ADMIN_STATES, -1, 'hFFFF_FFFF, $sformatf("%s: SG_ADMIN_STATES", label));
          sg_expect(SG_ADMIN_LEN, 'h7F, sg_states.size(), $sformatf("%s: SG_ADMIN_LEN", label));
          sg_expect(SG_ADMIN_CYCLE, 'h3FFF_FFFF, int'(SG_CYCLE_NS), $sformatf("%s: SG_ADMIN_CYCLE", label));
          sg_expect(SG_ADMIN_NS, 'h3FFF_FFFF, int'(sg_base_ns % NS_PER_S), $sformatf("%s: SG_ADMIN_BASE_NS", label));
          sg_expect(SG_ADMIN_SEC_LO, -1, int'((sg_base_ns / NS_PER_S) & 'hFFFF_FFFF),
                    $sformatf("%s: SG_ADMIN_SEC_LO", label));
          sg_expect_list(TBL_SG_ADMIN, $sformatf("%s: admin list while pending", label));
          if (tod_at($realtime) >= sg_base_ns)
            tb_error($sformatf("%s: refused writes ran past the base time", label));
          sg_after_swap(label);
        end
      join
      tb_drain();
    end

    // Some frames must fall surely in a closed window, or the gate is untested
    zt_psf_model_drops(2, sgate, meter, sdu);
    $display("MEASURE sgate_pending_frames %0d", sent);
    $display("MEASURE sgate_pending_sure_drops %0d to %0d", sgate & 'hFFFF, (sgate >> 16) & 'hFFFF);
    if ((sgate & 'hFFFF) == 0)
      tb_error("no frame of the stream was decided surely inside a closed window");
    psf_check_counters(SG_HANDLE, "sgate_pending");
    psf_check_drops(2);
    tb_check_counters();
    $display("MEASURE sgate_pending_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // octet_counters
  // ===========================================================================

  localparam int PR_RX_BYTES_HI = 'hE4;
  localparam int PR_TX_BYTES_HI = 'hE8;

  class rel_byte_listener extends zt_tx_listener;
    longint bytes [EG_PORTS];
    virtual function void observe(zt_tx_frame f);
      bytes[f.port] += f.data.size();
    endfunction
  endclass

  // Low word, which latches the high word, then the high word
  task automatic rel_octets(input int port, input int index, input int hi_offset, output longint value);
    int low, high;
    bit ok_low, ok_high;
    rel_read(port_reg(port, PR_COUNTER + 4 * index), index == CNT_RX_BYTES ? "RX_BYTES" : "TX_BYTES", low, ok_low);
    rel_read(port_reg(port, hi_offset), hi_offset == PR_RX_BYTES_HI ? "RX_BYTES_HI" : "TX_BYTES_HI", high, ok_high);
    value = (longint'(unsigned'(high)) << 32) | longint'(unsigned'(low));
  endtask

  // RX_BYTES and TX_BYTES of every port before and after known traffic. The
  // high words are read again after more traffic, and must keep the value
  // latched by the last low-word read.
  task automatic test_octet_counters();
    longint unsigned  start = cycle;
    rel_byte_listener listener = new();
    longint           rx_sent [NUM_PORTS];
    longint           rx_before [NUM_PORTS];
    longint           tx_before [EG_PORTS];
    longint           value;
    int               high;
    bit               ok;

    tb_budget(200000);
    learn_stations(1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      rel_octets(p, CNT_RX_BYTES, PR_RX_BYTES_HI, rx_before[p]);
      rel_octets(p, CNT_TX_BYTES, PR_TX_BYTES_HI, tx_before[p]);
      rx_sent[p] = 0;
    end
    add_tx_listener(listener);

    for (int i = 0; i < 24; i++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        zt_rx_frame f = new();
        f.port = p;
        f.data = make_frame(station_mac((p + 1 + i % 7) % NUM_PORTS, 0), station_mac(p, 0),
                            $urandom_range(64, 1518), -1, 0, i);
        f.gap_beats = $urandom_range(6, 40);
        phy_send(f);
        rx_sent[p] += f.data.size();
      end
    tb_drain(100000);

    for (int p = 0; p < NUM_PORTS; p++) begin
      rel_octets(p, CNT_RX_BYTES, PR_RX_BYTES_HI, value);
      if (value - rx_before[p] != rx_sent[p])
        tb_error($sformatf("port %0d: RX_BYTES grew by %0d, %0d bytes received", p, value - rx_before[p],
                           rx_sent[p]));
      rel_octets(p, CNT_TX_BYTES, PR_TX_BYTES_HI, value);
      if (value - tx_before[p] != listener.bytes[p])
        tb_error($sformatf("port %0d: TX_BYTES grew by %0d, %0d bytes sent", p, value - tx_before[p],
                           listener.bytes[p]));
    end

    // More traffic, then the high words alone: the latch holds, and its value is
    // zero because no count here reaches 2^32
    for (int p = 0; p < NUM_PORTS; p++)
      send_eth(p, station_mac((p + 3) % NUM_PORTS, 0), station_mac(p, 0), 1518);
    tb_drain();
    for (int p = 0; p < NUM_PORTS; p++) begin
      rel_read(port_reg(p, PR_RX_BYTES_HI), "RX_BYTES_HI", high, ok);
      if (ok && high != 0)
        tb_error($sformatf("port %0d: RX_BYTES_HI reads %0d, latched 0", p, high));
      rel_read(port_reg(p, PR_TX_BYTES_HI), "TX_BYTES_HI", high, ok);
      if (ok && high != 0)
        tb_error($sformatf("port %0d: TX_BYTES_HI reads %0d, latched 0", p, high));
    end
    tb_check_counters();
    $display("MEASURE octet_counters_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // sg_short_run
  // ===========================================================================

  // A stream gate list with a run of eight entries of 48 to 64 ns between a
  // long open entry and a long closed one, and one stream of 64-byte frames
  // whose SFDs step through every phase of the 1,600 ns cycle. The cycle in
  // which a decision checks the gate is not visible at the pins, so one
  // offset K from a frame's SFD to its check is fitted, and every frame must
  // then agree with the entry in force at its check. The offsets tried span
  // one list cycle of 100 clock cycles, since a whole cycle more fits alike.
  // The receive crossing puts the check in one of two adjacent cycles, so a
  // frame is counted only where both give the same entry. An entry is in
  // force from the cycle after the first cycle whose ToD is at or after its
  // scheduled start (interface specification, section 12.4), and no entry of
  // the run is stretched, so the entries late in the run must sit exactly as
  // far from the edges of the long entries as the list says. A delay that
  // added up along the run would leave no offset that fits. A delay common to
  // every entry goes into the offset and is not seen.

  localparam longint SGR_CYCLE_NS  = 1600;
  localparam int     SGR_GATE      = 6;
  localparam int     SGR_HANDLE    = 60;
  localparam int     SGR_SRC       = 2;
  localparam int     SGR_DST       = 5;
  localparam int     SGR_K_MAX     = 99;
  localparam int     SGR_SHORT     = 8;
  localparam int     SGR_MIN_SURE  = 2;
  localparam int     SGR_RUN_NS [SGR_SHORT] = '{48, 48, 56, 48, 64, 50, 48, 62};

  class sgr_listener extends zt_tx_listener;
    bit seen [int];
    virtual function void observe(zt_tx_frame f);
      if (f.port != SGR_DST || f.data.size() < 22 || f.data[3] != 8'hCC || f.data[4] != 8'h06)
        return;
      seen[{f.data[18], f.data[19], f.data[20], f.data[21]}] = 1'b1;
    endfunction
  endclass

  // Entry of the list at a ToD, and its gate bit
  function automatic int sgr_entry(longint tod_ns);
    longint at = (tod_ns - sg_base_ns) % sg_cycle_ns;
    longint end_ns = 0;
    if (at < 0)
      at += sg_cycle_ns;
    foreach (sg_intervals[i]) begin
      end_ns += sg_intervals[i];
      if (at < end_ns)
        return i;
    end
    return sg_intervals.size() - 1;
  endfunction

  // Entry seen by a check in the cycle that ends at the first edge at or
  // after t_ps plus k cycles: the entry in force at the ToD of the cycle before
  function automatic int sgr_seen(realtime t_ps, int k);
    realtime at_ps = edge_at_or_after(t_ps) + k * CYCLE_PS;
    return sgr_entry(tod_at(at_ps - CYCLE_PS));
  endfunction

  task automatic test_sg_short_run();
    longint unsigned start = cycle;
    bit [47:0]       stream = 48'h0200_00CC_0601;
    int              closed = ~(1 << SGR_GATE);
    int              frames = $test$plusargs("SPAN=ci") ? 400 : 1600;
    sgr_listener     listener = new();
    int              errors [SGR_K_MAX + 1];
    int              best = 0;
    int              near_best = 0;
    int              sure [SGR_SHORT + 2];
    int              passed = 0;
    zt_rx_frame      sent [$];

    tb_budget(frames * 40 + 100000);
    psf_setup();
    psf_stream(stream, 1, 1 << SGR_DST, SGR_HANDLE);
    psf_filter(SGR_HANDLE, 1'b1, 0, SGR_GATE);
    psf_gates('hFFFF_FFFF);
    add_tx_listener(listener);

    // Long open entry, the run, then closed to the end of the cycle
    sg_cycle_ns = SGR_CYCLE_NS;
    sg_states.delete();
    sg_intervals.delete();
    sg_states.push_back('hFFFF_FFFF);
    sg_intervals.push_back(600);
    foreach (SGR_RUN_NS[i]) begin
      sg_states.push_back(i % 2 == 0 ? closed : 'hFFFF_FFFF);
      sg_intervals.push_back(SGR_RUN_NS[i]);
    end
    sg_states.push_back(closed);
    sg_intervals.push_back(int'(SGR_CYCLE_NS) - 600 - SGR_RUN_NS.sum());
    sg_program("sg_short_run");
    sg_after_swap("sg_short_run");

    // The stream, 37 beats a frame, which is prime to the 100 cycles of the list
    for (int i = 0; i < frames; i++) begin
      zt_rx_frame f = new();
      f.port = SGR_SRC;
      f.data = make_frame(stream, station_mac(SGR_SRC, 0), 64, 1, 0, i);
      f.gap_beats = 1;
      sent.push_back(f);
      phy_send(f);
    end
    tb_drain(frames * 40 + 20000);

    // The offset with the fewest frames against the list, which must have none
    for (int k = 0; k <= SGR_K_MAX; k++) begin
      errors[k] = 0;
      foreach (sent[i]) begin
        int a = sgr_seen(sent[i].sfd_ps, k);
        int b = sgr_seen(sent[i].sfd_ps, k + 1);
        if (a == b && sg_states[a][SGR_GATE] != listener.seen.exists(i))
          errors[k]++;
      end
      if (errors[k] < errors[best])
        best = k;
    end
    near_best = frames;
    for (int k = 0; k <= SGR_K_MAX; k++)
      if ((k - best + SGR_K_MAX + 1) % (SGR_K_MAX + 1) > 2 && (best - k + SGR_K_MAX + 1) % (SGR_K_MAX + 1) > 2 &&
          errors[k] < near_best)
        near_best = errors[k];
    foreach (sure[e])
      sure[e] = 0;
    foreach (sent[i]) begin
      int a = sgr_seen(sent[i].sfd_ps, best);
      if (a == sgr_seen(sent[i].sfd_ps, best + 1))
        sure[a]++;
      if (listener.seen.exists(i))
        passed++;
    end
    $display("MEASURE sg_short_run_offset %0d cycles, %0d frames against the list, %0d at %0d cycles, %0d at %0d cycles",
             best, errors[best], best > 0 ? errors[best - 1] : -1, best - 1, best < SGR_K_MAX ? errors[best + 1] : -1,
             best + 1);
    $display("MEASURE sg_short_run_frames %0d passed %0d", frames, passed);
    for (int e = 0; e < SGR_SHORT + 2; e++)
      $display("MEASURE sg_short_run_entry %0d of %0d ns, %0d frames checked surely inside it", e, sg_intervals[e],
               sure[e]);

    // The same frames against a run whose entries each start one cycle later
    // than the one before must leave no fitting offset, or the test could not
    // see a delay that adds up
    begin
      int     kept [$] = sg_intervals;
      int     shifted_best = frames;
      for (int e = 1; e <= SGR_SHORT; e++)
        sg_intervals[e] += 16;
      sg_intervals[SGR_SHORT + 1] -= 16 * SGR_SHORT;
      for (int k = 0; k <= SGR_K_MAX; k++) begin
        int count = 0;
        foreach (sent[i]) begin
          int a = sgr_seen(sent[i].sfd_ps, k);
          if (a == sgr_seen(sent[i].sfd_ps, k + 1) && sg_states[a][SGR_GATE] != listener.seen.exists(i))
            count++;
        end
        if (count < shifted_best)
          shifted_best = count;
      end
      sg_intervals = kept;
      $display("MEASURE sg_short_run_added_delay_best_fit %0d frames against a run delayed a cycle an entry",
               shifted_best);
      if (shifted_best == 0)
        tb_error("a run whose delays add up a cycle an entry fits the frames as well, so the test cannot see it");
    end
    if (errors[best] != 0)
      for (int i = 0, shown = 0; i < sent.size() && shown < 12; i++) begin
        int a = sgr_seen(sent[i].sfd_ps, best);
        int b = sgr_seen(sent[i].sfd_ps, best + 1);
        if (a == b && sg_states[a][SGR_GATE] != listener.seen.exists(i)) begin
          tb_error($sformatf("frame %0d (SFD at ToD %s) checked in entry %0d (%0d ns, gate %s) at offset %0d, %s",
                             i, tod_text(tod_at(sent[i].sfd_ps)), a, sg_intervals[a],
                             sg_states[a][SGR_GATE] ? "open" : "closed", best,
                             listener.seen.exists(i) ? "passed" : "dropped"));
          shown++;
        end
      end
    if (errors[best] != 0)
      tb_error($sformatf("no offset from SFD to check fits every frame, %0d frames against the list at the best",
                         errors[best]));
    if (near_best == 0)
      tb_error("offsets three cycles or more from the best fit every frame too, so the list is not resolved");
    for (int e = 1; e <= SGR_SHORT; e++)
      if (sure[e] < SGR_MIN_SURE)
        tb_error($sformatf("entry %0d of the run (%0d ns) has %0d frames checked surely inside it, %0d needed", e,
                           sg_intervals[e], sure[e], SGR_MIN_SURE));
    psf_check_counters(SGR_HANDLE, "sg_short_run");
    psf_check_drops(SGR_SRC);
    tb_check_counters();
    $display("MEASURE sg_short_run_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // psf_churn
  // ===========================================================================

  // Every port sends 64-byte frames at the least gap that the MAC accepts,
  // alternating between its two streams on every frame, with runts of the
  // other stream between them. Software rewrites the filters, meters and gate
  // states in use all the while. Each write is announced to the model before
  // the frames that it may reach, with the window of its access, because a
  // decision during the access may use the old or the new entry (interface
  // specification, section 12.9). Only the frames whose decision window meets
  // that access are accepted with either outcome. The window of a decision
  // runs from the decision point to 128 cycles after it, which covers the
  // wait of section 4.9 and one refetch hold of 32 cycles. The specification
  // does not bound how many holds can come ahead of one decision, so a
  // decision that waits behind several can be judged against the wrong entry.

  import "DPI-C" function void zt_psf_model_decision_late(input int cycles);
  import "DPI-C" function void zt_psf_model_plan_filter(input int index, input int data0, input int data1,
                                                        input longint from_fs, input longint to_fs);
  import "DPI-C" function void zt_psf_model_plan_meter(input int index, input int data0, input int data1,
                                                       input int data2, input int data3, input longint from_fs,
                                                       input longint to_fs);
  import "DPI-C" function void zt_psf_model_plan_gates(input int states, input longint from_fs,
                                                       input longint to_fs);

  localparam int CHURN_STREAMS   = 16;
  localparam int CHURN_HANDLE    = 16;
  localparam int CHURN_RED_METER = 255;
  localparam int CHURN_SHUT_GATE = 31;
  localparam int CHURN_LEAD      = 256;
  localparam int CHURN_ACCESS    = 40;
  localparam int CHURN_SPACING   = 96;
  localparam int CHURN_LATE      = 128;
  localparam int CHURN_GREEN_CIR = 'hFFFF;
  localparam int CHURN_GREEN_CBS = 100000;

  // Filter variants: open, shut gate, a class that the frames do not carry,
  // and the meter that never has a token
  localparam int CHURN_OPEN      = 0;
  localparam int CHURN_SHUT      = 1;
  localparam int CHURN_MISS      = 2;
  localparam int CHURN_RED       = 3;

  // The traffic loops stop on this flag, kept out of the task for the reason
  // given at rel_stop
  bit churn_stop;

  int churn_frames  [NUM_PORTS];
  int churn_runts   [NUM_PORTS];
  int churn_variant [CHURN_STREAMS];
  bit churn_red     [CHURN_STREAMS];
  int churn_gates;
  int churn_writes  [3];

  // Stream s is stream s / 8 of port s % 8, to the next port or the one after
  function automatic bit [47:0] churn_mac(int s);
    return {8'h02, 8'h00, 8'hC5, 8'h00, 8'(s / 8), 8'(s % 8)};
  endfunction

  function automatic int churn_dest(int s);
    return (s % 8 + 1 + s / 8) % NUM_PORTS;
  endfunction

  function automatic int churn_filter_word(int s, int variant);
    int gate = variant == CHURN_SHUT ? CHURN_SHUT_GATE : s;
    int meter = variant == CHURN_RED ? CHURN_RED_METER : CHURN_HANDLE + s;
    int prio = variant == CHURN_MISS ? (7 << 2) : 2;
    return 1 | prio | (gate << 5) | (1 << 10) | (meter << 11);
  endfunction

  function automatic int churn_meter_word(bit red, int w);
    case (w)
      0:       return red ? 0 : CHURN_GREEN_CIR;
      1:       return red ? 0 : CHURN_GREEN_CBS;
      default: return 0;
    endcase
  endfunction

  // Line rate with two frames queued, so that the driver never idles between them
  task automatic churn_traffic(input int p);
    zt_rx_frame prev = null;
    int         token;
    int         n = 0;
    while (!churn_stop) begin
      zt_rx_frame f = new();
      int         s = p + 8 * (n % 2);
      f.port = p;
      f.data = make_frame(churn_mac(s), station_mac(p, 0), 64, 1, 0, n);
      f.gap_beats = 1;
      f.preamble_len = 2;
      f.done = new();
      phy_send(f);
      churn_frames[p]++;
      if (n % 2 == 1) begin
        zt_rx_frame r = new();
        bytes_t     full = make_frame(churn_mac(p + 8 * ((n + 1) % 2)), station_mac(p, 0), 64, 1, 0, n);
        r.port = p;
        r.data = new[$urandom_range(18, 59)](full);
        fcs_append(r.data);
        r.gap_beats = 1;
        r.preamble_len = 2;
        phy_send(r);
        churn_runts[p]++;
      end
      if (prev != null)
        prev.done.get(token);
      prev = f;
      n++;
    end
    if (prev != null)
      prev.done.get(token);
  endtask

  // One write of a filter, a meter or the gate states, announced to the model
  // CHURN_LEAD cycles ahead of its access. The writes are planned every
  // CHURN_SPACING cycles, so that the lead of one overlaps the access of the
  // one before, and each write's data words go out between the two commands.
  class churn_op;
    int      kind;
    int      addr;
    int      data;
    int      words [$];
    realtime from_ps;
  endclass

  function automatic churn_op churn_plan(input int kind);
    churn_op op = new();
    int      s = $urandom_range(0, CHURN_STREAMS - 1);
    op.kind = kind;
    op.from_ps = edge_at_or_after($realtime + CHURN_LEAD * CYCLE_PS);
    if (kind == 0) begin
      int variant = $urandom_range(0, 9);
      if (variant >= 6)
        variant = churn_variant[s];
      else if (variant >= 3)
        variant = CHURN_OPEN;
      else
        variant++;
      churn_variant[s] = variant;
      op.words = '{churn_filter_word(s, variant), 0};
      op.addr = PSF_BASE + PSF_TBL_CMD;
      op.data = (CHURN_HANDLE + s) | (TBL_FILTER << 8) | (1 << 12);
      zt_psf_model_plan_filter(CHURN_HANDLE + s, op.words[0], 0, to_fs(op.from_ps),
                               to_fs(op.from_ps + CHURN_ACCESS * CYCLE_PS));
    end else if (kind == 1) begin
      if ($urandom_range(0, 2) != 0)
        churn_red[s] = !churn_red[s];
      for (int w = 0; w < 6; w++)
        op.words.push_back(churn_meter_word(churn_red[s], w));
      op.addr = PSF_BASE + PSF_TBL_CMD;
      op.data = (CHURN_HANDLE + s) | (TBL_METER << 8) | (1 << 12);
      zt_psf_model_plan_meter(CHURN_HANDLE + s, op.words[0], op.words[1], 0, 0, to_fs(op.from_ps),
                              to_fs(op.from_ps + CHURN_ACCESS * CYCLE_PS));
    end else begin
      if ($urandom_range(0, 3) != 0)
        churn_gates ^= 1 << s;
      op.addr = PSF_BASE + PSF_SG_STATES;
      op.data = churn_gates;
      zt_psf_model_plan_gates(churn_gates, to_fs(op.from_ps), to_fs(op.from_ps + CHURN_ACCESS * CYCLE_PS));
    end
    return op;
  endfunction

  task automatic churn_issue(churn_op op);
    int rdata, waits;
    bit slverr;
    foreach (op.words[w])
      win_write(PSF_BASE + PSF_TBL_DATA + 4 * w, op.words[w]);
    if ($realtime > op.from_ps)
      tb_error($sformatf("churn write to 0x%04x ready %0d cycles after its planned start", op.addr,
                         int'(($realtime - op.from_ps) / CYCLE_PS)));
    wait_until_ps(op.from_ps);
    apb_access(1'b1, op.addr, op.data, 'hF, rdata, slverr, waits);
    churn_writes[op.kind]++;
    if (slverr)
      tb_error($sformatf("churn write of 0x%08x to 0x%04x completed with PSLVERR", op.data, op.addr));
    if ($realtime > op.from_ps + CHURN_ACCESS * CYCLE_PS)
      tb_error($sformatf("churn write to 0x%04x completed %0d cycles after its start, %0d allowed", op.addr,
                         int'(($realtime - op.from_ps) / CYCLE_PS), CHURN_ACCESS));
  endtask

  task automatic test_psf_churn();
    longint unsigned start = cycle;
    int              cycles = $test$plusargs("SPAN=ci") ? 10000 : 60000;
    int              kind;
    realtime         stop_ps;
    int              sure_gate = 0;
    int              sure_meter = 0;
    int              passed = 0;
    int              runts = 0;
    int              value;

    void'($value$plusargs("CHURN_CYCLES=%d", cycles));
    tb_budget(cycles + 200000);
    churn_stop = 1'b0;
    psf_setup();
    zt_psf_model_decision_late(CHURN_LATE);
    for (int s = 0; s < CHURN_STREAMS; s++) begin
      churn_variant[s] = CHURN_OPEN;
      churn_red[s] = 1'b0;
      psf_stream(churn_mac(s), 1, 1 << churn_dest(s), CHURN_HANDLE + s);
      psf_filter(CHURN_HANDLE + s, 1'b1, 0, s, 1'b1, CHURN_HANDLE + s);
      psf_meter(CHURN_HANDLE + s, CHURN_GREEN_CIR, 0, CHURN_GREEN_CBS, 0);
    end
    psf_meter(CHURN_RED_METER, 0, 0, 0, 0);
    churn_gates = ~(1 << CHURN_SHUT_GATE);
    psf_gates(churn_gates);
    foreach (churn_writes[k])
      churn_writes[k] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      churn_frames[p] = 0;
      churn_runts[p] = 0;
    end
    rel_check_idle("psf_churn_start");

    for (int p = 0; p < NUM_PORTS; p++)
      fork
        automatic int port = p;
        churn_traffic(port);
      join_none
    stop_ps = $realtime + cycles * CYCLE_PS;
    tb_wait_cycles(300);
    begin
      churn_op ops [$];
      while ($realtime < stop_ps || ops.size() != 0) begin
        churn_op due = null;

        // Filters and meters, whose writes refetch the slots, four times as
        // often as the gate states
        kind = $urandom_range(0, 8);
        if ($realtime < stop_ps)
          ops.push_back(churn_plan(kind == 8 ? 2 : kind % 2));

        // The write due next is taken here, so that the forked branch only
        // reads it
        if (ops.size() != 0 && ops[0].from_ps <= $realtime + CHURN_SPACING * CYCLE_PS)
          due = ops.pop_front();
        fork
          tb_wait_cycles(CHURN_SPACING);
          if (due != null)
            churn_issue(due);
        join
      end
    end
    churn_stop = 1'b1;
    tb_drain(100000);
    disable fork;

    // Filter and port counters, then every cell back
    for (int s = 0; s < CHURN_STREAMS; s++) begin
      int lo, hi;
      zt_psf_model_counter_range(CHURN_HANDLE + s, 1, lo, hi);
      passed += lo;
      psf_check_counters(CHURN_HANDLE + s, "psf_churn");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int sgate, meter, sdu;
      zt_psf_model_drops(p, sgate, meter, sdu);
      sure_gate += sgate & 'hFFFF;
      sure_meter += meter & 'hFFFF;
      runts += churn_runts[p];
      psf_check_drops(p);
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
      if (value != 0)
        tb_error($sformatf("DROP_NO_CELL of port %0d is %0d, no copy may be refused below line rate", p, value));
    end
    tb_check_counters();
    tb_wait_cycles(2000);
    rel_check_idle("psf_churn_idle");

    $display("MEASURE psf_churn_frames %0d runts %0d", churn_frames.sum(), runts);
    $display("MEASURE psf_churn_writes filters %0d meters %0d gates %0d", churn_writes[0], churn_writes[1],
             churn_writes[2]);
    $display("MEASURE psf_churn_sure passing %0d gate_drops %0d meter_drops %0d", passed, sure_gate, sure_meter);
    if (passed == 0 || sure_gate == 0 || sure_meter == 0)
      tb_error("the rewrites left no frame surely passed, surely stopped at a gate or surely stopped by a meter");
    $display("MEASURE psf_churn_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // qcfg_reserve_full
  // ===========================================================================

  // The interface specification allows a reserve to be raised only while F
  // exceeds the increase (section 4.6), and says that reserves should change
  // only while the switch carries no traffic (section 7.6), but not what the
  // design does with a raise that breaks the rule. The test takes the outcome
  // that keeps every other reserve whole: the write may be taken at once,
  // later or not at all, but the queue whose reserve was raised must not take
  // cells that belong to the reserve of another queue. A reserve parked on an
  // unused queue shrinks the shared pool, so that a few frames fill it. The
  // gates of the classes used stay closed, so nothing leaves while the pool is
  // full. Queue B (port 2, class 5) holds part of its reserve when the
  // reserve of queue A (port 3, class 6) is raised past F, then A receives a
  // reserve's worth of frames and B the rest of its own, all of which must be
  // admitted. Once the switch is idle, the raised reserve must be in force.

  localparam int QRF_PARK_QUEUE  = 8 * 7 + 7;
  localparam int QRF_PARK        = 1500;
  localparam int QRF_PORT_B      = 2;
  localparam int QRF_CLASS_B     = 5;
  localparam int QRF_RESERVE_B   = 40;
  localparam int QRF_EARLY_B     = 10;
  localparam int QRF_PORT_A      = 3;
  localparam int QRF_CLASS_A     = 6;
  localparam int QRF_RESERVE_A   = 40;
  localparam int QRF_SCHED_SRC   = 4;
  localparam int QRF_CLOSED      = 'hFF & ~1 & ~(1 << 5) & ~(1 << 6);

  int qrf_sources [5] = '{0, 1, 5, 6, 7};

  function automatic int qrf_queue(int port, int cls);
    return 8 * port + cls;
  endfunction

  // 64-byte frames of a class from the source whose MAX_LEN is 64, one cell each
  task automatic qrf_small(input int dst, input int cls, input int count, input int seq);
    for (int i = 0; i < count; i++) begin
      zt_rx_frame f = new();
      f.port = QRF_SCHED_SRC;
      f.data = make_frame(station_mac(dst, 0), station_mac(QRF_SCHED_SRC, 0), 64, 1, cls, seq + i);
      f.gap_beats = 6;
      phy_send(f);
    end
    while (rx_pending[QRF_SCHED_SRC] != 0)
      @(posedge clk);
    tb_wait_cycles(200);
  endtask

  // Frames of 1,518 bytes from every best-effort source into the closed
  // class 0 of both ports, then small ones until no cell is left
  task automatic qrf_fill(input string label);
    int value, low;
    bit ok;
    foreach (qrf_sources[i])
      for (int k = 0; k < 5; k++) begin
        zt_rx_frame f = new();
        f.port = qrf_sources[i];
        f.data = make_frame(station_mac(k % 2 == 0 ? QRF_PORT_B : QRF_PORT_A, 0), station_mac(qrf_sources[i], 0),
                            1518, 1, 0, k);
        f.gap_beats = 6;
        phy_send(f);
      end
    foreach (qrf_sources[i])
      while (rx_pending[qrf_sources[i]] != 0)
        @(posedge clk);
    tb_wait_cycles(200);
    qrf_small(QRF_PORT_B, 0, 30, 1000);
    rel_read(REG_BUF_LOW, "BUF_LOW", low, ok);
    rel_read(REG_BUF_FREE, "BUF_FREE", value, ok);
    $display("MEASURE %s_buf_free %0d buf_low %0d", label, value & 'hFFF, low & 'hFFF);
    if ((low & 'hFFF) != 0)
      tb_error($sformatf("%s: BUF_LOW reads %0d after the fill, the shared pool never emptied", label, low & 'hFFF));
  endtask

  // The refusals are counted from the value of DROP_CLASS before the round
  task automatic qrf_depth(input int port, input int cls, input int expected, input string what,
                           input int refused_before = 0);
    int depth, refused;
    bit ok;
    rel_read(REG_QDEPTH + 4 * qrf_queue(port, cls), "QDEPTH", depth, ok);
    apb_read(port_reg(port, PR_COUNTER + 4 * (CNT_DROP_CLASS + cls)), refused);
    refused = refused - refused_before;
    $display("MEASURE qcfg_reserve_full_%s depth %0d refused %0d", what, depth & 'h1FFF, refused);
    if ((depth & 'h1FFF) != expected || refused != 0)
      tb_error($sformatf("%s: class %0d of port %0d has QDEPTH %0d and DROP_CLASS %0d, %0d frames within its reserve sent",
                         what, cls, port, depth & 'h1FFF, refused, expected));
  endtask

  task automatic test_qcfg_reserve_full();
    longint unsigned start = cycle;
    int              free_before, free_after, low, value, qcfg, depth_a, refused_a;
    bit              ok, taken;

    tb_budget(200000);
    tod_set(PRESENT_S, 0);
    tod_reference();
    learn_stations(1);
    foreach (qrf_sources[i])
      apb_write(port_reg(qrf_sources[i], PR_MAX_LEN), 1518);
    apb_write(port_reg(QRF_SCHED_SRC, PR_MAX_LEN), 64);
    apb_write(REG_QCFG + 4 * QRF_PARK_QUEUE, (2047 << 16) | QRF_PARK);
    apb_write(REG_QCFG + 4 * qrf_queue(QRF_PORT_B, QRF_CLASS_B), (2047 << 16) | QRF_RESERVE_B);
    zt_model_set_lossy(QRF_PORT_B, 'h01);
    zt_model_set_lossy(QRF_PORT_A, 'h01 | (1 << QRF_CLASS_A));
    pool_gates(QRF_CLOSED);
    tb_wait_cycles(500);
    rel_check_idle("qcfg_reserve_full_start");

    // The pool full, and B holding part of its reserve
    qrf_fill("qcfg_reserve_full_fill");
    qrf_small(QRF_PORT_B, QRF_CLASS_B, QRF_EARLY_B, 0);
    qrf_depth(QRF_PORT_B, QRF_CLASS_B, QRF_EARLY_B, "b_before_raise");

    // The raise with the pool full
    rel_read(REG_BUF_FREE, "BUF_FREE", free_before, ok);
    free_before &= 'hFFF;
    if (free_before >= QRF_RESERVE_A)
      tb_error($sformatf("BUF_FREE reads %0d before the raise, which the rule would allow", free_before));
    apb_write(REG_QCFG + 4 * qrf_queue(QRF_PORT_A, QRF_CLASS_A), (2047 << 16) | QRF_RESERVE_A);
    apb_read(REG_QCFG + 4 * qrf_queue(QRF_PORT_A, QRF_CLASS_A), qcfg);
    taken = (qcfg & 'hFFF) == QRF_RESERVE_A;
    rel_read(REG_BUF_FREE, "BUF_FREE", free_after, ok);
    free_after &= 'hFFF;
    $display("MEASURE qcfg_reserve_full_raise buf_free %0d before %0d after, QCFG reads 0x%08x", free_before,
             free_after, qcfg);
    if (free_after > free_before)
      tb_error($sformatf("BUF_FREE reads %0d after the raise and %0d before it, F can only fall", free_after,
                         free_before));
    if (!taken) begin
      if ((qcfg & 'hFFF) != 0 || ((qcfg >> 16) & 'hFFF) != 2047)
        tb_error($sformatf("QCFG of the raised queue reads 0x%08x, neither the old nor the new value", qcfg));
      zt_model_apb_write(REG_QCFG + 4 * qrf_queue(QRF_PORT_A, QRF_CLASS_A), qcfg, 'hF, to_fs($realtime));
    end

    // A takes up to a reserve of frames, then B the rest of its reserve
    qrf_small(QRF_PORT_A, QRF_CLASS_A, QRF_RESERVE_A, 100);
    rel_read(REG_QDEPTH + 4 * qrf_queue(QRF_PORT_A, QRF_CLASS_A), "QDEPTH", depth_a, ok);
    $display("MEASURE qcfg_reserve_full_a_after_raise depth %0d of %0d sent", depth_a & 'h1FFF, QRF_RESERVE_A);
    qrf_small(QRF_PORT_B, QRF_CLASS_B, QRF_RESERVE_B - QRF_EARLY_B, QRF_EARLY_B);
    qrf_depth(QRF_PORT_B, QRF_CLASS_B, QRF_RESERVE_B, "b_after_raise");
    rel_read(REG_BUF_FREE, "BUF_FREE", value, ok);
    rel_read(REG_BUF_LOW, "BUF_LOW", low, ok);
    $display("MEASURE qcfg_reserve_full_full buf_free %0d buf_low %0d", value & 'hFFF, low & 'hFFF);
    if ((value & 'hFFF) > free_before || (low & 'hFFF) > free_before)
      tb_error($sformatf("BUF_FREE %0d and BUF_LOW %0d with the pool still full, %0d before the raise",
                         value & 'hFFF, low & 'hFFF, free_before));

    // Every queue drains, and the idle count holds the reserve in force
    pool_gates('hFF);
    tb_drain(100000);
    tb_wait_cycles(2000);
    rel_check_idle("qcfg_reserve_full_drained");

    // With the pool full again, A now takes its whole reserve
    if (taken) begin
      zt_model_set_lossy(QRF_PORT_A, 'h01);
      pool_gates(QRF_CLOSED);
      qrf_fill("qcfg_reserve_full_refill");
      apb_read(port_reg(QRF_PORT_A, PR_COUNTER + 4 * (CNT_DROP_CLASS + QRF_CLASS_A)), refused_a);
      qrf_small(QRF_PORT_A, QRF_CLASS_A, QRF_RESERVE_A, 200);
      qrf_depth(QRF_PORT_A, QRF_CLASS_A, QRF_RESERVE_A, "a_in_force", refused_a);
      pool_gates('hFF);
      tb_drain(100000);
      tb_wait_cycles(2000);
      rel_check_idle("qcfg_reserve_full_idle");
    end
    tb_check_counters();
    $display("MEASURE qcfg_reserve_full_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_release_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "runt_storm":      test_runt_storm();
      "dresp_pool_late": test_dresp_pool_late();
      "sgate_pending":   test_sgate_pending();
      "octet_counters":  test_octet_counters();
      "psf_churn":       test_psf_churn();
      "sg_short_run":    test_sg_short_run();
      "qcfg_reserve_full": test_qcfg_reserve_full();
      default:           found = 1'b0;
    endcase
  endtask
