// =============================================================================
// zt_tb_tests_psf.svh : stream filter, trap, VLAN, counter and table tests
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int  TRAP_VID         = 100;
  localparam int  TRAP_STAMP_NS    = 20;
  localparam int  GEN_FORWARD      = 0;
  localparam int  GEN_COPY         = 1;
  localparam int  GEN_TRAP         = 2;
  localparam int  GEN_DROP         = 3;
  localparam int  RSN_PTP_TRAP     = 3;
  localparam int  RSN_PTP_COPY     = 4;

  localparam string TRAP_ENCAPS [6] = '{"l2", "vlan", "ipv4", "ipv4_vlan", "ipv6", "ipv6_vlan"};
  localparam string TRAP_TYPES  [3] = '{"announce", "signaling", "management"};
  localparam int    TRAP_CODES  [3] = '{'hB, 'hC, 'hD};

  // A wait on $realtime has no operand event to wake it, so the time is polled
  // on the clock instead.
  task automatic wait_until_ps(input realtime t_ps);
    while ($realtime < t_ps)
      @(posedge clk);
  endtask

  // ===========================================================================
  // ptp_trap
  // ===========================================================================

  // Checks the ingress stamp of every PTP frame that reaches the host and
  // counts host frames by reason
  class trap_listener extends zt_tx_listener;
    zt_rx_frame  sent_of [string];
    int          by_reason [16];
    int          stamps;
    longint      worst_ns;

    function string key(const ref byte unsigned data[]);
      string s = "";
      for (int i = 0; i + 4 < data.size(); i++)
        s = {s, $sformatf("%02x", data[i])};
      return s;
    endfunction

    // Keep the frame itself, because the PHY driver fills in its SFD time
    // only when the frame goes out.
    function void expect_frame(zt_rx_frame f);
      sent_of[key(f.data)] = f;
    endfunction

    virtual function void observe(zt_tx_frame f);
      string  k;
      longint seen_ns, expect_ns, error_ns;
      int     reason;
      if (f.port != HOST)
        return;
      reason = int'(f.hrx_user[83:80]);
      by_reason[reason]++;
      if (reason != RSN_PTP_TRAP && reason != RSN_PTP_COPY)
        return;
      k = key(f.data);
      if (!sent_of.exists(k)) begin
        tb_error($sformatf("host frame with reason %0d matches no sent PTP frame", reason));
        return;
      end
      seen_ns = longint'(f.hrx_user[79:32]) * 64'd1000000000 + longint'(f.hrx_user[31:0]);
      expect_ns = tod_at(sent_of[k].sfd_ps);
      error_ns = seen_ns - expect_ns;
      if (error_ns < 0)
        error_ns = -error_ns;
      if (error_ns > worst_ns)
        worst_ns = error_ns;
      stamps++;
      if (error_ns > TRAP_STAMP_NS)
        tb_error($sformatf("host stamp of a PTP frame from port %0d is %0d.%09d s, SFD at %0d.%09d s",
                           sent_of[k].port, seen_ns / 1000000000, seen_ns % 1000000000,
                           expect_ns / 1000000000, expect_ns % 1000000000));
      if (int'(f.hrx_user[87:84]) != sent_of[k].port)
        tb_error($sformatf("host IN_PORT %0d for a PTP frame from port %0d", f.hrx_user[87:84], sent_of[k].port));
    endfunction
  endclass

  // Announce template with messageType replaced, UDP checksum and FCS redone
  function automatic bytes_t trap_frame(string encap, int type_index, int da_index, int sequence_id,
                                        int source_port);
    bytes_t    data = ptp_frame(encap, "announce", da_index, sequence_id, source_port);
    zt_ptp_msg msg = ptp_parse(data);
    if (!msg.found) begin
      tb_error($sformatf("announce template over %s not parsed", encap));
      return data;
    end
    data[msg.offset] = (data[msg.offset] & 8'hF0) | 8'(TRAP_CODES[type_index]);
    ptp_refresh(data);
    return data;
  endfunction

  task automatic test_ptp_trap();
    longint unsigned start = cycle;
    trap_listener    listener = new();
    int              expect_trap = 0;
    int              expect_copy = 0;
    int              next_sequence = 0;
    int              value;

    tb_budget(200000);
    add_tx_listener(listener);
    for (int q = 0; q < NUM_PORTS; q++) begin
      ptp_fdb_static(q, 1, 1 << q);
      ptp_fdb_static(q, TRAP_VID, 1 << q);
    end

    // present-day time, close to a second boundary so that stamps cross it
    tod_set(64'd1766000000, 999_000_000);
    tod_reference();

    // every action once for every message type, on every encapsulation
    for (int round = 0; round < 4; round++) begin
      int actions [3];
      for (int t = 0; t < 3; t++)
        actions[t] = (round + t) % 4;
      apb_write(REG_GEN_ACTION, actions[0] | (actions[1] << 2) | (actions[2] << 4));
      tb_wait_cycles(20);
      foreach (TRAP_ENCAPS[e])
        for (int t = 0; t < 3; t++) begin
          zt_rx_frame f = new();
          int src = (e + 3 * t + round) % NUM_PORTS;
          int dst = (src + 1 + e) % NUM_PORTS;
          f.port = src;
          f.data = trap_frame(TRAP_ENCAPS[e], t, dst, next_sequence++, src + 1);
          f.gap_beats = 60;
          f.lane = next_sequence % 2;
          listener.expect_frame(f);
          if (actions[t] == GEN_TRAP)
            expect_trap++;
          if (actions[t] == GEN_COPY)
            expect_copy++;
          phy_send(f);
        end
      tb_drain(40000);
    end

    $display("MEASURE ptp_trap_stamp_err_max_ns %0d", listener.worst_ns);
    if (listener.by_reason[RSN_PTP_TRAP] != expect_trap)
      tb_error($sformatf("%0d frames trapped to the host, %0d sent with the trap action",
                         listener.by_reason[RSN_PTP_TRAP], expect_trap));
    if (listener.by_reason[RSN_PTP_COPY] != expect_copy)
      tb_error($sformatf("%0d frames copied to the host, %0d sent with the copy action",
                         listener.by_reason[RSN_PTP_COPY], expect_copy));
    if (listener.stamps != expect_trap + expect_copy)
      tb_error($sformatf("%0d host stamps checked, %0d expected", listener.stamps, expect_trap + expect_copy));
    apb_read(REG_GEN_ACTION, value);
    if (value != ((3 | (0 << 2) | (1 << 4))))
      tb_error($sformatf("GEN_ACTION reads 0x%08x", value));
    tb_check_counters();
    $display("MEASURE ptp_trap_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // vid0
  // ===========================================================================

  // Priority-tagged frames are looked up and learned, and the keys compared
  // with the model's VLAN rule
  task automatic test_vid0();
    longint unsigned start = cycle;
    bit [47:0]       station_a = station_mac(2, 3);
    bit [47:0]       station_b = station_mac(3, 3);
    localparam int   PVID = 5;

    tb_budget(100000);
    for (int p = 0; p < NUM_PORTS; p++)
      apb_write(port_reg(p, PR_VLAN), (1 << 16) | PVID);
    apb_write(port_reg(6, PR_VLAN), (1 << 16) | 7);

    // learn A on port 2 from a VID 0 frame, B on port 3 untagged
    send_eth(2, BROADCAST, station_a, 80, 0, 5, 6, 1'b1);
    send_eth(3, BROADCAST, station_b, 80, -1, 0, 6, 1'b1);
    tb_drain();
    fdb_check(station_a, PVID, "VID 0 learn, key of the PVID");
    fdb_check(station_a, 0, "VID 0 learn, key of VID 0");
    fdb_check(station_b, PVID, "untagged learn");

    // lookups of A: untagged, VID 0 tagged, VID 5 tagged, all unicast to port 2
    send_eth(3, station_a, station_b, 100, -1, 0, 40);
    send_eth(3, station_a, station_b, 200, 0, 3, 40);
    send_eth(4, station_a, station_mac(4, 3), 300, 0, 7, 40);
    send_eth(5, station_a, station_mac(5, 3), 64, PVID, 2, 40);

    // VID 1 and a port with another PVID miss and flood
    send_eth(5, station_a, station_mac(5, 3), 64, 1, 2, 40);
    send_eth(6, station_a, station_mac(6, 3), 120, 0, 1, 40);
    tb_drain();

    // B learned on port 3 answers a VID 0 frame from port 2
    send_eth(2, station_b, station_a, 500, 0, 6, 40);
    tb_drain();
    fdb_check(station_mac(4, 3), PVID, "VID 0 learn from port 4");
    fdb_check(station_mac(6, 3), 7, "VID 0 learn from port 6, key of its PVID");
    fdb_check(station_mac(6, 3), 0, "VID 0 learn from port 6, key of VID 0");
    tb_check_counters();
    $display("MEASURE vid0_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // Stream filter access
  // ===========================================================================

  import "DPI-C" function void zt_psf_model_filter(input int index, input int data0, input int data1);
  import "DPI-C" function void zt_psf_model_meter(input int index, input int data0, input int data1,
                                                  input int data2, input int data3, input longint time_fs);
  import "DPI-C" function void zt_psf_model_gate_states(input int states, input int ipv_word0,
                                                        input int ipv_word1, input int ipv_word2,
                                                        input int ipv_word3);
  import "DPI-C" function void zt_psf_model_unblock(input int index);
  import "DPI-C" function void zt_psf_model_counter_range(input int index, input int word, output int lo,
                                                          output int hi);
  import "DPI-C" function void zt_psf_model_clear(input int index);
  import "DPI-C" function int zt_psf_model_blocked(input int index);
  import "DPI-C" function void zt_psf_model_drops(input int port, output int sgate, output int meter,
                                                  output int sdu);

  localparam int PSF_BASE        = 'h6000;
  localparam int PSF_STATUS      = 'h000;
  localparam int PSF_IRQ_STATUS  = 'h004;
  localparam int PSF_TBL_CMD     = 'h010;
  localparam int PSF_TBL_DATA    = 'h020;
  localparam int PSF_BLOCKED     = 'h040;
  localparam int PSF_MARK_RED    = 'h060;
  localparam int PSF_SG_IPV      = 'h080;
  localparam int PSF_SG_CTRL     = 'h100;
  localparam int PSF_SG_STATES   = 'h104;
  localparam int PSF_SG_OPER     = 'h120;

  localparam int TBL_FILTER      = 0;
  localparam int TBL_METER       = 1;
  localparam int TBL_SG_ADMIN    = 2;
  localparam int TBL_SG_OPER     = 3;
  localparam int TBL_COUNTERS    = 4;

  localparam string PSF_WORDS [6] = '{"MATCHING", "PASSING", "NOT_PASSING", "PASSING_SDU", "NOT_PASSING_SDU",
                                      "RED"};

  int psf_gate_states = 'hFFFF_FFFF;
  int psf_ipv [4] = '{0, 0, 0, 0};

  task automatic psf_table(input int table_index, input int index, input bit write, input bit clear,
                           inout int data [6]);
    if (write)
      for (int w = 0; w < 6; w++)
        win_write(PSF_BASE + PSF_TBL_DATA + 4 * w, data[w]);
    win_write(PSF_BASE + PSF_TBL_CMD, (index & 'hFF) | (table_index << 8) | (int'(write) << 12) |
              (int'(clear) << 13));
    if (!write)
      for (int w = 0; w < 6; w++)
        win_read(PSF_BASE + PSF_TBL_DATA + 4 * w, data[w]);
  endtask

  task automatic psf_filter(input int index, input bit prio_any, input int prio, input int gate,
                            input bit meter_en = 1'b0, input int meter = 0, input bit block = 1'b0,
                            input int max_sdu = 0);
    int data [6] = '{0, 0, 0, 0, 0, 0};
    data[0] = 1 | (int'(prio_any) << 1) | ((prio & 7) << 2) | ((gate & 'h1F) << 5) | (int'(meter_en) << 10) |
              ((meter & 'hFF) << 11) | (int'(block) << 19);
    data[1] = max_sdu & 'h7FF;
    psf_table(TBL_FILTER, index, 1'b1, 1'b0, data);
    zt_psf_model_filter(index, data[0], data[1]);
  endtask

  task automatic psf_meter(input int index, input int cir, input int eir, input int cbs, input int ebs,
                           input bit cf = 1'b0, input bit drop_yellow = 1'b0);
    int data [6] = '{0, 0, 0, 0, 0, 0};
    data[0] = (cir & 'hFFFF) | (eir << 16);
    data[1] = cbs;
    data[2] = ebs;
    data[3] = int'(cf) | (int'(drop_yellow) << 1);
    psf_table(TBL_METER, index, 1'b1, 1'b0, data);
    zt_psf_model_meter(index, data[0], data[1], data[2], data[3], to_fs($realtime));
  endtask

  task automatic psf_gates(input int states);
    psf_gate_states = states;
    win_write(PSF_BASE + PSF_SG_CTRL, 0);
    win_write(PSF_BASE + PSF_SG_STATES, states);
    for (int k = 0; k < 4; k++)
      win_write(PSF_BASE + PSF_SG_IPV + 4 * k, psf_ipv[k]);
    zt_psf_model_gate_states(states, psf_ipv[0], psf_ipv[1], psf_ipv[2], psf_ipv[3]);
    tb_wait_cycles(4);
  endtask

  // Static entry with a stream handle
  task automatic psf_stream(input bit [47:0] mac, input int vid, input int mask, input int handle);
    int status;
    apb_write(REG_FDB_MAC_LO, mac[31:0]);
    apb_write(REG_FDB_MAC_HI, {4'h0, 12'(vid), mac[47:32]});
    apb_write(REG_FDB_DATA, (handle << 24) | (1 << 18) | (1 << 17) | (1 << 16) | (mask & 'h1FF));
    apb_write(REG_FDB_CMD, 1);
    apb_read(REG_FDB_CMD, status);
    if (status[31])
      tb_error($sformatf("static insert of stream %0d refused", handle));
  endtask

  // Read and clear the six counters of a filter and compare with the model
  task automatic psf_check_counters(input int index, input string what);
    int data [6];
    psf_table(TBL_COUNTERS, index, 1'b0, 1'b1, data);
    for (int w = 0; w < 6; w++) begin
      int lo, hi;
      zt_psf_model_counter_range(index, w, lo, hi);
      if (data[w] < lo || data[w] > hi)
        tb_error($sformatf("%s: filter %0d %s is %0d, model %0d to %0d", what, index, PSF_WORDS[w], data[w], lo,
                           hi));
    end
    zt_psf_model_clear(index);
  endtask

  task automatic psf_setup();
    int status;
    int polls = 0;
    tod_set(PRESENT_S, 0);
    tod_reference();
    learn_stations(1);
    gcl_start();
    do begin
      win_read(PSF_BASE + PSF_STATUS, status);
      polls++;
    end while (!status[0] && polls < 100);
    if (!status[0])
      tb_error("stream filter STATUS.INIT_DONE never set");
    psf_gates('hFFFF_FFFF);
  endtask

  task automatic psf_send(input int src, input bit [47:0] da, input int pcp, input int len, input int gap = 40,
                          input int hints = 0, input bit wait_done = 1'b0);
    zt_rx_frame f = new();
    f.port = src;
    f.data = make_frame(da, station_mac(src, 0), len, 1, pcp, $urandom);
    f.gap_beats = gap;
    f.hints = hints;
    if (wait_done)
      phy_send_wait(f);
    else
      phy_send(f);
  endtask

  // Drops per ingress port against the model's ranges, low bound in the low
  // half and high bound in the high half
  task automatic psf_check_drops(input int port);
    int sgate, meter, sdu, value;
    int index [3] = '{CNT_DROP_SGATE, CNT_DROP_METER, CNT_DROP_SDU};
    string names [3] = '{"DROP_SGATE", "DROP_METER", "DROP_SDU"};
    int ranges [3];
    zt_psf_model_drops(port, sgate, meter, sdu);
    ranges = '{sgate, meter, sdu};
    for (int i = 0; i < 3; i++) begin
      apb_read(port_reg(port, PR_COUNTER + 4 * index[i]), value);
      if (value < (ranges[i] & 'hFFFF) || value > ((ranges[i] >> 16) & 'hFFFF))
        tb_error($sformatf("%s of port %0d is %0d, model %0d to %0d", names[i], port, value, ranges[i] & 'hFFFF,
                           (ranges[i] >> 16) & 'hFFFF));
    end
  endtask

  // ===========================================================================
  // psf_filter
  // ===========================================================================

  // Each outcome of the filter checks, with the counters of every filter
  task automatic test_psf_filter();
    longint unsigned start = cycle;
    bit [47:0]       stream_a = 48'h0200_00AA_0301;
    bit [47:0]       stream_b = 48'h0200_00AA_0302;
    bit [47:0]       stream_c = 48'h0200_00AA_0303;
    bit [47:0]       stream_d = 48'h0200_00AA_0304;
    int              value;

    tb_budget(200000);
    psf_setup();
    psf_stream(stream_a, 1, 1 << 3, 10);
    psf_stream(stream_b, 1, 1 << 3, 11);
    psf_stream(stream_c, 1, 1 << 5, 12);
    psf_stream(stream_d, 1, 1 << 7, 13);
    psf_filter(10, 1'b1, 0, 2);
    psf_filter(11, 1'b0, 3, 5);
    psf_filter(12, 1'b1, 0, 1, 1'b1, 7);
    psf_filter(13, 1'b1, 0, 1, 1'b0, 0, 1'b1, 200);
    psf_meter(7, 0, 0, 200, 0);
    psf_gates(~(1 << 5));

    // gate open, then closed
    for (int i = 0; i < 6; i++)
      psf_send(1, stream_a, i, $urandom_range(64, 1000));
    tb_drain();
    psf_gates(~((1 << 5) | (1 << 2)));
    for (int i = 0; i < 6; i++)
      psf_send(1, stream_a, i, $urandom_range(64, 1000));
    tb_drain();
    psf_gates(~(1 << 5));
    psf_check_counters(10, "gate");

    // priority mismatch passes unmatched, a match meets the closed gate 5
    for (int i = 0; i < 8; i++)
      psf_send(2, stream_b, i, 100);
    tb_drain();
    psf_check_counters(11, "priority");

    // meter 7 has 200 bytes of committed burst and no rate: one green, then red
    for (int i = 0; i < 5; i++) begin
      psf_send(4, stream_c, 0, 300, 40, 0, 1'b1);
      tb_wait_cycles(400);
    end
    tb_drain();
    psf_check_counters(12, "meter");

    // oversize at the end blocks the stream until software clears it
    psf_send(6, stream_d, 1, 150, 40, 0, 1'b1);
    tb_wait_cycles(200);
    psf_send(6, stream_d, 1, 300, 40, 0, 1'b1);
    tb_wait_cycles(200);
    psf_send(6, stream_d, 1, 100, 40, 0, 1'b1);
    tb_drain();
    win_read(PSF_BASE + PSF_BLOCKED, value);
    if (!value[13])
      tb_error("filter 13 not BLOCKED after an oversize frame with BLOCK_OVERSIZE");
    win_read(PSF_BASE + PSF_IRQ_STATUS, value);
    if (!value[0])
      tb_error("IRQ_STATUS.BLOCKED not set by the block of filter 13");
    win_write(PSF_BASE + PSF_BLOCKED, 1 << 13);
    zt_psf_model_unblock(13);
    win_read(PSF_BASE + PSF_BLOCKED, value);
    if (value[13])
      tb_error("BLOCKED of filter 13 not cleared by a write of one");
    psf_send(6, stream_d, 1, 100, 40, 0, 1'b1);
    tb_drain();
    psf_check_counters(13, "block");
    for (int p = 0; p < NUM_PORTS; p++)
      psf_check_drops(p);

    tb_check_counters();
    $display("MEASURE psf_filter_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // psf_oversize
  // ===========================================================================

  // Oversize found at the end before and after egress starts, and at the
  // decision of an IPv6 Sync with a VLAN tag
  task automatic test_psf_oversize();
    longint unsigned start = cycle;
    bit [47:0]       stream = 48'h0200_00BB_0401;
    bit [47:0]       busy_stream = 48'h0200_00BB_0402;
    int              value;

    tb_budget(200000);
    psf_setup();
    psf_stream(stream, 1, 1 << 2, 20);
    psf_stream(busy_stream, 1, 1 << 4, 21);
    psf_filter(20, 1'b1, 0, 0, 1'b0, 0, 1'b0, 1000);
    psf_filter(21, 1'b1, 0, 0, 1'b0, 0, 1'b0, 300);

    // after egress starts: the idle port 2 cuts it through, it ends with a bad FCS
    for (int i = 0; i < 4; i++) begin
      psf_send(1, stream, 0, 1500, 40, HINT_IDLE_EGRESS, 1'b1);
      tb_wait_cycles(200);
    end
    tb_drain();
    if (sb.seen_bad_fcs[2] != 4)
      tb_error($sformatf("port 2 sent %0d frames with a bad FCS, 4 oversize frames cut through", sb.seen_bad_fcs[2]));

    // before egress starts: port 4 is busy with class 7 frames
    for (int k = 0; k < 10; k++) begin
      gcl_send(5, 4, 7, 1518, 6);
      gcl_send(6, 4, 7, 1518, 6);
    end
    tb_wait_cycles(300);
    for (int i = 0; i < 4; i++)
      psf_send(3, busy_stream, 0, 600, 20);
    tb_drain();
    if (sb.seen_bad_fcs[4] != 0)
      tb_error($sformatf("port 4 sent %0d frames with a bad FCS, oversize frames before egress must be dropped",
                         sb.seen_bad_fcs[4]));

    // a frame ended for its maximum SDU still has its source learned
    begin
      zt_rx_frame f = new();
      bit [47:0]  fresh = station_mac(3, 200);
      int         status, data;
      f.port = 3;
      f.data = make_frame(busy_stream, fresh, 600, 1, 0, $urandom);
      f.gap_beats = 20;
      phy_send(f);
      tb_drain();
      tb_wait_cycles(100);
      fdb_check(fresh, 1, "source of a frame over MAX_SDU");
      apb_write(REG_FDB_MAC_LO, fresh[31:0]);
      apb_write(REG_FDB_MAC_HI, {4'h0, 12'd1, fresh[47:32]});
      apb_write(REG_FDB_CMD, 2);
      apb_read(REG_FDB_CMD, status);
      apb_read(REG_FDB_DATA, data);
      if (!status[30] || (data & 'h1FF) != (1 << 3))
        tb_error($sformatf("source %012x of a frame over MAX_SDU not learned on port 3 (FOUND=%0d, mask 0x%03x)",
                           fresh, status[30], data & 'h1FF));
    end
    psf_check_counters(20, "after egress");
    psf_check_counters(21, "before egress");

    // at the decision: an IPv6 Sync with a VLAN tag decides at byte 74
    ptp_fdb_static(5, PTP_VID, 1 << 5);
    psf_stream({8'h02, 8'h5A, 8'h54, 8'h00, 8'h00, 8'h05}, PTP_VID, 1 << 5, 22);
    apb_write(port_reg(0, PR_PTP_TC), 4);
    psf_filter(22, 1'b0, 4, 0, 1'b0, 0, 1'b1, 70);
    begin
      zt_rx_frame f = new();
      f.port = 0;
      f.data = ptp_frame("ipv6_vlan", "sync", 5, 1, 1);
      f.gap_beats = 40;
      phy_send(f);
    end
    tb_drain();
    win_read(PSF_BASE + PSF_BLOCKED, value);
    if (!value[22])
      tb_error("filter 22 not BLOCKED after an oversize frame at its decision");
    psf_check_counters(22, "at decision");
    for (int p = 0; p < NUM_PORTS; p++)
      psf_check_drops(p);
    tb_check_counters();
    $display("MEASURE psf_oversize_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // psf_meter
  // ===========================================================================

  // Four streams at half the line rate through meters of different rates.
  // Passed bytes must follow the rates within the bursts and one frame.
  class meter_listener extends zt_tx_listener;
    longint bytes [4];
    int     frames [4];
    function void observe(zt_tx_frame f);
      if (f.port >= NUM_PORTS || f.data.size() < 6 || f.data[0] != 8'h02 || f.data[3] != 8'hCC)
        return;
      bytes[f.data[5] & 3] += f.data.size();
      frames[f.data[5] & 3]++;
    endfunction
  endclass

  task automatic test_psf_meter();
    longint unsigned start = cycle;
    meter_listener   listener = new();
    int              cir [4] = '{819, 1638, 410, 2458};
    int              eir [4] = '{410, 0, 819, 0};
    int              cbs [4] = '{3000, 2000, 1600, 9000};
    int              ebs [4] = '{1500, 0, 3000, 0};
    bit              drop_yellow [4] = '{1'b0, 1'b0, 1'b1, 1'b0};
    realtime         from_ps, stop_ps;

    tb_budget(300000);
    psf_setup();
    add_tx_listener(listener);
    for (int m = 0; m < 4; m++) begin
      psf_stream({8'h02, 8'h00, 8'h00, 8'hCC, 8'h05, 8'(m)}, 1, 1 << (4 + m), 40 + m);
      psf_filter(40 + m, 1'b1, 0, 0, 1'b1, 60 + m);
      psf_meter(60 + m, cir[m], eir[m], cbs[m], ebs[m], 1'b0, drop_yellow[m]);
    end
    tb_wait_cycles(50);

    from_ps = $realtime;
    stop_ps = $realtime + 60000 * CYCLE_PS;
    for (int m = 0; m < 4; m++) begin
      automatic int index = m;
      fork
        while ($realtime < stop_ps)
          psf_send(index, {8'h02, 8'h00, 8'h00, 8'hCC, 8'h05, 8'(index)}, 0, $urandom_range(200, 800),
                   $urandom_range(100, 500), 0, 1'b1);
      join_none
    end
    wait_until_ps(stop_ps);
    tb_drain(100000);

    for (int m = 0; m < 4; m++) begin
      real cycles = (stop_ps - from_ps) / CYCLE_PS;
      real rate = drop_yellow[m] ? real'(cir[m]) : real'(cir[m] + eir[m]);
      real burst = drop_yellow[m] ? real'(cbs[m]) : real'(cbs[m] + ebs[m]);
      real allowed = rate / 4096.0 * cycles + burst;
      $display("MEASURE psf_meter_%0d_bytes %0d of %0.0f allowed", m, listener.bytes[m], allowed);
      if (real'(listener.bytes[m]) > allowed + 800.0 || real'(listener.bytes[m]) < allowed - 2400.0)
        tb_error($sformatf("meter %0d passed %0d bytes in %0.0f cycles, its rates and bursts allow %0.0f", 60 + m,
                           listener.bytes[m], cycles, allowed));
      psf_check_counters(40 + m, $sformatf("meter %0d", 60 + m));
    end
    for (int p = 0; p < NUM_PORTS; p++)
      psf_check_drops(p);
    tb_check_counters();
    $display("MEASURE psf_meter_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // psf_ipv
  // ===========================================================================

  // Stream frames of class 0 through gate 4 with IPV 6 leave ahead of class 2
  // frames queued on the same busy port
  task automatic test_psf_ipv();
    longint unsigned start = cycle;
    bit [47:0]       stream = 48'h0200_00DD_0501;
    zt_tx_frame      out;
    int              order [$];

    tb_budget(150000);
    psf_setup();
    psf_stream(stream, 1, 1 << 5, 30);
    psf_filter(30, 1'b1, 0, 4);
    psf_ipv[0] = (8 | 6) << 16;
    psf_gates('hFFFF_FFFF);
    tx_mbx_en[5] = 1'b1;

    for (int round = 0; round < 4; round++) begin
      gcl_send(0, 5, 1, 1518, 6);
      tb_wait_cycles(120);
      for (int i = 0; i < 3; i++) begin
        gcl_send(1, 5, 2, 100, 4);
        psf_send(2, stream, 0, 100, 4);
      end
      tb_drain();
      order.delete();
      while (tx_mbx[5].try_get(out))
        if (out.data.size() == 100)
          order.push_back(out.data[3] == 8'hDD ? 6 : 2);
      if (order != '{6, 6, 6, 2, 2, 2})
        tb_error($sformatf("round %0d: classes left as %p, IPV 6 frames must go first", round, order));
    end
    tx_mbx_en[5] = 1'b0;
    psf_check_counters(30, "ipv");
    tb_check_counters();
    $display("MEASURE psf_ipv_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // stats
  // ===========================================================================

  // Counts transmitted PTP event messages by the model's action, and bytes,
  // per egress port
  class stats_listener extends zt_tx_listener;
    int     corrected [NUM_PORTS];
    longint bytes [NUM_PORTS];
    int     mode;
    function void observe(zt_tx_frame f);
      if (f.port >= NUM_PORTS)
        return;
      bytes[f.port] += f.data.size();
      if (ptp_action(f.data, mode) == ACT_CORRECT)
        corrected[f.port]++;
    endfunction
  endclass

  // Mixed traffic: unicast, flooding, errors, PTP, truncation and discards,
  // then every port and global counter against the model and the monitors
  task automatic test_stats();
    longint unsigned start = cycle;
    stats_listener   listener = new();
    int              truncated [NUM_PORTS];
    int              discarded [NUM_PORTS];
    int              first [NUM_PORTS][41];
    int              value;

    // The monitors start before the stations are learned, because the
    // counters also count the learning broadcasts.
    tb_budget(300000);
    tod_set(PRESENT_S, 0);
    tod_reference();
    gcl_start();
    add_tx_listener(listener);
    learn_stations(1);
    for (int q = 0; q < NUM_PORTS; q++) begin
      ptp_fdb_static(q, 1, 1 << q);
      ptp_fdb_static(q, PTP_VID, 1 << q);
    end

    // forwarding and receive errors
    basic_traffic();
    send_cases("bad_fcs.hex", HINT_IDLE_EGRESS);
    send_cases("runt.hex");
    tb_drain();
    apb_write(port_reg(1, PR_MAX_LEN), 1000);
    send_cases("jabber.hex", HINT_IDLE_EGRESS);
    tb_drain();
    apb_write(port_reg(1, PR_MAX_LEN), 2000);
    begin
      zt_rx_frame f = new();
      f.port = 5;
      f.data = make_frame(station_mac(6, 0), station_mac(5, 0), 300);
      f.phy_er_pos = 20;
      phy_send(f);
    end
    apb_write(port_reg(7, PR_CTRL), 'h6);
    send_eth(7, station_mac(0, 0), station_mac(7, 0), 100);
    tb_drain();
    apb_write(port_reg(7, PR_CTRL), 'h7);

    // PTP event messages corrected, and Delay_Req discarded in peer-to-peer mode
    foreach (TRAP_ENCAPS[e]) begin
      zt_rx_frame f;
      ptp_send(e % NUM_PORTS, (e + 3) % NUM_PORTS, TRAP_ENCAPS[e], "sync", 0, 40, 1'b0, 0, 0, f);
    end
    tb_drain();
    apb_write(REG_TC_MODE, 1);
    listener.mode = 1;
    foreach (TRAP_ENCAPS[e]) begin
      zt_rx_frame f;
      ptp_send(2, 6, TRAP_ENCAPS[e], "delay_req", 1, 40, 1'b0, 0, 0, f);
      discarded[2]++;
    end
    tb_drain();
    apb_write(REG_TC_MODE, 0);
    listener.mode = 0;

    // queueMaxSDU truncation on port 3 class 4, from every other port
    gcl_set_max_sdu(3, 4, 200);
    for (int i = 0; i < 5; i++) begin
      gcl_send(i < 3 ? i : i + 1, 3, 4, 150 + 30 * i, 40);
      if (150 + 30 * i > 200)
        truncated[3]++;
    end
    tb_drain();

    // counters against the model, then a second read that must not clear them
    tb_check_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int drops = 0;
      for (int i = 0; i < 41; i++)
        apb_read(port_reg(p, PR_COUNTER + 4 * i), first[p][i]);
      check_counter(p, CNT_RX_BYTES, "RX_BYTES");
      if (longint'(unsigned'(first[p][CNT_TX_BYTES])) != (listener.bytes[p] & 'hFFFF_FFFF))
        tb_error($sformatf("TX_BYTES of port %0d is %0d, %0d bytes sent", p, first[p][CNT_TX_BYTES],
                           listener.bytes[p]));
      for (int c = 0; c < 8; c++) begin
        if (first[p][CNT_TX_CLASS + c] != gmon.per_class[p][c])
          tb_error($sformatf("TX_CLASS[%0d] of port %0d is %0d, %0d frames of the class sent", c, p,
                             first[p][CNT_TX_CLASS + c], gmon.per_class[p][c]));
        drops += first[p][CNT_DROP_CLASS + c];
      end
      if (drops != first[p][CNT_DROP_NO_CELL])
        tb_error($sformatf("DROP_CLASS of port %0d sums to %0d, DROP_NO_CELL %0d with no copy cut", p, drops,
                           first[p][CNT_DROP_NO_CELL]));
      for (int i = CNT_DROP_SGATE; i <= 22; i++)
        if (first[p][i] != 0)
          tb_error($sformatf("counter %0d of port %0d is %0d with no gate list, stream drop or peer delay", i, p,
                             first[p][i]));
      if (first[p][11] != truncated[p])
        tb_error($sformatf("TX_TRUNC of port %0d is %0d, %0d frames truncated", p, first[p][11], truncated[p]));
      if (first[p][12] != listener.corrected[p])
        tb_error($sformatf("PTP_CORRECTED of port %0d is %0d, %0d corrected messages sent", p, first[p][12],
                           listener.corrected[p]));
      if (first[p][13] != 0)
        tb_error($sformatf("PTP_UNCORRECTED of port %0d is %0d, none sent", p, first[p][13]));
      if (first[p][14] != discarded[p])
        tb_error($sformatf("PTP_DISCARDED of port %0d is %0d, %0d discarded", p, first[p][14], discarded[p]));
      if (first[p][15] != 0)
        tb_error($sformatf("TS_MISS of port %0d is %0d, no two-step traffic", p, first[p][15]));
      check_counter(p, CNT_DROP_NO_CELL, "DROP_NO_CELL");
    end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 41; i++) begin
        apb_read(port_reg(p, PR_COUNTER + 4 * i), value);
        if (value != first[p][i])
          tb_error($sformatf("counter %0d of port %0d read %0d then %0d with no traffic", i, p, first[p][i], value));
      end
    for (int i = 0; i < 8; i++) begin
      apb_read(port_reg(HOST, PR_COUNTER + 4 * (CNT_TX_CLASS + i)), value);
      if (value != 0)
        tb_error($sformatf("TX_CLASS[%0d] of the host port reads %0d", i, value));
    end

    // two-step and rate ratio counters stay at zero without two-step
    // traffic and with RR_AUTO clear
    for (int i = 3; i <= 5; i++) begin
      apb_read(REG_GCOUNTER + 4 * i, value);
      if (value != 0)
        tb_error($sformatf("global counter %0d is %0d with no two-step traffic and RR_AUTO clear", i, value));
    end

    // read-and-clear of the filter counters: every event in exactly one read
    begin
      bit [47:0] stream = 48'h0200_00EE_0101;
      int        data [6];
      psf_stream(stream, 1, 1 << 2, 50);
      psf_filter(50, 1'b1, 0, 0);
      for (int i = 0; i < 20; i++) begin
        psf_send(1, stream, 0, 64, 20, 0, 1'b1);
        if (i == 9) begin
          tb_wait_cycles(200);
          psf_check_counters(50, "first read");
        end
      end
      tb_drain();
      psf_check_counters(50, "second read");
      psf_table(TBL_COUNTERS, 50, 1'b0, 1'b0, data);
      foreach (data[w])
        if (data[w] != 0)
          tb_error($sformatf("filter 50 %s is %0d after a read with CLEAR", PSF_WORDS[w], data[w]));
    end

    // clear on read: the value once, then zero
    for (int p = 0; p < NUM_PORTS; p++)
      psf_check_drops(p);
    apb_write(REG_CNT_CTRL, 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int again;
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_RX_FRAME), value);
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_RX_FRAME), again);
      if (value < first[p][CNT_RX_FRAME] || again != 0)
        tb_error($sformatf("RX_FRAME of port %0d read %0d then %0d with CLEAR_ON_READ, %0d before", p, value, again,
                           first[p][CNT_RX_FRAME]));
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_TX_BYTES), value);
      apb_read(port_reg(p, PR_COUNTER + 4 * CNT_TX_BYTES), again);
      if (again != 0)
        tb_error($sformatf("TX_BYTES of port %0d read %0d after a read with CLEAR_ON_READ", p, again));
    end
    begin
      int again;
      apb_read(REG_GCOUNTER + 4 * GCNT_LEARN_NEW, value);
      apb_read(REG_GCOUNTER + 4 * GCNT_LEARN_NEW, again);
      if (again != 0)
        tb_error($sformatf("LEARN_NEW read %0d then %0d with CLEAR_ON_READ", value, again));
    end
    apb_write(REG_CNT_CTRL, 0);
    $display("MEASURE stats_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // apb_tables
  // ===========================================================================

  // Table accesses that must read back what was written
  task automatic apb_table_round(input int round);
    int data [6];
    int value;
    bit [47:0] mac = {8'h02, 8'h00, 8'h77, 8'h00, 8'(round), 8'h01};

    // forwarding table: insert, look up, read by index, delete
    fdb_insert(mac, 9, 'h024);
    fdb_check(mac, 9, $sformatf("table round %0d insert", round));
    apb_write(REG_FDB_INDEX, zt_model_fdb_set(int'(mac[47:32]), int'(mac[31:0]), 9) << 2);
    apb_write(REG_FDB_CMD, 4);
    apb_read(REG_FDB_CMD, value);
    apb_write(REG_FDB_MAC_LO, mac[31:0]);
    apb_write(REG_FDB_MAC_HI, {4'h0, 12'd9, mac[47:32]});
    apb_write(REG_FDB_CMD, 3);
    apb_read(REG_FDB_CMD, value);
    if (!value[30])
      tb_error($sformatf("table round %0d: delete found no entry", round));
    fdb_check(mac, 9, $sformatf("table round %0d delete", round));

    // gate list of port round % 8: admin entries written and read back
    for (int i = 0; i < 4; i++) begin
      win_write(gcl_reg(round % 8, GCL_LIST_INDEX), 10 + i);
      win_write(gcl_reg(round % 8, GCL_LIST_GATES), 'h11 * (i + 1) + round);
      win_write(gcl_reg(round % 8, GCL_LIST_INTERVAL), 1000 + 17 * i + round);
    end
    for (int i = 0; i < 4; i++) begin
      int gates, interval;
      win_write(gcl_reg(round % 8, GCL_LIST_INDEX), 10 + i);
      win_read(gcl_reg(round % 8, GCL_LIST_GATES), gates);
      win_read(gcl_reg(round % 8, GCL_LIST_INTERVAL), interval);
      if ((gates & 'hFF) != (('h11 * (i + 1) + round) & 'hFF) || interval != 1000 + 17 * i + round)
        tb_error($sformatf("table round %0d: gate list entry %0d of port %0d reads 0x%02x %0d", round, 10 + i,
                           round % 8, gates, interval));
    end
    win_read(gcl_reg(round % 8, GCL_GATE_NOW), value);

    // stream filter, meter and stream gate list entries
    data = '{1 | (5 << 2) | (round << 11), 1234 - round, 0, 0, 0, 0};
    psf_table(TBL_FILTER, 100 + round, 1'b1, 1'b0, data);
    zt_psf_model_filter(100 + round, data[0], data[1]);
    data = '{0, 0, 0, 0, 0, 0};
    psf_table(TBL_FILTER, 100 + round, 1'b0, 1'b0, data);
    if (data[0] != (1 | (5 << 2) | (round << 11)) || data[1] != 1234 - round)
      tb_error($sformatf("table round %0d: filter %0d reads 0x%08x 0x%08x", round, 100 + round, data[0], data[1]));
    data = '{(100 + round) | (200 << 16), 5000 + round, 700, 1, 0, 0};
    psf_table(TBL_METER, 200 + round, 1'b1, 1'b0, data);
    zt_psf_model_meter(200 + round, data[0], data[1], data[2], data[3], to_fs($realtime));
    data = '{0, 0, 0, 0, 0, 0};
    psf_table(TBL_METER, 200 + round, 1'b0, 1'b0, data);
    if (data[0] != ((100 + round) | (200 << 16)) || data[1] != 5000 + round || data[2] != 700 || data[3] != 1 ||
        data[4] != 5000 + round || data[5] != 700)
      tb_error($sformatf("table round %0d: meter %0d reads %p", round, 200 + round, data));
    data = '{'h5A5A0000 | round, 4000 + round, 0, 0, 0, 0};
    psf_table(TBL_SG_ADMIN, round, 1'b1, 1'b0, data);
    data = '{0, 0, 0, 0, 0, 0};
    psf_table(TBL_SG_ADMIN, round, 1'b0, 1'b0, data);
    if (data[0] != ('h5A5A0000 | round) || data[1] != 4000 + round)
      tb_error($sformatf("table round %0d: stream gate entry %0d reads 0x%08x %0d", round, round, data[0],
                         data[1]));

    // two-step table: an empty table reads invalid entries
    win_write('h5010, (round % 64) << 2);
    win_read('h5014, value);
    if (value[0])
      tb_error($sformatf("table round %0d: two-step entry of set %0d valid with no two-step traffic", round,
                         round % 64));
    win_read('h5008, value);
    if (value != 0)
      tb_error($sformatf("table round %0d: two-step occupancy %0d with no two-step traffic", round, value));
  endtask

  // Background traffic on every port until a time
  task automatic apb_background(input realtime stop_ps, input int skip_port = -1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int src = p;
      if (p == skip_port)
        continue;
      fork
        while ($realtime < stop_ps)
          send_eth(src, station_mac((src + 1 + $urandom_range(0, 6)) % NUM_PORTS, 0), station_mac(src, 0),
                   $urandom_range(64, 800), 1, $urandom_range(0, 7), $urandom_range(100, 700), 1'b1);
      join_none
    end
  endtask

  // The o_pready watch stops on this flag. It is kept out of the task,
  // because Verilator gives a process forked with join_none its own copy of a
  // task variable that the process only reads, so the watch of one reset
  // would never see the task end it and would run on through the next.
  bit apb_probe_done;

  // Core reset with an APB read whose setup phase falls in cycle setup_cycle
  // (-1 or 0) after the reset ends, and o_pready watched during the reset
  task automatic apb_reset_probe(input int setup_cycle);
    int      rdata, waits;
    bit      slverr;
    bit      read_done = 1'b0;
    int      reset_edges = 0;

    core_pending = 1'b1;
    core_reset_start_ps = $realtime;
    @(posedge clk);
    rst_n <= 1'b0;
    sb.flush();
    sb.clear_counts();
    apb_probe_done = 1'b0;
    fork
      while (!apb_probe_done) begin
        @(posedge clk);
        if (!rst_n) begin
          reset_edges++;
          if (reset_edges > 1 && pready)
            tb_error($sformatf("o_pready high in core reset, %0d cycles into it", reset_edges));
        end
      end
    join_none
    repeat (6) @(posedge clk);
    if (setup_cycle == -1)
      fork
        begin
          apb_access(1'b0, REG_ID, 0, 0, rdata, slverr, waits);
          read_done = 1'b1;
        end
      join_none
    @(posedge clk);
    if (setup_cycle == 0)
      fork
        begin
          apb_access(1'b0, REG_ID, 0, 0, rdata, slverr, waits);
          read_done = 1'b1;
        end
      join_none
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    core_reset_end_ps = $realtime;
    init_lo_ps = $realtime;
    init_hi_ps = $realtime + 1.0e12;
    zt_model_reset(to_fs($realtime));
    for (int k = 0; k < 2 * APB_RESET_WAITS && !read_done; k++)
      @(posedge clk);
    apb_probe_done = 1'b1;
    if (!read_done)
      tb_error($sformatf("ID read with setup in cycle %0d not complete %0d cycles after reset", setup_cycle,
                         2 * APB_RESET_WAITS));
    if (rdata != 32'h5A540001 || slverr)
      tb_error($sformatf("ID read with setup in cycle %0d returned 0x%08x, PSLVERR %0d", setup_cycle, rdata, slverr));
    if (waits != APB_RESET_WAITS - setup_cycle)
      tb_error($sformatf("ID read with setup in cycle %0d took %0d wait states, %0d expected", setup_cycle, waits,
                         APB_RESET_WAITS - setup_cycle));
    tb_wait_init();
  endtask

  task automatic test_apb_tables();
    longint unsigned start = cycle;
    realtime         stop_ps;

    tb_budget(300000);
    gcl_setup();
    for (int p = 0; p < NUM_PORTS; p++)
      apb_write(port_reg(p, PR_FLOOD), 'h0FF);

    // every table in mid-traffic
    stop_ps = $realtime + 20000 * CYCLE_PS;
    apb_background(stop_ps);
    for (int round = 0; round < 8; round++)
      apb_table_round(round);
    wait_until_ps(stop_ps);
    tb_drain(60000);

    // core resets with a read set up in cycle -1 and in cycle 0
    for (int setup_cycle = -1; setup_cycle <= 0; setup_cycle++) begin
      $display("NOTE apb_tables: core reset with an access set up in cycle %0d", setup_cycle);
      stop_ps = $realtime + 3000 * CYCLE_PS;
      apb_background(stop_ps);
      tb_wait_cycles(1500);
      apb_reset_probe(setup_cycle);
      wait_until_ps(stop_ps);
      tb_drain(60000);
      learn_stations(1);
      apb_table_round(8 + setup_cycle);
    end

    // each receive reset, with a frame and table accesses right after it
    for (int p = 0; p < NUM_PORTS; p++) begin
      realtime    release_ps = $realtime + 300 * CYCLE_PS;
      zt_rx_frame next = new();
      $display("NOTE apb_tables: receive reset of port %0d", p);
      stop_ps = $realtime + 1500 * CYCLE_PS;
      apb_background(stop_ps, p);
      rx_reset_plan(p, $realtime + 100 * CYCLE_PS, release_ps);
      next.port = p;
      next.data = make_frame(station_mac((p + 4) % NUM_PORTS, 0), station_mac(p, 0), 300);
      next.start_ps = release_ps;
      next.gap_beats = 0;
      phy_send(next);
      wait (rx_reset_done_ps[p] >= release_ps);
      apb_table_round(10 + p);
      wait_until_ps(stop_ps);
      tb_drain(60000);
    end
    tb_check_counters();
    $display("MEASURE apb_tables_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_psf_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ptp_trap":     test_ptp_trap();
      "vid0":         test_vid0();
      "psf_filter":   test_psf_filter();
      "psf_oversize": test_psf_oversize();
      "psf_meter":    test_psf_meter();
      "psf_ipv":      test_psf_ipv();
      "stats":        test_stats();
      "apb_tables":   test_apb_tables();
      default:        found = 1'b0;
    endcase
  endtask
