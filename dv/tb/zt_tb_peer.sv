// =============================================================================
// zt_tb_peer.sv : ideal peer-delay neighbor and rate grandmaster
// =============================================================================

package zt_tb_peer_pkg;

  import zt_tb_pkg::*;
  import zt_tb_gm_pkg::*;

  timeunit 1ps;
  timeprecision 1fs;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int MSG_PDELAY_RESP_FU = 'hA;

  localparam int PTP_FLAGS          = 6;
  localparam int PTP_DOMAIN         = 4;
  localparam int PTP_SOURCE         = 20;
  localparam int PTP_SEQUENCE       = 30;
  localparam int PTP_CONTROL        = 32;
  localparam int PTP_LOG_INTERVAL   = 33;
  localparam int PTP_TIMESTAMP      = 34;
  localparam int PTP_REQUESTING     = 44;

  // Faults the neighbor can put on its answers, one exchange each
  localparam int FAULT_NONE         = 0;
  localparam int FAULT_LOSE         = 1;
  localparam int FAULT_DUPLICATE    = 2;
  localparam int FAULT_SEQUENCE     = 3;
  localparam int FAULT_FU_FIRST     = 4;
  localparam int FAULT_FU_SOURCE    = 5;
  localparam int FAULT_OTHER_PORT   = 6;

  // ===========================================================================
  // Field access
  // ===========================================================================

  function automatic void peer_put_identity(ref bytes_t data, input int offset, input bit [63:0] clock,
                                            input int port_number);
    for (int i = 0; i < 8; i++)
      data[offset + i] = clock[63 - 8 * i -: 8];
    data[offset + 8] = 8'(port_number >> 8);
    data[offset + 9] = 8'(port_number);
  endfunction

  function automatic bit [79:0] peer_get_identity(const ref byte unsigned data[], input int offset);
    bit [79:0] id;
    for (int i = 0; i < 10; i++)
      id[79 - 8 * i -: 8] = data[offset + i];
    return id;
  endfunction

  function automatic longint peer_get_correction(const ref byte unsigned data[], input int offset);
    longint value = 0;
    for (int i = 0; i < 8; i++)
      value = (value << 8) | data[offset + 8 + i];
    return value;
  endfunction

  function automatic void peer_put_correction(ref bytes_t data, input int offset, input longint value);
    for (int i = 0; i < 8; i++)
      data[offset + 8 + i] = byte'(value >> (56 - 8 * i));
  endfunction

  // Timestamp in whole ns, as seconds times 1e9 plus ns
  function automatic real peer_get_ns(const ref byte unsigned data[], input int offset);
    return ptp_get_timestamp(data, offset) / 1000.0;
  endfunction

  // ===========================================================================
  // Ideal neighbor
  // ===========================================================================

  // A neighbor behind a cable of link_ps in each direction, whose clock is
  // simulation time times (1 + ppm) plus offset_ps. As responder it answers
  // every Pdelay_Req that the switch sends on its port. As initiator it sends
  // Pdelay_Req and keeps the switch's answers for the test to check.
  class zt_tb_peer extends zt_tx_listener;
    int            port;
    real           ppm;
    realtime       offset_ps;
    realtime       link_ps;
    realtime       turnaround_ps;
    bit            two_step;
    bit [63:0]     clock_id;
    int            fault;
    bit            check_requests;

    // Switch's requests and the answers, for the test
    zt_tx_frame    requests [$];
    zt_tx_frame    answers [$];
    int unsigned   answered;
    int unsigned   request_errors;
    int            last_sequence;

    // Expected results of each exchange the switch completes, peer time
    real           expect_delay_ns [$];
    real           expect_r_ns [$];
    real           expect_t4_ps [$];

    function new(int port, real ppm, realtime link_ps, bit two_step);
      this.port          = port;
      this.ppm           = ppm;
      this.link_ps       = link_ps;
      this.two_step      = two_step;
      this.offset_ps     = 3.0e12 + 1234.5;
      this.turnaround_ps = 2.0e6;
      this.clock_id      = 64'h0250_C2FF_FE00_0000 | port;
      this.fault         = FAULT_NONE;
      this.last_sequence = -1;
    endfunction

    function realtime peer_time(realtime t_ps);
      return t_ps * (1.0 + ppm * 1.0e-6) + offset_ps;
    endfunction

    virtual function void observe(zt_tx_frame f);
      zt_ptp_msg msg;
      if (f.port != port)
        return;
      msg = ptp_parse(f.data);
      if (!msg.found || msg.encap != 1)
        return;
      if (msg.msg_type == MSG_PDELAY_REQ)
        requests.push_back(f);
      else if (msg.msg_type == MSG_PDELAY_RESP || msg.msg_type == MSG_PDELAY_RESP_FU)
        answers.push_back(f);
    endfunction

    // Responder for the switch's initiator
    task automatic serve();
      forever begin
        zt_tx_frame request;
        wait (requests.size() != 0);
        request = requests.pop_front();
        answer(request);
      end
    endtask

    task automatic send_at(input bytes_t data, input realtime at_ps, output zt_rx_frame f);
      f = new();
      f.port = port;
      f.data = data;
      f.gap_beats = 0;
      f.lane = $urandom_range(0, 1);
      f.start_ps = at_ps;
      phy_send_wait(f);
    endtask

    task automatic answer(zt_tx_frame request);
      zt_ptp_msg  msg = ptp_parse(request.data);
      int         o = msg.offset;
      int         seq_num = msg.sequence_id;
      bit [79:0]  requester = peer_get_identity(request.data, o + PTP_SOURCE);
      realtime    t2_ps = request.sfd_ps + link_ps;
      realtime    t3_plan_ps = t2_ps + turnaround_ps;
      realtime    t3_ps;
      bytes_t     resp;
      bytes_t     follow;
      zt_rx_frame f;
      longint     fraction2, fraction3;
      int         this_fault = fault;
      real        turnaround_ns;

      fault = FAULT_NONE;
      if (check_requests)
        check_request(request);
      if (this_fault == FAULT_LOSE)
        return;

      // Pdelay_Resp: in two-step t2 with its fraction taken off the
      // correction, in one-step the planned turnaround in the correction
      resp = ptp_frame("l2", "pdelay_resp", -1, this_fault == FAULT_SEQUENCE ? seq_num + 7 : seq_num, 1);
      peer_put_identity(resp, 14 + PTP_SOURCE, clock_id, 1);
      for (int i = 0; i < 10; i++)
        resp[14 + PTP_REQUESTING + i] = requester[79 - 8 * i -: 8];
      if (this_fault == FAULT_OTHER_PORT)
        resp[14 + PTP_REQUESTING + 9] ^= 8'h40;
      resp[14 + PTP_DOMAIN] = request.data[o + PTP_DOMAIN];
      resp[14 + PTP_FLAGS] = two_step ? 8'h02 : 8'h00;
      if (two_step) begin
        ptp_put_timestamp(resp, 14 + PTP_TIMESTAMP, peer_time(t2_ps), fraction2);
        peer_put_correction(resp, 14, -fraction2);
      end else begin
        for (int i = 0; i < 10; i++)
          resp[14 + PTP_TIMESTAMP + i] = 8'h00;
        turnaround_ns = (peer_time(t3_plan_ps) - peer_time(t2_ps)) / 1000.0;
        peer_put_correction(resp, 14, longint'(turnaround_ns * 65536.0));
      end
      ptp_refresh(resp);

      // Follow_Up before its response when asked
      if (two_step && this_fault == FAULT_FU_FIRST) begin
        follow = follow_up(request, seq_num, requester, t3_plan_ps);
        send_at(follow, t2_ps + link_ps, f);
      end
      send_at(resp, t3_plan_ps + link_ps - 8 * CYCLE_PS, f);
      t3_ps = f.sfd_ps - link_ps;
      if (this_fault == FAULT_DUPLICATE)
        send_at(resp, 0.0, f);
      answered++;

      if (two_step && this_fault != FAULT_FU_FIRST) begin
        follow = follow_up(request, seq_num, requester, t3_ps);
        if (this_fault == FAULT_FU_SOURCE)
          follow[14 + PTP_SOURCE + 9] ^= 8'h01;
        ptp_refresh(follow);
        send_at(follow, 0.0, f);
      end

      // What the switch must compute from this exchange, in peer time
      if (this_fault == FAULT_NONE) begin
        real t1_ns = peer_time(request.sfd_ps) / 1000.0;
        real t4_ns = peer_time(t3_ps + link_ps) / 1000.0;
        real turn_ns = two_step ? (peer_time(t3_ps) - peer_time(t2_ps)) / 1000.0 : turnaround_ns;
        expect_delay_ns.push_back(((t4_ns - t1_ns) - turn_ns) / 2.0);
        expect_r_ns.push_back(two_step ? peer_time(t3_ps) / 1000.0 : -1.0);
        expect_t4_ps.push_back(t3_ps + link_ps);
      end
    endtask

    function bytes_t follow_up(zt_tx_frame request, int seq_num, bit [79:0] requester, realtime t3_ps);
      zt_ptp_msg msg = ptp_parse(request.data);
      bytes_t    data = ptp_frame("l2", "pdelay_resp_fu", -1, seq_num, 1);
      longint    fraction;
      peer_put_identity(data, 14 + PTP_SOURCE, clock_id, 1);
      for (int i = 0; i < 10; i++)
        data[14 + PTP_REQUESTING + i] = requester[79 - 8 * i -: 8];
      data[14 + PTP_DOMAIN] = request.data[msg.offset + PTP_DOMAIN];
      data[14 + PTP_FLAGS] = 8'h00;
      ptp_put_timestamp(data, 14 + PTP_TIMESTAMP, peer_time(t3_ps), fraction);
      peer_put_correction(data, 14, peer_get_correction(request.data, msg.offset) + fraction);
      ptp_refresh(data);
      return data;
    endfunction

    // Fields of a switch Pdelay_Req that the formats table fixes
    function void check_request(zt_tx_frame f);
      zt_ptp_msg msg = ptp_parse(f.data);
      int        o = msg.offset;
      string     what = "";
      if (f.data.size() != 72)
        what = $sformatf("%s length %0d;", what, f.data.size());
      if (!fcs_ok(f.data))
        what = {what, " bad FCS;"};
      if ({f.data[0], f.data[1], f.data[2], f.data[3], f.data[4], f.data[5]} != 48'h0180_C200_000E)
        what = {what, " destination address;"};
      if (o != 14 || f.data[12] != 8'h88 || f.data[13] != 8'hF7)
        what = {what, " not untagged L2;"};
      if ({f.data[o + 2], f.data[o + 3]} != 16'd54)
        what = {what, " messageLength;"};
      if (f.data[o + PTP_CONTROL] != 8'd5)
        what = {what, " controlField;"};
      if (peer_get_correction(f.data, o) != 0)
        what = {what, " correctionField not zero;"};
      if (last_sequence >= 0 && msg.sequence_id != ((last_sequence + 1) & 'hFFFF))
        what = $sformatf("%s sequenceId %0d after %0d;", what, msg.sequence_id, last_sequence);
      last_sequence = msg.sequence_id;
      if (what != "") begin
        request_errors++;
        tb_error($sformatf("port %0d Pdelay_Req seq %0d:%s", port, msg.sequence_id, what));
      end
    endfunction

    // Initiator toward the switch's responder
    task automatic send_request(input int seq_num, output zt_rx_frame f);
      bytes_t data = ptp_frame("l2", "pdelay_req", -1, seq_num, 1);
      peer_put_identity(data, 14 + PTP_SOURCE, clock_id, 1);
      data[14 + PTP_DOMAIN] = 8'h00;
      ptp_refresh(data);
      f = new();
      f.port = port;
      f.data = data;
      f.gap_beats = 20;
      f.lane = $urandom_range(0, 1);
      phy_send_wait(f);
    endtask
  endclass

  // ===========================================================================
  // Grandmaster with a rate
  // ===========================================================================

  // Two-step Syncs whose time is simulation time times (1 + ppm) plus
  // offset_ps, each Follow_Up with the exact departure, behind a cable of
  // link_ps. The rate can be stepped, keeping the time continuous.
  class zt_tb_rate_gm extends zt_tx_listener;
    int            port;
    int            da_index;
    string         encap;
    real           ppm;
    realtime       base_ps;
    realtime       offset_ps;
    realtime       link_ps;
    bit [63:0]     clock_id;
    int            domain;
    int            sequence_id;
    zt_tx_frame    requests [$];
    int unsigned   answered;

    function new(int port, int da_index, string encap, real ppm, realtime offset_ps);
      this.port      = port;
      this.da_index  = da_index;
      this.encap     = encap;
      this.ppm       = ppm;
      this.base_ps   = 0.0;
      this.offset_ps = offset_ps;
      this.clock_id  = 64'h0200_5AFF_FE47_4D00 | port;
    endfunction

    function realtime gm_time(realtime t_ps);
      return (t_ps - base_ps) * (1.0 + ppm * 1.0e-6) + offset_ps;
    endfunction

    function void step_rate(real new_ppm);
      realtime now_ps = $realtime;
      offset_ps = gm_time(now_ps);
      base_ps   = now_ps;
      ppm       = new_ppm;
    endfunction

    virtual function void observe(zt_tx_frame f);
      zt_ptp_msg msg;
      if (f.port != port)
        return;
      msg = ptp_parse(f.data);
      if (msg.found && msg.msg_type == MSG_DELAY_REQ)
        requests.push_back(f);
    endfunction

    function bytes_t frame(string name, int seq_num);
      bytes_t    data = ptp_frame(encap, name, da_index, seq_num, 1);
      zt_ptp_msg msg = ptp_parse(data);
      for (int i = 0; i < 8; i++)
        data[msg.offset + PTP_SOURCE + i] = clock_id[63 - 8 * i -: 8];
      data[msg.offset + PTP_DOMAIN] = 8'(domain);
      peer_put_correction(data, msg.offset, 0);
      return data;
    endfunction

    task automatic send_sync(output zt_rx_frame f);
      zt_rx_frame follow = new();
      bytes_t     fu = frame("follow_up", sequence_id);
      zt_ptp_msg  msg = ptp_parse(fu);
      longint     fraction;
      f = new();
      f.port = port;
      f.data = frame("sync_two_step", sequence_id);
      ptp_refresh(f.data);
      f.gap_beats = 0;
      f.lane = $urandom_range(0, 1);
      phy_send_wait(f);
      ptp_put_timestamp(fu, msg.offset + BODY_OFFSET, gm_time(f.sfd_ps - link_ps), fraction);
      peer_put_correction(fu, msg.offset, fraction);
      ptp_refresh(fu);
      follow.port = port;
      follow.data = fu;
      follow.gap_beats = 6;
      phy_send(follow);
      sequence_id = (sequence_id + 1) & 'hFFFF;
    endtask

    // Delay_Resp with t4 at this port's wire, for the switch's own servo
    task automatic serve();
      forever begin
        zt_tx_frame request;
        zt_ptp_msg  msg;
        zt_rx_frame f = new();
        bytes_t     data;
        longint     fraction;
        int         o;
        wait (requests.size() != 0);
        request = requests.pop_front();
        msg = ptp_parse(request.data);
        data = frame("delay_resp", msg.sequence_id);
        o = ptp_parse(data).offset;
        data[o + PTP_DOMAIN] = request.data[msg.offset + PTP_DOMAIN];
        ptp_put_timestamp(data, o + BODY_OFFSET, gm_time(request.sfd_ps + link_ps), fraction);
        peer_put_correction(data, o, msg.correction - fraction);
        for (int i = 0; i < 10; i++)
          data[o + PTP_REQUESTING + i] = request.data[msg.offset + PTP_SOURCE + i];
        ptp_refresh(data);
        f.port = port;
        f.data = data;
        f.gap_beats = 10;
        phy_send(f);
        answered++;
      end
    endtask
  endclass

endpackage
