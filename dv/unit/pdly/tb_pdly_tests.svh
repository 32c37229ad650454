// =============================================================================
// tb_pdly_tests.svh : peer-delay unit test cases
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam int INTERVAL = 8000;
  localparam int TIMEOUT  = 3000;

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sent_q[p].delete();
      n_exchange[p] = 0;
      n_discard[p]  = 0;
    end
    n_rr_update = 0;
    wait_cycles(2);
    reg_write(R_MAC_LO, SRC_MAC[31:0]);
    reg_write(R_MAC_HI, 32'(SRC_MAC[47:32]));
  endtask

  // Next frame of a port, within a limit of cycles
  task automatic next_frame(input int p, input int limit, output frame_t f, output bit got);
    got = 1'b0;
    for (int k = 0; k < limit; k++) begin
      if (sent_q[p].size() > 0) begin
        f   = sent_q[p].pop_front();
        got = 1'b1;
        return;
      end
      @(negedge clk);
    end
  endtask

  function automatic real signed32(input logic [31:0] v);
    return real'(int'(v));
  endfunction

  task automatic check_range(input string what, input real got, input longint lo, input longint hi);
    checks++;
    if (got < real'(lo) || got > real'(hi)) begin
      fail($sformatf("%s: got %0.0f, expected %0d to %0d", what, got, lo, hi));
    end
  endtask

  // floor(x / 2^shift) of a signed value
  function automatic longint floor_div(input longint x, input int shift);
    return x >>> shift;
  endfunction

  task automatic check_near(input string what, input real got, input real want, input real tol);
    checks++;
    if (got - want > tol || want - got > tol) begin
      fail($sformatf("%s: got %0.3f, expected %0.3f within %0.3f", what, got, want, tol));
    end
  endtask

  // ===========================================================================
  // Responder
  // ===========================================================================

  // A Pdelay_Req from the peer, arriving at true time t on port p
  task automatic peer_request(input int p, input ideal_peer peer, input logic [15:0] seq,
                              input longint corr, input real t, output stamp_t t2,
                              output logic [47:0] rr);
    ptp_rec_t req;
    t2               = rc_at(t + peer.rx_error());
    rr               = 48'({$urandom(), $urandom()});
    req              = '0;
    req.msg_type     = PTP_PDELAY_REQ;
    req.domain       = 8'(seq);
    req.seq_id       = seq;
    req.src_port_id  = peer.id;
    req.corr         = 64'(corr);
    req.stamp.rc     = t2;
    req.stamp.rr_acc = rr;
    post_rec(p, longint'($ceil(t / CYCLE_NS)) + 30, req);
  endtask

  // Checks the answer to one request and returns the turnaround it reports
  task automatic check_response(input int p, input bit two_step, input logic [15:0] seq,
                                input longint corr, input stamp_t t2, input logic [47:0] rr,
                                output real turn, output real t3_true);
    frame_t      f;
    frame_t      g;
    bit          got;
    longint      c;
    stamp_t      t3;
    next_frame(p, 4000, f, got);
    if (!got) begin
      fail($sformatf("port %0d: no Pdelay_Resp to sequence %0d", p, seq));
      return;
    end
    check_common(f, p, 3);
    if (field(f, 44, 2) != seq) fail($sformatf("Pdelay_Resp sequenceId %0d for %0d",
                                               field(f, 44, 2), seq));
    if (f.data[18] != 8'(seq)) fail("Pdelay_Resp domainNumber");
    if (f.data[47] != 8'h7F) fail("Pdelay_Resp logMessageInterval");
    if (field80(f, 58) != PEER_ID) fail("requestingPortIdentity");
    t3_true = f.t;
    t3      = f.rc;
    c       = longint'(field(f, 22, 8));
    if (!two_step) begin
      if (field(f, 20, 2) != 0) fail("one-step flags");
      if (c != corr) fail("one-step correctionField is not the request's");
      if (field80(f, 48) != 0) fail("one-step requestReceiptTimestamp");
      if (!f.desc.ptp.corr_en || !f.desc.ptp.is_ptp || f.desc.ptp.enc != ENC_L2 ||
          f.desc.ptp.ptp_off != 7'd14 || f.desc.ptp.msg_len != 11'd54) begin
        fail("one-step descriptor does not ask for the correction");
      end
      if (f.desc.rc_sec != t2.sec[1:0] || f.desc.rc_ns != t2.ns || f.desc.rc_sub != t2.sub ||
          f.desc.rr_acc != rr) begin
        fail("one-step descriptor stamps are not the request's");
      end
      // The lane adds the residence; the peer sees the turnaround
      turn = (stamp_ns(t3) - stamp_ns(t2)) * SUB;
    end else begin
      if (field(f, 20, 2) != 16'h0200) fail("two-step flags");
      if (c != -longint'(t2.sub)) fail("two-step Pdelay_Resp correctionField");
      if (field80(f, 48) != {t2.sec, 2'b00, t2.ns}) fail("requestReceiptTimestamp");
      if (f.desc.ptp.corr_en) fail("two-step Pdelay_Resp asks for a correction");
      next_frame(p, 4000, g, got);
      if (!got) begin
        fail("no Pdelay_Resp_Follow_Up");
        return;
      end
      check_common(g, p, 'hA);
      if (field(g, 44, 2) != seq) fail("Follow_Up sequenceId");
      if (field80(g, 58) != PEER_ID) fail("Follow_Up requestingPortIdentity");
      if (field80(g, 48) != {t3.sec, 2'b00, t3.ns}) fail("responseOriginTimestamp");
      if (longint'(field(g, 22, 8)) != corr + longint'(t3.sub)) fail("Follow_Up correctionField");
      if (g.desc.ptp.corr_en) fail("Follow_Up asks for a correction");
      turn = (real'(longint'(t3.ns) - longint'(t2.ns) +
                    1_000_000_000 * (longint'(t3.sec) - longint'(t2.sec)))) * SUB +
             real'(c) + real'(longint'(field(g, 22, 8)));
    end
    turn = turn - real'(corr);
  endtask

  task automatic test_responder(input int p, input bit two_step);
    ideal_peer   peer;
    stamp_t      t2;
    logic [47:0] rr;
    real         turn;
    real         t3;
    real         t_send;
    real         t1_peer;
    real         t4_peer;
    real         d;
    longint      corr;
    frame_t      f;
    bit          got;
    stamp_t      t2b;
    logic [47:0] rrb;

    $display("responder port %0d, %s", p, two_step ? "two-step" : "one-step");
    tc_cfg.mode.two_step = two_step;
    peer = new(420.0 + 10.0 * p, (p % 2 == 1) ? 100.0 : -100.0, 1'b0, 4.0);
    for (int n = 0; n < 12; n++) begin
      t_send  = real'(cycle) * CYCLE_NS + 100.0;
      t1_peer = peer.peer_time(t_send);
      corr    = (n % 3 == 0) ? 0 : longint'($urandom_range(0, 4000));
      peer_request(p, peer, 16'(100 + n), corr, t_send + peer.link_ns, t2, rr);
      check_response(p, two_step, 16'(100 + n), corr, t2, rr, turn, t3);
      t4_peer = peer.peer_time(t3 + peer.link_ns);
      d = ((t4_peer - t1_peer) * SUB - turn) / 2.0 / SUB;
      check_near($sformatf("peer's link delay through port %0d", p), d, peer.link_ns,
                 4.0 + 0.5e-6 * (t4_peer - t1_peer) + 0.01);
      wait_cycles($urandom_range(50, 400));
    end

    // Two requests back to back are both answered
    t_send = real'(cycle) * CYCLE_NS + 100.0;
    peer_request(p, peer, 16'd200, 0, t_send, t2, rr);
    peer_request(p, peer, 16'd201, 0, t_send + CYCLE_NS, t2b, rrb);
    check_response(p, two_step, 16'd200, 0, t2, rr, turn, t3);
    check_response(p, two_step, 16'd201, 0, t2b, rrb, turn, t3);

    // A request waiting behind an offered answer is replaced by a newer one
    stall[p] = 1;
    t_send = real'(cycle) * CYCLE_NS + 100.0;
    peer_request(p, peer, 16'd300, 0, t_send, t2, rr);
    wait_cycles(200);
    peer_request(p, peer, 16'd301, 0, real'(cycle) * CYCLE_NS, t2b, rrb);
    wait_cycles(100);
    peer_request(p, peer, 16'd302, 0, real'(cycle) * CYCLE_NS, t2b, rrb);
    wait_cycles(100);
    stall[p] = 0;
    check_response(p, two_step, 16'd300, 0, t2, rr, turn, t3);
    check_response(p, two_step, 16'd302, 0, t2b, rrb, turn, t3);
    next_frame(p, 3000, f, got);
    if (got) fail("replaced request was answered");

    // No answer with the responder off or in end-to-end mode
    reg_write(port_reg(p, P_CTRL), 32'h0008_0400);
    peer_request(p, peer, 16'd400, 0, real'(cycle) * CYCLE_NS, t2, rr);
    next_frame(p, 2000, f, got);
    if (got) fail("answer with RESP_EN clear");
    reg_write(port_reg(p, P_CTRL), 32'h0008_0401);
    tc_cfg.mode.p2p = 1'b0;
    peer_request(p, peer, 16'd401, 0, real'(cycle) * CYCLE_NS, t2, rr);
    next_frame(p, 2000, f, got);
    if (got) fail("answer in end-to-end mode");
    tc_cfg.mode.p2p = 1'b1;
    checks += 3;
  endtask

  // ===========================================================================
  // Initiator
  // ===========================================================================

  // Runs exchanges of port p against the peer and checks every result
  task automatic run_initiator(input int p, input ideal_peer peer, input int count,
                               input int shift, input int nrr_n, input int fault_pct);
    frame_t      f;
    bit          got;
    exchange_t   x;
    fault_e      fault;
    logic [31:0] value;
    logic [15:0] seq_prev;
    int          good = 0;
    int          bad = 0;
    int          exch0;
    int          disc0;
    longint      mld_lo = 0;
    longint      mld_hi = 0;
    longint      d_lo;
    longint      d_hi;
    bit          mld_have = 1'b0;
    real         nrr_want;
    real         nrr_tol;
    real         nrr_used;
    real         d_model;
    real         d_tol;
    real         window;
    bit          nrr_valid;

    exch0    = n_exchange[p];
    disc0    = n_discard[p];
    nrr_want = peer.ppm * 1.0e-6 / EPS_UNIT;
    window   = real'(nrr_n) * real'(INTERVAL) * CYCLE_NS * SUB;
    nrr_tol  = (3.0 + 2.0 * peer.quant_ns * SUB) / window / EPS_UNIT + 4.0;
    seq_prev = 16'hFFFF;
    reg_read(port_reg(p, P_STATUS), value);
    if (value[0]) begin
      reg_read(port_reg(p, P_MLD), value);
      mld_lo   = longint'(signed32(value));
      mld_hi   = mld_lo;
      mld_have = 1'b1;
    end
    reg_write(port_reg(p, P_INTERVAL), INTERVAL);
    reg_write(port_reg(p, P_TIMEOUT), TIMEOUT);
    reg_write(port_reg(p, P_CTRL), {8'hFD, nrr_n[7:0], 4'd0, shift[3:0], 8'h03});

    for (int n = 0; n < count; n++) begin
      next_frame(p, INTERVAL + 4000, f, got);
      if (!got) begin
        fail($sformatf("port %0d: no Pdelay_Req", p));
        return;
      end
      check_common(f, p, 2);
      if (f.data[47] != 8'hFD) fail("Pdelay_Req logMessageInterval");
      if (field(f, 22, 8) != 0 || field80(f, 48) != 0 || field80(f, 58) != 0) begin
        fail("Pdelay_Req body not zero");
      end
      if (f.desc.ptp.corr_en) fail("Pdelay_Req asks for a correction");
      if (seq_prev != 16'hFFFF && field(f, 44, 2) != 16'(seq_prev + 1)) begin
        fail("Pdelay_Req sequenceId did not advance by one");
      end
      seq_prev = 16'(field(f, 44, 2));

      reg_read(port_reg(p, P_STATUS), value);
      nrr_valid = value[1];
      nrr_used  = nrr_valid ? nrr_want : 0.0;

      fault = F_NONE;
      if ($urandom_range(0, 99) < fault_pct) fault = fault_e'($urandom_range(1, 7));
      peer_answer(peer, p, f.t, f.rc, seq_prev, fault, TIMEOUT, x);
      wait_cycles(TIMEOUT + 900);
      if (x.good) good++;
      else bad++;
      checks++;
      if (n_exchange[p] - exch0 != good || n_discard[p] - disc0 != bad) begin
        fail($sformatf("port %0d fault %s: %0d exchanges and %0d discards, expected %0d and %0d",
                       p, fault.name(), n_exchange[p] - exch0, n_discard[p] - disc0, good, bad));
        exch0 = n_exchange[p] - good;
        disc0 = n_discard[p] - bad;
      end
      if (!x.good) continue;

      // Raw delay by the formula. The rounded product and the floored half
      // leave D between 0.75 units below and 0.25 units above the exact value.
      d_model = (x.rtt * (1.0 + nrr_used * EPS_UNIT) - x.turn) / 2.0;
      d_tol   = nrr_valid ? nrr_tol * EPS_UNIT * x.rtt / 2.0 : 0.0;
      d_lo    = longint'($ceil(d_model - 0.75 - d_tol));
      d_hi    = longint'($floor(d_model + 0.25 + d_tol));
      reg_read(port_reg(p, P_DELAY), value);
      check_range($sformatf("port %0d delay by the formula", p), signed32(value), d_lo, d_hi);

      // Against the link, the stamp bound plus the arithmetic, the peer's
      // fields rounded to a unit and the two RC stamps floored to a unit
      check_near($sformatf("port %0d delay against the link", p), signed32(value) / SUB,
                 x.phys / SUB, peer.quant_ns + 1.75 / SUB +
                 (nrr_valid ? d_tol / SUB :
                 (peer.ppm < 0.0 ? -peer.ppm : peer.ppm) * 1.0e-6 * (x.tt / 2.0 + peer.link_ns)));

      // The filter on the bounds of D, which it preserves in order
      if (mld_have) begin
        mld_lo = mld_lo + floor_div(d_lo - mld_lo, shift);
        mld_hi = mld_hi + floor_div(d_hi - mld_hi, shift);
      end else begin
        mld_lo = d_lo;
        mld_hi = d_hi;
      end
      mld_have = 1'b1;
      reg_read(port_reg(p, P_MLD), value);
      check_range($sformatf("port %0d meanLinkDelay", p), signed32(value), mld_lo, mld_hi);
      checks++;
      if (link_delay[p] != (value[31] ? 32'd0 : value)) fail("link delay output is not MLD");
      reg_read(port_reg(p, P_STATUS), value);
      if (value[1]) begin
        reg_read(port_reg(p, P_NRR), value);
        check_near($sformatf("port %0d neighbor rate ratio", p), signed32(value), nrr_want,
                   nrr_tol);
      end
    end
    reg_read(port_reg(p, P_STATUS), value);
    checks++;
    if (peer.two_step && count >= 2 * nrr_n + 2 && fault_pct == 0 && !value[1]) begin
      fail("neighbor rate ratio never became valid");
    end
    $display("port %0d: %0d good and %0d discarded exchanges", p, good, bad);
  endtask

  task automatic test_initiator();
    ideal_peer   peer;
    logic [31:0] value;
    int          sent0;

    $display("initiator, two-step peer at +100 ppm, exact stamps");
    peer = new(350.5, 100.0, 1'b1, 0.0);
    run_initiator(0, peer, 16, 4, 4, 0);

    $display("initiator, two-step peer at -100 ppm, stamps within 4 ns");
    peer = new(1234.25, -100.0, 1'b1, 4.0);
    run_initiator(1, peer, 14, 3, 4, 0);

    $display("initiator, one-step peer at -100 ppm");
    peer = new(80.0, -100.0, 1'b0, 0.0);
    run_initiator(5, peer, 6, 2, 4, 0);

    $display("initiator, lost, late, duplicated and mismatched answers");
    peer = new(500.0, 60.0, 1'b1, 0.0);
    run_initiator(6, peer, 40, 2, 2, 50);
    peer = new(500.0, 60.0, 1'b0, 0.0);
    run_initiator(7, peer, 20, 2, 2, 50);

    // Software link delay until a result is valid
    checks++;
    if (link_delay[3] != port_cfg[3].link_delay) fail("software link delay not used");

    // A lost request stamp discards its exchange, and the formatter gives up
    // waiting for it after 2,048 cycles and sends the next request
    sent0 = n_sent[0];
    drop_stamp[0] = 1;
    wait_cycles(INTERVAL + 2500);
    checks++;
    reg_read(R_IRQ_STATUS, value);
    if (!value[0]) fail("discard did not set IRQ_STATUS");
    wait_cycles(INTERVAL + 2500);
    checks++;
    if (n_sent[0] < sent0 + 2) fail("no request sent after a lost egress stamp");
    reg_write(R_IRQ_ENABLE, 32'h1FF);
    wait_cycles(3);
    checks++;
    if (!irq) fail("interrupt not raised");
    reg_write(R_IRQ_STATUS, 32'h1FF);
    reg_write(R_IRQ_ENABLE, 32'h0);

    // Disable clears the valid result
    reg_write(port_reg(0, P_CTRL), 32'h0008_0401);
    wait_cycles(4);
    reg_read(port_reg(0, P_STATUS), value);
    checks++;
    if (value[0] || value[1]) fail("results stay valid with INIT_EN clear");
    if (link_delay[0] != port_cfg[0].link_delay) fail("software link delay not restored");
    for (int p = 0; p < NUM_PORTS; p++) begin
      reg_write(port_reg(p, P_CTRL), 32'h0008_0401);
    end
    wait_cycles(INTERVAL);
    for (int p = 0; p < NUM_PORTS; p++) sent_q[p].delete();
  endtask

  // A write of the interval while an exchange is open
  task automatic test_interval_write();
    ideal_peer peer;
    frame_t    f;
    bit        got;
    exchange_t x;
    longint    t_first;
    int        exch0;
    int        disc0;

    $display("interval write while an exchange is open");
    peer  = new(200.0, 20.0, 1'b1, 0.0);
    exch0 = n_exchange[2];
    disc0 = n_discard[2];
    reg_write(port_reg(2, P_INTERVAL), INTERVAL);
    reg_write(port_reg(2, P_TIMEOUT), TIMEOUT);
    reg_write(port_reg(2, P_CTRL), 32'h0004_0403);
    next_frame(2, INTERVAL + 2000, f, got);
    if (!got) begin
      fail("no first request");
      return;
    end
    t_first = longint'(f.t / CYCLE_NS);
    reg_write(port_reg(2, P_INTERVAL), 5000);
    peer_answer(peer, 2, f.t, f.rc, 16'(field(f, 44, 2)), F_NONE, TIMEOUT, x);
    next_frame(2, INTERVAL + 2000, f, got);
    checks++;
    if (!got) begin
      fail("no second request");
    end else begin
      check_near("request spacing after the interval write", real'(longint'(f.t / CYCLE_NS) -
                 t_first), 5000.0, 60.0);
    end
    wait_cycles(500);
    checks++;
    if (n_exchange[2] - exch0 != 1 || n_discard[2] - disc0 != 0) begin
      fail($sformatf("interval write: %0d exchanges, %0d discards", n_exchange[2] - exch0,
                     n_discard[2] - disc0));
    end
    // A request due while the exchange is still open ends it
    reg_write(port_reg(2, P_TIMEOUT), 20000);
    next_frame(2, INTERVAL + 2000, f, got);
    exch0 = n_exchange[2];
    disc0 = n_discard[2];
    peer_answer(peer, 2, f.t, f.rc, 16'(field(f, 44, 2)), F_DROP_RESP, 20000, x);
    next_frame(2, INTERVAL + 2000, f, got);
    wait_cycles(20);
    checks++;
    if (n_discard[2] - disc0 != 1 || n_exchange[2] != exch0) fail("due request did not end the exchange");
    reg_write(port_reg(2, P_CTRL), 32'h0008_0401);
    wait_cycles(4000);
    sent_q[2].delete();
  endtask

  // ===========================================================================
  // Delay_Req
  // ===========================================================================

  dreq_sent_t dreq_seen[$];

  always @(posedge clk) begin
    if (rst_n && dreq_sent.valid) dreq_seen.push_back(dreq_sent);
  end

  task automatic send_dreq(input logic [15:0] seq);
    @(negedge clk);
    dreq = '{valid: 1'b1, seq_id: seq};
    @(negedge clk);
    dreq = '0;
  endtask

  task automatic check_dreq(input int p, input logic [15:0] seq);
    frame_t f;
    bit     got;
    next_frame(p, 3000, f, got);
    if (!got) begin
      fail($sformatf("no Delay_Req %0d", seq));
      return;
    end
    check_common(f, p, 1);
    if (field(f, 44, 2) != seq) fail("Delay_Req sequenceId");
    if (f.data[18] != 8'h2C) fail("Delay_Req domainNumber");
    if (field(f, 22, 8) != 0 || field80(f, 48) != 0) fail("Delay_Req body");
    wait_cycles(3);
    checks++;
    if (dreq_seen.size() != 1) begin
      fail($sformatf("%0d Delay_Req stamps returned", dreq_seen.size()));
    end else if (dreq_seen[0].seq_id != seq || dreq_seen[0].tod != f.tod) begin
      fail("Delay_Req stamp or sequenceId returned wrong");
    end
    dreq_seen.delete();
  endtask

  task automatic test_dreq();
    ideal_peer   peer;
    stamp_t      t2;
    logic [47:0] rr;
    real         turn;
    real         t3;
    frame_t      f;
    bit          got;

    $display("Delay_Req for the servo");
    reg_write(R_CTRL, 32'h0000_002C);
    tc_cfg.gm_port = 4'd4;
    dreq_seen.delete();
    send_dreq(16'h55AA);
    check_dreq(4, 16'h55AA);

    // Behind an offered Pdelay_Resp, and a second command replaces the first
    peer = new(100.0, 0.0, 1'b0, 0.0);
    tc_cfg.mode.two_step = 1'b0;
    stall[4] = 1;
    peer_request(4, peer, 16'd7, 0, real'(cycle) * CYCLE_NS, t2, rr);
    wait_cycles(100);
    send_dreq(16'h0101);
    wait_cycles(10);
    send_dreq(16'h0102);
    wait_cycles(10);
    stall[4] = 0;
    check_response(4, 1'b0, 16'd7, 0, t2, rr, turn, t3);
    check_dreq(4, 16'h0102);
    next_frame(4, 2000, f, got);
    if (got) fail("replaced Delay_Req was sent");

    // No port toward the grandmaster
    tc_cfg.gm_port = 4'd15;
    send_dreq(16'h0200);
    for (int p = 0; p < NUM_PORTS; p++) begin
      next_frame(p, 300, f, got);
      if (got) fail("Delay_Req sent without a grandmaster port");
    end
    checks += 2;
    reg_write(R_CTRL, 32'h0000_0000);
  endtask

  // ===========================================================================
  // Rate ratio
  // ===========================================================================

  real rr_want;
  real rr_tol;

  function automatic real eps_expected();
    real addend_ns;
    addend_ns = real'(addend_nf) / (2.0 ** 32);
    return ((1.0 + gm_ppm * 1.0e-6) / (addend_ns / CYCLE_NS) - 1.0) / EPS_UNIT;
  endfunction

  // Syncs on port p every interval cycles, checking every estimate that
  // covers one grandmaster rate
  task automatic rr_run(input int p, input int syncs, input int interval, input int window,
                        input int two_step_pct, input bit new_rate);
    int     updates0;
    int     seen;
    int     clean;
    logic [31:0] value;
    updates0 = n_rr_update;
    seen     = 0;
    clean    = 0;
    rr_tol   = 3.0 / (real'(window * interval) * CYCLE_NS * SUB) / EPS_UNIT + 4.0;
    for (int n = 0; n < syncs; n++) begin
      gm_sync(p, 16'(n), $urandom_range(0, 99) < two_step_pct);
      clean++;
      wait_cycles(interval + $urandom_range(0, 50) - 25);
      if (n_rr_update - updates0 != seen) begin
        seen = n_rr_update - updates0;
        // The estimate made by this update covers window Syncs of one rate
        if (!new_rate || clean > window + 1) begin
          check_near("cumulative rate ratio", signed32(eps), eps_expected(), rr_tol);
          reg_read(R_EPS_MEAS, value);
          checks++;
          if (value != eps) fail("EPS_MEAS is not the output");
        end
      end
    end
  endtask

  task automatic test_rate_ratio();
    logic [31:0] value;

    $display("cumulative rate ratio");
    tc_cfg.gm_port = 4'd6;
    tc_cfg.rr_auto = 1'b1;
    tc_cfg.eps     = 32'h0000_1234;
    reg_write(R_RR_WINDOW, 8);
    wait_cycles(3);
    checks++;
    if (eps != 32'h0000_1234) fail("software RR_EPS not used before the first estimate");

    gm_set_ppm(100.0);
    rr_run(6, 30, 1500, 8, 0, 1'b1);

    // Frequency step of the grandmaster
    gm_set_ppm(-100.0);
    rr_run(6, 40, 1500, 8, 50, 1'b1);

    // Addend step: the output follows before the next estimate
    addend_nf = longint'((16.0 * (1.0 + 50.0e-6)) * (2.0 ** 32));
    wait_cycles(400);
    check_near("rate ratio after an addend step", signed32(eps), eps_expected(), rr_tol);
    rr_run(6, 30, 1500, 8, 50, 1'b0);
    gm_set_ppm(37.5);
    rr_run(6, 30, 1500, 8, 100, 1'b1);
    addend_nf = 64'd16 << 32;
    wait_cycles(400);
    check_near("rate ratio after the addend returns", signed32(eps), eps_expected(), rr_tol);

    reg_read(R_RR_STATUS, value);
    checks++;
    if (!value[0] || value[31:16] != 16'(n_rr_update)) fail("RR_STATUS");

    // A grandmaster step gives no estimate and raises RR_REJECT
    reg_write(R_IRQ_STATUS, 32'h1FF);
    gm_base_ns = gm_base_ns + 2.0e6;
    rr_run(6, 20, 1500, 8, 0, 1'b1);
    reg_read(R_IRQ_STATUS, value);
    checks++;
    if (!value[8]) fail("rate window across a grandmaster step not rejected");
    reg_write(R_IRQ_STATUS, 32'h1FF);

    // Software override
    tc_cfg.rr_auto = 1'b0;
    wait_cycles(3);
    checks++;
    if (eps != 32'h0000_1234) fail("RR_EPS override");
    tc_cfg.rr_auto = 1'b1;
    $display("rate ratio: %0d estimates", n_rr_update);
  endtask

  task automatic test_registers();
    bit err;
    $display("register window addresses");
    reg_probe(12'h020, 1'b0, err);
    checks++;
    if (!err) fail("read of an unlisted offset answered without an error");
    reg_probe(12'h11C, 1'b1, err);
    checks++;
    if (!err) fail("write of an unlisted port offset answered without an error");
    reg_probe(12'h006, 1'b0, err);
    checks++;
    if (!err) fail("unaligned read answered without an error");
    reg_probe(port_reg(7, P_DELAY), 1'b0, err);
    checks++;
    if (err) fail("read of PD_DELAY of port 7 answered with an error");
  endtask

  // ===========================================================================
  // Reset in the middle of an exchange
  // ===========================================================================

  task automatic test_reset();
    ideal_peer   peer;
    frame_t      f;
    bit          got;
    exchange_t   x;
    logic [31:0] value;
    stamp_t      t2;
    logic [47:0] rr;

    $display("reset in the middle of an exchange");
    peer = new(300.0, 50.0, 1'b1, 0.0);
    reg_write(port_reg(0, P_INTERVAL), INTERVAL);
    reg_write(port_reg(0, P_TIMEOUT), TIMEOUT);
    reg_write(port_reg(0, P_CTRL), 32'h0002_0403);
    next_frame(0, INTERVAL + 2000, f, got);
    peer_answer(peer, 0, f.t, f.rc, 16'(field(f, 44, 2)), F_NONE, TIMEOUT, x);
    // A responder frame in flight on port 3 at the same time
    ready_pct = 20;
    peer_request(3, peer, 16'd9, 0, real'(cycle) * CYCLE_NS, t2, rr);
    wait_cycles(60);
    do_reset();
    ready_pct = 70;
    checks++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (local_head[p].valid) fail("local frame offered right after reset");
    end
    reg_read(port_reg(0, P_CTRL), value);
    if (value != 32'h0008_0401) fail("PORT_CTRL after reset");
    reg_read(port_reg(0, P_STATUS), value);
    if (value != 32'hFFFF_0000) fail("PD_STATUS after reset");
    wait_cycles(3000);
    checks++;
    if (n_exchange[0] != 0 || n_discard[0] != 0) fail("events from before the reset");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sent_q[p].size() != 0) fail($sformatf("port %0d sent a frame after reset", p));
    end
    peer = new(300.0, 50.0, 1'b1, 0.0);
    run_initiator(0, peer, 5, 2, 2, 0);
  endtask

  // ===========================================================================
  // Order
  // ===========================================================================

  task automatic run_all(input string phase);
    do_reset();
    if (phase == "all" || phase == "resp") begin
      test_responder(2, 1'b0);
      test_responder(3, 1'b1);
    end
    if (phase == "all" || phase == "init") begin
      test_initiator();
      test_interval_write();
    end
    if (phase == "all" || phase == "dreq") test_dreq();
    if (phase == "all" || phase == "rr") test_rate_ratio();
    if (phase == "all" || phase == "reset") test_reset();
    if (phase == "all" || phase == "regs") test_registers();
  endtask
