// =============================================================================
// zt_tb_tests_gcl.svh : gate list, guard band, shaper and latency tests
// =============================================================================

  // ===========================================================================
  // Model imports
  // ===========================================================================

  import "DPI-C" function void zt_gcl_model_entry(input int port, input int index, input int gates,
                                                  input int interval);
  import "DPI-C" function void zt_gcl_model_admin(input int port, input longint base_ns, input longint cycle_ns,
                                                  input longint ext_ns, input int len);
  import "DPI-C" function longint zt_gcl_model_change_time(input int port, input longint t_ns);
  import "DPI-C" function void zt_gcl_model_swap(input int port, input longint s_ns);
  import "DPI-C" function void zt_gcl_model_unswap(input int port);
  import "DPI-C" function void zt_gcl_model_max_sdu(input int port, input int cls, input int bytes);
  import "DPI-C" function void zt_gcl_model_cbs(input int port, input int cls, input int enabled,
                                                input int idle_slope, input longint enable_fs);
  import "DPI-C" function void zt_gcl_model_tod_map(input longint sim_fs, input longint tod_ns);
  import "DPI-C" function longint zt_gcl_model_tod(input longint sim_fs);
  import "DPI-C" function int zt_gcl_model_gates(input int port, input longint tod_ns, output longint next_ns);
  import "DPI-C" function longint zt_gcl_model_next_edge(input int port, input int cls, input longint tod_ns,
                                                         input int want_open);
  import "DPI-C" function int zt_gcl_model_check(input int port, input int cls, input longint first_fs,
                                                 input int len, input int map_from, input int map_to);
  import "DPI-C" function int zt_gcl_model_map_count();
  import "DPI-C" function real zt_gcl_model_cbs_frame(input int port, input int cls, input longint first_fs,
                                                      input int len);
  import "DPI-C" function void zt_gcl_model_replay_start(input int port, input int cls, input longint from_fs);
  import "DPI-C" function int zt_gcl_model_replay_frame(input int port, input int cls, input longint first_fs,
                                                        input int len);
  import "DPI-C" function real zt_gcl_model_replay_room(input int port, output int shaped, output int lower,
                                                        output int skipped);
  import "DPI-C" function void zt_gcl_model_replay_stop(input int port);
  import "DPI-C" function string zt_gcl_model_message();
  import "DPI-C" function void zt_gcl_model_stats(output int checked, output int overruns,
                                                  output longint worst_end_ns);

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam int GCL_BASE        = 'h2000;
  localparam int GCL_CTRL        = 'h00;
  localparam int GCL_STATUS      = 'h04;
  localparam int GCL_BASE_NS     = 'h08;
  localparam int GCL_BASE_LO     = 'h0C;
  localparam int GCL_BASE_HI     = 'h10;
  localparam int GCL_CYCLE       = 'h14;
  localparam int GCL_CYCLE_EXT   = 'h18;
  localparam int GCL_LEN         = 'h1C;
  localparam int GCL_OPER_BASE_NS = 'h20;
  localparam int GCL_CHANGE_NS   = 'h38;
  localparam int GCL_CHANGE_LO   = 'h3C;
  localparam int GCL_CHANGE_HI   = 'h40;
  localparam int GCL_LIST_INDEX  = 'h44;
  localparam int GCL_LIST_GATES  = 'h48;
  localparam int GCL_LIST_INTERVAL = 'h4C;
  localparam int GCL_CBS_EN      = 'h50;
  localparam int GCL_GATE_NOW    = 'h54;
  localparam int GCL_MAX_SDU     = 'h60;
  localparam int GCL_IDLE_SLOPE  = 'h80;
  localparam int GCL_IRQ_STATUS  = 'h800;

  localparam int GCL_ST_PENDING  = 0;
  localparam int GCL_ST_OPER     = 1;
  localparam int GCL_ST_BUSY     = 2;
  localparam int GCL_ST_KNOWN    = 3;

  localparam int REG_TOD_SEC_LO  = 'h0104;
  localparam int REG_TOD_SEC_HI  = 'h0108;
  localparam int REG_SET_NS      = 'h0118;
  localparam int REG_SET_SEC_LO  = 'h011C;
  localparam int REG_SET_SEC_HI  = 'h0120;
  localparam int REG_TIME_CMD    = 'h0124;

  localparam int CNT_TX_TRUNC    = 11;
  localparam int CNT_DROP_SGATE  = 16;
  localparam int CNT_DROP_METER  = 17;
  localparam int CNT_DROP_SDU    = 18;
  localparam int CNT_GB_HOLD     = 19;
  localparam int CNT_TX_OVERRUN  = 20;
  localparam int CNT_TX_CLASS    = 23;
  localparam int CNT_DROP_CLASS  = 31;
  localparam int CNT_RX_BYTES    = 39;
  localparam int CNT_TX_BYTES    = 40;
  localparam int REG_CNT_CTRL    = 'h0034;

  localparam longint NS_PER_S    = 64'd1000000000;
  localparam longint PRESENT_S   = 64'd1766000000;

  // Guard band reach: preamble, frame and the 1,056 ns of the grant check
  function automatic longint gb_ns(int len);
    return 8 * (len + 8) + 1056;
  endfunction

  function automatic int gcl_reg(int port, int offset);
    return GCL_BASE + 'h100 * port + offset;
  endfunction

  // ===========================================================================
  // Window access
  // ===========================================================================

  task automatic win_write(input int addr, input int data);
    int rdata, waits;
    bit slverr;
    apb_access(1'b1, addr, data, 'hF, rdata, slverr, waits);
    if (slverr)
      tb_error($sformatf("window write of 0x%08x to 0x%04x completed with PSLVERR", data, addr));
  endtask

  task automatic win_read(input int addr, output int data);
    int waits;
    bit slverr;
    apb_access(1'b0, addr, 0, 0, data, slverr, waits);
    if (slverr)
      tb_error($sformatf("window read of 0x%04x completed with PSLVERR", addr));
  endtask

  // ===========================================================================
  // Time of day reference
  // ===========================================================================

  // ToD in ns since the epoch at a reference edge. The TOD_NS snapshot holds
  // the counter loaded at the edge two cycles before the read completes.
  longint  tod_ref_ns;
  realtime tod_ref_ps;

  task automatic tod_set(input longint seconds, input int ns);
    apb_write(REG_SET_SEC_HI, int'(seconds >> 32));
    apb_write(REG_SET_SEC_LO, int'(seconds[31:0]));
    apb_write(REG_SET_NS, ns);
    apb_write(REG_TIME_CMD, 1);
    tb_wait_cycles(12);
  endtask

  task automatic tod_reference();
    int ns, sec_lo, sec_hi;
    apb_read(REG_TOD_NS, ns);
    tod_ref_ps = $realtime - 2 * CYCLE_PS;
    apb_read(REG_TOD_SEC_LO, sec_lo);
    apb_read(REG_TOD_SEC_HI, sec_hi);
    tod_ref_ns = ((longint'(sec_hi & 'hFFFF) << 32) | longint'(unsigned'(sec_lo))) * NS_PER_S +
                 longint'(ns & 'h3FFF_FFFF);
    zt_gcl_model_tod_map(to_fs(tod_ref_ps), tod_ref_ns);
  endtask

  function automatic longint tod_at(realtime t_ps);
    return tod_ref_ns + longint'($floor((t_ps - tod_ref_ps) / 1000.0));
  endfunction

  function automatic realtime sim_of(longint tod_ns);
    return tod_ref_ps + real'(tod_ns - tod_ref_ns) * 1000.0;
  endfunction

  // First rising clock edge at or after a time; edges fall at 8 ns + k 16 ns
  function automatic realtime edge_at_or_after(realtime t_ps);
    return 8000.0 + $ceil((t_ps - 8000.0) / CYCLE_PS) * CYCLE_PS;
  endfunction

  function automatic realtime edge_at_or_before(realtime t_ps);
    return 8000.0 + $floor((t_ps - 8000.0) / CYCLE_PS) * CYCLE_PS;
  endfunction

  function automatic string tod_text(longint t_ns);
    return $sformatf("%0d.%09d", t_ns / NS_PER_S, t_ns % NS_PER_S);
  endfunction

  // ===========================================================================
  // Lists
  // ===========================================================================

  class gcl_list;
    int     gates [$];
    int     intervals [$];
    longint cycle_ns;
    longint ext_ns;

    function void add(int gate_states, int interval_ns);
      gates.push_back(gate_states);
      intervals.push_back(interval_ns);
    endfunction

    function longint total();
      longint sum = 0;
      foreach (intervals[i])
        sum += intervals[i];
      return sum;
    endfunction
  endclass

  // Write the admin list and times, request the change and take the change time
  task automatic gcl_program(input int port, input gcl_list list, input longint base_ns, output longint s_ns);
    int     status, ns, lo, hi;
    longint t_lo, t_hi, s_lo, s_hi, s_seen;
    int     polls = 0;

    win_write(gcl_reg(port, GCL_LIST_INDEX), 0);
    foreach (list.gates[i]) begin
      win_write(gcl_reg(port, GCL_LIST_GATES), list.gates[i]);
      win_write(gcl_reg(port, GCL_LIST_INTERVAL), list.intervals[i]);
      zt_gcl_model_entry(port, i, list.gates[i], list.intervals[i]);
    end
    win_write(gcl_reg(port, GCL_BASE_NS), int'(base_ns % NS_PER_S));
    win_write(gcl_reg(port, GCL_BASE_LO), int'((base_ns / NS_PER_S) & 'hFFFF_FFFF));
    win_write(gcl_reg(port, GCL_BASE_HI), int'((base_ns / NS_PER_S) >> 32));
    win_write(gcl_reg(port, GCL_CYCLE), int'(list.cycle_ns));
    win_write(gcl_reg(port, GCL_CYCLE_EXT), int'(list.ext_ns));
    win_write(gcl_reg(port, GCL_LEN), list.gates.size());
    zt_gcl_model_admin(port, base_ns, list.cycle_ns, list.ext_ns, list.gates.size());

    t_lo = tod_at($realtime);
    win_write(gcl_reg(port, GCL_CTRL), 1);
    t_hi = tod_at($realtime) + 64;
    s_lo = zt_gcl_model_change_time(port, t_lo);
    s_hi = zt_gcl_model_change_time(port, t_hi);

    // the change time is known within 112 cycles of the request
    do begin
      win_read(gcl_reg(port, GCL_STATUS), status);
      polls++;
    end while (!status[GCL_ST_KNOWN] && status[GCL_ST_PENDING] && polls < 40);
    win_read(gcl_reg(port, GCL_CHANGE_NS), ns);
    win_read(gcl_reg(port, GCL_CHANGE_LO), lo);
    win_read(gcl_reg(port, GCL_CHANGE_HI), hi);
    s_seen = ((longint'(hi & 'hFFFF) << 32) | longint'(unsigned'(lo))) * NS_PER_S + longint'(ns & 'h3FFF_FFFF);
    if (!status[GCL_ST_KNOWN] && status[GCL_ST_PENDING])
      tb_error($sformatf("port %0d: change time not known %0d window reads after the request", port, polls));
    if (s_seen == s_lo || s_seen == s_hi) begin
      s_ns = s_seen;
    end else begin
      tb_error($sformatf("port %0d: change time %s, the model gives %s (request seen at %s to %s)", port,
                         tod_text(s_seen), tod_text(s_lo), tod_text(t_lo), tod_text(t_hi)));
      s_ns = s_lo;
    end
    zt_gcl_model_swap(port, s_ns);
  endtask

  // Wait until a simulation time. A wait on an expression of $realtime is never
  // woken, because the time is not a variable, so the delay is computed.
  task automatic wait_sim(input realtime t_ps);
    if (t_ps > $realtime)
      #(t_ps - $realtime);
  endtask

  // Wait until a ToD has passed
  task automatic wait_tod(input longint t_ns);
    realtime at = sim_of(t_ns);
    if (at > $realtime)
      #(at - $realtime);
    @(posedge clk);
  endtask

  task automatic gcl_set_max_sdu(input int port, input int cls, input int bytes);
    win_write(gcl_reg(port, GCL_MAX_SDU + 4 * cls), bytes);
    zt_gcl_model_max_sdu(port, cls, bytes);
  endtask

  // The model's credit bound starts before the enable takes effect, which
  // only loosens it
  task automatic gcl_set_cbs(input int port, input int mask, input int slopes [8]);
    for (int c = 0; c < 8; c++)
      win_write(gcl_reg(port, GCL_IDLE_SLOPE + 4 * c), slopes[c]);
    for (int c = 0; c < 8; c++)
      zt_gcl_model_cbs(port, c, mask[c], slopes[c], to_fs($realtime));
    win_write(gcl_reg(port, GCL_CBS_EN), mask);
  endtask

  // ===========================================================================
  // Window monitor
  // ===========================================================================

  // Checks every frame sent on a MAC port against the permitted windows of its
  // class, the shaper credit of shaped classes, and measures gate edges
  class gcl_monitor extends zt_tx_listener;
    int unsigned last_matched [EG_PORTS];
    int          frames;
    int          per_class [NUM_PORTS][8];
    realtime     last_end_ps [NUM_PORTS];
    realtime     set_lo_ps = -1.0;
    realtime     set_hi_ps = -1.0;
    int          set_map = -1;
    int          edges;
    realtime     edge_min_ps = 1.0e12;
    realtime     edge_max_ps = -1.0e12;
    real         credit_worst = 0.0;
    int          cbs_ports = 0;
    int          holds [NUM_PORTS];

    function void observe(zt_tx_frame f);
      int          p = f.port;
      int          must, may, cls, flags;
      int          map_from = -1, map_to = -1;
      zt_sb_entry  e;
      longint      start_ns;
      realtime     end_ps;

      if (p >= NUM_PORTS)
        return;
      end_ps = f.first_ps + (f.data.size() + 8 + 12) * LANE_PS;
      if (sb.matched[p] == last_matched[p] || sb.history[p].size() == 0) begin
        last_end_ps[p] = end_ps;
        return;
      end
      last_matched[p] = sb.matched[p];
      e = sb.history[p][sb.history[p].size() - 1];
      zt_model_dest(e.id, must, may, cls, flags);
      frames++;
      per_class[p][cls]++;

      // windows, with both ToD maps while a time set may be taking effect
      if (set_map >= 0 && f.first_ps >= set_lo_ps && f.first_ps <= set_hi_ps) begin
        map_from = set_map - 1;
        map_to = set_map;
      end
      if (zt_gcl_model_check(p, cls, to_fs(f.first_ps), f.data.size(), map_from, map_to) != 0)
        tb_error(zt_gcl_model_message());

      // shaper credit bound at the start
      if (cbs_ports[p]) begin
        real credit = zt_gcl_model_cbs_frame(p, cls, to_fs(f.first_ps), f.data.size());
        if (credit < credit_worst)
          credit_worst = credit;
        if (credit < -2.0)
          tb_error($sformatf("port %0d class %0d: frame started with the shaper credit at most %0.1f bytes", p, cls,
                             credit));
      end

      // gate edge: queued frame, idle port, start close to the opening. Until
      // a frame is stored whole the guard band assumes 2,000 bytes when no
      // queueMaxSDU is set, as in the edge test, so the window must fit that
      // length unless the frame was received, with 1 us to store it, before
      // the opening.
      start_ns = zt_gcl_model_tod(to_fs(f.first_ps));
      begin
        longint closed_at = zt_gcl_model_next_edge(p, cls, start_ns - 2000, 0);
        if (closed_at >= 0 && closed_at < start_ns) begin
          longint  opened_at = zt_gcl_model_next_edge(p, cls, closed_at, 1);
          longint  closes_at = zt_gcl_model_next_edge(p, cls, opened_at, 0);
          realtime open_ps = sim_of(opened_at);
          realtime stored_ps = e.decision_ps + real'(f.data.size() - 64) * LANE_PS + 1.0e6;
          int      assumed = stored_ps < open_ps ? f.data.size() : 2000;
          if (opened_at >= 0 && opened_at <= start_ns && start_ns - opened_at < 600 &&
              e.decision_ps < open_ps - 2.0e6 && last_end_ps[p] < open_ps &&
              (closes_at < 0 || closes_at - opened_at > gb_ns(assumed) + 2000)) begin
            realtime delay = edge_at_or_before(f.first_ps) - edge_at_or_after(open_ps);
            edges++;
            if (delay < edge_min_ps) edge_min_ps = delay;
            if (delay > edge_max_ps) edge_max_ps = delay;
          end
        end
      end
      // Guard band hold: on an idle port, without a shaper, the frame waited
      // through a whole open window of its class that began at least 1 us
      // after its decision
      if (!cbs_ports[p] && map_from < 0) begin
        realtime ready_ps = e.decision_ps + 1.0e6 > last_end_ps[p] ? e.decision_ps + 1.0e6 : last_end_ps[p];
        longint  ready_ns = zt_gcl_model_tod(to_fs(ready_ps));
        longint  next_ns, open_ns, close_ns;
        open_ns = zt_gcl_model_gates(p, ready_ns, next_ns) & (1 << cls) ? ready_ns :
                  zt_gcl_model_next_edge(p, cls, ready_ns, 1);
        close_ns = open_ns >= 0 ? zt_gcl_model_next_edge(p, cls, open_ns, 0) : -1;
        if (open_ns >= 0 && close_ns >= 0 && close_ns - open_ns >= 200 && close_ns < start_ns) begin
          holds[p]++;
          if (cover_hook != null)
            cover_hook.gate_hold(p);
        end
      end
      last_end_ps[p] = end_ps;
    endfunction
  endclass

  gcl_monitor gmon;

  task automatic gcl_start(input int cbs_port_mask = 0);
    if (gmon == null) begin
      gmon = new();
      add_tx_listener(gmon);
    end
    gmon.cbs_ports = cbs_port_mask;
  endtask

  // Results of the window checks; edges are checked when min_edges > 0
  task automatic gcl_results(input string name, input int min_frames, input int min_edges = 0);
    int     checked, overruns;
    longint worst_end_ns;
    zt_gcl_model_stats(checked, overruns, worst_end_ns);
    $display("MEASURE %s_frames_checked %0d", name, checked);
    $display("MEASURE %s_window_overruns %0d", name, overruns);
    $display("MEASURE %s_min_end_to_close_ns %0d", name, worst_end_ns);
    if (checked < min_frames)
      tb_error($sformatf("%s: %0d frames checked against the windows, at least %0d expected", name, checked,
                         min_frames));
    if (min_edges > 0) begin
      $display("MEASURE %s_gate_edges %0d", name, gmon.edges);
      if (gmon.edges > 0) begin
        $display("MEASURE %s_edge_to_first_byte_ns %0.1f to %0.1f", name, gmon.edge_min_ps / 1000.0,
                 gmon.edge_max_ps / 1000.0);
        if (gmon.edge_max_ps - gmon.edge_min_ps > CYCLE_PS)
          tb_error($sformatf("%s: first bytes follow gate edges by %0.1f to %0.1f ns, more than one cycle apart",
                             name, gmon.edge_min_ps / 1000.0, gmon.edge_max_ps / 1000.0));
      end
      if (gmon.edges < min_edges)
        tb_error($sformatf("%s: %0d gate edges measured, at least %0d expected", name, gmon.edges, min_edges));
    end
  endtask

  task automatic gcl_check_overrun_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int value;
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_TX_OVERRUN), value);
      if (value != 0)
        tb_error($sformatf("TX_OVERRUN of port %0d is %0d", p, value));
    end
  endtask

  // Common start: present-day time, reference, stations learned
  task automatic gcl_setup();
    tod_set(PRESENT_S, 0);
    tod_reference();
    learn_stations(1);
    gcl_start();
  endtask

  // Tagged frame of a class from one port to a station behind another
  task automatic gcl_send(input int src, input int dst, input int cls, input int len, input int gap = 6,
                          input realtime start_ps = 0.0, input bit wait_done = 1'b0);
    zt_rx_frame f = new();
    f.port = src;
    f.data = make_frame(station_mac(dst, 0), station_mac(src, 0), len, 1, cls, $urandom);
    f.gap_beats = gap;
    f.start_ps = start_ps;
    if (wait_done)
      phy_send_wait(f);
    else
      phy_send(f);
  endtask

  // Keep an ingress port sending to one egress port until a time
  task automatic gcl_flood(input int src, input int dst, input int cls, input realtime stop_ps,
                           input int len_lo = 64, input int len_hi = 1518);
    fork
      while ($realtime < stop_ps)
        gcl_send(src, dst, cls, $urandom_range(len_lo, len_hi), 6, 0.0, 1'b1);
    join_none
  endtask

  // ===========================================================================
  // sp_order
  // ===========================================================================

  // A long frame holds the egress port while one frame of every class queues
  // behind it, and the queued frames must leave highest class first
  task automatic test_sp_order();
    longint unsigned start = cycle;
    tb_budget(200000);
    learn_stations(1);
    gcl_start();
    tx_mbx_en[5] = 1'b1;

    for (int round = 0; round < 12; round++) begin
      int classes [$];
      int order [$];
      int expected [$];
      zt_tx_frame out;
      for (int c = 0; c < 8; c++)
        if (round < 4 || $urandom_range(0, 1))
          classes.push_back(c);
      classes.shuffle();
      gcl_send(0, 5, $urandom_range(0, 7), 1518, 6);
      tb_wait_cycles(120);
      foreach (classes[i])
        gcl_send(1 + i % 4, 5, classes[i], $urandom_range(64, 200), 2 + 30 * (i / 4));
      tb_drain();
      while (tx_mbx[5].try_get(out)) begin
        int cls = int'(out.data[14] >> 5);
        if (out.data.size() != 1518)
          order.push_back(cls);
      end
      expected = classes;
      expected.rsort();
      if (order != expected)
        tb_error($sformatf("round %0d: classes left in the order %p, strict priority gives %p", round, order,
                           expected));
    end
    tx_mbx_en[5] = 1'b0;
    tb_check_counters();
    $display("MEASURE sp_order_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // latency_gated
  // ===========================================================================

  // Port 7 runs a cycle of 60 us: class 7 alone for 20 us, then every other
  // class for 40 us. Best effort from six ports saturates it. A probe of class 7 from
  // port 0 arrives 2 us into each protected window.
  task automatic test_latency_gated();
    longint unsigned start = cycle;
    gcl_list         list = new();
    longint          s_ns;
    int              sizes [6] = '{64, 128, 256, 512, 1024, 1518};
    realtime         worst_ps = 0.0;
    realtime         worst_size_ps [6];
    realtime         stop_ps;
    bit              ci_span = $test$plusargs("SPAN=ci");
    int              probes = ci_span ? 12 : 24;

    tb_budget(400000);
    gcl_setup();
    apb_write(REG_QCFG + 4 * (8 * 7 + 7), (2047 << 16) | 64);
    zt_model_set_lossy(7, 'h7F);
    list.cycle_ns = 60000;
    list.ext_ns = 0;
    list.add('h80, 20000);
    list.add('h7F, 40000);
    gcl_set_max_sdu(7, 7, 1522);
    gcl_program(7, list, tod_at($realtime) + 200000, s_ns);
    wait_tod(s_ns);

    // 600% best effort into port 7
    stop_ps = sim_of(s_ns + longint'(probes + 3) * 60000);
    for (int p = 1; p <= 6; p++)
      gcl_flood(p, 7, p % 7, stop_ps, 64, 1518);
    tx_mbx_en[7] = 1'b1;

    for (int k = 0; k < probes; k++) begin
      longint     open_ns = s_ns + longint'(k + 2) * 60000;
      zt_rx_frame probe = new();
      zt_tx_frame out;
      realtime    latency;
      probe.port = 0;
      probe.data = make_frame(station_mac(7, 0), station_mac(0, 0), sizes[k % 6], 1, 7, k);
      probe.start_ps = sim_of(open_ns + 2000 + 97 * (k % 7));
      probe.gap_beats = 0;
      phy_send(probe);
      do
        tx_mbx[7].get(out);
      while (!(out.data.size() > 15 && out.data[12] == 8'h81 && (out.data[14] >> 5) == 7));
      latency = out.first_ps - probe.first_ps;
      if (latency > worst_ps)
        worst_ps = latency;
      if (latency > worst_size_ps[k % 6])
        worst_size_ps[k % 6] = latency;
      if (latency > 1.0e6)
        tb_error($sformatf("probe of %0d bytes: %0.1f ns from first byte in to first byte out", sizes[k % 6],
                           latency / 1000.0));
    end
    tx_mbx_en[7] = 1'b0;
    foreach (sizes[i])
      $display("MEASURE latency_gated_ns_%0d %0.1f", sizes[i], worst_size_ps[i] / 1000.0);
    $display("MEASURE latency_gated_ns %0.1f", worst_ps / 1000.0);
    wait_sim(stop_ps);
    tb_drain(200000, 2 * int'(list.cycle_ns / 16) + 3000);
    gcl_results("latency_gated", ci_span ? 50 : 100);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE latency_gated_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // gcl_edges
  // ===========================================================================

  // Random lists on every port and random tagged traffic. Every list starts
  // with a closed entry so that ports fall idle before gates open.
  task automatic test_gcl_edges();
    longint unsigned start = cycle;
    longint          s_ns [NUM_PORTS];
    realtime         stop_ps;
    bit              ci_span = $test$plusargs("SPAN=ci");
    int              span_cycles = ci_span ? 60000 : 180000;

    tb_budget(400000);
    gcl_setup();
    for (int p = 0; p < NUM_PORTS; p++)
      zt_model_set_lossy(p, 'hFF);
    for (int p = 0; p < NUM_PORTS; p++) begin
      gcl_list list = new();
      int entries = $urandom_range(2, 7);
      list.add(8'h00, $urandom_range(3000, 8000));
      for (int i = 1; i < entries; i++)
        list.add($urandom_range(0, 255), $urandom_range(64, 30000));
      list.add(8'hFF, $urandom_range(14000, 20000));
      list.cycle_ns = list.total() + (p % 2 ? 0 : $urandom_range(0, 9000));
      list.ext_ns = 0;
      gcl_program(p, list, tod_at($realtime) + 100000 + 137 * p, s_ns[p]);
    end
    wait_tod(s_ns[0]);

    stop_ps = $realtime + span_cycles * CYCLE_PS;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int src = p;
      fork
        while ($realtime < stop_ps) begin
          int dst = (src + $urandom_range(1, 7)) % NUM_PORTS;
          gcl_send(src, dst, $urandom_range(0, 7), $urandom_range(64, 1518), $urandom_range(100, 1500), 0.0, 1'b1);
        end
      join_none
    end
    wait_sim(stop_ps);
    tb_drain(200000);
    gcl_results("gcl_edges", ci_span ? 250 : 1000, 20);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE gcl_edges_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // gcl_swap_mid_frame
  // ===========================================================================

  // Port 3 is saturated with long best-effort frames under an all-open list.
  // New lists that open class 7 alone at their start are swapped in at change
  // times that fall inside frames; no frame may cross the change time.
  task automatic test_gcl_swap_mid_frame();
    longint unsigned start = cycle;
    gcl_list         open_list = new();
    longint          s_ns;
    realtime         stop_ps;
    bit              ci_span = $test$plusargs("SPAN=ci");
    int              swaps = ci_span ? 3 : 8;

    tb_budget(400000);
    gcl_setup();
    apb_write(REG_QCFG + 4 * (8 * 3 + 7), (2047 << 16) | 64);
    zt_model_set_lossy(3, 'h05);
    // The CI span caps the flooded queues, whose backlog sets the drain
    if (ci_span) begin
      apb_write(REG_QCFG + 4 * (8 * 3 + 0), 256 << 16);
      apb_write(REG_QCFG + 4 * (8 * 3 + 2), 256 << 16);
    end
    open_list.cycle_ns = 50000;
    open_list.add(8'hFF, 50000);
    gcl_program(3, open_list, tod_at($realtime) + 60000, s_ns);
    wait_tod(s_ns);

    stop_ps = $realtime + (ci_span ? 60000 : 200000) * CYCLE_PS;
    gcl_flood(1, 3, 0, stop_ps, 1400, 1518);
    gcl_flood(2, 3, 2, stop_ps, 1000, 1518);
    tb_wait_cycles(2000);

    for (int k = 0; k < swaps; k++) begin
      gcl_list list = new();
      longint  base = tod_at($realtime) + 60000 + 1013 * k;
      list.cycle_ns = 40000 + 1000 * k;
      list.add(8'h80, 15000);
      list.add(8'h7F, 25000 + 1000 * k);
      gcl_program(3, list, base, s_ns);
      gcl_send(5, 3, 7, 200, 0, sim_of(s_ns - 3000));
      gcl_send(6, 3, 7, 1000, 0, sim_of(s_ns - 2000));
      wait_tod(s_ns + 2 * list.cycle_ns);
      open_list = new();
      open_list.cycle_ns = 50000;
      open_list.add(8'hFF, 50000);
      gcl_program(3, open_list, tod_at($realtime) + 30000 + 777 * k, s_ns);
      wait_tod(s_ns + 10000);
    end
    wait_sim(stop_ps);
    tb_drain(200000);
    gcl_results("gcl_swap_mid_frame", ci_span ? 60 : 300);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE gcl_swap_mid_frame_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // gcl_base_past
  // ===========================================================================

  // Base times of zero, hours ago and a few cycles ago; the change time is the
  // next cycle start past the bound, and windows follow it
  task automatic test_gcl_base_past();
    longint unsigned start = cycle;
    longint          bases [4];
    realtime         stop_ps;

    tb_budget(300000);
    gcl_setup();
    bases[0] = 0;
    bases[1] = tod_at($realtime) - 3600 * NS_PER_S + 12345;
    bases[2] = tod_at($realtime) - 777777;
    bases[3] = tod_at($realtime) + 5000;
    for (int i = 0; i < 4; i++)
      zt_model_set_lossy(4 + i, 'h06);
    stop_ps = $realtime + 60000 * CYCLE_PS;
    for (int i = 0; i < 4; i++) begin
      gcl_flood(i, 4 + i, 1, stop_ps, 64, 600);
      gcl_flood((i + 1) % 4, 4 + i, 2, stop_ps, 64, 600);
    end
    for (int i = 0; i < 4; i++) begin
      gcl_list list = new();
      longint  s_ns;
      list.cycle_ns = 33333 + 1000 * i;
      list.add(8'h02, 9000 + 500 * i);
      list.add(8'h04, 13000);
      list.add(8'h00, 4000);
      gcl_program(4 + i, list, bases[i], s_ns);
      if ((s_ns - bases[i]) % list.cycle_ns != 0)
        tb_error($sformatf("port %0d: change time %s is not a cycle start of base %s", 4 + i, tod_text(s_ns),
                           tod_text(bases[i])));
    end
    wait_sim(stop_ps);
    tb_drain(100000);
    gcl_results("gcl_base_past", 200);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE gcl_base_past_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // gcl_cte
  // ===========================================================================

  // Port 2 runs class 1 for 40 us then class 2 for 60 us. New lists change at
  // 10 us past an old cycle start, once with an extension of 15 us (the cycle
  // before is stretched, class 2 stays open) and once with 5 us (the cycle is
  // cut, class 1 opens for 10 us).
  // Frames of one class on one port starting inside a span
  class span_counter extends zt_tx_listener;
    int      port;
    int      cls;
    realtime from_ps;
    realtime to_ps;
    int      count;
    function void observe(zt_tx_frame f);
      if (f.port == port && f.first_ps >= from_ps && f.first_ps < to_ps && f.data.size() > 15 &&
          f.data[12] == 8'h81 && int'(f.data[14] >> 5) == cls)
        count++;
    endfunction
  endclass

  task automatic test_gcl_cte();
    longint unsigned start = cycle;
    gcl_list         old_list;
    longint          s_ns, old_start;
    realtime         stop_ps;
    span_counter     span = new();

    tb_budget(300000);
    gcl_setup();
    span.port = 2;
    add_tx_listener(span);
    zt_model_set_lossy(2, 'h06);
    stop_ps = $realtime + 70000 * CYCLE_PS;
    gcl_flood(0, 2, 1, stop_ps, 64, 400);
    gcl_flood(1, 2, 2, stop_ps, 64, 400);

    for (int round = 0; round < 2; round++) begin
      gcl_list new_list = new();
      longint  change_at;
      old_list = new();
      old_list.cycle_ns = 100000;
      old_list.add(8'h02, 40000);
      old_list.add(8'h04, 60000);
      gcl_program(2, old_list, tod_at($realtime) + 50000, old_start);
      wait_tod(old_start);

      // three old cycles after the first, plus 10 us
      change_at = old_start + 3 * 100000 + 10000;
      span.cls = round == 0 ? 2 : 1;
      span.from_ps = sim_of(change_at - 10000);
      span.to_ps = sim_of(change_at);
      span.count = 0;
      new_list.cycle_ns = 30000;
      new_list.ext_ns = round == 0 ? 15000 : 5000;
      new_list.add(8'h06, 30000);
      gcl_program(2, new_list, change_at, s_ns);
      if (s_ns != change_at)
        tb_error($sformatf("round %0d: change time %s, base %s", round, tod_text(s_ns), tod_text(change_at)));
      wait_tod(s_ns + 60000);
      if (round == 0)
        $display("MEASURE gcl_cte_class2_frames_before_change_stretched %0d", span.count);
      else
        $display("MEASURE gcl_cte_class1_frames_before_change_cut %0d", span.count);
      if (span.count == 0)
        tb_error($sformatf("round %0d: no frame of class %0d in the 10 us before the change, where its gate is open",
                           round, span.cls));
    end
    wait_sim(stop_ps);
    tb_drain(100000);
    gcl_results("gcl_cte", 200);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE gcl_cte_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // gcl_short_entries
  // ===========================================================================

  // Eight entries of 5 us keep class 0 open; 1,522-byte frames at line rate
  // from one port must all pass, back to back
  task automatic test_gcl_short_entries();
    longint unsigned start = cycle;
    gcl_list         list = new();
    longint          s_ns;
    int              frames = 60;
    realtime         gap_worst = 0.0;
    realtime         last_ps = -1.0;
    zt_tx_frame      out;

    tb_budget(200000);
    gcl_setup();
    list.cycle_ns = 40000;
    for (int i = 0; i < 8; i++)
      list.add(8'h01 | (1 << (1 + i % 7)), 5000);
    gcl_program(4, list, tod_at($realtime) + 40000, s_ns);
    wait_tod(s_ns);
    tx_mbx_en[4] = 1'b1;
    for (int i = 0; i < frames; i++)
      gcl_send(1, 4, 0, 1522 - 4, 6);
    for (int i = 0; i < frames; i++) begin
      tx_mbx[4].get(out);
      if (last_ps >= 0.0 && out.first_ps - last_ps > gap_worst)
        gap_worst = out.first_ps - last_ps;
      last_ps = out.first_ps;
    end
    tx_mbx_en[4] = 1'b0;
    tb_drain();
    $display("MEASURE gcl_short_entries_start_gap_ns %0.1f", gap_worst / 1000.0);
    if (gap_worst > (1522 + 20 + 8) * LANE_PS)
      tb_error($sformatf("1,522-byte frames of class 0 start %0.1f ns apart, line rate is %0.1f ns",
                         gap_worst / 1000.0, (1522 + 20) * 8.0));
    gcl_results("gcl_short_entries", frames);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE gcl_short_entries_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // gcl_tod_set
  // ===========================================================================

  // Measure how long the ports stay BUSY after a time set
  task automatic gcl_busy_after_set(input string what, input int port);
    int status;
    int waited = 0;
    do begin
      win_read(gcl_reg(port, GCL_STATUS), status);
      waited = int'(($realtime - gmon.set_lo_ps) / CYCLE_PS);
    end while (status[GCL_ST_BUSY] && waited < 3000);
    $display("MEASURE gcl_tod_set_busy_cycles_%s %0d", what, waited);
    if (status[GCL_ST_BUSY])
      tb_error($sformatf("%s: port %0d still BUSY %0d cycles after the time set", what, port, waited));
    else if (waited > 1100 + 20)
      tb_error($sformatf("%s: port %0d BUSY for %0d cycles after the time set, at most 1,100", what, port, waited));
  endtask

  task automatic gcl_time_cmd(input int cmd, input longint seconds, input int ns);
    apb_write(REG_SET_SEC_HI, int'(seconds >> 32));
    apb_write(REG_SET_SEC_LO, int'(seconds[31:0]));
    apb_write(REG_SET_NS, ns);
    gmon.set_lo_ps = $realtime;
    apb_write(REG_TIME_CMD, cmd);
    tb_wait_cycles(10);
    gmon.set_hi_ps = $realtime + 2.0e6;
    tod_reference();
    gmon.set_map = zt_gcl_model_map_count() - 1;
  endtask

  task automatic test_gcl_tod_set();
    longint unsigned start = cycle;
    gcl_list         list = new();
    longint          s_ns, s_lo, s_hi, t_before;
    int              status, ns, lo, hi;
    realtime         stop_ps;
    bit              ci_span = $test$plusargs("SPAN=ci");
    int              list_cycles = ci_span ? 5 : 20;

    tb_budget(400000);

    // the ToD runs from zero; a list with a present-day base waits for it
    tod_reference();
    learn_stations(1);
    gcl_start();
    zt_model_set_lossy(1, 'h09);
    if (ci_span) begin
      apb_write(REG_QCFG + 4 * (8 * 1 + 0), 256 << 16);
      apb_write(REG_QCFG + 4 * (8 * 1 + 3), 256 << 16);
    end
    list.cycle_ns = 50000;
    list.add(8'h08, 20000);
    list.add(8'h01, 25000);
    list.add(8'h00, 5000);
    gcl_program(1, list, PRESENT_S * NS_PER_S + 4321, s_ns);
    win_read(gcl_reg(1, GCL_STATUS), status);
    if (!status[GCL_ST_PENDING])
      tb_error("a change with a base time decades ahead is not pending");
    zt_gcl_model_unswap(1);

    stop_ps = $realtime + (ci_span ? 40000 : 100000) * CYCLE_PS;
    gcl_flood(2, 1, 0, stop_ps, 64, 1518);
    gcl_flood(3, 1, 3, stop_ps, 64, 1518);
    gcl_flood(4, 1, 3, stop_ps, 64, 300);
    tb_wait_cycles(3000);

    // forward from zero to present-day time, the pending change is computed again
    t_before = PRESENT_S * NS_PER_S + 3 * NS_PER_S / 1000;
    gcl_time_cmd(1, PRESENT_S, 3000000);
    gcl_busy_after_set("forward", 1);
    s_lo = zt_gcl_model_change_time(1, t_before);
    s_hi = zt_gcl_model_change_time(1, tod_at($realtime));
    win_read(gcl_reg(1, GCL_CHANGE_NS), ns);
    win_read(gcl_reg(1, GCL_CHANGE_LO), lo);
    win_read(gcl_reg(1, GCL_CHANGE_HI), hi);
    s_ns = ((longint'(hi & 'hFFFF) << 32) | longint'(unsigned'(lo))) * NS_PER_S + longint'(ns & 'h3FFF_FFFF);
    if (s_ns < s_lo || s_ns > s_hi || (s_ns - (PRESENT_S * NS_PER_S + 4321)) % list.cycle_ns != 0) begin
      tb_error($sformatf("change time after the set is %s, the model gives %s to %s", tod_text(s_ns),
                         tod_text(s_lo), tod_text(s_hi)));
      s_ns = s_lo;
    end
    zt_gcl_model_swap(1, s_ns);
    wait_tod(s_ns + list_cycles * list.cycle_ns);

    // back by one second, the running list is recomputed
    gcl_time_cmd(1 << 1 | 1 << 2, 1, 0);
    gcl_busy_after_set("back", 1);
    wait_tod(tod_at($realtime) + list_cycles * list.cycle_ns);

    // a set to a time before the base, where cycles continue backward
    gcl_time_cmd(1, PRESENT_S - 100, 123456);
    gcl_busy_after_set("before_base", 1);
    wait_sim(stop_ps);
    tb_drain(200000, 2 * int'(list.cycle_ns / 16) + 3000);
    gcl_results("gcl_tod_set", ci_span ? 60 : 200);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int value;
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_TX_OVERRUN), value);
      $display("MEASURE gcl_tod_set_tx_overrun_port%0d %0d", p, value);
    end
    tb_check_counters();
    $display("MEASURE gcl_tod_set_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // gcl_late_change
  // ===========================================================================

  // Changes whose base time is 1 to 24 us after the request, with the old list
  // saturated by long frames; each swaps at the first cycle start past the
  // bound and no frame of the old list reaches into the new one
  task automatic test_gcl_late_change();
    longint unsigned start = cycle;
    gcl_list         list;
    longint          s_ns;
    realtime         stop_ps;
    bit              ci_span = $test$plusargs("SPAN=ci");
    int              changes = ci_span ? 4 : 10;

    tb_budget(400000);
    gcl_setup();
    zt_model_set_lossy(6, 'h03);
    if (ci_span) begin
      apb_write(REG_QCFG + 4 * (8 * 6 + 0), 256 << 16);
      apb_write(REG_QCFG + 4 * (8 * 6 + 1), 256 << 16);
    end
    list = new();
    list.cycle_ns = 30000;
    list.add(8'hFF, 30000);
    gcl_program(6, list, tod_at($realtime) + 40000, s_ns);
    wait_tod(s_ns);
    stop_ps = $realtime + (ci_span ? 50000 : 150000) * CYCLE_PS;
    gcl_flood(0, 6, 0, stop_ps, 1400, 1518);
    gcl_flood(1, 6, 1, stop_ps, 1200, 1518);
    tb_wait_cycles(1000);

    for (int k = 0; k < changes; k++) begin
      list = new();
      list.cycle_ns = 20000 + 3000 * (k % 3);
      list.ext_ns = 1000 * (k % 4);
      list.add(8'h04, 6000);
      list.add(k % 2 ? 8'h01 : 8'h03, 14000 + 3000 * (k % 3));
      gcl_program(6, list, tod_at($realtime) + 1000 + 2500 * k, s_ns);
      wait_tod(s_ns + 3 * list.cycle_ns);
    end

    // all open again, so the rest of the traffic runs at line rate
    list = new();
    list.cycle_ns = 30000;
    list.add(8'hFF, 30000);
    gcl_program(6, list, tod_at($realtime) + 1000, s_ns);
    wait_sim(stop_ps);
    tb_drain(200000);
    gcl_results("gcl_late_change", ci_span ? 40 : 200);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE gcl_late_change_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // cbs_share
  // ===========================================================================

  // Wire time of a class over an interval, from the monitor's frames
  class share_listener extends zt_tx_listener;
    int      port;
    realtime from_ps;
    realtime to_ps;
    real     wire_ns [8];
    realtime longest_ps [8];
    function void observe(zt_tx_frame f);
      int cls;
      if (f.port != port || f.first_ps < from_ps || f.first_ps >= to_ps)
        return;
      if (f.data.size() < 16 || f.data[12] != 8'h81)
        return;
      cls = int'(f.data[14] >> 5);
      wire_ns[cls] += (f.data.size() + 20) * 8.0;
      if ((f.data.size() + 20) * LANE_PS > longest_ps[cls])
        longest_ps[cls] = (f.data.size() + 20) * LANE_PS;
    endfunction
  endclass

  task automatic cbs_check_share(input share_listener s, input int cls, input int slope, input real open_ns,
                                 input string label);
    real expect_ns = open_ns * real'(slope) / 65536.0;
    // one frame of the class and one lower-class frame by the specification,
    // and one more frame of the class for those cut by the ends of the span
    real tolerance = 2.0 * s.longest_ps[cls] / 1000.0 + (1518 + 20) * 8.0;
    $display("MEASURE cbs_share_%s_class%0d %0.4f (idleSlope %0.4f)", label, cls, s.wire_ns[cls] / open_ns,
             real'(slope) / 65536.0);
    if (s.wire_ns[cls] < expect_ns - tolerance || s.wire_ns[cls] > expect_ns + tolerance)
      tb_error($sformatf("%s: class %0d sent %0.0f ns of %0.0f ns, idleSlope gives %0.0f ns within %0.0f ns", label,
                         cls, s.wire_ns[cls], open_ns, expect_ns, tolerance));
  endtask

  task automatic test_cbs_share();
    longint unsigned start = cycle;
    share_listener   share = new();
    int              slopes [8] = '{0, 0, 0, 0, 0, 19661, 13107, 0};
    realtime         stop_ps;
    gcl_list         list = new();
    longint          s_ns;
    bit              ci_span = $test$plusargs("SPAN=ci");
    int              free_cycles = ci_span ? 40000 : 80000;
    int              gated_from = ci_span ? 2 : 10;
    int              gated_windows = ci_span ? 8 : 30;
    int              limit = ci_span ? 256 : 2047;

    tb_budget(1000000);
    gcl_setup();
    gcl_start('h40);
    // The CI span also caps the flooded queues, whose backlog sets the drain
    apb_write(REG_QCFG + 4 * (8 * 6 + 5), (limit << 16) | 128);
    apb_write(REG_QCFG + 4 * (8 * 6 + 6), (limit << 16) | 128);
    apb_write(REG_QCFG + 4 * (8 * 6 + 0), limit << 16);
    zt_model_set_lossy(6, 'hFF);
    gcl_set_cbs(6, 'h60, slopes);
    share.port = 6;
    add_tx_listener(share);

    // saturation without lists: class 6 at 20 %, class 5 at 30 %, class 0 fills
    stop_ps = $realtime + free_cycles * CYCLE_PS;
    gcl_flood(0, 6, 6, stop_ps, 64, 1518);
    gcl_flood(1, 6, 6, stop_ps, 64, 1518);
    gcl_flood(2, 6, 5, stop_ps, 64, 1518);
    gcl_flood(3, 6, 5, stop_ps, 64, 1518);
    gcl_flood(4, 6, 0, stop_ps, 1518, 1518);
    gcl_flood(5, 6, 0, stop_ps, 1518, 1518);
    share.from_ps = $realtime + (free_cycles / 8) * CYCLE_PS;
    share.to_ps = stop_ps - (free_cycles / 8) * CYCLE_PS;
    wait_sim(stop_ps);
    cbs_check_share(share, 6, slopes[6], (share.to_ps - share.from_ps) / 1000.0, "free");
    cbs_check_share(share, 5, slopes[5], (share.to_ps - share.from_ps) / 1000.0, "free");
    // A class shaped to 20 % idles for four of its frame times after each
    // frame, longer than the default quiet time of the drain.
    tb_drain(300000, 2 * 100000 / 16 + 3000);

    // class 5 gated half of every 100 us; its credit is held while closed
    list.cycle_ns = 100000;
    list.add(8'hDF, 50000);
    list.add(8'hFF, 50000);
    gcl_set_cbs(6, 'h60, slopes);
    gcl_program(6, list, tod_at($realtime) + 50000, s_ns);
    wait_tod(s_ns);
    share = new();
    share.port = 6;
    add_tx_listener(share);
    share.from_ps = sim_of(s_ns + longint'(gated_from) * 100000);
    share.to_ps = sim_of(s_ns + longint'(gated_from + gated_windows) * 100000);
    stop_ps = share.to_ps + 1000 * CYCLE_PS;
    gcl_flood(2, 6, 5, stop_ps, 64, 1518);
    gcl_flood(3, 6, 5, stop_ps, 64, 1518);
    gcl_flood(4, 6, 0, stop_ps, 1518, 1518);
    wait_sim(stop_ps);
    cbs_check_share(share, 5, slopes[5], gated_windows * 50000.0, "gated");
    tb_drain(300000, 2 * int'(list.cycle_ns / 16) + 3000);
    $display("MEASURE cbs_share_credit_bound_min_bytes %0.1f", gmon.credit_worst);
    gcl_results("cbs_share", ci_span ? 150 : 500);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE cbs_share_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // cbs_lower
  // ===========================================================================

  // A shaped class and a lower class on one egress port, each fed at line rate
  // from an ingress port of its own, so that both queues stay full
  class cbs_lower_case extends zt_tx_listener;
    string   label;
    int      port;
    int      shaped;
    int      lower;
    int      slope;
    int      shaped_src;
    int      lower_src;
    int      shaped_len [2];
    int      lower_len [2];
    int      shaped_limit;
    int      lower_limit;
    realtime from_ps;
    realtime to_ps;
    realtime open_from_ps [$];
    realtime open_to_ps [$];
    real     wire_ns [$];
    int      frames [8];
    int      depth_min [2] = '{32'h7FFF_FFFF, 32'h7FFF_FFFF};

    function new(string name, int egress, int shaped_class, int lower_class, int idle_slope, int shaped_from,
                 int lower_from, int shaped_lo, int shaped_hi, int lower_lo, int lower_hi, int shaped_cells,
                 int lower_cells);
      label = name;
      port = egress;
      shaped = shaped_class;
      lower = lower_class;
      slope = idle_slope;
      shaped_src = shaped_from;
      lower_src = lower_from;
      shaped_len = '{shaped_lo, shaped_hi};
      lower_len = '{lower_lo, lower_hi};
      shaped_limit = shaped_cells;
      lower_limit = lower_cells;
    endfunction

    // One frame of each class, each with its preamble, SFD and 12-byte gap
    function real tolerance_ns();
      return (shaped_len[1] + 20 + lower_len[1] + 20) * 8.0;
    endfunction

    function void observe(zt_tx_frame f);
      int      cls;
      realtime end_ps;
      if (f.port != port)
        return;
      cls = f.data.size() > 15 && f.data[12] == 8'h81 ? int'(f.data[14] >> 5) : 0;
      if (f.first_ps >= from_ps && f.first_ps < to_ps) begin
        frames[cls]++;
        if (zt_gcl_model_replay_frame(port, cls, to_fs(f.first_ps), f.data.size()) != 0)
          tb_error({label, ": ", zt_gcl_model_message()});
      end
      if (cls != shaped)
        return;
      end_ps = f.first_ps + (f.data.size() + 20) * LANE_PS;
      foreach (open_from_ps[i]) begin
        realtime a = f.first_ps > open_from_ps[i] ? f.first_ps : open_from_ps[i];
        realtime b = end_ps < open_to_ps[i] ? end_ps : open_to_ps[i];
        if (b > a)
          wire_ns[i] += (b - a) / 1000.0;
      end
    endfunction
  endclass

  // Queues, shaper and floods of one case
  task automatic cbs_lower_start(input cbs_lower_case c, input realtime settle_ps, input realtime stop_ps);
    int slopes [8] = '{default: 0};
    apb_write(REG_QCFG + 4 * (8 * c.port + c.shaped), c.shaped_limit << 16);
    apb_write(REG_QCFG + 4 * (8 * c.port + c.lower), c.lower_limit << 16);
    zt_model_set_lossy(c.port, (1 << c.shaped) | (1 << c.lower));
    slopes[c.shaped] = c.slope;
    gcl_set_cbs(c.port, 1 << c.shaped, slopes);
    // With MAX_SDU at the longest shaped frame the guard band holds the class
    // only for that length before a close, so the replay can judge more of
    // the lower frames
    gcl_set_max_sdu(c.port, c.shaped, c.shaped_len[1]);
    c.from_ps = $realtime + settle_ps;
    c.to_ps = stop_ps;
    add_tx_listener(c);
    gcl_flood(c.shaped_src, c.port, c.shaped, stop_ps, c.shaped_len[0], c.shaped_len[1]);
    gcl_flood(c.lower_src, c.port, c.lower, stop_ps, c.lower_len[0], c.lower_len[1]);
  endtask

  // Intervals of the window with the shaped gate open, and the replay from
  // the start of the window
  task automatic cbs_lower_window(input cbs_lower_case c);
    longint t = tod_at(c.from_ps);
    longint t_end = tod_at(c.to_ps);
    while (t < t_end) begin
      longint opened = zt_gcl_model_next_edge(c.port, c.shaped, t, 1);
      longint closed;
      if (opened < 0 || opened >= t_end)
        break;
      closed = zt_gcl_model_next_edge(c.port, c.shaped, opened, 0);
      if (closed < 0 || closed > t_end)
        closed = t_end;
      c.open_from_ps.push_back(opened == t ? c.from_ps : sim_of(opened));
      c.open_to_ps.push_back(closed == t_end ? c.to_ps : sim_of(closed));
      c.wire_ns.push_back(0.0);
      t = closed;
    end
    zt_gcl_model_replay_start(c.port, c.shaped, to_fs(c.from_ps));
  endtask

  // Both queues are read every 2 us of the window. The shaped queue must hold
  // three of its longest frames, or the replay, which takes the class as
  // waiting throughout, does not apply.
  task automatic cbs_lower_depth(input cbs_lower_case c);
    localparam int QDEPTH = 'h0600;
    fork
      begin
        wait_sim(c.from_ps);
        while ($realtime < c.to_ps) begin
          int depth [2];
          apb_read(QDEPTH + 4 * (8 * c.port + c.shaped), depth[0]);
          apb_read(QDEPTH + 4 * (8 * c.port + c.lower), depth[1]);
          for (int i = 0; i < 2; i++)
            if ((depth[i] & 'h1FFF) < c.depth_min[i])
              c.depth_min[i] = depth[i] & 'h1FFF;
          #2000000;
        end
      end
    join_none
  endtask

  task automatic cbs_lower_check(input cbs_lower_case c);
    int  shaped_frames, lower_frames, skipped;
    int  depth_need = 3 * ((c.shaped_len[1] + 63) / 64);
    real room = zt_gcl_model_replay_room(c.port, shaped_frames, lower_frames, skipped);
    real share = real'(c.slope) / 65536.0;
    real open_sum = 0.0;
    real wire_sum = 0.0;

    zt_gcl_model_replay_stop(c.port);
    foreach (c.wire_ns[i]) begin
      real open_ns = (c.open_to_ps[i] - c.open_from_ps[i]) / 1000.0;
      real expect_ns = open_ns * share;
      open_sum += open_ns;
      wire_sum += c.wire_ns[i];
      $display("MEASURE cbs_lower_%s_share_%0d %0.4f of %0.1f us (IDLE_SLOPE %0.4f, within %0.4f)", c.label, i,
               c.wire_ns[i] / open_ns, open_ns / 1000.0, share, c.tolerance_ns() / open_ns);
      if (c.wire_ns[i] < expect_ns - c.tolerance_ns() || c.wire_ns[i] > expect_ns + c.tolerance_ns())
        tb_error($sformatf({"%s: port %0d class %0d had %0.0f ns of wire in %0.0f ns of open gate, IDLE_SLOPE ",
                            "gives %0.0f ns within %0.0f ns (share %0.4f, expected %0.4f)"}, c.label, c.port,
                           c.shaped, c.wire_ns[i], open_ns, expect_ns, c.tolerance_ns(), c.wire_ns[i] / open_ns,
                           share));
    end
    if (open_sum < 50000.0)
      tb_error($sformatf("%s: the shaped gate was open for %0.0f ns of the window, at least 50 us expected", c.label,
                         open_sum));
    $display("MEASURE cbs_lower_%s_share %0.4f (IDLE_SLOPE %0.4f)", c.label, wire_sum / open_sum, share);
    $display("MEASURE cbs_lower_%s_frames class %0d %0d, class %0d %0d, judged %0d, skipped at gate edges %0d",
             c.label, c.shaped, c.frames[c.shaped], c.lower, c.frames[c.lower], lower_frames, skipped);
    $display("MEASURE cbs_lower_%s_credit_room_bytes %0.1f", c.label, room);
    $display("MEASURE cbs_lower_%s_min_qdepth_cells %0d %0d", c.label, c.depth_min[0], c.depth_min[1]);
    if (shaped_frames < 10 || lower_frames < 5)
      tb_error($sformatf("%s: the replay took %0d frames of class %0d and judged %0d lower frames, too few", c.label,
                         shaped_frames, c.shaped, lower_frames));
    if (c.depth_min[0] < depth_need)
      tb_error($sformatf("%s: queue of port %0d class %0d held %0d cells in the window, %0d needed for a backlog",
                         c.label, c.port, c.shaped, c.depth_min[0], depth_need));
    if (c.depth_min[1] == 0)
      tb_error($sformatf("%s: queue of port %0d class %0d ran empty in the window", c.label, c.port, c.lower));
  endtask

  // The window runs from 40 us after the floods start, when both queues are
  // full, to the end of the floods
  task automatic cbs_lower_phase(input cbs_lower_case cases [$], input int span_cycles, input int quiet_cycles);
    realtime stop_ps = $realtime + span_cycles * CYCLE_PS;
    foreach (cases[i]) begin
      cbs_lower_start(cases[i], 40.0e6, stop_ps);
      cbs_lower_window(cases[i]);
      cbs_lower_depth(cases[i]);
    end
    wait_sim(stop_ps);
    tb_wait_cycles(4);
    foreach (cases[i])
      cbs_lower_check(cases[i]);
    tb_drain(80000, quiet_cycles);
  endtask

  // A class shaped below its share of a saturated port, against a lower class
  // that always has frames. The first phase has no lists: 64-byte frames
  // against 1,518-byte frames, and 64 to 300 bytes in both classes. In the
  // second the shaped class's gate closes for 30 us of every 100 us.
  task automatic test_cbs_lower();
    longint unsigned start = cycle;
    cbs_lower_case   cases [$];
    cbs_lower_case   short_long, equal, gated, other;
    gcl_list         list = new();
    longint          s_ns;
    int              span_cycles = 18750;

    tb_budget(300000);
    gcl_setup();
    gcl_start('h4D);

    // IDLE_SLOPE of 0.2693, 0.5239, 0.3300 and 0.2200 of the line
    short_long = new("short_long", 0, 3, 2, 17649, 1, 2, 64, 64, 1518, 1518, 40, 400);
    equal = new("equal", 3, 5, 1, 34334, 4, 5, 64, 300, 64, 300, 200, 400);
    cases = '{short_long, equal};
    cbs_lower_phase(cases, span_cycles, 3000);

    list.cycle_ns = 100000;
    list.add(8'hFF, 70000);
    list.add(8'hEF, 30000);
    gcl_program(6, list, tod_at($realtime) + 50000, s_ns);
    wait_tod(s_ns);
    gated = new("gated", 6, 4, 2, 21627, 7, 1, 64, 64, 1518, 1518, 40, 400);
    other = new("other_port", 2, 1, 0, 14418, 3, 4, 64, 64, 1518, 1518, 40, 400);
    cases = '{gated, other};
    cbs_lower_phase(cases, span_cycles, 2 * int'(list.cycle_ns / 16) + 3000);

    $display("MEASURE cbs_lower_credit_bound_min_bytes %0.1f", gmon.credit_worst);
    gcl_results("cbs_lower", 300);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE cbs_lower_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // qmaxsdu_trunc
  // ===========================================================================

  task automatic test_qmaxsdu_trunc();
    longint unsigned start = cycle;
    int              lengths [8] = '{64, 300, 499, 500, 501, 1000, 1518, 777};
    int              truncated = 0;
    int              value;

    tb_budget(150000);
    gcl_setup();
    gcl_set_max_sdu(4, 3, 500);
    gcl_set_max_sdu(4, 5, 64);
    foreach (lengths[i]) begin
      gcl_send(i % 4, 4, 3, lengths[i], 40);
      gcl_send(5, 4, 5, lengths[i], 40);
      gcl_send(6, 4, 2, lengths[i], 40);
      if (lengths[i] > 500)
        truncated++;
      if (lengths[i] > 64)
        truncated++;
    end
    tb_drain();
    apb_read(port_reg(4, PR_COUNTER + 4 * CNT_TX_TRUNC), value);
    if (value != truncated)
      tb_error($sformatf("TX_TRUNC of port 4 is %0d, %0d frames exceed queueMaxSDU", value, truncated));
    if (sb.seen_bad_fcs[4] != truncated)
      tb_error($sformatf("port 4 sent %0d frames with a bad FCS, %0d truncated", sb.seen_bad_fcs[4], truncated));
    gcl_results("qmaxsdu_trunc", 24);
    tb_check_counters();
    $display("MEASURE qmaxsdu_trunc_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_gcl_test(input string name, output bit found);
    void'($value$plusargs("ERROR_LIMIT=%d", tb_error_print_limit));
    found = 1'b1;
    case (name)
      "sp_order":           test_sp_order();
      "latency_gated":      test_latency_gated();
      "gcl_edges":          test_gcl_edges();
      "gcl_swap_mid_frame": test_gcl_swap_mid_frame();
      "gcl_base_past":      test_gcl_base_past();
      "gcl_cte":            test_gcl_cte();
      "gcl_short_entries":  test_gcl_short_entries();
      "gcl_tod_set":        test_gcl_tod_set();
      "gcl_late_change":    test_gcl_late_change();
      "cbs_share":          test_cbs_share();
      "cbs_lower":          test_cbs_lower();
      "qmaxsdu_trunc":      test_qmaxsdu_trunc();
      default:              found = 1'b0;
    endcase
  endtask
