// =============================================================================
// zt_tb_tests_msg.svh : message actions, guard band, runt and load tests
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int MSG_SLAVE_PORT  = 3;
  localparam int MSG_MODES [4]   = '{0, MODE_TWO_STEP, MODE_P2P, MODE_P2P | MODE_TWO_STEP};

  // ===========================================================================
  // tc_msg_cross
  // ===========================================================================

  // Answers of the switch's own responder on one port
  function automatic int msg_own_answers(zt_tb_peer peer);
    int count = 0;
    foreach (peer.answers[i])
      if ({peer.answers[i].data[6], peer.answers[i].data[7], peer.answers[i].data[8], peer.answers[i].data[9],
           peer.answers[i].data[10], peer.answers[i].data[11]} == SV_SRC_MAC)
        count++;
    return count;
  endfunction

  function automatic string msg_mode_name(int mode);
    return {(mode & MODE_P2P) ? "p2p" : "e2e", (mode & MODE_TWO_STEP) ? "_two_step" : "_one_step"};
  endfunction

  // Every message type in every encapsulation under one mode. Syncs, Follow_Ups,
  // Delay_Resps and the Pdelay responses go from the grandmaster port to the
  // slave port, the requests the other way. The model predicts every copy at
  // the pins. The counters and the responder's answers are checked here.
  task automatic msg_cross_mode(input int mode, zt_tb_peer peer, inout int answers);
    int             gm = TS_GM_PORT;
    int             slave = MSG_SLAVE_PORT;
    bit             p2p = (mode & MODE_P2P) != 0;
    bit             two_step = (mode & MODE_TWO_STEP) != 0;
    int             discarded_before [2];
    int             discarded_after [2];
    zt_ts_responder master = new(gm);

    tb_tc_mode(mode);
    ptp_counter(slave, PTP_CNT_DISCARDED, discarded_before[0]);
    ptp_counter(gm, PTP_CNT_DISCARDED, discarded_before[1]);
    add_tx_listener(master);
    fork
      ts_serve(master);
    join_none

    foreach (PTP_ENCAPS[i]) begin
      zt_rx_frame f, request;
      string      encap = PTP_ENCAPS[i];
      int         seq = ptp_sequence[slave];
      int         expected;

      // Sync alone, then a two-step pair
      ptp_send(gm, slave, encap, "sync", mode, 6, 1'b0, 0, 0, f);
      ts_pair(gm, slave, encap, 6);

      // Delay_Req toward the grandmaster port, answered there when it leaves.
      // In P2P it is discarded, so a Delay_Resp is sent without it.
      ts_send(slave, ts_frame(encap, "delay_req", gm, seq, ts_clock_of(slave, 2), slave + 1), 6, 0, f);
      ptp_sequence[slave] = (seq + 1) & 'hFFFF;
      if (p2p)
        ts_send(gm, ts_delay_resp(f.data, encap, slave, f.sfd_ps), 6, 0, f);

      // Pdelay set, each after the answers of the one before
      peer.answers.delete();
      ptp_send(slave, gm, encap, "pdelay_req", mode, 6, 1'b0, 0, 0, request);
      tb_drain(20000);
      expected = p2p ? (two_step ? 2 : 1) : 0;
      if (msg_own_answers(peer) != expected) begin
        tb_error($sformatf("%s %s: %0d answers to a Pdelay_Req, %0d expected", msg_mode_name(mode), encap,
                           msg_own_answers(peer), expected));
      end else if (expected != 0) begin
        pd_check_format(peer.answers[peer.answers.size() - expected], slave, MSG_PDELAY_RESP, request);
        if (two_step)
          pd_check_format(peer.answers[peer.answers.size() - 1], slave, MSG_PDELAY_RESP_FU, request);
      end
      answers += msg_own_answers(peer);
      ptp_send(gm, slave, encap, "pdelay_resp", mode, 6, 1'b0, 0, 0, f);
      ptp_send(gm, slave, encap, "pdelay_resp_fu", mode, 6, 1'b0, 0, 0, f);
      tb_drain(20000);
    end

    while (master.requests.size() != 0)
      @(posedge clk);
    tb_drain(20000);
    disable fork;
    master.port = -1;

    // Delay_Req and Delay_Resp of every encapsulation counted on ingress in P2P
    ptp_counter(slave, PTP_CNT_DISCARDED, discarded_after[0]);
    ptp_counter(gm, PTP_CNT_DISCARDED, discarded_after[1]);
    for (int k = 0; k < 2; k++)
      if (discarded_after[k] - discarded_before[k] != (p2p ? $size(PTP_ENCAPS) : 0))
        tb_error($sformatf("%s: PTP_DISCARDED of port %0d rose by %0d, %0d expected", msg_mode_name(mode),
                           k ? gm : slave, discarded_after[k] - discarded_before[k],
                           p2p ? $size(PTP_ENCAPS) : 0));
    if (!p2p && master.answered != $size(PTP_ENCAPS))
      tb_error($sformatf("%s: %0d of %0d Delay_Req reached the grandmaster port", msg_mode_name(mode),
                         master.answered, $size(PTP_ENCAPS)));
  endtask

  task automatic test_tc_msg_cross();
    longint unsigned start = cycle;
    int              answers = 0;
    int              count;
    zt_tb_peer       peer;

    tb_budget(600000);
    ptp_pcap("tc_msg_cross");
    ts_setup(0, 100.0);
    sv_identity(TS_GM_PORT, 1'b0);
    peer = new(MSG_SLAVE_PORT, 0.0, 300.0e3, 1'b0);
    add_tx_listener(peer);

    foreach (MSG_MODES[m])
      msg_cross_mode(MSG_MODES[m], peer, answers);
    peer.port = -1;

    // Two-step pairs hit in both two-step modes and the Delay_Resps in E2E
    // two-step, each encapsulation once
    $display("MEASURE tc_msg_cross_answers %0d", answers);
    if (answers != 3 * $size(PTP_ENCAPS))
      tb_error($sformatf("%0d responder answers, %0d expected", answers, 3 * $size(PTP_ENCAPS)));
    ts_results("tc_msg_cross", 3 * $size(PTP_ENCAPS), 1'b0, count);
    if (count != 3 * $size(PTP_ENCAPS))
      tb_error($sformatf("%0d Follow_Up and Delay_Resp copies corrected from the table, %0d expected", count,
                         3 * $size(PTP_ENCAPS)));
    ptp_results("tc_msg_cross", 1, 1'b0, count);
    ts_check_counters();
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("tc_msg_cross", start);
  endtask

  // ===========================================================================
  // gb_hold
  // ===========================================================================

  localparam int GB_PORT  = 4;
  localparam int GB_CLASS = 5;

  // A write into the gate window that the specification refuses
  task automatic gb_refused(input int offset, input int data, input string what);
    int rdata, waits;
    bit slverr;
    apb_access(1'b1, gcl_reg(GB_PORT, offset), data, 'hF, rdata, slverr, waits);
    if (!slverr)
      tb_error($sformatf("%s completed without PSLVERR", what));
  endtask

  // Class 5 of port 4 opens for 3 us, too short for a stored 1,518-byte frame
  // (13,264 ns of guard band), and later for 20 us. Long frames arrive while
  // the gate is closed and must wait through the short window. Short frames
  // fit it and must leave in it.
  task automatic test_gb_hold();
    longint unsigned start = cycle;
    gcl_list         list = new();
    longint          s_ns, cycle_start;
    int              long_frames = 0;
    int              short_frames = 0;
    int              value;

    tb_budget(200000);
    gcl_setup();
    list.add(8'h20, 3000);
    list.add(8'h00, 16000);
    list.add(8'h20, 20000);
    list.add(8'h00, 17000);
    list.cycle_ns = list.total();
    list.ext_ns = 0;
    gcl_program(GB_PORT, list, tod_at($realtime) + 60000, s_ns);

    // Refused while the change is pending, and with no cycle time after it
    gb_refused(GCL_CTRL, 1, "second CHANGE while a change is pending");
    gb_refused(GCL_LEN, 2, "ADMIN_LEN write while a change is pending");
    wait_tod(s_ns);
    tb_wait_cycles(10);
    win_write(gcl_reg(GB_PORT, GCL_CYCLE), 0);
    gb_refused(GCL_CTRL, 1, "CHANGE with ADMIN_CYCLE 0");
    win_read(gcl_reg(GB_PORT, GCL_STATUS), value);
    if (value[GCL_ST_PENDING])
      tb_error("a refused CHANGE left STATUS.PENDING set");

    // One frame a cycle, sent from the start of the closed entry before it
    for (int k = 2; k < 8; k++) begin
      bit is_long = k % 2 == 0;
      cycle_start = s_ns + k * list.cycle_ns;
      gcl_send(1 + k % 3, GB_PORT, GB_CLASS, is_long ? 1518 : 64, 6, sim_of(cycle_start - 17000));
      if (is_long)
        long_frames++;
      else
        short_frames++;
    end
    wait_tod(s_ns + 9 * list.cycle_ns);
    tb_drain(20000);

    apb_read(port_reg(GB_PORT, PR_COUNTER + 4 * CNT_GB_HOLD), value);
    $display("MEASURE gb_hold_count %0d (%0d long, %0d short frames, %0d holds seen at the pins)", value,
             long_frames, short_frames, gmon.holds[GB_PORT]);
    if (value != long_frames)
      tb_error($sformatf("GB_HOLD of port %0d is %0d, %0d long frames held by the guard band", GB_PORT, value,
                         long_frames));
    if (gmon.holds[GB_PORT] != long_frames)
      tb_error($sformatf("%0d frames seen waiting through an open window, %0d long frames sent",
                         gmon.holds[GB_PORT], long_frames));
    gcl_results("gb_hold", long_frames + short_frames);
    gcl_check_overrun_counters();
    tb_check_counters();
    $display("MEASURE gb_hold_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // psf_meter_pass
  // ===========================================================================

  // A metered filter with a maximum SDU passes every frame of a stream well
  // under its committed rate, so PASSING_SDU counts each of them
  task automatic test_psf_meter_pass();
    longint unsigned start = cycle;
    bit [47:0]       da = {8'h02, 8'h00, 8'h00, 8'hCC, 8'h06, 8'h00};
    int              frames = 12;
    int              data [6];

    tb_budget(100000);
    psf_setup();
    psf_stream(da, 1, 1 << 5, 50);
    psf_filter(50, 1'b1, 0, 0, 1'b1, 70, 1'b0, 1522);
    psf_meter(70, 4095, 0, 20000, 0);
    tb_wait_cycles(50);
    for (int i = 0; i < frames; i++)
      psf_send(2, da, 0, $urandom_range(100, 400), 200);
    tb_drain(50000);

    psf_table(TBL_COUNTERS, 50, 1'b0, 1'b0, data);
    $display("MEASURE psf_meter_pass_passing_sdu %0d of %0d", data[3], frames);
    if (data[0] != frames || data[3] != frames || data[5] != 0)
      tb_error($sformatf("metered filter: MATCHING %0d, PASSING_SDU %0d, RED %0d after %0d frames", data[0],
                         data[3], data[5], frames));
    psf_check_counters(50, "metered filter");
    for (int p = 0; p < NUM_PORTS; p++)
      psf_check_drops(p);
    tb_check_counters();
    $display("MEASURE psf_meter_pass_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // runt_sweep
  // ===========================================================================

  // Every port sends every runt length from 1 to 63 bytes, each behind a
  // forwarded frame at the MAC's minimum gap of one idle beat and two preamble
  // bytes, so runts end closer together than the 35 cycles between frames of
  // 64 bytes. The forwarded frames are Delay_Req answered by the grandmaster
  // port, whose two-step Delay_Resp are looked up before their decisions, and
  // frames from new source addresses, so lookups and learns keep the decision
  // arbiter busy while the runts pass.
  task automatic runt_sweep_port(input int p, input int gm, inout int requests);
    for (int length = 1; length <= RUNT_MAX; length++) begin
      zt_rx_frame f;
      int         dst = (p + 1 + length % 7) % NUM_PORTS;
      int         seq = ptp_sequence[p];
      if (p != gm && length % 2 == 0) begin
        ts_send(p, ts_frame(PTP_ENCAPS[length % 6], "delay_req", gm, seq, ts_clock_of(p, 3), p + 1),
                $urandom_range(1, 6), 0, f);
        ptp_sequence[p] = (seq + 1) & 'hFFFF;
        requests++;
        dst = gm;
      end else begin
        rel_learn_frame(p, dst);
      end
      f = new();
      f.port = p;
      f.data = rel_runt(p, dst, length);
      f.gap_beats = 1;
      f.preamble_len = 2;
      f.lane = (p + length) % 2;
      phy_send(f);
      rel_runts_sent[p]++;
    end
  endtask

  task automatic test_runt_sweep();
    longint unsigned start = cycle;
    int              gm = 2;
    int              requests = 0;
    int              count, value;
    zt_ts_responder  master = new(gm);

    tb_budget(600000);
    ptp_pcap("runt_sweep");
    ts_setup(MODE_TWO_STEP, 100.0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(port_reg(p, PR_CTRL), 'h7);
      rel_runts_sent[p] = 0;
      rel_runt_length[p] = p * 9;
    end
    rel_learn_index = 0;
    tb_gm_port(gm);
    rel_check_idle("runt_sweep_start");
    add_tx_listener(master);
    fork
      rel_serve_runts(master);
    join_none

    for (int p = 0; p < NUM_PORTS; p++)
      runt_sweep_port(p, gm, requests);
    tb_drain(200000);
    while (master.requests.size() != 0)
      @(posedge clk);
    tb_drain(20000);
    disable fork;
    master.port = -1;

    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_RX_RUNT), value);
      if (value != rel_runts_sent[p])
        tb_error($sformatf("port %0d: %0d runts sent, RX_RUNT is %0d", p, rel_runts_sent[p], value));
    end
    $display("MEASURE runt_sweep_learns %0d", rel_learn_index);
    $display("MEASURE runt_sweep_answered %0d of %0d Delay_Req", master.answered, requests);
    if (master.answered != requests)
      tb_error($sformatf("%0d Delay_Req sent, %0d answered", requests, master.answered));
    ts_results("runt_sweep", master.answered, 1'b0, count);
    if (count != master.answered)
      tb_error($sformatf("%0d Delay_Resp corrected from the table, %0d sent", count, master.answered));
    ts_check_occupancy("runt_sweep_end");
    ts_check_counters();
    tb_check_counters();
    tb_wait_cycles(2000);
    rel_check_idle("runt_sweep_idle");
    ptp_pcap_done();
    ptp_cycles("runt_sweep", start);
  endtask

  // ===========================================================================
  // mixed_line_rate
  // ===========================================================================

  // Ports 0 to 6 each send to the next port at line rate a mix of Syncs in
  // the PTP class, frames of an identified stream and frames of a metered
  // stream. Port 7 sends untagged frames of 64 bytes in class 0 to port 0 at
  // line rate. Each egress port takes exactly one ingress port, so the model
  // expects every frame.
  function automatic bit [47:0] mixed_stream_mac(int p, int metered);
    return {8'h02, 8'h00, 8'h00, 8'hCD, 8'(metered), 8'(p)};
  endfunction

  task automatic mixed_source(input int p, input realtime stop_ps, inout int sent);
    int k = 0;
    int dst = (p + 1) % NUM_PORTS;
    while ($realtime < stop_ps) begin
      zt_rx_frame f;
      case (k % 4)
        0: begin
          ptp_send(p, dst, PTP_ENCAPS[(k / 4) % 6], "sync", 0, 6, 1'b0, 0, 0, f);
          while (!f.sent)
            @(posedge clk);
        end
        1, 2: psf_send(p, mixed_stream_mac(p, 0), 3, $urandom_range(64, 1518), 6, 0, 1'b1);
        default: psf_send(p, mixed_stream_mac(p, 1), 5, $urandom_range(64, 600), 6, 0, 1'b1);
      endcase
      k++;
      sent++;
    end
  endtask

  task automatic test_mixed_line_rate();
    longint unsigned start = cycle;
    realtime         stop_ps;
    int              sent [NUM_PORTS];
    int              count;

    tb_budget(300000);
    ptp_pcap("mixed_line_rate");
    ptp_setup(0, 100.0);
    apb_write(port_reg(NUM_PORTS - 1, PR_VLAN), 1);
    psf_setup();
    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      int dst = (p + 1) % NUM_PORTS;
      psf_stream(mixed_stream_mac(p, 0), 1, 1 << dst, 100 + p);
      psf_filter(100 + p, 1'b1, 0, 0, 1'b0, 0, 1'b0, 1522);
      psf_stream(mixed_stream_mac(p, 1), 1, 1 << dst, 110 + p);
      psf_filter(110 + p, 1'b1, 0, 0, 1'b1, 120 + p, 1'b0, 1522);
      psf_meter(120 + p, 4095, 0, 60000, 0);
    end
    zt_ptp_stats_clear();
    tb_wait_cycles(50);

    stop_ps = $realtime + 40000 * CYCLE_PS;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int src = p;
      sent[p] = 0;
      fork
        if (src == NUM_PORTS - 1) begin
          int n = 0;
          while ($realtime < stop_ps) begin
            zt_rx_frame f = new();
            f.port = src;
            f.data = ptp_da_mac_frame(src, 0, 64, n);
            f.gap_beats = 6;
            phy_send_wait(f);
            n++;
            sent[src]++;
          end
        end else begin
          mixed_source(src, stop_ps, sent[src]);
        end
      join_none
    end
    wait_until_ps(stop_ps);
    tb_drain(100000);
    disable fork;

    foreach (sent[p])
      $display("MEASURE mixed_line_rate_port%0d_frames %0d", p, sent[p]);
    ptp_results("mixed_line_rate", NUM_PORTS, 1'b0, count);
    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      psf_check_counters(100 + p, "identified stream");
      psf_check_counters(110 + p, "metered stream");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int value;
      psf_check_drops(p);
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
      if (value != 0)
        tb_error($sformatf("DROP_NO_CELL of port %0d is %0d, no egress port is oversubscribed", p, value));
    end
    tb_check_counters();
    ptp_pcap_done();
    $display("MEASURE mixed_line_rate_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // ingress_waits
  // ===========================================================================

  // Ports 0 to 6 send only urgent, identified or metered frames, most of them
  // of 64 bytes so that their decisions come as often as a lane allows: Syncs
  // in the PTP class, frames of an identified stream in scheduled class 6,
  // frames of a metered stream in class 5 and unidentified frames in class 6.
  // Port 7 sends 64-byte best-effort frames at line rate, so that each of its
  // decisions waits behind the urgent decisions of the other lanes. Each
  // egress port takes exactly one ingress port, so the model expects every
  // frame, in order within its class.
  localparam int WAITS_SCHEDULED  = 6;
  localparam int WAITS_RESERVE    = 64;

  task automatic waits_source(input int p, input realtime stop_ps, inout int sent);
    int k = 0;
    int dst = (p + 1) % NUM_PORTS;
    while ($realtime < stop_ps) begin
      zt_rx_frame f;
      case (k % 8)
        0: begin
          ptp_send(p, dst, PTP_ENCAPS[(k / 8) % 6], "sync", 0, 6, 1'b0, 0, 0, f);
          while (!f.sent)
            @(posedge clk);
        end
        1, 4: psf_send(p, mixed_stream_mac(p, 0), WAITS_SCHEDULED, 64, 6, 0, 1'b1);
        2, 6: psf_send(p, mixed_stream_mac(p, 1), 5, $urandom_range(0, 3) == 0 ? $urandom_range(65, 300) : 64, 6, 0,
                       1'b1);
        3:    psf_send(p, {8'h02, 8'h5A, 8'h54, 8'h00, 8'h00, 8'(dst)}, WAITS_SCHEDULED, 64, 6, 0, 1'b1);
        default: psf_send(p, mixed_stream_mac(p, 0), WAITS_SCHEDULED, $urandom_range(64, 128), 6, 0, 1'b1);
      endcase
      k++;
      sent++;
    end
  endtask

  task automatic test_ingress_waits();
    longint unsigned start = cycle;
    realtime         stop_ps;
    int              sent [NUM_PORTS];
    int unsigned     matched [EG_PORTS];
    int unsigned     skipped [EG_PORTS];
    int              count;

    tb_budget(250000);
    ptp_pcap("ingress_waits");
    ptp_setup(0, 100.0);
    apb_write(port_reg(NUM_PORTS - 1, PR_VLAN), 1);
    for (int p = 0; p < NUM_PORTS; p++)
      apb_write(REG_QCFG + 4 * (8 * p + WAITS_SCHEDULED), (2047 << 16) | WAITS_RESERVE);
    psf_setup();
    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      int dst = (p + 1) % NUM_PORTS;
      psf_stream(mixed_stream_mac(p, 0), 1, 1 << dst, 100 + p);
      psf_filter(100 + p, 1'b1, 0, 0, 1'b0, 0, 1'b0, 1522);
      psf_stream(mixed_stream_mac(p, 1), 1, 1 << dst, 110 + p);
      psf_filter(110 + p, 1'b1, 0, 0, 1'b1, 120 + p, 1'b0, 1522);
      psf_meter(120 + p, 4095, 0, 60000, 0);
    end
    zt_ptp_stats_clear();
    tb_drain(2000);
    matched = sb.matched;
    skipped = sb.skipped;

    // Every lane starts in one cycle, so that the decisions of the 64-byte
    // frames meet at the arbiter
    stop_ps = $realtime + 30000 * CYCLE_PS;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int src = p;
      sent[p] = 0;
      fork
        if (src == NUM_PORTS - 1) begin
          int n = 0;
          while ($realtime < stop_ps) begin
            zt_rx_frame f = new();
            f.port = src;
            f.data = ptp_da_mac_frame(src, 0, 64, n);
            f.gap_beats = 6;
            phy_send_wait(f);
            n++;
            sent[src]++;
          end
        end else begin
          waits_source(src, stop_ps, sent[src]);
        end
      join_none
    end
    wait_until_ps(stop_ps);
    tb_drain(50000);
    disable fork;

    // No copy lost or refused, each egress port took its one ingress port
    for (int p = 0; p < NUM_PORTS; p++) begin
      int src = (p + NUM_PORTS - 1) % NUM_PORTS;
      int value;
      $display("MEASURE ingress_waits_port%0d_frames %0d", src, sent[src]);
      if (sb.matched[p] - matched[p] != sent[src] || sb.skipped[p] != skipped[p])
        tb_error($sformatf("port %0d: %0d frames sent to it, %0d matched, %0d optional copies missing", p, sent[src],
                           sb.matched[p] - matched[p], sb.skipped[p] - skipped[p]));
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_DROP_NO_CELL), value);
      if (value != 0)
        tb_error($sformatf("DROP_NO_CELL of port %0d is %0d, no egress port is oversubscribed", p, value));
      psf_check_drops(p);
    end
    ptp_results("ingress_waits", NUM_PORTS, 1'b0, count);
    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      psf_check_counters(100 + p, "identified stream");
      psf_check_counters(110 + p, "metered stream");
    end
    tb_check_counters();
    ptp_pcap_done();
    $display("MEASURE ingress_waits_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_msg_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "tc_msg_cross":   test_tc_msg_cross();
      "gb_hold":        test_gb_hold();
      "psf_meter_pass": test_psf_meter_pass();
      "runt_sweep":     test_runt_sweep();
      "mixed_line_rate": test_mixed_line_rate();
      "ingress_waits":   test_ingress_waits();
      default:        found = 1'b0;
    endcase
  endtask
