// =============================================================================
// zt_tb_tests_ts.svh : two-step table tests
// =============================================================================

  // ===========================================================================
  // Model imports
  // ===========================================================================

  import "DPI-C" function void zt_ts_enable(input int on);
  import "DPI-C" function void zt_ts_lookahead(input longint time_fs);
  import "DPI-C" function void zt_ts_gm_port(input int port);
  import "DPI-C" function int zt_ts_set_of(input int is_dreq, input int domain,
                                           input byte unsigned port_id[10], input int seq_id,
                                           input int port);
  import "DPI-C" function void zt_ts_stats(output int count, output real max_ns, output real mean_ns,
                                           output real stamp_ns, output real residence_ns,
                                           output int hits, output int misses);
  import "DPI-C" function void zt_ts_stats_clear();
  import "DPI-C" function int zt_ts_undecided();
  import "DPI-C" function void zt_ts_counter(input int kind, input int port, input longint time_fs,
                                             output int lo, output int hi);
  import "DPI-C" function int zt_ts_occupancy(input longint time_fs, output int lo, output int hi);
  import "DPI-C" function int zt_ts_entry(input int set, input int way, output int valid,
                                          output int is_dreq, output int port, output int domain,
                                          output int seq_id, output longint value);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int TS_REG_CTRL       = 'h5000;
  localparam int TS_REG_AGE_TICK   = 'h5004;
  localparam int TS_REG_OCCUPANCY  = 'h5008;
  localparam int TS_REG_EPOCH      = 'h500C;
  localparam int TS_REG_CMD        = 'h5010;
  localparam int TS_REG_ENTRY      = 'h5014;
  localparam int TS_REG_SEQ_ID     = 'h5018;
  localparam int TS_REG_VALUE_LO   = 'h5028;

  localparam int TS_CNT_MISS       = 15;
  localparam int TS_GCNT_SET_FULL  = 3;
  localparam int TS_GCNT_AGED      = 4;

  localparam int TS_KIND_MISS      = 0;
  localparam int TS_KIND_SET_FULL  = 1;
  localparam int TS_KIND_AGED      = 2;

  localparam int TS_GM_PORT        = 1;
  localparam int TS_REG_BUF_LOW    = 'h0044;

  localparam int PTP_OFFSET_DOMAIN = 4;
  localparam int PTP_OFFSET_SOURCE = 20;
  localparam int PTP_OFFSET_REQ    = 44;

  int ts_pairs_sent;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // TC_MODE also holds RR_AUTO and GM_PORT, which every mode write keeps
  int tc_gm_port;
  bit tc_rr_auto;
  int tc_mode_bits;

  task automatic tb_tc_mode(input int mode);
    tc_mode_bits = mode & 'h3;
    apb_write(REG_TC_MODE, tc_mode_bits | (tc_rr_auto ? TC_RR_AUTO : 0) | (tc_gm_port << TC_GM_PORT_SHIFT));
  endtask

  task automatic tb_gm_port(input int port, input bit rr_auto = 1'b0);
    tc_gm_port = port;
    tc_rr_auto = rr_auto;
    zt_ts_gm_port(port);
    tb_tc_mode(tc_mode_bits);
  endtask

  // Two-step prediction on, grandmaster port set, aging as at reset
  task automatic ts_setup(input int mode, input real ppm);
    ptp_setup(mode, ppm);
    tc_mode_bits = mode;
    zt_ts_enable(1);
    zt_ts_lookahead(64'd3000000000000);
    zt_ts_stats_clear();
    tb_gm_port(TS_GM_PORT);
    ts_pairs_sent = 0;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic bit [63:0] ts_clock_of(int port, int station);
    return {8'h02, 8'h5A, 8'h54, 8'hFF, 8'hFE, 8'(port), 8'(station >> 8), 8'(station)};
  endfunction

  // Template with sourcePortIdentity and domain set, so that Sync and
  // Follow_Up templates share one key
  function automatic bytes_t ts_frame(string encap, string name, int da_index, int sequence_id,
                                      bit [63:0] clock, int port_number, int domain = 0,
                                      int pad_to = 0, bit bad_fcs = 1'b0);
    bytes_t    data = ptp_frame(encap, name, da_index, sequence_id, port_number,
                                longint'({$urandom, $urandom}) >>> 24, 1'b0, pad_to);
    zt_ptp_msg msg = ptp_parse(data);
    for (int i = 0; i < 8; i++)
      data[msg.offset + PTP_OFFSET_SOURCE + i] = clock[63 - 8 * i -: 8];
    data[msg.offset + PTP_OFFSET_DOMAIN] = 8'(domain);
    ptp_refresh(data, bad_fcs);
    return data;
  endfunction

  // Delay_Resp to a Delay_Req as it left, requestingPortIdentity copied
  function automatic bytes_t ts_delay_resp(input bytes_t request, input string encap,
                                           input int da_index, input realtime t4_ps,
                                           input int pad_to = 0);
    zt_ptp_msg msg = ptp_parse(request);
    bytes_t    data;
    zt_ptp_msg resp;
    longint    fraction;
    data = ts_frame(encap, "delay_resp", da_index, msg.sequence_id, ts_clock_of(TS_GM_PORT, 0), 1,
                    request[msg.offset + PTP_OFFSET_DOMAIN], pad_to);
    resp = ptp_parse(data);
    for (int i = 0; i < 10; i++)
      data[resp.offset + PTP_OFFSET_REQ + i] = request[msg.offset + PTP_OFFSET_SOURCE + i];
    ptp_put_timestamp(data, resp.offset + BODY_OFFSET, t4_ps, fraction);
    ptp_refresh(data);
    return data;
  endfunction

  task automatic ts_send(input int src, input bytes_t data, input int gap_beats = 6,
                         input int hints = 0, output zt_rx_frame f);
    f = new();
    f.port = src;
    f.data = data;
    f.gap_beats = gap_beats;
    f.lane = $urandom_range(0, 1);
    f.hints = hints;
    phy_send(f);
  endtask

  // One Sync with twoStepFlag and its Follow_Up, queued back to back
  task automatic ts_pair(input int src, input int da_index, input string encap, input int gap_beats,
                         input int pad_to = 0, input int hints = 0);
    zt_rx_frame f;
    bit [63:0]  clock = ts_clock_of(src, 1);
    int         seq = ptp_sequence[src];
    ts_send(src, ts_frame(encap, "sync_two_step", da_index, seq, clock, src + 1), gap_beats, 0, f);
    ts_send(src, ts_frame(encap, "follow_up", da_index, seq, clock, src + 1, 0, pad_to), 6, hints, f);
    ptp_sequence[src] = (seq + 1) & 'hFFFF;
    ts_pairs_sent++;
  endtask

  // ===========================================================================
  // Grandmaster side: answers every Delay_Req that leaves its port
  // ===========================================================================

  // The answer keeps the request's encapsulation and goes to the requester's
  // port, whose number the testbench puts into byte 5 of every clockIdentity,
  // or is flooded
  class zt_ts_responder extends zt_tx_listener;
    int          port;
    bit          flood;
    bit          hold;
    int          pad_to;
    zt_tx_frame  requests [$];
    zt_rx_frame  sent [$];
    int unsigned answered;

    function new(int port, bit flood = 1'b0);
      this.port  = port;
      this.flood = flood;
    endfunction

    virtual function void observe(zt_tx_frame f);
      zt_ptp_msg msg;
      if (f.port != port)
        return;
      msg = ptp_parse(f.data);
      if (msg.found && msg.msg_type == MSG_DELAY_REQ)
        requests.push_back(f);
    endfunction
  endclass

  function automatic string ts_encap_name(zt_ptp_msg msg);
    case (msg.encap)
      2:       return msg.vlan ? "ipv4_vlan" : "ipv4";
      3:       return msg.vlan ? "ipv6_vlan" : "ipv6";
      default: return msg.vlan ? "vlan" : "l2";
    endcase
  endfunction

  task automatic ts_serve(zt_ts_responder r, input int gap_beats = 6);
    forever begin
      zt_tx_frame request;
      zt_rx_frame f;
      zt_ptp_msg  msg;
      int         requester;
      while (r.requests.size() == 0 || r.hold)
        @(posedge clk);
      request = r.requests.pop_front();
      msg = ptp_parse(request.data);
      requester = request.data[msg.offset + PTP_OFFSET_SOURCE + 5];
      ts_send(r.port, ts_delay_resp(request.data, ts_encap_name(msg), r.flood ? -1 : requester,
                                    request.sfd_ps, r.pad_to), gap_beats, 0, f);
      r.sent.push_back(f);
      r.answered++;
    end
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================

  task automatic ts_results(input string prefix, input int min_count, input bit check_mean,
                            output int count);
    int  hits, misses;
    real max_ns, mean_ns, stamp_ns, residence_ns;
    zt_ts_stats(count, max_ns, mean_ns, stamp_ns, residence_ns, hits, misses);
    $display("MEASURE %s_err_max_ns %0.3f", prefix, max_ns);
    $display("MEASURE %s_err_mean_ns %0.3f", prefix, mean_ns);
    $display("MEASURE %s_stamp_err_max_ns %0.3f", prefix, stamp_ns);
    $display("MEASURE %s_residence_max_us %0.3f", prefix, residence_ns / 1000.0);
    $display("MEASURE %s_corrected %0d", prefix, count);
    $display("MEASURE %s_unchanged %0d", prefix, misses);
    if (count < min_count)
      tb_error($sformatf("%s: %0d two-step corrections checked, %0d expected", prefix, count, min_count));
    if (max_ns > PTP_ERR_LIMIT_NS)
      tb_error($sformatf("%s: two-step correction error up to %0.3f ns", prefix, max_ns));
    if (check_mean && (mean_ns > PTP_MEAN_LIMIT_NS || mean_ns < -PTP_MEAN_LIMIT_NS))
      tb_error($sformatf("%s: mean two-step correction error %0.3f ns", prefix, mean_ns));
  endtask

  // TS_MISS of every port, TS_SET_FULL and TS_AGED against the model
  task automatic ts_check_counters();
    int value, lo, hi;
    for (int p = 0; p < NUM_PORTS; p++) begin
      zt_ts_counter(TS_KIND_MISS, p, to_fs($realtime), lo, hi);
      apb_read(port_reg(p, PR_COUNTER + 4 * TS_CNT_MISS), value);
      if (value < lo || value > hi)
        tb_error($sformatf("TS_MISS of port %0d is %0d, model expects %0d to %0d", p, value, lo, hi));
    end
    zt_ts_counter(TS_KIND_SET_FULL, 0, to_fs($realtime), lo, hi);
    apb_read(REG_GCOUNTER + 4 * TS_GCNT_SET_FULL, value);
    if (value < lo || value > hi)
      tb_error($sformatf("TS_SET_FULL is %0d, model expects %0d to %0d", value, lo, hi));
    zt_ts_counter(TS_KIND_AGED, 0, to_fs($realtime), lo, hi);
    apb_read(REG_GCOUNTER + 4 * TS_GCNT_AGED, value);
    if (value < lo || value > hi)
      tb_error($sformatf("TS_AGED is %0d, model expects %0d to %0d", value, lo, hi));
  endtask

  // Slack covers frames in flight, whose insert or lookup the model places
  // at the frame's end or start
  task automatic ts_check_occupancy(input string label, input int slack = 0);
    int value, lo, hi;
    void'(zt_ts_occupancy(to_fs($realtime), lo, hi));
    lo = lo > slack ? lo - slack : 0;
    hi += slack;
    apb_read(TS_REG_OCCUPANCY, value);
    value &= 'h1FF;
    $display("MEASURE %s_occupancy %0d (model %0d to %0d)", label, value, lo, hi);
    if (value < lo || value > hi)
      tb_error($sformatf("%s: TS_OCCUPANCY is %0d, model expects %0d to %0d", label, value, lo, hi));
  endtask

  // Every way of every set through TS_CMD, against the model's table
  task automatic ts_check_entries(input string label);
    int errors = 0;
    for (int set = 0; set < 64; set++)
      for (int way = 0; way < 4; way++) begin
        int     entry, seq, valid, is_dreq, port, domain, seq_model;
        longint value;
        apb_write(TS_REG_CMD, (set << 2) | way);
        apb_read(TS_REG_ENTRY, entry);
        void'(zt_ts_entry(set, way, valid, is_dreq, port, domain, seq_model, value));
        if (entry[0] != valid[0]) begin
          errors++;
          tb_error($sformatf("%s: set %0d way %0d VALID %0d, model %0d", label, set, way, entry[0], valid));
          continue;
        end
        if (!valid)
          continue;
        apb_read(TS_REG_SEQ_ID, seq);
        if (entry[1] != is_dreq[0] || entry[7:4] != port[3:0] || entry[15:8] != domain[7:0] ||
            seq[15:0] != seq_model[15:0]) begin
          errors++;
          tb_error($sformatf("%s: set %0d way %0d holds IS_DREQ %0d PORT %0d DOMAIN %0d SEQ %0d, model %0d %0d %0d %0d",
                             label, set, way, entry[1], entry[7:4], entry[15:8], seq[15:0], is_dreq, port,
                             domain, seq_model));
        end
      end
    $display("MEASURE %s_entry_mismatches %0d", label, errors);
  endtask

  // ===========================================================================
  // ts_accuracy
  // ===========================================================================

  // Sync and Follow_Up pairs from every port, Delay_Req toward the grandmaster
  // port and its Delay_Resp back, with two ports bursting a higher class into
  // one egress port so that residences reach about 1 ms
  int ts_answered;
  int ts_ports_done;

  task automatic ts_send_wait(input int src, input bytes_t data, input int gap_beats);
    zt_rx_frame f = new();
    int         token;
    f.port = src;
    f.data = data;
    f.gap_beats = gap_beats;
    f.lane = $urandom_range(0, 1);
    f.done = new();
    phy_send(f);
    f.done.get(token);
  endtask

  // Follow_Up and Delay_Resp copies sent, by the port of their event's
  // source, whose number the testbench puts into byte 5 of every clockIdentity
  class zt_ts_source_watch extends zt_tx_listener;
    int unsigned closed [NUM_PORTS];

    virtual function void observe(zt_tx_frame f);
      zt_ptp_msg msg = ptp_parse(f.data);
      if (!msg.found)
        return;
      if (msg.msg_type == MSG_FOLLOW_UP)
        closed[f.data[msg.offset + PTP_OFFSET_SOURCE + 5] % NUM_PORTS]++;
      else if (msg.msg_type == MSG_DELAY_RESP)
        closed[f.data[msg.offset + PTP_OFFSET_REQ + 5] % NUM_PORTS]++;
    endfunction
  endclass

  // No insert is refused while at most four sources hold live entries, each
  // within eight consecutive sequenceIds. A port sends its messages in batches
  // of eight from one source, its Syncs or its Delay_Req, and holds one of four
  // source tokens until the batch's last Follow_Up or Delay_Resp has left.
  localparam int TS_SOURCES     = 4;
  localparam int TS_BATCH       = 8;

  semaphore          ts_tokens;
  zt_ts_source_watch ts_watch;

  // Each port queues its next message only once the one before has been
  // received, so a Delay_Resp from the grandmaster waits behind at most one
  // pair. Queued up front, it would wait for the whole batch.
  task automatic ts_accuracy_port(input int p, input int mode, input int per_port);
    for (int k = 0; k < per_port; k += TS_BATCH) begin
      int          batch = per_port - k < TS_BATCH ? per_port - k : TS_BATCH;
      bit          requests = !(mode & MODE_P2P) && p != TS_GM_PORT && (k / TS_BATCH + p) % 4 == 0;
      int unsigned target = ts_watch.closed[p] + batch;
      ts_tokens.get(1);
      for (int i = k; i < k + batch; i++) begin
        int        dst = (p + 1 + (i + p) % 7) % NUM_PORTS;
        string     encap = PTP_ENCAPS[(i + 2 * p) % 6];
        int        seq = ptp_sequence[p];
        bit [63:0] clock = ts_clock_of(p, 1);
        if (requests) begin
          ts_send_wait(p, ts_frame(encap, "delay_req", TS_GM_PORT, seq, ts_clock_of(p, 2), p + 1),
                       $urandom_range(30, 160));
        end else begin
          zt_rx_frame f;
          ts_send(p, ts_frame(encap, "sync_two_step", dst, seq, clock, p + 1), $urandom_range(30, 160), 0, f);
          ts_send_wait(p, ts_frame(encap, "follow_up", dst, seq, clock, p + 1), 6);
          ts_pairs_sent++;
        end
        ptp_sequence[p] = (seq + 1) & 'hFFFF;
      end
      while (ts_watch.closed[p] < target)
        @(posedge clk);
      ts_tokens.put(1);
    end
    ts_ports_done++;
  endtask

  // Every copy is best effort here, PTP class included, so the bursts must
  // fit the shared pool of 1,922 cells (interface specification, section
  // 4.6). The two bursts into the congested port keep about 41 frames of 24
  // cells queued until the bursts toward the grandmaster port end, and the
  // PTP frames held behind them add about two cells a microsecond. The
  // bursts toward the grandmaster port are therefore kept short.
  localparam int TS_BURST_FRAMES    = 41;
  localparam int TS_GM_BURST_FRAMES = 10;

  task automatic ts_accuracy_phase(input int mode, input real ppm, input int messages, input int congested);
    int             per_port = (messages + NUM_PORTS - 1) / NUM_PORTS;
    int             source_a = (congested + 3) % NUM_PORTS;
    int             source_b = (congested + 5) % NUM_PORTS;
    int             refused_before[NUM_PORTS];
    int             refused;
    int             low;
    zt_ts_responder master = new(TS_GM_PORT);

    // A burst from the grandmaster port would hold every Delay_Resp behind
    // it, and the Delay_Req entries would fill the table
    if (source_a == TS_GM_PORT)
      source_a = (source_a + 1) % NUM_PORTS;
    if (source_b == TS_GM_PORT)
      source_b = (source_b + 1) % NUM_PORTS;

    // Refusals and the lowest free count of the phase
    for (int p = 0; p < NUM_PORTS; p++)
      ptp_counter(p, CNT_DROP_NO_CELL, refused_before[p]);
    apb_read(TS_REG_BUF_LOW, low);

    ptp_set_rate(ppm);
    tb_tc_mode(mode);
    add_tx_listener(master);
    fork
      ts_serve(master, 20);
    join_none

    ptp_burst(source_a, congested, TS_BURST_FRAMES);
    ptp_burst(source_b, congested, TS_BURST_FRAMES);
    if (congested != TS_GM_PORT) begin
      ptp_burst(source_a, TS_GM_PORT, TS_GM_BURST_FRAMES);
      ptp_burst(source_b, TS_GM_PORT, TS_GM_BURST_FRAMES);
    end

    ts_ports_done = 0;
    ts_tokens = new(TS_SOURCES);
    for (int p = 0; p < NUM_PORTS; p++)
      fork
        automatic int port = p;
        ts_accuracy_port(port, mode, per_port);
      join_none
    while (ts_ports_done != NUM_PORTS)
      @(posedge clk);
    tb_drain(200000);

    // A Delay_Req that left during the drain is answered in this mode
    // Polled, because a wait on a class member is evaluated before the
    // handle is set in one of the simulators
    while (master.requests.size() != 0)
      @(posedge clk);
    tb_drain(20000);
    disable fork;
    master.port = -1;
    ts_answered += master.answered;

    apb_read(TS_REG_BUF_LOW, low);
    $display("MEASURE ts_pool_low_congested%0d %0d", congested, low & 'hFFF);
    for (int p = 0; p < NUM_PORTS; p++) begin
      ptp_counter(p, CNT_DROP_NO_CELL, refused);
      if (refused != refused_before[p])
        tb_error($sformatf("port %0d refused %0d copies for want of cells with port %0d congested", p,
                           refused - refused_before[p], congested));
    end
  endtask

  task automatic test_ts_accuracy(input int messages);
    longint unsigned start = cycle;
    int  count_plus, count_minus, hits, misses, set_full, ts_miss, undecided;
    real max_plus, mean_plus, max_minus, mean_minus, stamp_ns, residence_plus, residence_minus;

    void'($value$plusargs("TS_MESSAGES=%d", messages));
    tb_budget(longint'(messages) * 90 + 400000);
    ptp_pcap("ts_accuracy");
    ts_setup(MODE_TWO_STEP, 100.0);
    ts_answered = 0;
    ts_watch = new();
    add_tx_listener(ts_watch);
    undecided = zt_ts_undecided();

    ts_accuracy_phase(MODE_TWO_STEP, 100.0, (messages + 3) / 4, 1);
    ts_accuracy_phase(MODE_TWO_STEP | MODE_P2P, 100.0, (messages + 3) / 4, 4);
    zt_ts_stats(count_plus, max_plus, mean_plus, stamp_ns, residence_plus, hits, misses);
    zt_ts_stats_clear();
    ts_accuracy_phase(MODE_TWO_STEP, -100.0, (messages + 3) / 4, 6);
    ts_accuracy_phase(MODE_TWO_STEP | MODE_P2P, -100.0, (messages + 3) / 4, 3);
    zt_ts_stats(count_minus, max_minus, mean_minus, stamp_ns, residence_minus, hits, misses);

    // Within that load no insert is refused, no copy is dropped on a miss and
    // the model decides every insert and lookup
    apb_read(REG_GCOUNTER + 4 * TS_GCNT_SET_FULL, set_full);
    ptp_counter_sum(TS_CNT_MISS, ts_miss);
    undecided = zt_ts_undecided() - undecided;
    $display("MEASURE ts_set_full %0d", set_full);
    $display("MEASURE ts_miss %0d", ts_miss);
    $display("MEASURE ts_undecided %0d", undecided);
    if (set_full != 0 || ts_miss != 0)
      tb_error($sformatf("TS_SET_FULL %0d and TS_MISS %0d within the load of section 9.3, both must be 0",
                         set_full, ts_miss));
    if (undecided != 0)
      tb_error($sformatf("the model left %0d two-step inserts or lookups undecided", undecided));

    $display("MEASURE ts_err_max_ns_plus100ppm %0.3f", max_plus);
    $display("MEASURE ts_err_mean_ns_plus100ppm %0.3f", mean_plus);
    $display("MEASURE ts_err_max_ns_minus100ppm %0.3f", max_minus);
    $display("MEASURE ts_err_mean_ns_minus100ppm %0.3f", mean_minus);
    $display("MEASURE ts_residence_max_us %0.3f", (residence_plus > residence_minus ? residence_plus :
                                                   residence_minus) / 1000.0);
    $display("MEASURE ts_corrected %0d", count_plus + count_minus);
    if (count_plus + count_minus != ts_pairs_sent + ts_answered)
      tb_error($sformatf("%0d Follow_Up and Delay_Resp corrected, %0d pairs and %0d Delay_Resp sent",
                         count_plus + count_minus, ts_pairs_sent, ts_answered));

    if (count_plus < messages / 2 || count_minus < messages / 2)
      tb_error($sformatf("%0d two-step corrections at +100 ppm and %0d at -100 ppm, %0d required at each",
                         count_plus, count_minus, messages / 2));
    if (max_plus > PTP_ERR_LIMIT_NS || max_minus > PTP_ERR_LIMIT_NS)
      tb_error("two-step correction error beyond 16 ns");
    if (mean_plus > PTP_MEAN_LIMIT_NS || mean_plus < -PTP_MEAN_LIMIT_NS)
      tb_error($sformatf("mean two-step correction error %0.3f ns at +100 ppm", mean_plus));
    if (mean_minus > PTP_MEAN_LIMIT_NS || mean_minus < -PTP_MEAN_LIMIT_NS)
      tb_error($sformatf("mean two-step correction error %0.3f ns at -100 ppm", mean_minus));
    if (residence_plus < 800000.0 || residence_minus < 800000.0)
      tb_error($sformatf("longest two-step residences %0.1f and %0.1f us, the stimulus must reach about 1 ms",
                         residence_plus / 1000.0, residence_minus / 1000.0));

    ts_check_occupancy("ts_accuracy_end");
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("ts_accuracy", start);
  endtask

  // ===========================================================================
  // ts_flood_dresp
  // ===========================================================================

  // The grandmaster on TS_GM_PORT floods its Delay_Resp; four slaves flood
  // their Delay_Req. Only the grandmaster port may hold entries, and each
  // Delay_Resp is looked up once, so every slave gets a corrected copy.
  task automatic test_ts_flood_dresp();
    longint unsigned start = cycle;
    int             slaves [4] = '{3, 5, 6, 0};
    int             count;
    zt_ts_responder master = new(TS_GM_PORT, 1'b1);

    tb_budget(600000);
    ptp_pcap("ts_flood_dresp");
    ts_setup(MODE_TWO_STEP, 100.0);
    add_tx_listener(master);
    fork
      ts_serve(master, 30);
    join_none

    for (int round = 0; round < 6; round++) begin
      string encap = PTP_ENCAPS[round];

      // Busy egress ports, the grandmaster's and every slave's
      ptp_burst(2, TS_GM_PORT, 6);
      ptp_burst(4, slaves[round % 4], 6);
      ptp_burst(7, slaves[(round + 1) % 4], 6);

      for (int k = 0; k < 6; k++)
        foreach (slaves[i]) begin
          zt_rx_frame f;
          int s = slaves[i];
          ts_send(s, ts_frame(encap, "delay_req", -1, 16 * round + k, ts_clock_of(s, 3), 1),
                  $urandom_range(20, 60), 0, f);
        end
      tb_wait_cycles(2000);
      ts_check_occupancy($sformatf("ts_flood_dresp_round%0d", round), 4);
      tb_drain(100000);
      ts_check_occupancy($sformatf("ts_flood_dresp_round%0d_end", round));
    end
    disable fork;
    master.port = -1;

    $display("MEASURE ts_flood_dresp_answered %0d", master.answered);
    ts_results("ts_flood_dresp", 7 * 6 * 6 * 4, 1'b0, count);
    if (count != 7 * master.answered)
      tb_error($sformatf("%0d Delay_Resp copies corrected, %0d flooded Delay_Resp sent to seven ports each",
                         count, master.answered));
    if (master.answered != 6 * 6 * 4)
      tb_error($sformatf("grandmaster answered %0d Delay_Req, %0d sent", master.answered, 6 * 6 * 4));
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("ts_flood_dresp", start);
  endtask

  // ===========================================================================
  // ts_mode_switch
  // ===========================================================================

  // Sync and Follow_Up with TC_MODE written in between, after the Sync's
  // decision and before the Follow_Up's. With resident set, bursts keep the
  // Sync queued across the write.
  task automatic ts_switch_pair(input int src, input int dst, input string encap, input int mode_before,
                                input int mode_after, input bit resident);
    zt_rx_frame f;
    bit [63:0]  clock = ts_clock_of(src, 4);
    int         seq = ptp_sequence[src];
    tb_tc_mode(mode_before);
    tb_wait_cycles(4);
    if (resident) begin
      ptp_burst((src + 2) % NUM_PORTS, dst, 3);
      tb_wait_cycles(200);
    end
    f = new();
    f.port = src;
    f.data = ts_frame(encap, "sync_two_step", dst, seq, clock, src + 1);
    phy_send_wait(f);
    tb_wait_cycles(8);
    tb_tc_mode(mode_after);
    tb_wait_cycles(4);
    f = new();
    f.port = src;
    f.data = ts_frame(encap, "follow_up", dst, seq, clock, src + 1);
    phy_send_wait(f);
    tb_wait_cycles(8);
    ptp_sequence[src] = (seq + 1) & 'hFFFF;
    if (!resident)
      tb_drain(20000);
  endtask

  task automatic ts_switch_dreq(input int src, input string encap, input int mode_before,
                                input int mode_after, zt_ts_responder master);
    zt_rx_frame f;
    int         answered = master.answered;
    tb_tc_mode(mode_before);
    tb_wait_cycles(4);
    master.hold = 1'b1;
    f = new();
    f.port = src;
    f.data = ts_frame(encap, "delay_req", TS_GM_PORT, ptp_sequence[src], ts_clock_of(src, 5), src + 1);
    ptp_sequence[src] = (ptp_sequence[src] + 1) & 'hFFFF;
    phy_send_wait(f);
    tb_drain(20000);
    tb_tc_mode(mode_after);
    tb_wait_cycles(4);
    master.hold = 1'b0;
    tb_drain(20000);
    if (master.answered != answered + 1)
      tb_error($sformatf("%s: the grandmaster port got no Delay_Req from port %0d", encap, src));
  endtask

  task automatic test_ts_mode_switch();
    longint unsigned start = cycle;
    int             count, hits, misses;
    real            max_ns, mean_ns, stamp_ns, residence_ns;
    int             miss_before, miss_after;
    zt_ts_responder master = new(TS_GM_PORT);
    zt_tb_gm        gm;
    zt_tb_slave     slave;

    tb_budget(500000);
    ptp_pcap("ts_mode_switch");
    ts_setup(MODE_TWO_STEP, -100.0);
    add_tx_listener(master);
    fork
      ts_serve(master, 20);
    join_none

    // Two-step to one-step: the recorded correction is still applied
    foreach (PTP_ENCAPS[i]) begin
      ts_switch_pair(0, 2, PTP_ENCAPS[i], MODE_TWO_STEP, 0, 1'b0);
      ts_switch_pair(3, 2, PTP_ENCAPS[i], MODE_TWO_STEP, 0, 1'b1);
      ts_switch_pair(4, 5, PTP_ENCAPS[i], MODE_TWO_STEP | MODE_P2P, MODE_P2P, 1'b1);
    end
    tb_drain(100000);
    zt_ts_stats(count, max_ns, mean_ns, stamp_ns, residence_ns, hits, misses);
    $display("MEASURE ts_mode_switch_to_one_step_corrected %0d", count);
    if (count != 18)
      tb_error($sformatf("two-step to one-step: %0d Follow_Ups corrected, 18 expected", count));

    // One-step to two-step: the Sync carries its correction, the Follow_Up
    // misses and is dropped
    ptp_counter(2, TS_CNT_MISS, miss_before);
    foreach (PTP_ENCAPS[i]) begin
      ts_switch_pair(0, 2, PTP_ENCAPS[i], 0, MODE_TWO_STEP, 1'b0);
      ts_switch_pair(3, 2, PTP_ENCAPS[i], 0, MODE_TWO_STEP, 1'b1);
    end
    tb_drain(100000);
    ptp_counter(2, TS_CNT_MISS, miss_after);
    if (miss_after - miss_before != 12)
      tb_error($sformatf("one-step to two-step: TS_MISS of port 2 rose by %0d, 12 Follow_Ups missed",
                         miss_after - miss_before));

    // Delay_Req and Delay_Resp across the switch, both directions
    foreach (PTP_ENCAPS[i]) begin
      ts_switch_dreq(5, PTP_ENCAPS[i], MODE_TWO_STEP, 0, master);
      ts_switch_dreq(6, PTP_ENCAPS[i], 0, MODE_TWO_STEP, master);
    end
    ts_check_occupancy("ts_mode_switch_table");

    // One-step mode with a two-step grandmaster on port 2 and a slave on port 3
    disable fork;
    master.port = -1;
    tb_tc_mode(0);
    gm = new(2, 3, "ipv4", 1'b1, 7.5e12 + 0.25e3);
    slave = new(3, 2, "ipv4", gm);
    add_tx_listener(gm);
    add_tx_listener(slave);
    fork
      gm.serve();
    join_none
    for (int k = 0; k < 16; k++) begin
      if (k % 4 == 1)
        slave.send_delay_req();
      ptp_burst(5, 3, k % 3);
      gm.send_sync();
      tb_wait_cycles(400);
    end
    tb_drain(50000);
    disable fork;
    gm.port = -1;
    slave.port = -1;
    $display("MEASURE ts_mode_switch_slave_offset_err_max_ns %0.3f (%0d offsets)", slave.offset_error_max_ns,
             slave.offsets);
    if (slave.offsets < 8)
      tb_error($sformatf("slave computed %0d offsets", slave.offsets));
    if (slave.offset_error_max_ns > PTP_ERR_LIMIT_NS)
      tb_error($sformatf("slave offset error up to %0.3f ns", slave.offset_error_max_ns));

    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("ts_mode_switch", start);
  endtask

  // ===========================================================================
  // ts_cut_key
  // ===========================================================================

  // Long Follow_Up and Delay_Resp into idle ports must start leaving before
  // their last byte arrives, and still find their entry
  task automatic test_ts_cut_key();
    longint unsigned start = cycle;
    string          encaps [4] = '{"ipv4", "ipv4_vlan", "ipv6", "ipv6_vlan"};
    int             count;
    int             cut = 0, total = 0;
    zt_ts_responder master = new(TS_GM_PORT);

    tb_budget(300000);
    ptp_pcap("ts_cut_key");
    ts_setup(MODE_TWO_STEP, 100.0);
    zt_ts_lookahead(64'd100000000000);
    master.pad_to = 600;
    add_tx_listener(master);
    fork
      ts_serve(master, 6);
    join_none

    foreach (encaps[i])
      for (int k = 0; k < 4; k++) begin
        int         src = (2 * i + k) % NUM_PORTS;
        int         dst = (src + 3 + k) % NUM_PORTS;
        zt_rx_frame sync_frame, follow;
        zt_tx_frame egress;
        bit [63:0]  clock = ts_clock_of(src, 6);
        int         seq = ptp_sequence[src];
        if (src == TS_GM_PORT)
          continue;

        // Follow_Up padded to 600 bytes, cut through
        tx_mbx_en[dst] = 1'b1;
        ts_send(src, ts_frame(encaps[i], "sync_two_step", dst, seq, clock, src + 1), 6, 0, sync_frame);
        ts_send(src, ts_frame(encaps[i], "follow_up", dst, seq, clock, src + 1, 0, 600), 6,
                HINT_IDLE_EGRESS, follow);
        ptp_sequence[src] = (seq + 1) & 'hFFFF;
        tb_drain(20000);
        while (tx_mbx[dst].try_get(egress)) begin
          zt_ptp_msg msg = ptp_parse(egress.data);
          if (msg.found && msg.msg_type == MSG_FOLLOW_UP) begin
            total++;
            if (egress.first_ps < follow.end_ps)
              cut++;
            else
              tb_error($sformatf("%s Follow_Up to idle port %0d started %0.1f ns after its last byte", encaps[i],
                                 dst, (egress.first_ps - follow.end_ps) / 1000.0));
          end
        end
        tx_mbx_en[dst] = 1'b0;

        // Delay_Req to the grandmaster port, Delay_Resp padded to 600 bytes back
        tx_mbx_en[src] = 1'b1;
        ts_send(src, ts_frame(encaps[i], "delay_req", TS_GM_PORT, seq, clock, src + 1), 6, 0, sync_frame);
        tb_drain(20000);
        while (tx_mbx[src].try_get(egress)) begin
          zt_ptp_msg msg = ptp_parse(egress.data);
          if (msg.found && msg.msg_type == MSG_DELAY_RESP && master.sent.size() != 0) begin
            zt_rx_frame resp = master.sent.pop_back();
            total++;
            if (egress.first_ps < resp.end_ps)
              cut++;
            else
              tb_error($sformatf("%s Delay_Resp to idle port %0d started %0.1f ns after its last byte", encaps[i],
                                 src, (egress.first_ps - resp.end_ps) / 1000.0));
          end
        end
        tx_mbx_en[src] = 1'b0;
      end
    disable fork;
    master.port = -1;

    $display("MEASURE ts_cut_key_copies %0d cut through %0d", total, cut);
    ts_results("ts_cut_key", 28, 1'b0, count);
    if (count != total || total != 28)
      tb_error($sformatf("%0d Follow_Up and Delay_Resp copies left, %0d of them corrected, 28 expected", total,
                         count));
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("ts_cut_key", start);
  endtask

  // ===========================================================================
  // ts_mcast_miss
  // ===========================================================================

  // A flooded two-step Sync is dropped on one egress port, which takes the
  // Follow_Up again
  task automatic test_ts_mcast_miss();
    longint unsigned start = cycle;
    int count;
    int miss_before [NUM_PORTS];
    int miss_after;
    int rounds = 0;

    tb_budget(300000);
    ptp_pcap("ts_mcast_miss");
    ts_setup(MODE_TWO_STEP, 100.0);
    zt_ts_lookahead(64'd500000000000);
    for (int p = 0; p < NUM_PORTS; p++)
      ptp_counter(p, TS_CNT_MISS, miss_before[p]);

    foreach (PTP_ENCAPS[i])
      for (int src = 0; src < NUM_PORTS; src += 3) begin
        int         lost = (src + 2 + i) % NUM_PORTS;
        int         q = 8 * lost + PTP_CLASS;
        zt_rx_frame f;
        bit [63:0]  clock = ts_clock_of(src, 7);
        int         seq = ptp_sequence[src];

        // Refused by a queue limit below one frame, or not sent with TX_EN clear
        if (rounds % 2 == 0)
          apb_write(REG_QCFG + 4 * q, 1 << 16);
        else
          apb_write(port_reg(lost, PR_CTRL), 'h1);
        tb_wait_cycles(8);
        f = new();
        f.port = src;
        f.data = ts_frame(PTP_ENCAPS[i], "sync_two_step", -1, seq, clock, src + 1);
        phy_send_wait(f);

        // An L2 Sync of 64 bytes reaches its decision only at its last byte,
        // so the limit stays in force until the decision has passed the buffer
        tb_wait_cycles(64);
        if (rounds % 2 == 0)
          apb_write(REG_QCFG + 4 * q, 2047 << 16);
        else
          apb_write(port_reg(lost, PR_CTRL), 'h3);
        tb_wait_cycles(8);
        ts_send(src, ts_frame(PTP_ENCAPS[i], "follow_up", -1, seq, clock, src + 1), 6, 0, f);
        ptp_sequence[src] = (seq + 1) & 'hFFFF;
        tb_drain(30000);
        ptp_counter(lost, TS_CNT_MISS, miss_after);
        if (miss_after != miss_before[lost] + 1)
          tb_error($sformatf("%s: TS_MISS of port %0d rose by %0d, the Follow_Up copy whose Sync was refused there",
                             PTP_ENCAPS[i], lost, miss_after - miss_before[lost]));
        miss_before[lost] = miss_after;
        rounds++;
      end

    ts_results("ts_mcast_miss", rounds * 6, 1'b0, count);
    if (count != rounds * 6)
      tb_error($sformatf("%0d Follow_Up copies corrected, %0d expected (six of seven per round)", count, rounds * 6));
    ts_check_occupancy("ts_mcast_miss_end");
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("ts_mcast_miss", start);
  endtask

  // ===========================================================================
  // ts_aging
  // ===========================================================================

  function automatic void ts_port_id(bit [63:0] clock, int port_number, output byte unsigned id[10]);
    for (int i = 0; i < 8; i++)
      id[i] = clock[63 - 8 * i -: 8];
    id[8] = 8'(port_number >> 8);
    id[9] = 8'(port_number);
  endfunction

  task automatic ts_sync_only(input int src, input int dst, input int seq, input bit [63:0] clock);
    zt_rx_frame f = new();
    f.port = src;
    f.data = ts_frame("l2", "sync_two_step", dst, seq, clock, src + 1);
    phy_send_wait(f);
  endtask

  task automatic ts_follow_only(input int src, input int dst, input int seq, input bit [63:0] clock);
    zt_rx_frame f;
    ts_send(src, ts_frame("l2", "follow_up", dst, seq, clock, src + 1), 6, 0, f);
  endtask

  task automatic test_ts_aging();
    longint unsigned start = cycle;
    bit [63:0]    clock = ts_clock_of(0, 8);
    byte unsigned id[10];
    int           same_set [$];
    int           count, value, target;

    tb_budget(400000);
    ptp_pcap("ts_aging");
    ts_setup(MODE_TWO_STEP, 100.0);
    zt_ts_lookahead(64'd20000000000);

    // One epoch is 2,048 cycles, and an entry older than two epochs is removed
    apb_write(TS_REG_AGE_TICK, 1);
    apb_write(TS_REG_CTRL, (2 << 8) | 1);

    // A Follow_Up in time hits, one after the entry aged out misses
    ts_sync_only(0, 1, 1, clock);
    ts_follow_only(0, 1, 1, clock);
    tb_drain(5000);
    ts_sync_only(0, 1, 2, clock);
    tb_wait_cycles(3 * 2048 + 7424 + 2000);
    ts_check_occupancy("ts_aging_expired");
    ts_follow_only(0, 1, 2, clock);
    tb_drain(5000);
    ts_check_counters();

    // Aging stopped keeps an old entry
    ts_sync_only(0, 1, 3, clock);
    tb_drain(5000);
    apb_write(TS_REG_CTRL, 2 << 8);
    tb_wait_cycles(4 * 2048 + 7424);
    apb_write(TS_REG_CTRL, (2 << 8) | 1);
    ts_follow_only(0, 1, 3, clock);
    tb_drain(5000);

    // Five Syncs whose keys share one set on port 1: the fifth is refused
    apb_write(TS_REG_CTRL, 2 << 8);
    ts_port_id(clock, 1, id);
    target = zt_ts_set_of(0, 0, id, 100, 1);
    for (int seq = 100; seq < 100 + 4096 && same_set.size() < 5; seq++)
      if (zt_ts_set_of(0, 0, id, seq, 1) == target)
        same_set.push_back(seq);
    if (same_set.size() < 5)
      tb_error("fewer than five sequenceIds found for one set");
    foreach (same_set[i])
      ts_sync_only(0, 1, same_set[i], clock);
    tb_drain(10000);
    ts_check_occupancy("ts_aging_full_set");
    ts_check_entries("ts_aging_full_set");
    apb_read(REG_GCOUNTER + 4 * TS_GCNT_SET_FULL, value);
    $display("MEASURE ts_aging_set_full %0d", value);
    foreach (same_set[i])
      ts_follow_only(0, 1, same_set[i], clock);
    tb_drain(10000);
    ts_check_occupancy("ts_aging_end");

    ts_results("ts_aging", 6, 1'b0, count);
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("ts_aging", start);
  endtask

  // ===========================================================================
  // runt_after_dresp
  // ===========================================================================

  localparam int TS_CNT_DROP_CLASS = 31;

  int ts_shorts_sent;

  // A frame that the receive path drops at its end: a runt of 8 to 63 bytes
  // with a good FCS, most of them short enough to end while the Delay_Resp
  // ahead waits for its lookup, or a frame of 64 bytes with a bad FCS
  function automatic bytes_t ts_short_frame(input int src, input int dst, input int index);
    bytes_t full = ptp_da_mac_frame(src, dst, 64, index);
    bytes_t data;
    if (index % 4 == 3) begin
      data = full;
      data[data.size() - 1] ^= 8'hFF;
    end else begin
      data = new[(index % 4 == 0 ? $urandom_range(24, 63) : $urandom_range(8, 23)) - 4](full);
      fcs_append(data);
    end
    return data;
  endfunction

  // Answers every Delay_Req and puts a short frame right behind each answer,
  // after one idle beat, the shortest gap that a port accepts. Every other
  // short frame also has the shortest preamble that a port accepts, two bytes.
  task automatic ts_serve_short(zt_ts_responder r);
    forever begin
      zt_tx_frame request;
      zt_rx_frame f;
      zt_rx_frame short_frame = new();
      zt_ptp_msg  msg;
      int         requester;
      while (r.requests.size() == 0)
        @(posedge clk);
      request = r.requests.pop_front();
      msg = ptp_parse(request.data);
      requester = request.data[msg.offset + PTP_OFFSET_SOURCE + 5];
      ts_send(r.port, ts_delay_resp(request.data, ts_encap_name(msg), requester, request.sfd_ps), 20, 0, f);
      r.sent.push_back(f);
      r.answered++;
      short_frame.port = r.port;
      short_frame.data = ts_short_frame(r.port, requester, ts_shorts_sent);
      short_frame.gap_beats = 1;
      short_frame.preamble_len = ts_shorts_sent % 2 ? 7 : 2;
      short_frame.lane = $urandom_range(0, 1);
      phy_send(short_frame);
      ts_shorts_sent++;
    end
  endtask

  // Buffer size and the store of each ingress writer (section 4.6)
  localparam int BUF_CELLS         = 2048;
  localparam int BUF_PORT_CELLS    = 14;
  localparam int BUF_POOL_CELLS    = BUF_CELLS - BUF_PORT_CELLS * 9;
  localparam int BURST_FRAMES      = BUF_POOL_CELLS / 24 - 3;

  // Two ports send BURST_FRAMES frames of 1,518 bytes each to one port at line
  // rate. The backlog peaks near one frame more than that, of 24 cells each,
  // plus one charge of MAX_LEN, within about two frames of the shared pool, so
  // cells that were never returned show as refused copies.
  task automatic ts_full_load_burst(input int dst);
    int source_a = (dst + 2) % NUM_PORTS;
    int source_b = (dst + 5) % NUM_PORTS;
    for (int i = 0; i < BURST_FRAMES; i++) begin
      zt_rx_frame f;
      ts_send(source_a, ptp_da_mac_frame(source_a, dst, 1518, i), 6, 0, f);
      ts_send(source_b, ptp_da_mac_frame(source_b, dst, 1518, i), 6, 0, f);
    end
    tb_drain(100000);
  endtask

  task automatic test_runt_after_dresp();
    longint unsigned start = cycle;
    int             gm_ports [3] = '{1, 4, 6};
    int             answered = 0;
    int             requests = 0;
    int             flooded = 0;
    int             count, value, dropped;
    int             rounds = $test$plusargs("SPAN=ci") ? 12 : 48;

    tb_budget(700000);
    ptp_pcap("runt_after_dresp");
    ts_setup(MODE_TWO_STEP, 100.0);
    ts_shorts_sent = 0;

    // Every cell returned before the test
    ts_full_load_burst(2);

    foreach (gm_ports[g]) begin
      int             gm = gm_ports[g];
      zt_ts_responder master = new(gm);
      tb_gm_port(gm);
      add_tx_listener(master);
      fork
        ts_serve_short(master);
      join_none

      // Best effort into the grandmaster port and two requesters
      ptp_burst((gm + 3) % NUM_PORTS, gm, 12);
      ptp_burst((gm + 5) % NUM_PORTS, (gm + 1) % NUM_PORTS, 12);
      ptp_burst((gm + 6) % NUM_PORTS, (gm + 2) % NUM_PORTS, 12);

      for (int k = 0; k < rounds; k++)
        for (int p = 0; p < NUM_PORTS; p++) begin
          zt_rx_frame f;
          string      encap = PTP_ENCAPS[(k + p) % 6];
          int         seq = ptp_sequence[p];
          if (p == gm)
            continue;
          if ((k + p) % 3 == 0) begin
            ts_send(p, ts_frame(encap, "delay_req", gm, seq, ts_clock_of(p, 2), p + 1),
                    $urandom_range(20, 120), 0, f);
            ptp_sequence[p] = (seq + 1) & 'hFFFF;
            requests++;
          end else if (p == (gm + 4) % NUM_PORTS) begin
            // Flooded pairs make seven lanes insert and look up at once, which
            // delays the ingress lookups of the Delay_Resp
            ts_pair(p, -1, encap, $urandom_range(20, 120));
            flooded++;
          end else begin
            ts_pair(p, (p + 1 + k % 7) % NUM_PORTS, encap, $urandom_range(20, 120));
          end
        end
      tb_drain(200000);
      while (master.requests.size() != 0)
        @(posedge clk);
      tb_drain(20000);
      disable fork;
      master.port = -1;
      answered += master.answered;
    end
    tb_gm_port(TS_GM_PORT);

    // Runts and short frames counted on the grandmaster ports, and no cell lost
    dropped = 0;
    foreach (gm_ports[g]) begin
      int runts, fcs;
      apb_read(port_reg(gm_ports[g], PR_COUNTER + 4 * CNT_RX_RUNT), runts);
      apb_read(port_reg(gm_ports[g], PR_COUNTER + 4 * CNT_RX_FCS), fcs);
      dropped += runts + fcs;
    end
    $display("MEASURE runt_after_dresp_short_frames %0d sent %0d counted", ts_shorts_sent, dropped);
    if (dropped != ts_shorts_sent)
      tb_error($sformatf("%0d short frames sent behind Delay_Resp, RX_RUNT and RX_FCS count %0d", ts_shorts_sent,
                         dropped));
    ts_full_load_burst(2);
    ts_full_load_burst(5);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
      if (value != 0)
        tb_error($sformatf("DROP_NO_CELL of port %0d is %0d, no copy may be refused", p, value));
    end

    $display("MEASURE runt_after_dresp_answered %0d of %0d Delay_Req", answered, requests);
    ts_results("runt_after_dresp", ts_pairs_sent + 6 * flooded + answered, 1'b0, count);
    if (answered != requests)
      tb_error($sformatf("%0d Delay_Req sent, %0d reached a grandmaster port and were answered", requests, answered));
    if (count != ts_pairs_sent + 6 * flooded + answered)
      tb_error($sformatf("%0d Follow_Up and Delay_Resp corrected, %0d pairs (%0d flooded to seven ports) and %0d Delay_Resp sent",
                         count, ts_pairs_sent, flooded, answered));
    ts_check_occupancy("runt_after_dresp_end");
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("runt_after_dresp", start);
  endtask

  // ===========================================================================
  // dresp_pool_full
  // ===========================================================================

  // Best effort of class 0 from five ports oversubscribes ports 3 and 5 and
  // fills the shared pool. Its frames and its ports' MAX_LEN are 64 bytes, so
  // each admission is charged one cell and the pool stays at or next to zero
  // free cells, where a charge of 24 would leave up to 23 free. Requesters on
  // those ports then get padded IPv6 Delay_Resp with a tag, which take a third
  // cell before their decision. The PTP class has a reserve on every port, on
  // the requesters' ports one of five frames of MAX_LEN, so each answer must
  // be admitted even with a few answers queued behind a best-effort frame.
  // The grandmaster port's reserve holds three Delay_Req charged at MAX_LEN,
  // because the requesters' Delay_Req can meet there, and one decided before
  // the other has ended would otherwise draw on the full pool. Class 6 has a
  // reserve of 16 cells on every port and its gate stays closed until every
  // such queue has filled its reserve under the full pool.
  // The congestion loops stop on this flag. It is kept out of the task,
  // because Verilator gives a process forked with join_none its own copy of a
  // task variable that the process only reads, so a later write by the task
  // would never reach the loops.
  bit dresp_stop;

  localparam int POOL_SCHED_CLASS   = 6;
  localparam int POOL_SCHED_RESERVE = 16;
  localparam int POOL_REG_BUF_FREE  = 'h0040;
  localparam int POOL_REG_BUF_LOW   = 'h0044;
  localparam int POOL_REG_QDEPTH    = 'h0600;
  localparam int POOL_GCL_PORT      = 'h2000;
  localparam int POOL_GCL_CYCLE_NS  = 1000000;

  // Gate states of every port, by a list of one entry that starts 60 us
  // after the ToD read here
  task automatic pool_gates(input int states);
    int     ns, sec_lo, sec_hi;
    longint base_ns;
    apb_read(REG_TOD_NS, ns);
    apb_read(REG_TOD_NS + 4, sec_lo);
    apb_read(REG_TOD_NS + 8, sec_hi);
    base_ns = ((longint'(sec_hi & 'hFFFF) << 32) | longint'(unsigned'(sec_lo))) * 64'd1000000000 +
              longint'(ns & 'h3FFF_FFFF) + 60000;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int base = POOL_GCL_PORT + 'h100 * p;
      apb_write(base + 'h44, 0);
      apb_write(base + 'h48, states);
      apb_write(base + 'h4C, POOL_GCL_CYCLE_NS);
      apb_write(base + 'h08, int'(base_ns % 64'd1000000000));
      apb_write(base + 'h0C, int'((base_ns / 64'd1000000000) & 'hFFFF_FFFF));
      apb_write(base + 'h10, int'((base_ns / 64'd1000000000) >> 32));
      apb_write(base + 'h14, POOL_GCL_CYCLE_NS);
      apb_write(base + 'h18, 0);
      apb_write(base + 'h1C, 1);
      apb_write(base + 'h00, 1);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int status;
      int polls = 0;
      do begin
        tb_wait_cycles(100);
        apb_read(POOL_GCL_PORT + 'h100 * p + 'h04, status);
        polls++;
      end while (status[0] && polls < 100);
      if (status[0])
        tb_error($sformatf("gate list change of port %0d still pending %0d cycles after its base time", p,
                           100 * polls));
    end
  endtask

  // Reserve of the PTP class on each port
  function automatic int pool_reserve(int p);
    return p == 3 || p == 5 ? 120 : p == TS_GM_PORT ? 72 : 32;
  endfunction

  // One 64-byte frame of a class to a port, from a source whose MAX_LEN is 64
  task automatic pool_sched_frame(input int src, input int dst, input int cls, input int seq,
                                  input realtime at_ps);
    zt_rx_frame f = new();
    f.port = src;
    f.data = make_frame({8'h02, 8'h5A, 8'h54, 8'h00, 8'h00, 8'(dst)}, station_mac(src, 1), 64, 1, cls, seq);
    f.gap_beats = 1;
    f.start_ps = at_ps;
    phy_send(f);
  endtask

  // Best-effort frames of class 0 at line rate until the flag is set, kept
  // out of the task for the reason given above
  bit pool_long_stop;

  task automatic pool_long_frames(input int src, input int dst);
    int n = 0;
    while (!pool_long_stop) begin
      zt_rx_frame f = new();
      int         token;
      f.port = src;
      f.data = make_frame({8'h02, 8'h5A, 8'h54, 8'h00, 8'h00, 8'(dst)}, station_mac(src, 1), 1518, 1, 0, n);
      f.gap_beats = 6;
      f.done = new();
      phy_send(f);
      f.done.get(token);
      n++;
    end
  endtask

  task automatic pool_read(input int addr, input string name, output int value);
    int waits;
    bit slverr;
    apb_access(1'b0, addr, 0, 0, value, slverr, waits);
    if (slverr)
      tb_error($sformatf("%s (0x%04x) read completed with PSLVERR", name, addr));
    value &= 'h1FFF;
  endtask

  task automatic test_dresp_pool_full();
    longint unsigned start = cycle;
    int             requesters [2] = '{3, 5};
    int             sources [5] = '{0, 2, 4, 6, 7};
    int             drop_before [2];
    int             drop_after [2];
    int             count, value, free_count, low;
    int             requests = 0;
    int             sched_flooded = 0;
    int             sched_sources [NUM_PORTS];
    realtime        at_ps;
    zt_ts_responder master = new(TS_GM_PORT);

    tb_budget(500000);
    dresp_stop = 1'b0;
    ptp_pcap("dresp_pool_full");
    ts_setup(MODE_TWO_STEP, 100.0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(REG_QCFG + 4 * (8 * p + PTP_CLASS), (2047 << 16) | pool_reserve(p));
      apb_write(REG_QCFG + 4 * (8 * p + POOL_SCHED_CLASS), (2047 << 16) | POOL_SCHED_RESERVE);
    end
    pool_gates('hFF & ~(1 << POOL_SCHED_CLASS));
    foreach (sources[i]) begin
      apb_write(port_reg(sources[i], PR_VLAN), 1);
      apb_write(port_reg(sources[i], PR_MAX_LEN), 64);
    end
    foreach (requesters[i])
      zt_model_set_lossy(requesters[i], 'h01);

    master.pad_to = 400;
    add_tx_listener(master);
    fork
      ts_serve(master, 6);
    join_none

    // Congestion, kept up until every answer has left
    foreach (sources[i])
      fork
        automatic int src = sources[i];
        automatic int n = 0;
        while (!dresp_stop) begin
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
    pool_read(POOL_REG_BUF_LOW, "BUF_LOW", value);
    tb_wait_cycles(30000);
    foreach (requesters[i])
      ptp_counter(requesters[i], CNT_DROP_NO_CELL, drop_before[i]);
    pool_read(POOL_REG_BUF_FREE, "BUF_FREE", free_count);
    pool_read(POOL_REG_BUF_LOW, "BUF_LOW", low);
    $display("MEASURE dresp_pool_full_congested_buf_free %0d buf_low %0d", free_count, low);
    if (low != 0)
      tb_error($sformatf("BUF_LOW is %0d after the congestion, the shared pool never filled", low));

    for (int k = 0; k < 24; k++)
      foreach (requesters[i]) begin
        zt_rx_frame f;
        int         p = requesters[i];
        int         seq = ptp_sequence[p];
        ts_send(p, ts_frame("ipv6_vlan", "delay_req", TS_GM_PORT, seq, ts_clock_of(p, 9), p + 1),
                $urandom_range(200, 600), 0, f);
        ptp_sequence[p] = (seq + 1) & 'hFFFF;
        requests++;

        // Pairs toward the uncongested ports keep the table busy, so that
        // lookups wait. Each requester has destinations of its own, ports 0,
        // 2 and 4 for the first and 6 and 7 for the second, because two Syncs
        // from both decided together would be charged 48 cells at MAX_LEN
        // against the reserve of 32 (interface specification, section 4.6).
        ts_pair(p, i == 0 ? sources[k % 3] : sources[3 + k % 2], PTP_ENCAPS[k % 6], 20);
      end
    while (master.answered != requests || master.requests.size() != 0) begin
      if (cycle - start > 300000) begin
        tb_error($sformatf("%0d of %0d Delay_Req answered", master.answered, requests));
        break;
      end
      @(posedge clk);
    end
    tb_wait_cycles(4000);
    foreach (requesters[i])
      ptp_counter(requesters[i], CNT_DROP_NO_CELL, drop_after[i]);
    pool_read(POOL_REG_BUF_LOW, "BUF_LOW", low);
    $display("MEASURE dresp_pool_full_answers_buf_low %0d", low);
    if (low != 0)
      tb_error($sformatf("BUF_LOW is %0d after the answers, the shared pool was not full while they arrived", low));

    // Lookups in lock step under the full pool. IPv6 Delay_Req with a tag
    // leave both requesters' ports together with a flooded pair from the
    // grandmaster port, so that each answer's lookup meets the pair's
    // Follow_Up lookups on every lane, and class 6 frames from the source
    // ports start in the same cycle and fill that class's reserve.
    for (int q = 0; q < NUM_PORTS; q++)
      sched_sources[q] = sources[q % 5] == q ? sources[(q + 1) % 5] : sources[q % 5];
    at_ps = $realtime + 200 * CYCLE_PS;
    for (int k = 0; k < POOL_SCHED_RESERVE; k++) begin
      for (int q = 0; q < NUM_PORTS; q++)
        pool_sched_frame(sched_sources[q], q, POOL_SCHED_CLASS, k, at_ps + k * 300 * CYCLE_PS);
      foreach (requesters[i]) begin
        zt_rx_frame f = new();
        int         p = requesters[i];
        int         seq = ptp_sequence[p];
        f.port = p;
        f.data = ts_frame("ipv6_vlan", "delay_req", TS_GM_PORT, seq, ts_clock_of(p, 9), p + 1);
        f.gap_beats = 1;
        f.lane = k % 2;
        f.start_ps = at_ps + k * 300 * CYCLE_PS;
        phy_send(f);
        ptp_sequence[p] = (seq + 1) & 'hFFFF;
        requests++;
      end
      begin
        zt_rx_frame sync = new();
        zt_rx_frame follow = new();
        bit [63:0]  clock = ts_clock_of(TS_GM_PORT, 1);
        int         seq = ptp_sequence[TS_GM_PORT];
        sync.port = TS_GM_PORT;
        sync.data = ts_frame(PTP_ENCAPS[k % 6], "sync_two_step", -1, seq, clock, TS_GM_PORT + 1);
        sync.start_ps = at_ps + k * 300 * CYCLE_PS;
        follow.port = TS_GM_PORT;
        follow.data = ts_frame(PTP_ENCAPS[k % 6], "follow_up", -1, seq, clock, TS_GM_PORT + 1);
        phy_send(sync);
        phy_send(follow);
        ptp_sequence[TS_GM_PORT] = (seq + 1) & 'hFFFF;
        ts_pairs_sent++;
        sched_flooded++;
      end
    end
    while (master.answered != requests || master.requests.size() != 0) begin
      if (cycle - start > 300000) begin
        tb_error($sformatf("%0d of %0d Delay_Req answered", master.answered, requests));
        break;
      end
      @(posedge clk);
    end
    tb_wait_cycles(4000);

    // Every scheduled queue fills its whole reserve under the full pool. The
    // PTP class closes too, and 64-byte frames of class 2 fill its reserve
    // on every port, sent in lock step from the source ports while the other
    // ports receive 1,518-byte best-effort frames that hold spares before
    // their decisions and are then refused.
    pool_gates('hFF & ~(1 << POOL_SCHED_CLASS) & ~(1 << PTP_CLASS));
    at_ps = $realtime + 200 * CYCLE_PS;
    pool_long_stop = 1'b0;
    foreach (requesters[i])
      fork
        automatic int src = requesters[i];
        automatic int dst = requesters[1 - i];
        pool_long_frames(src, dst);
      join_none
    fork
      pool_long_frames(TS_GM_PORT, requesters[0]);
    join_none
    for (int k = 0; k < 120; k++)
      for (int q = 0; q < NUM_PORTS; q++)
        if (k < pool_reserve(q))
          pool_sched_frame(sched_sources[q], q, PTP_CLASS, k, at_ps + k * 260 * CYCLE_PS);
    wait_sim(at_ps + 120 * 260 * CYCLE_PS + 2000 * CYCLE_PS);
    pool_read(POOL_REG_BUF_FREE, "BUF_FREE", free_count);
    pool_read(POOL_REG_BUF_LOW, "BUF_LOW", low);
    $display("MEASURE dresp_pool_full_reserve_fill_buf_free %0d buf_low %0d", free_count, low);
    if (low != 0)
      tb_error($sformatf("BUF_LOW is %0d while the scheduled queues filled, the shared pool was not full", low));
    for (int q = 0; q < NUM_PORTS; q++) begin
      int classes [2] = '{PTP_CLASS, POOL_SCHED_CLASS};
      int reserves [2];
      reserves = '{pool_reserve(q), POOL_SCHED_RESERVE};
      foreach (classes[j]) begin
        int depth, refused;
        pool_read(POOL_REG_QDEPTH + 4 * (8 * q + classes[j]), "QDEPTH", depth);
        apb_read(port_reg(q, PR_COUNTER + 4 * (TS_CNT_DROP_CLASS + classes[j])), refused);
        if (depth != reserves[j] || refused != 0)
          tb_error($sformatf("class %0d of port %0d: QDEPTH %0d, DROP_CLASS %0d after %0d frames within its reserve",
                             classes[j], q, depth, refused, reserves[j]));
      end
    end
    pool_long_stop = 1'b1;
    pool_gates('hFF);
    tb_wait_cycles(4000);
    dresp_stop = 1'b1;
    tb_drain(100000);
    disable fork;
    master.port = -1;

    foreach (requesters[i]) begin
      apb_read(port_reg(requesters[i], PR_COUNTER + 4 * (TS_CNT_DROP_CLASS + PTP_CLASS)), value);
      $display("MEASURE dresp_pool_full_port%0d_best_effort_refused %0d ptp_refused %0d", requesters[i],
               drop_after[i], value);
      if (value != 0)
        tb_error($sformatf("DROP_CLASS[%0d] of port %0d is %0d, no PTP copy may be refused", PTP_CLASS,
                           requesters[i], value));
    end
    ptp_counter(TS_GM_PORT, CNT_DROP_NO_CELL, value);
    if (value != 0)
      tb_error($sformatf("DROP_NO_CELL of port %0d is %0d", TS_GM_PORT, value));
    ts_results("dresp_pool_full", requests + ts_pairs_sent + 6 * sched_flooded, 1'b0, count);
    if (count != requests + ts_pairs_sent + 6 * sched_flooded)
      tb_error($sformatf("%0d Follow_Up and Delay_Resp corrected, %0d pairs (%0d flooded to seven ports) and %0d Delay_Req sent",
                         count, ts_pairs_sent, sched_flooded, requests));
    ts_check_occupancy("dresp_pool_full_end");
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("dresp_pool_full", start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_ts_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ts_accuracy":      test_ts_accuracy($test$plusargs("SPAN=ci") ? 4000 : 20000);
      "ts_accuracy_full": test_ts_accuracy(48000);
      "ts_flood_dresp":   test_ts_flood_dresp();
      "ts_mode_switch":   test_ts_mode_switch();
      "ts_cut_key":       test_ts_cut_key();
      "ts_mcast_miss":    test_ts_mcast_miss();
      "ts_aging":         test_ts_aging();
      "runt_after_dresp": test_runt_after_dresp();
      "dresp_pool_full":  test_dresp_pool_full();
      default:            found = 1'b0;
    endcase
  endtask
