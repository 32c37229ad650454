// =============================================================================
// zt_tb_tests_servo.svh : peer delay, rate ratio and servo tests
// =============================================================================

  import zt_tb_peer_pkg::*;

  // ===========================================================================
  // Model imports
  // ===========================================================================

  import "DPI-C" function void zt_servo_model_config(input real kp, input real ki, input real slew_max,
                                                     input real addend_range, input real lock_bound_ns,
                                                     input int lock_count, input real offset_limit_ns,
                                                     input int delay_filt);
  import "DPI-C" function void zt_servo_model_enable();
  import "DPI-C" function void zt_servo_model_adjust(input real adj);
  import "DPI-C" function int zt_servo_model_update(input real theta_units, output real slew, output real adj,
                                                    output int locked, output int stopped, output int updates);
  import "DPI-C" function void zt_servo_model_rearm();
  import "DPI-C" function void zt_servo_loop_start(input real offset_ns, input real gm_ppm);
  import "DPI-C" function real zt_servo_loop_theta();
  import "DPI-C" function void zt_servo_loop_advance(input real cycles);
  import "DPI-C" function real zt_pdly_filter(input int first, input real mld_units, input real delay_units,
                                              input int shift);
  import "DPI-C" function void zt_ptp_gm_ppm(input real ppm);
  import "DPI-C" function void zt_local_pcap(input byte unsigned frame[PTP_BYTES], input int len,
                                             input longint time_ps, input int port, input int msg_type,
                                             input int sequence_id, input int corrected,
                                             input longint expected, input longint seen, input int fcs);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int  PD_CTRL          = 'h3000;
  localparam int  PD_SRC_MAC_LO    = 'h3004;
  localparam int  PD_SRC_MAC_HI    = 'h3008;
  localparam int  PD_RR_WINDOW     = 'h300C;
  localparam int  PD_EPS_MEAS      = 'h3010;
  localparam int  PD_RR_STATUS     = 'h3014;
  localparam int  PD_IRQ_STATUS    = 'h3018;
  localparam int  PD_PORT          = 'h3100;
  localparam int  PD_PORT_STRIDE   = 'h20;
  localparam int  PDP_CTRL         = 'h00;
  localparam int  PDP_INTERVAL     = 'h04;
  localparam int  PDP_TIMEOUT      = 'h08;
  localparam int  PDP_MLD          = 'h0C;
  localparam int  PDP_NRR          = 'h10;
  localparam int  PDP_STATUS       = 'h14;
  localparam int  PDP_DELAY        = 'h18;
  localparam int  CNT_PDLY_EXCHANGE = 21;
  localparam int  CNT_PDLY_DISCARD  = 22;

  localparam int  SV_CTRL          = 'h4000;
  localparam int  SV_CMD           = 'h4004;
  localparam int  SV_STATUS        = 'h4008;
  localparam int  SV_IRQ_STATUS    = 'h400C;
  localparam int  SV_KP            = 'h4014;
  localparam int  SV_KI            = 'h4018;
  localparam int  SV_SLEW_MAX      = 'h401C;
  localparam int  SV_ADDEND_RANGE  = 'h4020;
  localparam int  SV_LOCK_BOUND    = 'h4024;
  localparam int  SV_LOCK_COUNT    = 'h4028;
  localparam int  SV_OFFSET_LIMIT  = 'h402C;
  localparam int  SV_SYNC_TIMEOUT  = 'h4030;
  localparam int  SV_ADJUST        = 'h4034;
  localparam int  SV_OFFSET_LO     = 'h4040;
  localparam int  SV_DELAY_LO      = 'h4048;
  localparam int  SV_SLEW          = 'h4050;
  localparam int  SV_SYNC_COUNT    = 'h4054;

  localparam int  SV_LOCKED        = 'h1;
  localparam int  SV_STOPPED       = 'h2;
  localparam int  SV_TIMED_OUT     = 'h4;
  localparam int  SV_DELAY_VALID   = 'h8;

  localparam bit [47:0] SV_SRC_MAC = 48'h025A_5400_5C00;
  localparam bit [63:0] SV_CLOCK   = 64'h025A_54FF_FE00_5C00;

  // Bounds the testbench holds results to where the specification gives a
  // mechanism but no figure: a single delay from stamps within +-4 ns, and a
  // measured offset against the clock offset found from ToD snapshots
  localparam real PD_DELAY_LIMIT_NS = 2.5;
  localparam real SV_THETA_LIMIT_NS = 8.0;
  localparam real SV_TRACK_LIMIT_NS = 3.0;
  localparam real SV_LOCK_NS        = 50.0;
  localparam real SV_UPDATE_CYCLES  = 96.0;

  // ===========================================================================
  // Configuration and access
  // ===========================================================================

  function automatic int pd_port(int p, int offset);
    return PD_PORT + PD_PORT_STRIDE * p + offset;
  endfunction

  // Own frames of the switch: source address, clockIdentity, and the
  // scoreboard told to leave them to the tests
  task automatic sv_identity(input int gm_port, input bit rr_auto);
    apb_write(PD_SRC_MAC_LO, SV_SRC_MAC[31:0]);
    apb_write(PD_SRC_MAC_HI, SV_SRC_MAC[47:32]);
    apb_write(REG_CLOCK_ID_LO, SV_CLOCK[31:0]);
    apb_write(REG_CLOCK_ID_HI, SV_CLOCK[63:32]);
    local_src_mac   = SV_SRC_MAC;
    local_src_valid = 1'b1;
    tb_gm_port(gm_port, rr_auto);
  endtask

  task automatic sv_read64(input int lo_addr, output longint value);
    int lo, hi;
    apb_read(lo_addr, lo);
    apb_read(lo_addr + 4, hi);
    value = {hi, lo};
  endtask

  // RC as a line through one snapshot, which truncates to whole ns
  realtime rc_ref_ps;
  real     rc_ref_ns;
  real     rc_rate;

  task automatic sv_rc_reference(input real ppm);
    int ns, sec;
    apb_read(PTP_REG_RC_NS, ns);
    rc_ref_ps = $realtime - 2 * CYCLE_PS;
    apb_read(PTP_REG_RC_SEC_LO, sec);
    rc_ref_ns = real'(sec) * 1.0e9 + real'(ns & 'h3FFF_FFFF) + 0.5;
    rc_rate = 1.0 + ppm * 1.0e-6;
  endtask

  function automatic real sv_rc_at(realtime t_ps);
    return rc_ref_ns + (t_ps - rc_ref_ps) / 1000.0 * rc_rate;
  endfunction

  // Local frame to the capture, with the model's expected correction
  function automatic void sv_pcap(zt_tx_frame f, input bit corrected, input longint expected);
    byte unsigned buffer[PTP_BYTES];
    zt_ptp_msg    msg = ptp_parse(f.data);
    foreach (f.data[i])
      buffer[i] = f.data[i];
    zt_local_pcap(buffer, f.data.size(), longint'(f.sfd_ps), f.port, msg.msg_type, msg.sequence_id, corrected,
                  corrected ? expected : msg.correction, msg.correction, fcs_ok(f.data) ? 1 : 2);
  endfunction

  // Own Pdelay_Req and Delay_Req to the capture. The formats table fixes their
  // correctionField at 0, so that is the expected value.
  class sv_request_capture extends zt_tx_listener;
    int frames;

    virtual function void observe(zt_tx_frame f);
      byte unsigned buffer[PTP_BYTES];
      zt_ptp_msg    msg;
      if (!local_src_valid || f.data.size() < 12 || f.data.size() > PTP_BYTES ||
          {f.data[6], f.data[7], f.data[8], f.data[9], f.data[10], f.data[11]} != local_src_mac)
        return;
      msg = ptp_parse(f.data);
      if (!msg.found || (msg.msg_type != MSG_PDELAY_REQ && msg.msg_type != MSG_DELAY_REQ))
        return;
      foreach (f.data[i])
        buffer[i] = f.data[i];
      zt_local_pcap(buffer, f.data.size(), longint'(f.sfd_ps), f.port, msg.msg_type, msg.sequence_id, 0, 0,
                    msg.correction, fcs_ok(f.data) ? 1 : 2);
      frames++;
    endfunction
  endclass

  // Fields every local Pdelay frame shares (formats table of the peer-delay section)
  function automatic void pd_check_format(zt_tx_frame f, input int port, input int msg_type,
                                          input zt_rx_frame request);
    zt_ptp_msg req = ptp_parse(request.data);
    zt_ptp_msg msg = ptp_parse(f.data);
    string     what = "";
    if (f.data.size() != 72)
      what = $sformatf("%s length %0d;", what, f.data.size());
    if (!fcs_ok(f.data))
      what = {what, " bad FCS;"};
    if ({f.data[0], f.data[1], f.data[2], f.data[3], f.data[4], f.data[5]} != 48'h0180_C200_000E)
      what = {what, " destination;"};
    if ({f.data[6], f.data[7], f.data[8], f.data[9], f.data[10], f.data[11]} != SV_SRC_MAC)
      what = {what, " source address;"};
    if (msg.msg_type != msg_type || {f.data[16], f.data[17]} != 16'd54)
      what = $sformatf("%s type %0d length field %0d;", what, msg.msg_type, {f.data[16], f.data[17]});
    if (peer_get_identity(f.data, 14 + PTP_SOURCE) != {SV_CLOCK, 16'(port + 1)})
      what = {what, " sourcePortIdentity;"};
    if (peer_get_identity(f.data, 14 + PTP_REQUESTING) != peer_get_identity(request.data, req.offset + PTP_SOURCE))
      what = {what, " requestingPortIdentity;"};
    if (msg.sequence_id != req.sequence_id)
      what = {what, " sequenceId;"};
    if (f.data[14 + PTP_CONTROL] != 8'd5 || f.data[14 + PTP_LOG_INTERVAL] != 8'h7F)
      what = {what, " control or logMessageInterval;"};
    if (what != "")
      tb_error($sformatf("port %0d local type %0d seq %0d:%s", port, msg_type, msg.sequence_id, what));
  endfunction

  // ===========================================================================
  // pdly_resp
  // ===========================================================================

  // Ideal initiators on two ports. In one-step mode the switch's Pdelay_Resp
  // carries the turnaround, in two-step mode t2 and t3 on the RC.
  task automatic test_pdly_resp();
    longint unsigned start = cycle;
    int        ports [2] = '{2, 5};
    int        answers = 0;
    real       worst_turn = 0.0, worst_t2 = 0.0, worst_t3 = 0.0, sum_turn = 0.0;
    zt_tb_peer peers [2];

    tb_budget(400000);
    ptp_pcap("pdly_resp");
    ts_setup(MODE_P2P, 100.0);
    sv_identity(0, 1'b0);
    sv_rc_reference(100.0);
    foreach (ports[i]) begin
      peers[i] = new(ports[i], 0.0, 300.0e3, 1'b0);
      add_tx_listener(peers[i]);
    end

    for (int round = 0; round < 2; round++) begin
      tb_tc_mode(round ? (MODE_P2P | MODE_TWO_STEP) : MODE_P2P);
      for (int k = 0; k < 24; k++)
        foreach (ports[i]) begin
          zt_rx_frame req;
          zt_tx_frame resp, follow;
          zt_ptp_msg  req_msg;
          int         seq = 100 * round + k;

          // Load on the port's egress in a higher class for some exchanges
          if (k % 3 == 2)
            ptp_burst((ports[i] + 1) % NUM_PORTS, ports[i], 2);
          peers[i].answers.delete();
          peers[i].send_request(seq, req);
          req_msg = ptp_parse(req.data);
          tb_wait_cycles(k % 3 == 2 ? 2600 : 600);
          if (peers[i].answers.size() != (round ? 2 : 1)) begin
            tb_error($sformatf("port %0d %s: %0d answers to Pdelay_Req %0d", ports[i],
                               round ? "two-step" : "one-step", peers[i].answers.size(), seq));
            continue;
          end
          resp = peers[i].answers[0];
          pd_check_format(resp, ports[i], MSG_PDELAY_RESP, req);
          answers++;

          if (!round) begin
            // Turnaround on grandmaster time, RC times RR
            zt_ptp_msg msg = ptp_parse(resp.data);
            real       turn_ns = real'(msg.correction - req_msg.correction) / 65536.0;
            real       expect_ns = (resp.sfd_ps - req.sfd_ps) / 1000.0;
            real       error_ns = turn_ns - expect_ns;
            sv_pcap(resp, 1'b1, req_msg.correction + longint'(expect_ns * 65536.0));
            sum_turn += error_ns;
            if (error_ns < 0.0) error_ns = -error_ns;
            if (error_ns > worst_turn) worst_turn = error_ns;
            if (error_ns > 4.1)
              tb_error($sformatf("port %0d one-step seq %0d: turnaround %0.3f ns, wire gives %0.3f ns", ports[i], seq,
                                 turn_ns, expect_ns));
            if (resp.data[14 + PTP_FLAGS] != 0 || peer_get_ns(resp.data, 14 + PTP_TIMESTAMP) != 0.0)
              tb_error($sformatf("port %0d one-step seq %0d: flags or timestamp not zero", ports[i], seq));
          end else begin
            // t2 and t3 on the RC, their fractions in the corrections
            zt_ptp_msg msg, fu_msg;
            real       t2_ns, t3_ns, e2, e3, eturn;
            follow = peers[i].answers[1];
            pd_check_format(follow, ports[i], MSG_PDELAY_RESP_FU, req);
            msg = ptp_parse(resp.data);
            fu_msg = ptp_parse(follow.data);
            t2_ns = peer_get_ns(resp.data, 14 + PTP_TIMESTAMP) - real'(msg.correction) / 65536.0;
            t3_ns = peer_get_ns(follow.data, 14 + PTP_TIMESTAMP) +
                    real'(fu_msg.correction - req_msg.correction) / 65536.0;
            e2 = t2_ns - sv_rc_at(req.sfd_ps);
            e3 = t3_ns - sv_rc_at(resp.sfd_ps);
            eturn = (t3_ns - t2_ns) - (resp.sfd_ps - req.sfd_ps) / 1000.0 * rc_rate;
            sv_pcap(resp, 1'b1, -longint'((sv_rc_at(req.sfd_ps) - $floor(sv_rc_at(req.sfd_ps))) * 65536.0));
            sv_pcap(follow, 1'b1, req_msg.correction +
                    longint'((sv_rc_at(resp.sfd_ps) - $floor(sv_rc_at(resp.sfd_ps))) * 65536.0));
            if (resp.data[14 + PTP_FLAGS] != 8'h02)
              tb_error($sformatf("port %0d two-step seq %0d: twoStepFlag clear", ports[i], seq));
            if (e2 < 0.0) e2 = -e2;
            if (e3 < 0.0) e3 = -e3;
            if (eturn < 0.0) eturn = -eturn;
            if (e2 > worst_t2) worst_t2 = e2;
            if (e3 > worst_t3) worst_t3 = e3;
            if (eturn > worst_turn) worst_turn = eturn;
            if (e2 > 4.0 + 1.1 || e3 > 1.1 || eturn > 4.1)
              tb_error($sformatf("port %0d two-step seq %0d: t2 off by %0.3f ns, t3 by %0.3f ns, t3 - t2 by %0.3f ns",
                                 ports[i], seq, e2, e3, eturn));
          end
        end
    end

    // Not answered with RESP_EN clear
    apb_write(pd_port(ports[0], PDP_CTRL), 'h0004_0800);
    begin
      zt_rx_frame req;
      peers[0].answers.delete();
      peers[0].send_request(500, req);
      tb_wait_cycles(2000);
      if (peers[0].answers.size() != 0)
        tb_error($sformatf("port %0d answered a Pdelay_Req with RESP_EN clear", ports[0]));
    end

    $display("MEASURE pdly_resp_answers %0d", answers);
    $display("MEASURE pdly_resp_turnaround_err_max_ns %0.3f", worst_turn);
    $display("MEASURE pdly_resp_turnaround_err_mean_ns %0.3f", sum_turn / 48.0);
    $display("MEASURE pdly_resp_t2_err_max_ns %0.3f", worst_t2);
    $display("MEASURE pdly_resp_t3_err_max_ns %0.3f", worst_t3);
    if (answers != 96)
      tb_error($sformatf("%0d exchanges answered, 96 requested", answers));
    tb_drain(20000);
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("pdly_resp", start);
  endtask

  // ===========================================================================
  // pdly_init
  // ===========================================================================

  // meanLinkDelay and the neighbor rate ratio of one port against the model
  task automatic pd_check_results(input string label, input int port, zt_tb_peer peer, input int shift,
                                  input int nrr_n, input real window_ns, input real rc_ppm);
    int     status, mld, delay, nrr;
    real    model_mld = 0.0;
    real    expect_nrr = ((1.0 + peer.ppm * 1.0e-6) / (1.0 + rc_ppm * 1.0e-6) - 1.0) * 2199023255552.0;
    real    nrr_limit = 8.0 / window_ns * 2199023255552.0 + 2.0;
    real    delay_err, mld_err;
    foreach (peer.expect_delay_ns[i])
      model_mld = zt_pdly_filter(i == 0, model_mld, peer.expect_delay_ns[i] * 65536.0, shift);
    apb_read(pd_port(port, PDP_STATUS), status);
    apb_read(pd_port(port, PDP_MLD), mld);
    apb_read(pd_port(port, PDP_DELAY), delay);
    apb_read(pd_port(port, PDP_NRR), nrr);
    delay_err = real'(delay) / 65536.0 - peer.expect_delay_ns[$];
    mld_err = (real'(mld) - model_mld) / 65536.0;
    $display("MEASURE %s_port%0d_delay_err_ns %0.3f", label, port, delay_err);
    $display("MEASURE %s_port%0d_mld_err_ns %0.3f (MLD %0.3f ns, link %0.1f ns)", label, port, mld_err,
             real'(mld) / 65536.0, peer.link_ps / 1000.0);
    $display("MEASURE %s_port%0d_nrr_err %0.1f units of 2^-41, bound %0.1f", label, port, real'(nrr) - expect_nrr,
             nrr_limit);
    if (!status[0])
      tb_error($sformatf("%s port %0d: MLD_VALID clear after %0d exchanges", label, port, peer.expect_delay_ns.size()));
    if (delay_err > PD_DELAY_LIMIT_NS || delay_err < -PD_DELAY_LIMIT_NS)
      tb_error($sformatf("%s port %0d: DELAY %0.3f ns, model %0.3f ns", label, port, real'(delay) / 65536.0,
                         peer.expect_delay_ns[$]));
    if (mld_err > PD_DELAY_LIMIT_NS || mld_err < -PD_DELAY_LIMIT_NS)
      tb_error($sformatf("%s port %0d: MLD %0.3f ns, model %0.3f ns", label, port, real'(mld) / 65536.0,
                         model_mld / 65536.0));
    if (peer.two_step && nrr_n > 0) begin
      if (!status[1])
        tb_error($sformatf("%s port %0d: NRR_VALID clear", label, port));
      if (real'(nrr) - expect_nrr > nrr_limit || expect_nrr - real'(nrr) > nrr_limit)
        tb_error($sformatf("%s port %0d: NRR %0d, model %0.1f", label, port, nrr, expect_nrr));
    end
  endtask

  task automatic pd_wait_exchanges(zt_tb_peer peer, input int count, input int max_cycles);
    int waited = 0;
    while (peer.expect_delay_ns.size() < count && waited < max_cycles) begin
      tb_wait_cycles(256);
      waited += 256;
    end
    if (peer.expect_delay_ns.size() < count)
      tb_error($sformatf("port %0d: %0d exchanges in %0d cycles, %0d expected", peer.port,
                         peer.expect_delay_ns.size(), max_cycles, count));
  endtask

  // Stop new requests and let the open exchange finish
  task automatic pd_quiet(input int port);
    apb_write(pd_port(port, PDP_INTERVAL), 32'h7FFF_FFFF);
    tb_wait_cycles(1500);
  endtask

  task automatic test_pdly_init();
    longint unsigned start = cycle;
    bit        ci_span = $test$plusargs("SPAN=ci");
    int        interval = ci_span ? 4096 : 8192;
    int        exchanges = ci_span ? 12 : 24;
    int        shift = 2;
    int        nrr_n = 4;
    int        ports [2] = '{3, 6};
    real       ppms [2] = '{100.0, -100.0};
    zt_tb_peer peers [2];
    int        faults [6] = '{FAULT_LOSE, FAULT_DUPLICATE, FAULT_SEQUENCE, FAULT_FU_FIRST, FAULT_FU_SOURCE,
                              FAULT_OTHER_PORT};
    sv_request_capture capture = new();

    tb_budget(1200000);
    ptp_pcap("pdly_init");
    ts_setup(MODE_P2P, 30.0);
    sv_identity(0, 1'b0);
    add_tx_listener(capture);

    foreach (ports[i]) begin
      peers[i] = new(ports[i], ppms[i], (400.0 + 170.0 * i) * 1000.0, i == 0);
      peers[i].check_requests = 1'b1;
      add_tx_listener(peers[i]);
    end
    fork
      peers[0].serve();
      peers[1].serve();
    join_none
    foreach (ports[i]) begin
      apb_write(pd_port(ports[i], PDP_INTERVAL), interval);
      apb_write(pd_port(ports[i], PDP_TIMEOUT), 4000);
      apb_write(pd_port(ports[i], PDP_CTRL), (nrr_n << 16) | (shift << 8) | 'h3);
    end

    // Good exchanges, then the results against the model
    pd_wait_exchanges(peers[0], exchanges, 400000);
    pd_wait_exchanges(peers[1], exchanges, 400000);
    foreach (ports[i])
      pd_quiet(ports[i]);
    foreach (ports[i])
      pd_check_results("pdly_init", ports[i], peers[i], shift, nrr_n, real'(nrr_n * interval) * 16.0, 30.0);

    // Exchanges counted on both ports
    foreach (ports[i]) begin
      int value;
      ptp_counter(ports[i], CNT_PDLY_EXCHANGE, value);
      $display("MEASURE pdly_init_port%0d_exchanges_counted %0d", ports[i], value);
      if (value != peers[i].expect_delay_ns.size())
        tb_error($sformatf("port %0d: PDLY_EXCHANGE %0d, %0d exchanges answered", ports[i], value,
                           peers[i].expect_delay_ns.size()));
    end

    // Faults on the two-step port: each exchange discarded and counted, the
    // last good values kept
    apb_write(PD_IRQ_STATUS, 'h1FF);
    apb_write(pd_port(ports[0], PDP_INTERVAL), interval);
    foreach (faults[j]) begin
      int mld_before, mld_after, nrr_before, nrr_after, irq, discards_before, discards_after;
      int done = peers[0].expect_delay_ns.size();
      ptp_counter(ports[0], CNT_PDLY_DISCARD, discards_before);
      apb_read(pd_port(ports[0], PDP_MLD), mld_before);
      apb_read(pd_port(ports[0], PDP_NRR), nrr_before);
      while (peers[0].requests.size() != 0)
        @(posedge clk);
      peers[0].fault = faults[j];
      tb_wait_cycles(interval + 2000);
      apb_read(PD_IRQ_STATUS, irq);
      apb_read(pd_port(ports[0], PDP_MLD), mld_after);
      apb_read(pd_port(ports[0], PDP_NRR), nrr_after);
      $display("MEASURE pdly_init_fault%0d_irq 0x%0h", faults[j], irq);
      if (!irq[ports[0]])
        tb_error($sformatf("fault %0d: no DISCARD bit for port %0d in IRQ_STATUS (0x%0h)", faults[j], ports[0], irq));
      apb_write(PD_IRQ_STATUS, 1 << ports[0]);
      ptp_counter(ports[0], CNT_PDLY_DISCARD, discards_after);
      if (discards_after != discards_before + 1)
        tb_error($sformatf("fault %0d: PDLY_DISCARD of port %0d rose by %0d, one discard expected", faults[j],
                           ports[0], discards_after - discards_before));
      if (peers[0].expect_delay_ns.size() == done && (mld_after != mld_before || nrr_after != nrr_before))
        tb_error($sformatf("fault %0d: MLD %0d -> %0d, NRR %0d -> %0d without a good exchange", faults[j],
                           mld_before, mld_after, nrr_before, nrr_after));
      tb_wait_cycles(2 * interval);
    end
    pd_quiet(ports[0]);
    pd_check_results("pdly_init_after_faults", ports[0], peers[0], shift, 0, 1.0, 30.0);

    disable fork;
    peers[0].port = -1;
    peers[1].port = -1;
    $display("MEASURE pdly_init_exchanges %0d %0d", peers[0].expect_delay_ns.size(), peers[1].expect_delay_ns.size());
    tb_drain(20000);
    $display("MEASURE pdly_init_captured_requests %0d", capture.frames);
    ptp_pcap_done();
    ptp_cycles("pdly_init", start);
  endtask

  // ===========================================================================
  // rr_track
  // ===========================================================================

  // Expected EPS of the estimator from the known rates, as the rate-ratio
  // section computes it
  function automatic real rr_expect(real gm_ppm, longint addend);
    real e = gm_ppm * 1.0e-6 * 2199023255552.0;
    real a = (real'(addend) / 4294967296.0 - 16.0) / 16.0 * 2199023255552.0;
    return (e - a) - (e - a) * a / 2199023255552.0;
  endfunction

  task automatic rr_check(input string label, input real gm_ppm, input longint addend, input real window_ns);
    int  eps, status;
    real expect_eps = rr_expect(gm_ppm, addend);
    real limit = 8.0 / window_ns * 2199023255552.0 + 2.0;
    apb_read(PD_EPS_MEAS, eps);
    apb_read(PD_RR_STATUS, status);
    $display("MEASURE %s_eps %0d model %0.1f error %0.1f bound %0.1f estimates %0d", label, eps, expect_eps,
             real'(eps) - expect_eps, limit, status[31:16]);
    if (!status[0])
      tb_error($sformatf("%s: RR_VALID clear", label));
    if (real'(eps) - expect_eps > limit || expect_eps - real'(eps) > limit)
      tb_error($sformatf("%s: EPS_MEAS %0d, model %0.1f, bound %0.1f", label, eps, expect_eps, limit));
  endtask

  task automatic rr_syncs(zt_tb_rate_gm gm, input int count, input int interval);
    for (int k = 0; k < count; k++) begin
      zt_rx_frame f;
      realtime    next_ps = $realtime + interval * CYCLE_PS;
      gm.send_sync(f);
      while ($realtime < next_ps)
        @(posedge clk);
    end
  endtask

  task automatic test_rr_track();
    longint unsigned start = cycle;
    int           interval = 2048;
    int           window = $test$plusargs("SPAN=ci") ? 8 : 32;
    real          window_ns = real'(window * interval) * 16.0;
    zt_tb_rate_gm gm;
    longint       addend;
    int           count;
    int           eps_meas;

    tb_budget(1200000);
    ptp_pcap("rr_track");
    ts_setup(0, 0.0);
    sv_identity(0, 1'b1);
    apb_write(PD_RR_WINDOW, window);
    gm = new(0, 0, "l2", 100.0, 5.0e12);

    // +100 ppm, addend nominal
    rr_syncs(gm, 3 * window + 2, interval);
    rr_check("rr_track_plus100", 100.0, 64'd16 << 32, window_ns);

    // Addend moved: the offset a comes off within 400 cycles
    addend = longint'(16.0 * (1.0 + 20.0e-6) * 4294967296.0);
    apb_write(PTP_REG_ADDEND_FR, int'(addend[31:0]));
    tb_wait_cycles(500);
    rr_check("rr_track_addend", 100.0, addend, window_ns);

    // Residence corrected with the measured ratio while RR_EPS stays 0. The
    // model is told the grandmaster's rate and the ratio that the estimator
    // measured, which rr_check has just held to its bound around rr_expect.
    // With the expected ratio instead, the estimator's error at the short
    // window (up to 30 ppm) would add up to 4 ns over a residence of 140 us.
    apb_read(PD_EPS_MEAS, eps_meas);
    zt_ptp_gm_ppm(100.0);
    zt_model_apb_write(REG_RR_EPS, eps_meas, 'hF, to_fs($realtime));
    ptp_burst(6, 5, 12);
    for (int k = 0; k < 16; k++) begin
      zt_rx_frame f;
      ptp_send(4, 5, PTP_ENCAPS[k % 6], "sync", 0, 40, 1'b0, 0, 0, f);
    end
    tb_drain(60000);
    ptp_results("rr_track_corrections", 16, 1'b0, count);
    zt_model_apb_write(REG_RR_EPS, 0, 'hF, to_fs($realtime));
    zt_ptp_gm_ppm(0.0);

    // Frequency step to -100 ppm, tracked after one whole window
    gm.step_rate(-100.0);
    rr_syncs(gm, 2 * window + 2, interval);
    rr_check("rr_track_minus100", -100.0, addend, window_ns);

    tb_drain(20000);
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("rr_track", start);
  endtask

  // ===========================================================================
  // p2p_sync
  // ===========================================================================

  // Syncs enter on a port whose delay the switch measured itself. The model
  // adds LINK_DELAY, which is set to the measured MLD, and MLD is held to the
  // true link apart.
  task automatic test_p2p_sync();
    longint unsigned start = cycle;
    int        port = 2;
    int        mld, count;
    real       mld_err;
    zt_tb_peer peer;

    tb_budget(600000);
    ptp_pcap("p2p_sync");
    ts_setup(MODE_P2P, -100.0);
    sv_identity(0, 1'b0);
    peer = new(port, 0.0, 731.25e3, 1'b1);
    add_tx_listener(peer);
    fork
      peer.serve();
    join_none
    apb_write(pd_port(port, PDP_INTERVAL), 8192);
    apb_write(pd_port(port, PDP_TIMEOUT), 4000);
    apb_write(pd_port(port, PDP_CTRL), (4 << 16) | (1 << 8) | 'h3);
    pd_wait_exchanges(peer, 12, 200000);
    pd_quiet(port);
    pd_check_results("p2p_sync", port, peer, 1, 4, 4.0 * 8192 * 16.0, -100.0);
    apb_read(pd_port(port, PDP_MLD), mld);
    mld_err = real'(mld) / 65536.0 - peer.link_ps / 1000.0;
    apb_write(port_reg(port, PR_LINK_DELAY), mld);

    // Destinations leave out the ingress port, which never gets a copy back,
    // and the burst source
    foreach (PTP_ENCAPS[i]) begin
      zt_rx_frame f;
      int         sync_dst [6] = '{5, 6, 7, 0, 1, 3};
      int         pair_dst [6] = '{6, 7, 0, 1, 3, 5};
      ptp_burst(4, sync_dst[i], 2);
      for (int k = 0; k < 6; k++) begin
        ptp_send(port, sync_dst[i], PTP_ENCAPS[i], "sync", MODE_P2P, 30, 1'b0, 0, 0, f);
        ts_pair(port, pair_dst[i], PTP_ENCAPS[(i + k) % 6], 30);
      end
    end
    tb_tc_mode(MODE_P2P | MODE_TWO_STEP);
    foreach (PTP_ENCAPS[i])
      ts_pair(port, (i + 3) % NUM_PORTS, PTP_ENCAPS[i], 30);
    tb_drain(60000);

    ptp_results("p2p_sync_one_step", 36, 1'b1, count);
    ts_results("p2p_sync_two_step", 6, 1'b0, count);
    $display("MEASURE p2p_sync_mld_err_ns %0.3f", mld_err);
    if (mld_err > PD_DELAY_LIMIT_NS || mld_err < -PD_DELAY_LIMIT_NS)
      tb_error($sformatf("MLD %0.3f ns on a link of %0.3f ns", real'(mld) / 65536.0, peer.link_ps / 1000.0));
    disable fork;
    peer.port = -1;
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("p2p_sync", start);
  endtask

  // ===========================================================================
  // Servo loop
  // ===========================================================================

  class sv_result;
    int  syncs;
    int  lock_index = -1;
    real theta_err_max;
    real track_err_max;
    real slew_err_max;
    real adj_err_max;
    real offset_last;
    real offset_max_after_lock;
    bit  locked;
  endclass

  // Clock offset of the ToD from the grandmaster at a snapshot
  task automatic sv_offset(zt_tb_rate_gm gm, output realtime at_ps, output real offset_ns);
    realtime ref_ps;
    real     ref_ns;
    ptp_tod_reference(ref_ps, ref_ns);
    at_ps = ref_ps;
    offset_ns = ref_ns + 0.5 - gm.gm_time(ref_ps) / 1000.0;
  endtask

  task automatic sv_config(input int interval, input bit p2p, input int dreq_n, input int slew_max,
                           input int offset_limit, input int timeout);
    longint kp = longint'(0.7 * 1099511627776.0 / real'(interval) + 0.5);
    longint ki = longint'(0.3 * 1099511627776.0 / real'(interval) + 0.5);
    apb_write(SV_KP, int'(kp));
    apb_write(SV_KI, int'(ki));
    apb_write(SV_SLEW_MAX, slew_max);
    apb_write(SV_ADDEND_RANGE, 'h0200_0000);
    apb_write(SV_LOCK_BOUND, 50);
    apb_write(SV_LOCK_COUNT, 4);
    apb_write(SV_OFFSET_LIMIT, offset_limit);
    apb_write(SV_SYNC_TIMEOUT, timeout);
    apb_write(SV_ADJUST, 0);
    zt_servo_model_config(real'(kp), real'(ki), real'(slew_max), real'('h0200_0000), 50.0, 4,
                          real'(offset_limit), 2);
    zt_servo_model_adjust(0.0);
    apb_write(SV_CTRL, (dreq_n << 8) | (2 << 2) | (p2p << 1) | 1);
    zt_servo_model_enable();
  endtask

  // ToD set to the grandmaster's time plus an offset
  task automatic sv_set_tod(zt_tb_rate_gm gm, input real offset_ns);
    realtime at_ps = $realtime + 4 * CYCLE_PS;
    real     t_ns = gm.gm_time(at_ps) / 1000.0 + offset_ns;
    longint  seconds = longint'($floor(t_ns / 1.0e9));
    apb_write(PTP_REG_SET_SEC_HI, int'(seconds >> 32));
    apb_write(PTP_REG_SET_SEC_LO, int'(seconds));
    apb_write(PTP_REG_SET_NS, int'(t_ns - real'(seconds) * 1.0e9));
    apb_write(PTP_REG_TIME_CMD, PTP_TIME_SET);
    tb_wait_cycles(12);
  endtask

  // Path to the next Sync: the old rates until the update leaves, about
  // SV_UPDATE_CYCLES after the Sync's stamp, and the model's new ones after
  task automatic continue_track(input real offset_t2, input realtime t2_ps, input int prev_adj, input int prev_slew,
                                input real slew_model, input real adj_model, input real ppm, output real track_slack,
                                output realtime t2_prev_ps);
    real change = real'(prev_adj + prev_slew) - (adj_model + slew_model);
    if (change < 0.0) change = -change;
    zt_servo_loop_start(offset_t2 + SV_UPDATE_CYCLES * (real'(prev_adj + prev_slew) - adj_model - slew_model) /
                        4294967296.0, ppm);
    track_slack = SV_TRACK_LIMIT_NS + 48.0 * change / 4294967296.0;
    t2_prev_ps = t2_ps;
  endtask

  // One paired Sync per interval. Each update is held to the model's loop
  // arithmetic from the design's theta, theta to the clock offset from ToD
  // snapshots, and the ToD's path between Syncs to the model's ADJ and SLEW.
  // delay_kept: end to end, a delay is still held from exchanges of an earlier
  // run, because neither a time-out nor a ToD set or step clears D
  task automatic sv_run(zt_tb_rate_gm gm, input string label, input int interval, input int syncs,
                        input real link_ns, input bit p2p, sv_result r, input bit delay_kept = 1'b0);
    int     count_before, count_after, status;
    longint theta_units, delay_units;
    int     slew_reg, adj_reg;
    real    slew_model, adj_model, predicted_ns;
    int     locked, stopped, updates;
    bit     have_prediction = 1'b0;
    real    kp_units, ki_units;
    real    track_slack = 0.0;
    realtime t2_prev_ps;
    int     prev_adj, prev_slew;
    bit     delay_known = p2p || delay_kept;

    // The model's loop starts from the design's ADJ, whose rounding count
    // restarts here
    apb_read(SV_ADJUST, adj_reg);
    apb_read(SV_SLEW, slew_reg);
    zt_servo_model_adjust(real'(adj_reg));
    apb_read(SV_SYNC_COUNT, count_before);
    kp_units = 0.7 * 1099511627776.0 / real'(interval) / 65536.0;
    ki_units = 0.3 * 1099511627776.0 / real'(interval) / 65536.0;
    for (int k = 0; k < syncs; k++) begin
      realtime ref_ps, slot_ps = $realtime + interval * CYCLE_PS;
      real     offset_ref, offset_t2, err;
      zt_rx_frame f;

      sv_offset(gm, ref_ps, offset_ref);
      gm.send_sync(f);

      // Offset at the Sync's ingress, drifting at the rates now in force
      offset_t2 = offset_ref + (f.sfd_ps - ref_ps) / CYCLE_PS *
                  (real'(adj_reg + slew_reg) / 4294967296.0 - 16.0e-6 * gm.ppm);
      if (have_prediction) begin
        zt_servo_loop_advance((f.sfd_ps - t2_prev_ps) / CYCLE_PS);
        err = zt_servo_loop_theta() / 65536.0 - offset_t2;
        if (err < 0.0) err = -err;
        if (err > r.track_err_max) r.track_err_max = err;
        if (err > track_slack)
          tb_error($sformatf("%s Sync %0d: ToD offset %0.3f ns, the model's ADJ and SLEW give %0.3f ns", label, k,
                             offset_t2, zt_servo_loop_theta() / 65536.0));
      end
      if (offset_t2 > SV_LOCK_NS || offset_t2 < -SV_LOCK_NS)
        r.lock_index = -1;
      else if (r.lock_index < 0)
        r.lock_index = k;

      tb_wait_cycles(400);
      prev_adj = adj_reg;
      prev_slew = slew_reg;
      apb_read(SV_SYNC_COUNT, count_after);
      apb_read(SV_STATUS, status);
      sv_read64(SV_OFFSET_LO, theta_units);
      sv_read64(SV_DELAY_LO, delay_units);
      apb_read(SV_SLEW, slew_reg);
      apb_read(SV_ADJUST, adj_reg);
      if (count_after != count_before + k + 1)
        tb_error($sformatf("%s Sync %0d: SYNC_COUNT %0d, %0d paired Syncs sent", label, k, count_after - count_before,
                           k + 1));

      // theta against the clock offset, with the path the servo assumed:
      // end to end, D is 0 until a Delay_Resp came before the pairing record
      err = real'(theta_units) / 65536.0 - (offset_t2 + link_ns - (delay_known ? real'(delay_units) / 65536.0 : 0.0));
      if (err < 0.0) err = -err;
      if (err > r.theta_err_max) r.theta_err_max = err;
      if (err > SV_THETA_LIMIT_NS)
        tb_error($sformatf("%s Sync %0d: OFFSET %0.3f ns, clock offset %0.3f ns, delay %0.3f ns", label, k,
                           real'(theta_units) / 65536.0, offset_t2, real'(delay_units) / 65536.0));
      if (status & SV_DELAY_VALID) begin
        err = real'(delay_units) / 65536.0 - link_ns;
        if ((err > SV_THETA_LIMIT_NS / 2.0 || err < -SV_THETA_LIMIT_NS / 2.0) && k > 4)
          tb_error($sformatf("%s Sync %0d: DELAY %0.3f ns on a path of %0.3f ns", label, k,
                             real'(delay_units) / 65536.0, link_ns));
      end

      // Loop arithmetic from the same theta, once the delay is valid
      if (!delay_known) begin
        slew_model = real'(prev_slew);
        adj_model = real'(prev_adj);
        if (slew_reg != prev_slew || adj_reg != prev_adj)
          tb_error($sformatf("%s Sync %0d: loop updated before any delay exchange", label, k));
        delay_known = (status & SV_DELAY_VALID) != 0;
        continue_track(offset_t2, f.sfd_ps, prev_adj, prev_slew, slew_model, adj_model, gm.ppm, track_slack,
                       t2_prev_ps);
        have_prediction = 1'b1;
        r.syncs = k + 1;
        while ($realtime < slot_ps)
          @(posedge clk);
        continue;
      end
      void'(zt_servo_model_update(real'(theta_units), slew_model, adj_model, locked, stopped, updates));
      err = real'(slew_reg) - slew_model;
      if (err < 0.0) err = -err;
      if (err > r.slew_err_max) r.slew_err_max = err;
      if (err > 1.0 + kp_units)
        tb_error($sformatf("%s Sync %0d: SLEW %0d, model %0.1f", label, k, slew_reg, slew_model));
      err = real'(adj_reg) - adj_model;
      if (err < 0.0) err = -err;
      if (err > r.adj_err_max) r.adj_err_max = err;
      if (err > real'(updates) * (1.0 + ki_units))
        tb_error($sformatf("%s Sync %0d: ADJ %0d, model %0.1f after %0d updates", label, k, adj_reg, adj_model,
                           updates));
      if (updates >= 8 && ((status & SV_LOCKED) != 0) != (locked != 0))
        tb_error($sformatf("%s Sync %0d: LOCKED %0d, model %0d", label, k, (status & SV_LOCKED) != 0, locked));

      continue_track(offset_t2, f.sfd_ps, prev_adj, prev_slew, slew_model, adj_model, gm.ppm, track_slack,
                     t2_prev_ps);
      have_prediction = 1'b1;
      r.offset_last = offset_t2;
      r.syncs = k + 1;
      $display("PROGRESS %s Sync %0d of %0d, cycle %0d, offset %0.3f ns", label, k + 1, syncs, cycle, offset_t2);

      while ($realtime < slot_ps)
        @(posedge clk);
    end
    r.locked = (status & SV_LOCKED) != 0;
    $display("MEASURE %s_syncs %0d", label, r.syncs);
    $display("MEASURE %s_lock_interval %0d", label, r.lock_index);
    $display("MEASURE %s_theta_err_max_ns %0.3f", label, r.theta_err_max);
    $display("MEASURE %s_track_err_max_ns %0.3f", label, r.track_err_max);
    $display("MEASURE %s_slew_err_max %0.2f", label, r.slew_err_max);
    $display("MEASURE %s_adj_err_max %0.2f", label, r.adj_err_max);
    $display("MEASURE %s_offset_last_ns %0.3f", label, r.offset_last);
  endtask

  // Lock from a frequency and a phase error within the Sync budget
  task automatic sv_lock_case(input string label, input bit p2p, input real gm_ppm, input real phase_ns,
                              input int interval, input int syncs, input int lock_by);
    zt_tb_rate_gm gm;
    zt_tb_peer    peer;
    sv_result     r = new();
    real          link_ns = p2p ? 412.5 : 250.0;

    ts_setup(p2p ? MODE_P2P : 0, 0.0);
    sv_identity(0, 1'b0);
    gm = new(0, 0, "l2", gm_ppm, 2.0e12 + 7.0e6);
    gm.link_ps = link_ns * 1000.0;
    add_tx_listener(gm);
    fork
      gm.serve();
    join_none

    // Peer to peer, the switch measures the link to the grandmaster itself,
    // so that its own Pdelay_Req reach the capture as Delay_Req do end to end.
    // Its exchanges run half an interval from the Syncs, because a response
    // and its Follow_Up on the same line can hold back the Sync's Follow_Up,
    // and with it the loop update, past the time the tracking check allows.
    if (p2p) begin
      peer = new(0, gm_ppm, link_ns * 1000.0, 1'b1);
      add_tx_listener(peer);
      fork
        peer.serve();
      join_none
      apb_write(port_reg(0, PR_LINK_DELAY), int'(link_ns * 65536.0));
      apb_write(pd_port(0, PDP_INTERVAL), interval);
      apb_write(pd_port(0, PDP_TIMEOUT), 6000);
      apb_write(pd_port(0, PDP_CTRL), (4 << 16) | (1 << 8) | 'h3);
      tb_wait_cycles(interval / 2);
    end
    sv_set_tod(gm, phase_ns);
    sv_config(interval, p2p, 4, 'h7FFF_FFFF, 1000000, 0);
    sv_run(gm, label, interval, syncs, link_ns, p2p, r);
    disable fork;
    gm.port = -1;
    if (p2p) begin
      peer.port = -1;
      apb_write(pd_port(0, PDP_CTRL), 'h0008_0401);
    end
    if (r.lock_index < 0 || r.lock_index > lock_by)
      tb_error($sformatf("%s: offset within +-50 ns from Sync %0d, required by Sync %0d", label, r.lock_index,
                         lock_by));
    if (!r.locked)
      tb_error($sformatf("%s: STATUS.LOCKED clear at the end", label));
    apb_write(SV_CTRL, 0);
  endtask

  task automatic test_servo_lock_short();
    longint unsigned start = cycle;
    sv_request_capture capture = new();
    bit                ci_span = $test$plusargs("SPAN=ci");
    int                interval = ci_span ? 4096 : 8192;
    int                syncs = ci_span ? 20 : 24;
    tb_budget(1500000);
    ptp_pcap("servo_lock_short");
    add_tx_listener(capture);
    sv_lock_case("servo_short_e2e_plus", 1'b0, 100.0, 2000.0, interval, syncs, 16);
    sv_lock_case("servo_short_p2p_minus", 1'b1, -100.0, -2000.0, interval, syncs, 16);
    tb_drain(20000);
    $display("MEASURE servo_lock_short_captured_requests %0d", capture.frames);
    ptp_pcap_done();
    ptp_cycles("servo_lock_short", start);
  endtask

  // 128 Syncs per second: 488,281 cycles per interval, default gains
  // +SERVO_CASES=13 runs the first and third of the four cases, and
  // +SERVO_SYNCS=n ends each case after n Syncs instead of 40
  task automatic test_servo_lock();
    longint unsigned start = cycle;
    int    interval = 488281;
    int    syncs = 40;
    string cases = "1234";
    sv_request_capture capture = new();
    void'($value$plusargs("SERVO_CASES=%s", cases));
    void'($value$plusargs("SERVO_SYNCS=%d", syncs));
    $display("MEASURE servo_lock_cases %s syncs %0d", cases, syncs);
    tb_budget(90000000);
    ptp_pcap("servo_lock");
    add_tx_listener(capture);
    for (int i = 0; i < cases.len(); i++) begin
      case (cases[i])
        "1": sv_lock_case("servo_e2e_plus100_plus10us", 1'b0, 100.0, 10000.0, interval, syncs, 40);
        "2": sv_lock_case("servo_e2e_minus100_minus10us", 1'b0, -100.0, -10000.0, interval, syncs, 40);
        "3": sv_lock_case("servo_p2p_plus100_minus10us", 1'b1, 100.0, -10000.0, interval, syncs, 40);
        "4": sv_lock_case("servo_p2p_minus100_plus10us", 1'b1, -100.0, 10000.0, interval, syncs, 40);
        default: tb_error($sformatf("unknown servo_lock case '%s'", cases.substr(i, i)));
      endcase
    end
    tb_drain(20000);
    $display("MEASURE servo_lock_captured_requests %0d", capture.frames);
    ptp_pcap_done();
    ptp_cycles("servo_lock", start);
  endtask

  // ===========================================================================
  // servo_phase_resident
  // ===========================================================================

  // The integral gain is zero, so the addend stays nominal, and a large
  // proportional gain slews the ToD quickly while Syncs sit behind bursts
  task automatic test_servo_phase_resident();
    longint unsigned start = cycle;
    zt_tb_rate_gm gm;
    int           count;
    int           before_ns, after_ns, before_sec, after_sec;
    real          moved_ns;
    realtime      t0_ps;

    tb_budget(400000);
    ptp_pcap("servo_phase_resident");
    ts_setup(0, 0.0);
    sv_identity(0, 1'b0);
    gm = new(0, 0, "l2", 0.0, 4.0e12);
    add_tx_listener(gm);
    fork
      gm.serve();
    join_none
    sv_set_tod(gm, 40000.0);
    apb_write(SV_KP, 'h7FFF_FFFF);
    apb_write(SV_KI, 0);
    apb_write(SV_SLEW_MAX, 'h4000_0000);
    apb_write(SV_OFFSET_LIMIT, 1000000);
    apb_write(SV_SYNC_TIMEOUT, 0);
    apb_write(SV_ADJUST, 0);
    apb_write(SV_CTRL, (1 << 8) | 1);

    apb_read(REG_TOD_NS, before_ns);
    apb_read(PTP_REG_TOD_SEC_LO, before_sec);
    t0_ps = $realtime;
    ptp_burst(1, 7, 40);
    ptp_burst(2, 7, 40);
    for (int k = 0; k < 30; k++) begin
      zt_rx_frame f;
      ptp_send(3 + k % 4, 7, PTP_ENCAPS[k % 6], k % 3 ? "sync" : "delay_req", 0, 200, 1'b0, 0, 0, f);
      if (k % 3 == 0)
        gm.send_sync(f);
    end
    for (int k = 0; k < 8; k++) begin
      zt_rx_frame f;
      gm.send_sync(f);
      tb_wait_cycles(4000);
    end
    apb_read(REG_TOD_NS, after_ns);
    apb_read(PTP_REG_TOD_SEC_LO, after_sec);
    moved_ns = (real'(after_sec) - real'(before_sec)) * 1.0e9 + real'(after_ns) - real'(before_ns) -
               ($realtime - t0_ps) / 1000.0;
    $display("MEASURE servo_phase_resident_tod_slewed_ns %0.1f", moved_ns);
    if (moved_ns > -1000.0)
      tb_error($sformatf("the servo moved the ToD by %0.1f ns while Syncs were resident, a slew of microseconds expected",
                         moved_ns));
    tb_drain(200000);
    disable fork;
    gm.port = -1;
    apb_write(SV_CTRL, 0);
    ptp_results("servo_phase_resident", 30, 1'b1, count);
    tb_check_counters();
    ptp_pcap_done();
    ptp_cycles("servo_phase_resident", start);
  endtask

  // ===========================================================================
  // servo_limits
  // ===========================================================================

  task automatic sv_expect_status(input string label, input int mask, input int value);
    int status;
    apb_read(SV_STATUS, status);
    if ((status & mask) != value)
      tb_error($sformatf("%s: STATUS 0x%0h, expected 0x%0h under mask 0x%0h", label, status, value, mask));
  endtask

  task automatic test_servo_limits();
    longint unsigned start = cycle;
    bit           ci_span = $test$plusargs("SPAN=ci");
    int           interval = ci_span ? 4096 : 8192;
    zt_tb_rate_gm gm;
    sv_result     r = new();
    int           irq, count_before, count_after, slew;
    sv_request_capture capture = new();

    tb_budget(1500000);
    ptp_pcap("servo_limits");
    add_tx_listener(capture);
    ts_setup(0, 0.0);
    sv_identity(0, 1'b0);
    gm = new(0, 0, "l2", 50.0, 6.0e12);
    add_tx_listener(gm);
    fork
      gm.serve();
    join_none

    // Offset limit: 20 us against a limit of 5 us stops the loop
    sv_set_tod(gm, 20000.0);
    sv_config(interval, 1'b0, 4, 'h7FFF_FFFF, 5000, 0);
    apb_write(SV_IRQ_STATUS, 'hF);
    rr_syncs(gm, 3, interval);
    sv_expect_status("offset limit", SV_STOPPED, SV_STOPPED);
    apb_read(SV_IRQ_STATUS, irq);
    apb_read(SV_SLEW, slew);
    if (!irq[2])
      tb_error("no STOP interrupt bit after an offset beyond OFFSET_LIMIT");
    if (slew != 0)
      tb_error($sformatf("SLEW %0d after the stop, 0 expected", slew));

    // Software sets the time and rearms; the loop locks. Records within 2,048
    // cycles of the set are ignored, so the first Sync waits for them to pass.
    sv_set_tod(gm, 300.0);
    tb_wait_cycles(2100);
    apb_write(SV_CMD, 1);
    zt_servo_model_rearm();
    sv_expect_status("rearm", SV_STOPPED, 0);
    sv_run(gm, "servo_limits_rearm", interval, ci_span ? 14 : 20, 0.0, 1'b0, r, 1'b1);
    if (!r.locked)
      tb_error("no lock after the rearm");

    // Sync loss: the time-out stops the slew and keeps ADJ
    apb_write(SV_SYNC_TIMEOUT, 3 * interval);
    apb_write(SV_IRQ_STATUS, 'hF);
    tb_wait_cycles(5 * interval);
    sv_expect_status("sync loss", SV_TIMED_OUT | SV_LOCKED, SV_TIMED_OUT);
    apb_read(SV_IRQ_STATUS, irq);
    apb_read(SV_SLEW, slew);
    if (!irq[3] || !irq[1])
      tb_error($sformatf("IRQ_STATUS 0x%0h after Sync loss, TIMEOUT and UNLOCK expected", irq));
    if (slew != 0)
      tb_error($sformatf("SLEW %0d after the time-out, 0 expected", slew));
    apb_read(SV_SYNC_COUNT, count_before);
    rr_syncs(gm, 2, interval);
    apb_read(SV_SYNC_COUNT, count_after);
    sv_expect_status("sync back", SV_TIMED_OUT, 0);
    if (count_after != count_before + 2)
      tb_error($sformatf("SYNC_COUNT rose by %0d over 2 Syncs after the time-out", count_after - count_before));

    // Software step of the ToD while locked
    zt_servo_model_enable();
    r = new();
    sv_run(gm, "servo_limits_relock", interval, ci_span ? 8 : 12, 0.0, 1'b0, r, 1'b1);
    apb_write(SV_IRQ_STATUS, 'hF);
    apb_write(PTP_REG_SET_SEC_HI, 0);
    apb_write(PTP_REG_SET_SEC_LO, 0);
    apb_write(PTP_REG_SET_NS, 1000);
    apb_write(PTP_REG_TIME_CMD, PTP_TIME_STEP);
    tb_wait_cycles(50);
    sv_expect_status("ToD step", SV_LOCKED, 0);
    apb_read(SV_IRQ_STATUS, irq);
    if (!irq[1])
      tb_error($sformatf("IRQ_STATUS 0x%0h after a ToD step while locked, UNLOCK expected", irq));

    // Records within 2,048 cycles of the step are ignored
    tb_wait_cycles(2100);
    zt_servo_model_enable();
    r = new();
    sv_run(gm, "servo_limits_after_step", interval, ci_span ? 16 : 20, 0.0, 1'b0, r, 1'b1);
    if (r.lock_index < 0 || r.lock_index > 14)
      tb_error($sformatf("after the step, offset within +-50 ns from Sync %0d", r.lock_index));

    disable fork;
    gm.port = -1;
    apb_write(SV_CTRL, 0);
    tb_drain(20000);
    ptp_pcap_done();
    ptp_cycles("servo_limits", start);
  endtask

  // ===========================================================================
  // rr_windows
  // ===========================================================================

  localparam int  RW_SETTLE        = 1000;
  localparam int  RW_STRAY_SLOT    = 1200;
  localparam int  RW_DOMAIN        = 5;
  localparam int  GCNT_RR_UPDATE   = 5;
  localparam real RW_RATIO_LIMIT   = 1.0 / 1024.0;
  localparam real RW_UNITS         = 2199023255552.0;

  localparam int  RW_ONE_STEP      = 0;
  localparam int  RW_TWO_STEP      = 1;
  localparam int  RW_NO_FOLLOW_UP  = 2;

  // Expected estimator state and the outcomes reached
  class rw_tracker;
    int      window = 128;
    int      taken;
    realtime last_ps;
    realtime open_ps;
    real     open_gm_ps;
    longint  addend;
    int      estimates;
    int      eps;
    int      updates;
    bit      valid;
    bit      valid_known = 1'b1;
    bit      reject;
    bit      reject_known = 1'b1;
    real     err_max;
    real     err_bound_min = 1.0e30;
    int      opened;
    int      estimated;
    int      rejected;
    int      left_out;
    int      strays;
    int      valid_open_seen;
    int      reject_open_seen;
    int      updates_at_reject;
  endclass

  task automatic rw_rx_edge(input int port);
    wait (!rx_clk[port]);
    wait (rx_clk[port]);
  endtask

  // A one-step Sync must carry its time before the PHY reads the frame. It is
  // queued a quarter receive period after an edge of the idle line, so its
  // SFD is the second lane of the sixth edge after that one.
  task automatic rw_send(zt_tb_rate_gm gm, input int kind, output realtime sfd_ps, output real gm_ps);
    zt_rx_frame f = new();
    zt_ptp_msg  msg;
    longint     fraction;

    f.port = gm.port;
    f.gap_beats = 0;
    if (kind == RW_ONE_STEP) begin
      realtime edge_ps, period_ps, predict_ps;
      f.data = gm.frame("sync", gm.sequence_id);
      f.lane = 0;
      msg = ptp_parse(f.data);
      while (rx_pending[gm.port] != 0)
        @(posedge clk);
      repeat (4) rw_rx_edge(gm.port);
      edge_ps = $realtime;
      rw_rx_edge(gm.port);
      period_ps = $realtime - edge_ps;
      predict_ps = $realtime + 6.0 * period_ps + LANE_PS - phy_rx_lat_ps[gm.port];
      ptp_put_timestamp(f.data, msg.offset + BODY_OFFSET, gm.gm_time(predict_ps - gm.link_ps), fraction);
      peer_put_correction(f.data, msg.offset, fraction);
      ptp_refresh(f.data);
      #(period_ps / 4.0);
      phy_send_wait(f);
      if (f.sfd_ps - predict_ps > 1.0 || predict_ps - f.sfd_ps > 1.0)
        tb_error($sformatf("one-step Sync %0d on port %0d: SFD at %0.3f ps, its timestamp is for %0.3f ps",
                           gm.sequence_id, gm.port, f.sfd_ps, predict_ps));
    end else begin
      f.data = gm.frame("sync_two_step", gm.sequence_id);
      f.lane = $urandom_range(0, 1);
      ptp_refresh(f.data);
      phy_send_wait(f);
      if (kind == RW_TWO_STEP) begin
        zt_rx_frame follow = new();
        follow.port = gm.port;
        follow.data = gm.frame("follow_up", gm.sequence_id);
        follow.gap_beats = 6;
        msg = ptp_parse(follow.data);
        ptp_put_timestamp(follow.data, msg.offset + BODY_OFFSET, gm.gm_time(f.sfd_ps - gm.link_ps), fraction);
        peer_put_correction(follow.data, msg.offset, fraction);
        ptp_refresh(follow.data);
        phy_send_wait(follow);
      end
    end
    sfd_ps = f.sfd_ps;
    gm_ps = gm.gm_time(f.sfd_ps - gm.link_ps);
    gm.sequence_id = (gm.sequence_id + 1) & 'hFFFF;
  endtask

  // Registers read back once the last record is taken and the arithmetic has
  // answered both requests of an estimate
  task automatic rw_check(rw_tracker t, input string what, input bit counted, input realtime sfd_ps,
                          input real gm_ps);
    int    status, eps, irq, updates;
    string outcome = "none";
    real   ratio, window_ns, limit, expect_eps, err;

    // Expected outcome
    if (counted && t.taken == 0) begin
      outcome = "open";
      t.taken = 1;
      t.open_ps = sfd_ps;
      t.open_gm_ps = gm_ps;
      t.opened++;
    end else if (counted) begin
      t.taken++;
    end
    if (counted && t.taken == (t.window == 0 ? 1 : t.window) + 1) begin
      window_ns = (sfd_ps - t.open_ps) / 1000.0;
      ratio = (gm_ps - t.open_gm_ps) / (sfd_ps - t.open_ps) - 1.0;
      limit = (8.0 / window_ns + 1.0e-11) * RW_UNITS;
      expect_eps = rr_expect(ratio * 1.0e6, t.addend);
      err = (ratio < 0.0 ? -ratio : ratio) - RW_RATIO_LIMIT;
      if (err < limit / RW_UNITS && err > -limit / RW_UNITS)
        tb_error($sformatf("%s: ratio %0.3e of the window is within the estimate's error of 2^-10", what, ratio));
      outcome = (ratio < RW_RATIO_LIMIT && ratio > -RW_RATIO_LIMIT) ? "estimate" : "reject";
      t.taken = 1;
      t.open_ps = sfd_ps;
      t.open_gm_ps = gm_ps;
    end
    if (!counted)
      t.strays++;

    tb_wait_cycles(RW_SETTLE);
    apb_read(PD_RR_STATUS, status);
    apb_read(PD_EPS_MEAS, eps);
    apb_read(PD_IRQ_STATUS, irq);
    apb_read(REG_GCOUNTER + 4 * GCNT_RR_UPDATE, updates);
    $display("PROGRESS %s: %s, RR_STATUS 0x%08h, EPS_MEAS %0d, IRQ_STATUS 0x%0h, RR_UPDATE %0d", what, outcome, status,
             eps, irq, updates);

    // Count, EPS_MEAS and RR_UPDATE
    if (outcome == "estimate") begin
      t.estimates++;
      t.estimated++;
      err = real'(eps) - expect_eps;
      $display("MEASURE rr_windows_estimate %0d eps %0d model %0.1f error %0.1f bound %0.1f", t.estimates, eps,
               expect_eps, err, limit);
      if (err < 0.0) err = -err;
      if (err > t.err_max) t.err_max = err;
      if (limit < t.err_bound_min) t.err_bound_min = limit;
      if (err > limit)
        tb_error($sformatf("%s: EPS_MEAS %0d, model %0.1f, bound %0.1f", what, eps, expect_eps, limit));
      if (updates != t.updates + 1)
        tb_error($sformatf("%s: RR_UPDATE rose by %0d at an estimate", what, updates - t.updates));
      t.valid = 1'b1;
      t.valid_known = 1'b1;
    end else begin
      if (eps != t.eps)
        tb_error($sformatf("%s: EPS_MEAS moved from %0d to %0d without an estimate", what, t.eps, eps));
      if (outcome == "reject") begin
        t.rejected++;
        t.reject = 1'b1;
        t.valid_known = 1'b0;
        t.updates_at_reject += updates - t.updates;
      end else if (updates != t.updates)
        tb_error($sformatf("%s: RR_UPDATE rose by %0d at a Sync that closes no window", what, updates - t.updates));
    end
    t.eps = eps;
    t.updates = updates;
    if (status[31:16] != 16'(t.estimates))
      tb_error($sformatf("%s: RR_STATUS counts %0d estimates, %0d expected", what, status[31:16], t.estimates));

    // RR_VALID
    if (t.valid_known && status[0] != t.valid)
      tb_error($sformatf("%s: RR_VALID %0d, %0d expected", what, status[0], t.valid));
    else if (!t.valid_known)
      t.valid_open_seen += status[0];

    // RR_REJECT, cleared once seen
    if (t.reject_known && irq[8] != t.reject)
      tb_error($sformatf("%s: RR_REJECT %0d, %0d expected", what, irq[8], t.reject));
    else if (!t.reject_known)
      t.reject_open_seen += irq[8];
    if (irq[8]) begin
      apb_write(PD_IRQ_STATUS, 1 << 8);
      apb_read(PD_IRQ_STATUS, irq);
      if (irq[8])
        tb_error($sformatf("%s: RR_REJECT still set after its W1C clear", what));
    end
    t.reject = 1'b0;
    if (outcome == "open")
      t.reject_known = 1'b1;
  endtask

  task automatic rw_sync(rw_tracker t, zt_tb_rate_gm gm, input string what, input int kind, input int interval,
                         input bit counted = 1'b1);
    realtime slot_ps = $realtime + interval * CYCLE_PS;
    realtime sfd_ps;
    real     gm_ps;
    rw_send(gm, kind, sfd_ps, gm_ps);
    t.last_ps = sfd_ps;
    rw_check(t, what, counted && kind != RW_NO_FOLLOW_UP, sfd_ps, gm_ps);
    if (kind == RW_NO_FOLLOW_UP)
      t.left_out++;
    while ($realtime < slot_ps)
      @(posedge clk);
  endtask

  // Rate step at a Sync's departure, the grandmaster's time kept continuous
  function automatic void rw_step(zt_tb_rate_gm gm, input realtime at_ps, input real ppm);
    gm.offset_ps = gm.gm_time(at_ps);
    gm.base_ps = at_ps;
    gm.ppm = ppm;
  endfunction

  // New RR_WINDOW, then a new GM_PORT with no Sync in between, so that the
  // first window on the new port is the first opened after the write
  task automatic rw_restart(rw_tracker t, input int port, input int window);
    int value;
    apb_write(PD_RR_WINDOW, window);
    apb_read(PD_RR_WINDOW, value);
    if (value != window)
      tb_error($sformatf("RR_WINDOW reads %0d after a write of %0d", value, window));
    tb_gm_port(port, 1'b0);
    t.window = window;
    t.taken = 0;
    t.valid_known = 1'b0;
    t.reject_known = 1'b0;
  endtask

  task automatic test_rr_windows();
    longint unsigned start = cycle;
    bit           ci_span = $test$plusargs("SPAN=ci");
    int           interval = ci_span ? 2048 : 8192;
    rw_tracker    t = new();
    zt_tb_rate_gm gm_a, gm_b, gm_c;
    int           value;

    tb_budget(ci_span ? 140000 : 500000);
    ts_setup(0, 0.0);
    sv_identity(0, 1'b0);
    t.addend = longint'(16.0 * 4294967296.0 + 0.5);
    apb_write(PD_CTRL, RW_DOMAIN << 8);

    // Grandmasters: A on port 0, B on port 3 in RR_DOMAIN, C on port 3 in
    // domain 0 with its own clock
    gm_a = new(0, 0, "l2", 400.0, 5.0e12);
    gm_b = new(3, 3, "l2", -300.0, 7.3e12);
    gm_c = new(3, 3, "l2", 700.0, 2.1e12);
    gm_a.domain = RW_DOMAIN;
    gm_b.domain = RW_DOMAIN;
    gm_c.clock_id = 64'h0200_5AFF_FE47_4DC3;

    // Reset values
    apb_read(PD_RR_WINDOW, value);
    if (value != 'h80)
      tb_error($sformatf("RR_WINDOW reads 0x%0h after reset, 0x80 expected", value));
    apb_read(PD_RR_STATUS, value);
    if (value != 0)
      tb_error($sformatf("RR_STATUS reads 0x%08h after reset", value));
    apb_read(PD_EPS_MEAS, t.eps);
    if (t.eps != 0)
      tb_error($sformatf("EPS_MEAS reads %0d after reset", t.eps));
    apb_read(REG_GCOUNTER + 4 * GCNT_RR_UPDATE, t.updates);
    apb_write(PD_RR_WINDOW, 4);
    t.window = 4;

    // Windows of 4 one-step Syncs from reset
    for (int k = 1; k <= 14; k++)
      rw_sync(t, gm_a, $sformatf("A Sync %0d", k), RW_ONE_STEP, interval);

    // New GM_PORT two Syncs into a window. A Sync without its Follow_Up opens
    // nothing, and one each leaves a window short and is in the place of its
    // closing Sync. Syncs of the old port and of domain 0 come between.
    rw_restart(t, 3, 4);
    rw_sync(t, gm_b, "B Sync 1, no Follow_Up", RW_NO_FOLLOW_UP, interval);
    rw_sync(t, gm_b, "B Sync 2", RW_TWO_STEP, interval);
    rw_sync(t, gm_a, "B old port", RW_ONE_STEP, RW_STRAY_SLOT, 1'b0);
    rw_sync(t, gm_b, "B Sync 3", RW_TWO_STEP, interval);
    rw_sync(t, gm_c, "B domain 0", RW_TWO_STEP, RW_STRAY_SLOT, 1'b0);
    rw_sync(t, gm_b, "B Sync 4, no Follow_Up", RW_NO_FOLLOW_UP, interval);
    rw_sync(t, gm_b, "B Sync 5", RW_TWO_STEP, interval);
    rw_sync(t, gm_b, "B Sync 6", RW_TWO_STEP, interval);
    rw_sync(t, gm_b, "B Sync 7, no Follow_Up", RW_NO_FOLLOW_UP, interval);
    rw_sync(t, gm_b, "B Sync 8", RW_TWO_STEP, interval);
    rw_sync(t, gm_a, "B old port", RW_ONE_STEP, RW_STRAY_SLOT, 1'b0);
    rw_sync(t, gm_b, "B Sync 9", RW_TWO_STEP, interval);
    rw_sync(t, gm_c, "B domain 0", RW_ONE_STEP, RW_STRAY_SLOT, 1'b0);
    rw_sync(t, gm_b, "B Sync 10", RW_ONE_STEP, interval);
    rw_sync(t, gm_b, "B Sync 11", RW_ONE_STEP, interval);
    rw_sync(t, gm_b, "B Sync 12", RW_ONE_STEP, interval);

    // RR_WINDOW 0 is a window of one Sync
    rw_restart(t, 0, 0);
    for (int k = 1; k <= 5; k++)
      rw_sync(t, gm_a, $sformatf("C Sync %0d", k), RW_ONE_STEP, interval);
    rw_sync(t, gm_b, "C old port", RW_ONE_STEP, RW_STRAY_SLOT, 1'b0);

    // Ratios of +1,500 and -1,500 ppm end two windows without an estimate,
    // then two windows at +200 ppm
    rw_restart(t, 3, 4);
    gm_b.step_rate(1500.0);
    for (int k = 1; k <= 17; k++) begin
      rw_sync(t, gm_b, $sformatf("D Sync %0d", k), RW_ONE_STEP, interval);
      if (k == 5)
        rw_step(gm_b, t.last_ps, -1500.0);
      if (k == 9)
        rw_step(gm_b, t.last_ps, 200.0);
    end

    // Outcomes reached
    $display("MEASURE rr_windows_estimates %0d", t.estimated);
    $display("MEASURE rr_windows_rejected %0d", t.rejected);
    $display("MEASURE rr_windows_left_out %0d", t.left_out);
    $display("MEASURE rr_windows_ignored %0d", t.strays - t.left_out);
    $display("MEASURE rr_windows_eps_err_max %0.1f units of 2^-41, smallest bound %0.1f", t.err_max,
             t.err_bound_min);
    $display("MEASURE rr_windows_rr_valid_set_where_open %0d", t.valid_open_seen);
    $display("MEASURE rr_windows_rr_reject_at_port_change %0d", t.reject_open_seen);
    $display("MEASURE rr_windows_rr_update_at_rejects %0d", t.updates_at_reject);
    if (t.estimated != 3 + 2 + 4 + 2)
      tb_error($sformatf("%0d estimates reached, 11 planned", t.estimated));
    if (t.rejected != 2)
      tb_error($sformatf("%0d windows beyond 2^-10 reached, 2 planned", t.rejected));
    if (t.opened != 4)
      tb_error($sformatf("%0d windows opened from no window, 4 planned", t.opened));
    if (t.left_out != 3 || t.strays != 8)
      tb_error($sformatf("%0d Syncs without a Follow_Up and %0d others left out, 3 and 5 planned", t.left_out,
                         t.strays - t.left_out));

    tb_drain(20000);
    tb_check_counters();
    ptp_cycles("rr_windows", start);
  endtask

  // ===========================================================================
  // servo_flush
  // ===========================================================================

  // Gains far below those of a Sync interval, so that SLEW and ADJ stay clear
  // of their clamps over hundreds of updates near 1 us: at 1 us p is 2.0e7
  // and i is 8,000 units of 2^-32 ns per cycle
  localparam int  SF_PORT        = 0;
  localparam int  SF_KP          = 'h0050_0000;
  localparam int  SF_KI          = 'h0000_0800;
  localparam int  SF_CTRL        = (1 << 8) | (2 << 2) | (1 << 1) | 1;
  localparam real SF_LINK_NS     = 350.0;
  localparam real SF_OFFSET_NS   = 1000.0;
  localparam real SF_GM_PPM      = 20.0;
  localparam int  SF_LEAD        = 40;
  localparam int  SF_GUARD       = 2048;
  localparam int  SF_SETTLE      = 48;
  localparam int  SF_EN_WAIT     = 300;
  localparam int  SF_GUARD_SYNC  = 600;
  localparam real SF_SLEW_BOUND  = 1.0 + real'(SF_KP) / 65536.0;
  localparam real SF_ADJ_BOUND   = 2.0 * (1.0 + real'(SF_KI) / 65536.0);

  localparam int  SF_NONE        = 0;
  localparam int  SF_HELD        = 1;
  localparam int  SF_OFFSET      = 2;
  localparam int  SF_USED        = 3;

  typedef struct {
    int     count;
    longint offset;
    int     slew;
    int     adj;
  } sf_regs_t;

  function automatic string sf_outcome_name(int outcome);
    case (outcome)
      SF_NONE:   return "not_counted";
      SF_HELD:   return "counted_offset_discarded";
      SF_OFFSET: return "offset_only";
      default:   return "used";
    endcase
  endfunction

  function automatic string sf_show(sf_regs_t r);
    return $sformatf("SYNC_COUNT %0d OFFSET %0d SLEW %0d ADJUST %0d", r.count, r.offset, r.slew, r.adj);
  endfunction

  function automatic bit sf_near(int value, real model, real bound);
    return real'(value) - model <= bound && model - real'(value) <= bound;
  endfunction

  task automatic sf_read(output sf_regs_t r);
    apb_read(SV_SYNC_COUNT, r.count);
    sv_read64(SV_OFFSET_LO, r.offset);
    apb_read(SV_SLEW, r.slew);
    apb_read(SV_ADJUST, r.adj);
  endtask

  // Clock offset at a Sync's ingress, drifting from a snapshot at the rates
  // in force
  function automatic real sf_theta(zt_tb_rate_gm gm, sf_regs_t state, realtime at_ps, real offset_ref,
                                   realtime sfd_ps);
    return offset_ref + (sfd_ps - at_ps) / CYCLE_PS *
           ((real'(state.adj) + real'(state.slew)) / 4294967296.0 - 16.0e-6 * gm.ppm);
  endfunction

  // Trial timing
  function automatic realtime sf_core_edge(realtime t_ps);
    return CYCLE_PS / 2.0 + ($floor((t_ps - CYCLE_PS / 2.0) / CYCLE_PS) + 1.0) * CYCLE_PS;
  endfunction

  // The Sync is started from a receive edge of its port, so its first beat is
  // sampled exactly SF_LEAD + 3 receive periods later. Cycle 0 of a trial is
  // the first core edge after that sample.
  task automatic sf_align(output realtime start_ps, output realtime period_ps, output realtime first_ps,
                          output realtime ref_ps);
    realtime edge_ps;
    @(posedge rx_clk[SF_PORT]);
    edge_ps = $realtime;
    @(posedge rx_clk[SF_PORT]);
    period_ps = $realtime - edge_ps;
    edge_ps = $realtime;
    start_ps = edge_ps + (SF_LEAD + 1.5) * period_ps;
    first_ps = edge_ps + (SF_LEAD + 3) * period_ps;
    ref_ps = sf_core_edge(first_ps);
  endtask

  // Two-step Sync and Follow_Up as zt_tb_rate_gm sends them, on lane 0 from a
  // set start. The Follow_Up is given a start 6 beats after the Sync too,
  // because the PHY driver may or may not idle one beat before it takes the
  // next frame from its queue.
  task automatic sf_send(zt_tb_rate_gm gm, input realtime start_ps, input realtime period_ps,
                         output zt_rx_frame f, output zt_rx_frame follow);
    bytes_t    fu = gm.frame("follow_up", gm.sequence_id);
    zt_ptp_msg msg = ptp_parse(fu);
    longint    fraction;
    f = new();
    f.port = gm.port;
    f.data = gm.frame("sync_two_step", gm.sequence_id);
    ptp_refresh(f.data);
    f.gap_beats = 0;
    f.lane = 0;
    f.start_ps = start_ps;
    phy_send_wait(f);
    ptp_put_timestamp(fu, msg.offset + BODY_OFFSET, gm.gm_time(f.sfd_ps - gm.link_ps), fraction);
    peer_put_correction(fu, msg.offset, fraction);
    ptp_refresh(fu);
    follow = new();
    follow.port = gm.port;
    follow.data = fu;
    follow.gap_beats = 0;
    follow.lane = 0;
    follow.start_ps = $realtime + 6.5 * period_ps;
    phy_send_wait(follow);
    gm.sequence_id = (gm.sequence_id + 1) & 'hFFFF;
  endtask

  // Sync with the event at core edge x of its path: the write of CTRL with EN
  // clear, or of TIME_CMD with SET, is issued at that edge. Returns once the
  // path and the update it may give are over.
  task automatic sf_event_sync(zt_tb_rate_gm gm, input bit tod_set, input int x, input int x_hi,
                               output realtime event_ps, output zt_rx_frame f, output real margin);
    realtime    start_ps, period_ps, first_ps, ref_ps;
    zt_rx_frame follow;

    sf_align(start_ps, period_ps, first_ps, ref_ps);
    event_ps = ref_ps + x * CYCLE_PS;
    margin = (ref_ps - first_ps) / 1000.0;
    if (margin > CYCLE_PS / 2000.0)
      margin = CYCLE_PS / 1000.0 - margin;
    if (tod_set) begin
      real    t_ns = gm.gm_time(event_ps + 6 * CYCLE_PS) / 1000.0 + SF_OFFSET_NS;
      longint seconds = longint'($floor(t_ns / 1.0e9));
      apb_write(PTP_REG_SET_SEC_HI, int'(seconds >> 32));
      apb_write(PTP_REG_SET_SEC_LO, int'(seconds));
      apb_write(PTP_REG_SET_NS, int'(t_ns - real'(seconds) * 1.0e9));
    end
    if (event_ps <= $realtime)
      tb_error($sformatf("trial at cycle %0d: its event edge has already passed", x));

    fork
      sf_send(gm, start_ps, period_ps, f, follow);
      begin
        while ($realtime < event_ps)
          @(posedge clk);
        if (tod_set)
          apb_write(PTP_REG_TIME_CMD, PTP_TIME_SET);
        else
          apb_write(SV_CTRL, SF_CTRL & ~1);
      end
    join

    if (f.first_ps - first_ps > 100.0 || first_ps - f.first_ps > 100.0)
      tb_error($sformatf("trial at cycle %0d: first beat sampled at %0.1f ps, placed at %0.1f ps", x, f.first_ps,
                         first_ps));
    while ($realtime < ref_ps + (x_hi + SF_SETTLE) * CYCLE_PS)
      @(posedge clk);
  endtask

  // Outcome of a trial's Sync from the registers before it and after the
  // event. A Sync not counted leaves OFFSET and the loop alone, a counted one
  // either keeps them all or gives OFFSET the clock offset, with or without
  // the loop update for that theta. SLEW is compared only for an undisturbed
  // Sync. What it reads while EN is low is not fixed, and a set zeroes it.
  task automatic sf_outcome(input string label, input sf_regs_t prior, input sf_regs_t after, input real theta_ns,
                            input bit slew_kept, output int outcome);
    real slew_model, adj_model, err;
    int  locked, stopped, updates;

    outcome = -1;
    if (after.count - prior.count < 0 || after.count - prior.count > 1) begin
      tb_error($sformatf("%s: SYNC_COUNT rose by %0d for one Sync", label, after.count - prior.count));
      return;
    end
    if (after.count == prior.count || after.offset == prior.offset) begin
      outcome = after.count == prior.count ? SF_NONE : SF_HELD;
      if (after.offset != prior.offset || after.adj != prior.adj || (slew_kept && after.slew != prior.slew))
        tb_error($sformatf("%s: %s, yet %s became %s", label,
                           outcome == SF_NONE ? "Sync not counted" : "Sync counted with OFFSET kept",
                           sf_show(prior), sf_show(after)));
      return;
    end

    err = real'(after.offset) / 65536.0 - theta_ns;
    if (err > SV_THETA_LIMIT_NS || err < -SV_THETA_LIMIT_NS)
      tb_error($sformatf("%s: OFFSET %0.3f ns, clock offset %0.3f ns", label, real'(after.offset) / 65536.0,
                         theta_ns));
    zt_servo_model_adjust(real'(prior.adj));
    void'(zt_servo_model_update(real'(after.offset), slew_model, adj_model, locked, stopped, updates));
    if (sf_near(after.adj, adj_model, SF_ADJ_BOUND) && (!slew_kept || sf_near(after.slew, slew_model, SF_SLEW_BOUND)))
      outcome = SF_USED;
    else if (after.adj == prior.adj && (!slew_kept || after.slew == prior.slew))
      outcome = SF_OFFSET;
    else
      tb_error($sformatf("%s: new OFFSET, %s, from %s, model SLEW %0.1f ADJ %0.1f", label, sf_show(after),
                         sf_show(prior), slew_model, adj_model));
  endtask

  // One undisturbed Sync, its first beat no earlier than not_before_ps,
  // counted once and used by the loop
  task automatic sf_used_sync(zt_tb_rate_gm gm, input string label, input realtime not_before_ps, input int x_hi,
                              inout sf_regs_t state);
    realtime    at_ps, start_ps, period_ps, first_ps, ref_ps;
    real        offset_ref;
    zt_rx_frame f, follow;
    sf_regs_t   after;
    int         outcome;

    while ($realtime < not_before_ps - (SF_LEAD + 3) * CYCLE_PS)
      @(posedge clk);
    sv_offset(gm, at_ps, offset_ref);
    sf_align(start_ps, period_ps, first_ps, ref_ps);
    if (first_ps < not_before_ps)
      tb_error($sformatf("%s: Sync placed %0.1f ns early", label, (not_before_ps - first_ps) / 1000.0));
    sf_send(gm, start_ps, period_ps, f, follow);
    while ($realtime < ref_ps + (x_hi + SF_SETTLE) * CYCLE_PS)
      @(posedge clk);
    sf_read(after);
    sf_outcome(label, state, after, sf_theta(gm, state, at_ps, offset_ref, f.sfd_ps), 1'b1, outcome);
    if (outcome != SF_USED)
      tb_error($sformatf("%s: Sync %s, counted and used expected", label, sf_outcome_name(outcome)));
    if (after.slew == 0)
      tb_error($sformatf("%s: SLEW 0 after a theta of %0.1f ns", label, real'(after.offset) / 65536.0));
    state = after;
  endtask

  // Cycles from cycle 0 of an undisturbed Sync to the read calls that first
  // show it in SYNC_COUNT, then in SLEW and then in ADJUST
  task automatic sf_calibrate(zt_tb_rate_gm gm, inout sf_regs_t state, output int x_count, output int x_slew,
                              output int x_adjust);
    realtime    at_ps, start_ps, period_ps, first_ps, ref_ps;
    real        offset_ref;
    zt_rx_frame f, follow;
    sf_regs_t   after;
    int         outcome;

    x_count = -1;
    x_slew = -1;
    x_adjust = -1;
    sv_offset(gm, at_ps, offset_ref);
    sf_align(start_ps, period_ps, first_ps, ref_ps);
    fork
      sf_send(gm, start_ps, period_ps, f, follow);
      begin
        int      value;
        realtime call_ps;
        while ($realtime < ref_ps)
          @(posedge clk);
        while (x_count < 0 && $realtime < ref_ps + 600 * CYCLE_PS) begin
          call_ps = $realtime;
          apb_read(SV_SYNC_COUNT, value);
          if (value != state.count)
            x_count = int'((call_ps - ref_ps) / CYCLE_PS);
        end
        while (x_slew < 0 && $realtime < ref_ps + 600 * CYCLE_PS) begin
          call_ps = $realtime;
          apb_read(SV_SLEW, value);
          if (value != state.slew)
            x_slew = int'((call_ps - ref_ps) / CYCLE_PS);
        end
        while (x_adjust < 0 && $realtime < ref_ps + 600 * CYCLE_PS) begin
          call_ps = $realtime;
          apb_read(SV_ADJUST, value);
          if (value != state.adj)
            x_adjust = int'((call_ps - ref_ps) / CYCLE_PS);
        end
      end
    join
    tb_wait_cycles(SF_SETTLE);
    sf_read(after);
    sf_outcome("calibration", state, after, sf_theta(gm, state, at_ps, offset_ref, f.sfd_ps), 1'b1, outcome);
    if (outcome != SF_USED)
      tb_error($sformatf("calibration: Sync %s, counted and used expected", sf_outcome_name(outcome)));
    state = after;
  endtask

  // Sweep A trial: EN low at cycle x, then high again with no Sync. A loop
  // update cut short by EN low is told apart from one completed by ADJUST.
  task automatic sf_trial_en(zt_tb_rate_gm gm, input int x, input int x_hi, inout sf_regs_t state,
                             output int outcome, output real margin);
    string      label = $sformatf("EN low at cycle %0d", x);
    realtime    at_ps, event_ps;
    real        offset_ref;
    zt_rx_frame f;
    sf_regs_t   low, high;
    int         status;

    sv_offset(gm, at_ps, offset_ref);
    sf_event_sync(gm, 1'b0, x, x_hi, event_ps, f, margin);
    sf_read(low);
    sf_outcome(label, state, low, sf_theta(gm, state, at_ps, offset_ref, f.sfd_ps), 1'b0, outcome);

    apb_write(SV_CTRL, SF_CTRL);
    tb_wait_cycles(SF_EN_WAIT);
    sf_read(high);
    apb_read(SV_STATUS, status);
    if (high.count != low.count || high.offset != low.offset || high.adj != low.adj || high.slew != 0)
      tb_error($sformatf("%s: after EN rose %s, while low %s, SLEW 0 expected", label, sf_show(high),
                         sf_show(low)));
    if ((status & (SV_LOCKED | SV_STOPPED | SV_TIMED_OUT | SV_DELAY_VALID)) != SV_DELAY_VALID)
      tb_error($sformatf("%s: STATUS 0x%0h after EN rose, only DELAY_VALID expected", label, status));
    state = high;
  endtask

  // Sweep B trial: ToD set at cycle x, optionally a Sync inside the guard
  // window, then the first Sync after it
  task automatic sf_trial_set(zt_tb_rate_gm gm, input int x, input int x_hi, input bit guard_sync,
                              inout sf_regs_t state, output int outcome, output real margin, output bit guard_sent);
    string      label = $sformatf("ToD set at cycle %0d", x);
    realtime    at_ps, event_ps, start_ps, period_ps, first_ps, ref_ps;
    real        offset_ref;
    zt_rx_frame f, follow;
    sf_regs_t   after, guard_end;

    sv_offset(gm, at_ps, offset_ref);
    sf_event_sync(gm, 1'b1, x, x_hi, event_ps, f, margin);
    sf_read(after);
    sf_outcome(label, state, after, sf_theta(gm, state, at_ps, offset_ref, f.sfd_ps), 1'b0, outcome);
    if (after.slew != 0)
      tb_error($sformatf("%s: SLEW %0d after the set, 0 expected", label, after.slew));

    guard_sent = 1'b0;
    if (guard_sync) begin
      while ($realtime < event_ps + SF_GUARD_SYNC * CYCLE_PS)
        @(posedge clk);
      sf_align(start_ps, period_ps, first_ps, ref_ps);
      sf_send(gm, start_ps, period_ps, f, follow);
      if (follow.end_ps > event_ps + (SF_GUARD - 200) * CYCLE_PS)
        tb_error($sformatf("%s: Sync for the guard window ended %0d cycles after the set", label,
                           int'((follow.end_ps - event_ps) / CYCLE_PS)));
      else
        guard_sent = 1'b1;
    end
    while ($realtime < event_ps + (SF_GUARD - 80) * CYCLE_PS)
      @(posedge clk);
    sf_read(guard_end);
    if (guard_end.count != after.count || guard_end.offset != after.offset || guard_end.adj != after.adj ||
        guard_end.slew != 0)
      tb_error($sformatf("%s: %s at the end of the guard window%s, %s after the set", label, sf_show(guard_end),
                         guard_sent ? " with a Sync inside it" : "", sf_show(after)));

    // The pulse comes within 8 cycles of the write, so the next Sync's first
    // beat is held back 16 cycles past the guard from the write
    sf_used_sync(gm, {label, ", first Sync after the guard"}, event_ps + (SF_GUARD + 16) * CYCLE_PS, x_hi,
                 guard_end);
    state = guard_end;
  endtask

  // Two passes over the cycles xs. Within a pass a Sync counted at one cycle
  // must be counted at every later one.
  task automatic sf_sweep(zt_tb_rate_gm gm, input bit tod_set, input int xs [$], input int x_hi,
                          inout sf_regs_t state, output int first_counted);
    string name = tod_set ? "servo_flush_set" : "servo_flush_en";
    int    total [4] = '{0, 0, 0, 0};
    int    guard_syncs = 0;
    real   margin_min = CYCLE_PS;

    first_counted = x_hi + 1;
    for (int pass = 0; pass < 2; pass++) begin
      int    n [4] = '{0, 0, 0, 0};
      int    counted_from = x_hi + 1;
      int    used_from = x_hi + 1;
      string held = "";

      foreach (xs[i]) begin
        int  outcome;
        real margin;
        bit  guard_sent;
        $display("PROGRESS %s pass %0d cycle %0d: trial at cycle %0d", name, pass, cycle, xs[i]);
        if (tod_set)
          sf_trial_set(gm, xs[i], x_hi, i % 2 == 1, state, outcome, margin, guard_sent);
        else
          sf_trial_en(gm, xs[i], x_hi, state, outcome, margin);
        if (margin < margin_min)
          margin_min = margin;
        if (tod_set && guard_sent)
          guard_syncs++;
        if (outcome < 0)
          continue;
        n[outcome]++;
        if (outcome == SF_NONE && counted_from <= xs[i])
          tb_error($sformatf("%s pass %0d: Sync not counted at cycle %0d, counted at cycle %0d", name, pass, xs[i],
                             counted_from));
        if (outcome != SF_NONE && xs[i] < counted_from)
          counted_from = xs[i];
        if (outcome == SF_USED && xs[i] < used_from)
          used_from = xs[i];
        if (outcome == SF_HELD)
          held = $sformatf("%s %0d", held, xs[i]);
      end

      $display("MEASURE %s_pass%0d_counted_from %0d used_from %0d offset_discarded_at%s", name, pass, counted_from,
               used_from, held == "" ? " none" : held);
      for (int k = 0; k < 4; k++) begin
        $display("MEASURE %s_pass%0d_%s %0d", name, pass, sf_outcome_name(k), n[k]);
        total[k] += n[k];
      end
      if (counted_from < first_counted)
        first_counted = counted_from;
    end

    $display("MEASURE %s_trials %0d", name, 2 * xs.size());
    $display("MEASURE %s_phase_margin_min_ns %0.3f", name, margin_min);
    if (tod_set)
      $display("MEASURE %s_guard_syncs %0d", name, guard_syncs);
    if (total[SF_NONE] == 0)
      tb_error($sformatf("%s: no trial reached a Sync left uncounted", name));
    if (total[SF_HELD] == 0)
      tb_error($sformatf("%s: no trial reached a Sync counted with its offset discarded", name));
    if (total[SF_USED] == 0)
      tb_error($sformatf("%s: no trial reached a Sync used before the event", name));
    if (tod_set && guard_syncs == 0)
      tb_error($sformatf("%s: no Sync sent inside a guard window", name));
  endtask

  // CTRL.EN low and ToD sets swept across one Sync's path, peer to peer with
  // a clock offset of 1 us. The CI span sweeps only the cycles around the
  // count, and both ends.
  task automatic test_servo_flush();
    longint unsigned start = cycle;
    bit           ci_span = $test$plusargs("SPAN=ci");
    zt_tb_rate_gm gm;
    sf_regs_t     state;
    int           x_count, x_slew, x_adjust, x_hi, counted_en, counted_set;
    int           xs_en [$];
    int           xs_set [$];

    tb_budget(ci_span ? 250000 : 2000000);
    ts_setup(MODE_P2P, 0.0);
    sv_identity(SF_PORT, 1'b0);
    gm = new(SF_PORT, 0, "l2", SF_GM_PPM, 3.0e12 + 5.0e6);
    gm.link_ps = SF_LINK_NS * 1000.0;
    apb_write(port_reg(SF_PORT, PR_LINK_DELAY), int'(SF_LINK_NS * 65536.0));

    // Servo, peer to peer
    apb_write(SV_KP, SF_KP);
    apb_write(SV_KI, SF_KI);
    apb_write(SV_SLEW_MAX, 'h7FFF_FFFF);
    apb_write(SV_ADDEND_RANGE, 'h0200_0000);
    apb_write(SV_LOCK_BOUND, 50);
    apb_write(SV_LOCK_COUNT, 4);
    apb_write(SV_OFFSET_LIMIT, 1000000);
    apb_write(SV_SYNC_TIMEOUT, 0);
    apb_write(SV_ADJUST, 0);
    zt_servo_model_config(real'(SF_KP), real'(SF_KI), real'('h7FFF_FFFF), real'('h0200_0000), 50.0, 4, 1000000.0, 2);
    zt_servo_model_enable();
    sv_set_tod(gm, SF_OFFSET_NS);
    apb_write(SV_CTRL, SF_CTRL);
    tb_wait_cycles(100);
    sf_read(state);

    // Span of the path
    sf_calibrate(gm, state, x_count, x_slew, x_adjust);
    $display("MEASURE servo_flush_seen_cycles SYNC_COUNT %0d SLEW %0d ADJUST %0d", x_count, x_slew, x_adjust);
    if (x_count < 0 || x_slew < 0 || x_adjust < 0) begin
      tb_error("undisturbed Sync not seen in SYNC_COUNT, SLEW and ADJUST within 600 cycles");
      return;
    end
    x_hi = (x_slew > x_adjust ? x_slew : x_adjust) + 8;

    // Sweep A, CTRL.EN low
    if (ci_span) begin
      xs_en.push_back(-8);
      for (int x = x_count - 10; x <= x_count + 4; x++)
        xs_en.push_back(x);
      xs_en.push_back(x_hi);
    end else begin
      for (int x = -8; x <= x_hi; x++)
        xs_en.push_back(x);
    end
    sf_sweep(gm, 1'b0, xs_en, x_hi, state, counted_en);

    // Sweep B, ToD set. The pulse lands up to 8 cycles after the write, so
    // the window sits earlier than that of sweep A.
    if (ci_span) begin
      xs_set.push_back(-16);
      for (int x = counted_en - 12; x <= counted_en + 3; x++)
        xs_set.push_back(x);
      xs_set.push_back(x_hi);
    end else begin
      for (int x = -16; x <= x_hi; x++)
        xs_set.push_back(x);
    end
    sf_sweep(gm, 1'b1, xs_set, x_hi, state, counted_set);

    // Loop running as before
    for (int k = 0; k < 3; k++)
      sf_used_sync(gm, $sformatf("Sync %0d after the sweeps", k), $realtime + 400 * CYCLE_PS, x_hi, state);

    apb_write(SV_CTRL, 0);
    tb_drain(20000);
    ptp_cycles("servo_flush", start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_servo_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "pdly_resp":            test_pdly_resp();
      "pdly_init":            test_pdly_init();
      "rr_track":             test_rr_track();
      "p2p_sync":             test_p2p_sync();
      "servo_lock_short":     test_servo_lock_short();
      "servo_lock":           test_servo_lock();
      "servo_phase_resident": test_servo_phase_resident();
      "servo_limits":         test_servo_limits();
      "rr_windows":           test_rr_windows();
      "servo_flush":          test_servo_flush();
      default:                found = 1'b0;
    endcase
  endtask
