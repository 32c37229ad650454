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
  task automatic msg_cross_mode(input int mode, zt_tb_peer peer, inout int answers, inout int pairs,
                                inout int dresps);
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
      pairs++;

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
    if (!p2p)
      dresps += master.answered;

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
    int              pairs = 0;
    int              dresps = 0;
    int              count;
    zt_tb_peer       peer;

    tb_budget(600000);
    ptp_pcap("tc_msg_cross");
    ts_setup(0, 100.0);
    sv_identity(TS_GM_PORT, 1'b0);
    peer = new(MSG_SLAVE_PORT, 0.0, 300.0e3, 1'b0);
    add_tx_listener(peer);

    foreach (MSG_MODES[m])
      msg_cross_mode(MSG_MODES[m], peer, answers, pairs, dresps);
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
  // Dispatch
  // ===========================================================================

  task automatic run_msg_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "tc_msg_cross": test_tc_msg_cross();
      default:        found = 1'b0;
    endcase
  endtask
