// =============================================================================
// zt_tb_tests_mix.svh : host lookup and runt tests of the stream filters
// =============================================================================

  // ===========================================================================
  // Streams
  // ===========================================================================

  localparam int MIX_SHUT_GATE = 31;
  localparam int MIX_RED_METER = 255;
  localparam int MIX_GREEN_CIR = 'hFFFF;
  localparam int MIX_GREEN_CBS = 100000;
  localparam int MIX_PCP       = 2;

  // Filter variants: open, shut gate, the meter that never has a token, and a
  // class that the frames do not carry
  localparam int MIX_OPEN      = 0;
  localparam int MIX_SHUT      = 1;
  localparam int MIX_RED       = 2;
  localparam int MIX_MISS      = 3;

  function automatic bit [47:0] mix_mac(int handle);
    return {8'h02, 8'h00, 8'hB7, 8'h00, 8'h00, 8'(handle)};
  endfunction

  // Filter of a stream handle with its own gate and meter, or the variant's
  task automatic mix_filter(input int handle, input int variant);
    int gate = variant == MIX_SHUT ? MIX_SHUT_GATE : handle % MIX_SHUT_GATE;
    int meter = variant == MIX_RED ? MIX_RED_METER : handle;
    psf_filter(handle, variant != MIX_MISS, 7, gate, 1'b1, meter);
    if (variant != MIX_RED)
      psf_meter(handle, MIX_GREEN_CIR, 0, MIX_GREEN_CBS, 0);
  endtask

  task automatic mix_psf_start();
    int status;
    int polls = 0;
    do begin
      win_read(PSF_BASE + PSF_STATUS, status);
      polls++;
    end while (!status[0] && polls < 100);
    if (!status[0])
      tb_error("stream filter STATUS.INIT_DONE never set");
    psf_meter(MIX_RED_METER, 0, 0, 0, 0);
    psf_gates(~(1 << MIX_SHUT_GATE));
  endtask

  // Runt of 20 to 63 bytes with its own FCS, at the least gap and preamble
  // that the MAC accepts, so that it is looked up and takes no decision
  task automatic mix_runt(input int port, input bit [47:0] da, input int seq);
    zt_rx_frame f = new();
    bytes_t     full = make_frame(da, station_mac(port, 0), 64, 1, MIX_PCP, seq);
    f.port = port;
    f.data = new[$urandom_range(20, 63) - 4](full);
    fcs_append(f.data);
    f.gap_beats = 1;
    f.preamble_len = 2;
    f.lane = $urandom_range(0, 1);
    phy_send(f);
  endtask

  // Counters of every filter in use, the drops of every port, no copy
  // refused, and every cell back once idle
  task automatic mix_check(input string label, input int handles [$]);
    int value;
    foreach (handles[i])
      psf_check_counters(handles[i], label);
    for (int p = 0; p <= HOST; p++)
      psf_check_drops(p);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
      if (value != 0)
        tb_error($sformatf("%s: DROP_NO_CELL of port %0d is %0d, no copy may be refused", label, p, value));
    end
    tb_check_counters();
    tb_wait_cycles(2000);
    rel_check_idle($sformatf("%s_idle", label));
  endtask

  // ===========================================================================
  // host_lookup_mix
  // ===========================================================================

  // The host sends frames with and without a lookup, mixed, of six streams
  // that the stream filters identify and meter. A frame without a lookup is
  // sent to one of those same addresses and must pass unfiltered. Every MAC
  // port sends 64 to 96-byte frames of two identified, metered streams at the
  // least gap, each followed by one or two runts that name four other
  // streams of the port in turn, so that the runts of a lane name more
  // streams than its four slots hold. Every filter keeps its entry for the
  // whole run, so each outcome is certain.

  localparam int HLM_HOST_HANDLE = 64;
  localparam int HLM_HOST_COUNT  = 6;
  localparam int HLM_MAC_HANDLE  = 80;
  localparam int HLM_PER_PORT    = 6;
  localparam int HLM_RUNT_COUNT  = 4;
  localparam int HLM_HOST_VARIANT [HLM_HOST_COUNT] = '{MIX_OPEN, MIX_SHUT, MIX_RED, MIX_OPEN, MIX_MISS, MIX_OPEN};

  // The traffic loops stop on this flag, kept out of the task for the reason
  // given at dresp_stop
  bit hlm_stop;

  int hlm_frames [NUM_PORTS];
  int hlm_runts  [NUM_PORTS];
  int hlm_host   [2];

  // Handles of port p: two streams of frames, then four of runts
  function automatic int hlm_handle(int p, int k);
    return HLM_MAC_HANDLE + HLM_PER_PORT * p + k;
  endfunction

  function automatic int hlm_mac_dest(int p, int k);
    return k < 2 ? (p + 1 + k) % NUM_PORTS : (p + 3) % NUM_PORTS;
  endfunction

  function automatic int hlm_host_dest(int s);
    return (3 * s + 1) % NUM_PORTS;
  endfunction

  task automatic hlm_mac_traffic(input int p);
    zt_rx_frame prev = null;
    int         token;
    int         n = 0;
    int         r = 0;
    while (!hlm_stop) begin
      zt_rx_frame f = new();
      f.port = p;
      f.data = make_frame(mix_mac(hlm_handle(p, n % 2)), station_mac(p, 0), $urandom_range(64, 96), 1, MIX_PCP, n);
      f.gap_beats = 1;
      f.preamble_len = 2;
      f.lane = $urandom_range(0, 1);
      f.done = new();
      phy_send(f);
      hlm_frames[p]++;
      repeat ($urandom_range(1, 2)) begin
        mix_runt(p, mix_mac(hlm_handle(p, 2 + r % HLM_RUNT_COUNT)), r);
        hlm_runts[p]++;
        r++;
      end
      if (prev != null)
        prev.done.get(token);
      prev = f;
      n++;
    end
    if (prev != null)
      prev.done.get(token);
  endtask

  // Four in ten host frames go direct, the others are looked up. Half follow
  // the frame before back to back.
  task automatic hlm_host_traffic();
    zt_host_frame prev = null;
    int           token;
    int           n = 0;
    while (!hlm_stop) begin
      zt_host_frame h = new();
      int           s = $urandom_range(0, HLM_HOST_COUNT - 1);
      h.data = host_body(mix_mac(HLM_HOST_HANDLE + s), station_mac(HOST, 1), $urandom_range(60, 250), 1, MIX_PCP);
      h.lookup = $urandom_range(0, 9) >= 4;
      if (!h.lookup) begin
        h.port_mask = 1 << $urandom_range(0, NUM_PORTS - 1);
        h.tc = MIX_PCP;
      end
      h.gap_cycles = $urandom_range(0, 1) ? 0 : $urandom_range(20, 60);
      h.done = new();
      host_send(h);
      hlm_host[h.lookup]++;
      if (prev != null)
        prev.done.get(token);
      prev = h;
      n++;
    end
    if (prev != null)
      prev.done.get(token);
  endtask

  task automatic test_host_lookup_mix();
    longint unsigned start = cycle;
    int              cycles = 12000;
    int              handles [$];
    int              passed = 0;
    int              host_passed = 0;
    int              sure_gate = 0;
    int              sure_meter = 0;
    int              runts = 0;

    void'($value$plusargs("MIX_CYCLES=%d", cycles));
    tb_budget(cycles + 200000);
    hlm_stop = 1'b0;
    psf_setup();
    mix_psf_start();
    for (int s = 0; s < HLM_HOST_COUNT; s++) begin
      psf_stream(mix_mac(HLM_HOST_HANDLE + s), 1, 1 << hlm_host_dest(s), HLM_HOST_HANDLE + s);
      mix_filter(HLM_HOST_HANDLE + s, HLM_HOST_VARIANT[s]);
      handles.push_back(HLM_HOST_HANDLE + s);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < HLM_PER_PORT; k++) begin
        psf_stream(mix_mac(hlm_handle(p, k)), 1, 1 << hlm_mac_dest(p, k), hlm_handle(p, k));
        mix_filter(hlm_handle(p, k), k == 1 ? p % 4 : MIX_OPEN);
        handles.push_back(hlm_handle(p, k));
      end
      hlm_frames[p] = 0;
      hlm_runts[p] = 0;
    end
    hlm_host = '{0, 0};
    rel_check_idle("host_lookup_mix_start");

    for (int p = 0; p < NUM_PORTS; p++)
      fork
        automatic int port = p;
        hlm_mac_traffic(port);
      join_none
    fork
      hlm_host_traffic();
    join_none
    tb_wait_cycles(cycles);
    hlm_stop = 1'b1;
    tb_drain(100000);

    for (int s = 0; s < HLM_HOST_COUNT; s++) begin
      int lo, hi;
      zt_psf_model_counter_range(HLM_HOST_HANDLE + s, 1, lo, hi);
      host_passed += lo;
    end
    foreach (handles[i]) begin
      int lo, hi;
      zt_psf_model_counter_range(handles[i], 1, lo, hi);
      passed += lo;
    end
    for (int p = 0; p <= HOST; p++) begin
      int sgate, meter, sdu;
      zt_psf_model_drops(p, sgate, meter, sdu);
      sure_gate += sgate & 'hFFFF;
      sure_meter += meter & 'hFFFF;
      if (p < NUM_PORTS)
        runts += hlm_runts[p];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int value;
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_RX_RUNT), value);
      if (value != hlm_runts[p])
        tb_error($sformatf("port %0d: %0d runts sent, RX_RUNT is %0d", p, hlm_runts[p], value));
    end
    mix_check("host_lookup_mix", handles);

    $display("MEASURE host_lookup_mix_frames %0d runts %0d", hlm_frames.sum(), runts);
    $display("MEASURE host_lookup_mix_host looked_up %0d direct %0d", hlm_host[1], hlm_host[0]);
    $display("MEASURE host_lookup_mix_sure passing %0d host_passing %0d gate_drops %0d meter_drops %0d", passed,
             host_passed, sure_gate, sure_meter);
    if (hlm_host[0] == 0 || hlm_host[1] == 0 || host_passed == 0 || sure_gate == 0 || sure_meter == 0)
      tb_error("the run left no direct host frame, no looked-up host frame passed, or no frame surely stopped");
    $display("MEASURE host_lookup_mix_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // dresp_runt_wait
  // ===========================================================================

  // Each MAC port in turn is the grandmaster port. Ports 3 and 5 request, and
  // best-effort frames of 64 bytes from the other ports, whose MAX_LEN is 64,
  // hold the shared pool at or next to zero free cells (as dresp_pool_full).
  // The grandmaster port answers each Delay_Req with a padded IPv6 Delay_Resp
  // with a tag, right behind five runts of identified, metered streams of its
  // own, each a different one of six, at the least gap. The answer's stream is
  // identified and metered too, so that its decision needs a slot that the
  // runts' lookups compete for. The grandmaster port sends no best-effort
  // frame while it answers. The PTP class has a reserve on every port, and a
  // Delay_Resp may never be refused.

  localparam int DRW_REQUESTS     = 4;
  localparam int DRW_RUNTS        = 5;
  localparam int DRW_STREAMS      = 6;
  localparam int DRW_RUNT_HANDLE  = 100;
  localparam int DRW_RESP_HANDLE  = 160;
  localparam int DRW_PAD          = 400;

  bit drw_stop;
  bit drw_pause [NUM_PORTS];
  int drw_runts [NUM_PORTS];
  int drw_next  [NUM_PORTS];

  function automatic int drw_handle(int p, int k);
    return DRW_RUNT_HANDLE + DRW_STREAMS * p + k;
  endfunction

  function automatic bit drw_requester(int p);
    return p == 3 || p == 5;
  endfunction

  function automatic int drw_reserve(int p);
    return drw_requester(p) ? 120 : 72;
  endfunction

  // Best effort of class 0 to the requesters until the flag is set
  task automatic drw_congest(input int src);
    int n = 0;
    while (!drw_stop) begin
      zt_rx_frame f;
      int         token;
      if (drw_pause[src]) begin
        @(posedge clk);
        continue;
      end
      f = new();
      f.port = src;
      f.data = ptp_da_mac_frame(src, (n + src) % 2 ? 5 : 3, 64, n);
      f.gap_beats = 6;
      f.done = new();
      phy_send(f);
      f.done.get(token);
      n++;
    end
  endtask

  // Answers every Delay_Req that leaves the grandmaster port, until its port
  // is set to -1
  task automatic drw_serve(zt_ts_responder r);
    int p = r.port;
    while (r.port >= 0) begin
      zt_tx_frame request;
      zt_rx_frame f;
      zt_ptp_msg  msg;
      int         requester;
      if (r.requests.size() == 0) begin
        @(posedge clk);
        continue;
      end
      request = r.requests.pop_front();
      msg = ptp_parse(request.data);
      requester = request.data[msg.offset + PTP_OFFSET_SOURCE + 5];
      for (int i = 0; i < DRW_RUNTS; i++) begin
        mix_runt(p, mix_mac(drw_handle(p, drw_next[p] % DRW_STREAMS)), drw_runts[p]);
        drw_next[p]++;
        drw_runts[p]++;
      end
      f = new();
      f.port = p;
      f.data = ts_delay_resp(request.data, "ipv6_vlan", requester, request.sfd_ps, DRW_PAD);
      f.gap_beats = 1;
      f.preamble_len = 2;
      f.lane = $urandom_range(0, 1);
      phy_send(f);
      r.sent.push_back(f);
      r.answered++;
    end
  endtask

  // One grandmaster port: its Delay_Req from the requesters, answered
  task automatic drw_round(input int gm, inout int requests, inout int answered);
    zt_ts_responder master = new(gm);
    int             count = 0;
    int             low;
    longint unsigned round_start = cycle;

    if (!drw_requester(gm)) begin
      drw_pause[gm] = 1'b1;
      while (rx_pending[gm] != 0)
        @(posedge clk);
      apb_write(port_reg(gm, PR_MAX_LEN), PTP_MAX_LEN);
    end
    tb_gm_port(gm);
    master.pad_to = DRW_PAD;
    add_tx_listener(master);
    fork
      drw_serve(master);
    join_none

    for (int k = 0; k < DRW_REQUESTS; k++)
      for (int p = 3; p <= 5; p += 2) begin
        zt_rx_frame f;
        int         seq = ptp_sequence[p];
        if (p == gm)
          continue;
        ts_send(p, ts_frame("ipv6_vlan", "delay_req", gm, seq, ts_clock_of(p, 9), p + 1),
                $urandom_range(200, 600), 0, f);
        ptp_sequence[p] = (seq + 1) & 'hFFFF;
        count++;
      end
    while (master.answered != count || master.requests.size() != 0) begin
      if (cycle - round_start > 60000) begin
        tb_error($sformatf("grandmaster port %0d: %0d of %0d Delay_Req answered", gm, master.answered, count));
        break;
      end
      @(posedge clk);
    end
    while (rx_pending[gm] != 0)
      @(posedge clk);
    tb_wait_cycles(2000);
    pool_read(POOL_REG_BUF_LOW, "BUF_LOW", low);
    $display("MEASURE dresp_runt_wait_gm%0d_answers %0d buf_low %0d", gm, master.answered, low);
    if (low != 0)
      tb_error($sformatf("grandmaster port %0d: BUF_LOW is %0d, the shared pool was not full while the answers arrived",
                         gm, low));
    master.port = -1;
    requests += count;
    answered += master.answered;

    if (!drw_requester(gm)) begin
      apb_write(port_reg(gm, PR_MAX_LEN), 64);
      drw_pause[gm] = 1'b0;
    end
  endtask

  task automatic test_dresp_runt_wait();
    longint unsigned start = cycle;
    int              handles [$];
    int              requests = 0;
    int              answered = 0;
    int              count, value, free_count, low;
    int              runts = 0;
    int              waited = 0;

    tb_budget(600000);
    drw_stop = 1'b0;
    ptp_pcap("dresp_runt_wait");
    ts_setup(MODE_TWO_STEP, 100.0);
    mix_psf_start();
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(REG_QCFG + 4 * (8 * p + PTP_CLASS), (2047 << 16) | drw_reserve(p));
      drw_pause[p] = 1'b0;
      drw_runts[p] = 0;
      drw_next[p] = p;
      for (int k = 0; k < DRW_STREAMS; k++) begin
        psf_stream(mix_mac(drw_handle(p, k)), 1, 1 << ((p + 1 + k) % NUM_PORTS), drw_handle(p, k));
        mix_filter(drw_handle(p, k), MIX_OPEN);
        handles.push_back(drw_handle(p, k));
      end
      if (!drw_requester(p)) begin
        apb_write(port_reg(p, PR_VLAN), 1);
        apb_write(port_reg(p, PR_MAX_LEN), 64);
      end
    end
    for (int p = 3; p <= 5; p += 2) begin
      psf_stream({8'h02, 8'h5A, 8'h54, 8'h00, 8'h00, 8'(p)}, PTP_VID, 1 << p, DRW_RESP_HANDLE + p);
      mix_filter(DRW_RESP_HANDLE + p, MIX_OPEN);
      handles.push_back(DRW_RESP_HANDLE + p);
      zt_model_set_lossy(p, 'h01);
    end

    for (int p = 0; p < NUM_PORTS; p++)
      if (!drw_requester(p))
        fork
          automatic int src = p;
          drw_congest(src);
        join_none

    // The pool fills within about 15,000 cycles
    do begin
      tb_wait_cycles(500);
      waited += 500;
      pool_read(POOL_REG_BUF_FREE, "BUF_FREE", free_count);
    end while (free_count != 0 && waited < 40000);
    pool_read(POOL_REG_BUF_LOW, "BUF_LOW", low);
    $display("MEASURE dresp_runt_wait_congested_cycles %0d buf_free %0d buf_low %0d", waited, free_count, low);
    if (low != 0)
      tb_error($sformatf("BUF_LOW is %0d after %0d cycles of congestion, the shared pool never filled", low, waited));

    for (int gm = 0; gm < NUM_PORTS; gm++)
      drw_round(gm, requests, answered);
    tb_gm_port(TS_GM_PORT);
    drw_stop = 1'b1;
    tb_drain(200000);

    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_RX_RUNT), value);
      runts += drw_runts[p];
      if (value != drw_runts[p])
        tb_error($sformatf("port %0d: %0d runts sent, RX_RUNT is %0d", p, drw_runts[p], value));
      apb_read(port_reg(p, PR_COUNTER + 4 * (CNT_DROP_CLASS + PTP_CLASS)), value);
      if (value != 0)
        tb_error($sformatf("port %0d: %0d copies of the PTP class refused", p, value));
    end
    $display("MEASURE dresp_runt_wait_runts %0d", runts);
    $display("MEASURE dresp_runt_wait_answered %0d of %0d Delay_Req", answered, requests);
    ts_results("dresp_runt_wait", answered, 1'b0, count);
    if (answered != requests || requests != 14 * DRW_REQUESTS)
      tb_error($sformatf("%0d Delay_Req sent, %0d answered, %0d planned", requests, answered, 14 * DRW_REQUESTS));
    if (count != answered)
      tb_error($sformatf("%0d Delay_Resp corrected, %0d sent", count, answered));
    ts_check_occupancy("dresp_runt_wait_end");
    ts_check_counters();

    // Best-effort copies to the requesters may be refused, so only their
    // DROP_NO_CELL is left out
    foreach (handles[i])
      psf_check_counters(handles[i], "dresp_runt_wait");
    for (int p = 0; p <= HOST; p++)
      psf_check_drops(p);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
      if (value != 0 && !drw_requester(p))
        tb_error($sformatf("DROP_NO_CELL of port %0d is %0d, only the requesters' best effort may be refused", p,
                           value));
    end
    tb_check_counters();
    tb_wait_cycles(2000);
    rel_check_idle("dresp_runt_wait_idle");
    ptp_pcap_done();
    ptp_cycles("dresp_runt_wait", start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_mix_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "host_lookup_mix": test_host_lookup_mix();
      "dresp_runt_wait": test_dresp_runt_wait();
      default:           found = 1'b0;
    endcase
  endtask
