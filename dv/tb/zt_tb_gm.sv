// =============================================================================
// zt_tb_gm.sv : ideal grandmaster, ideal slave and PTP frame helpers
// =============================================================================

package zt_tb_gm_pkg;

  import zt_tb_pkg::*;

  timeunit 1ps;
  timeprecision 1fs;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int PTP_BYTES        = 2048;

  localparam int MSG_SYNC         = 'h0;
  localparam int MSG_DELAY_REQ    = 'h1;
  localparam int MSG_PDELAY_REQ   = 'h2;
  localparam int MSG_PDELAY_RESP  = 'h3;
  localparam int MSG_FOLLOW_UP    = 'h8;
  localparam int MSG_DELAY_RESP   = 'h9;

  localparam int MODE_P2P         = 'h1;
  localparam int MODE_TWO_STEP    = 'h2;

  localparam int ACT_FORWARD      = 0;
  localparam int ACT_CORRECT      = 1;
  localparam int ACT_UNCORR       = 2;
  localparam int ACT_GENERAL      = 3;
  localparam int ACT_DISCARD      = 4;
  localparam int ACT_TERMINATE    = 5;
  localparam int ACT_TWO_STEP     = 6;

  localparam int BODY_OFFSET      = 34;
  localparam int REQUESTING_PORT  = 44;

  // ===========================================================================
  // Model imports
  // ===========================================================================

  import "DPI-C" function int zt_ptp_parse(input byte unsigned frame[PTP_BYTES], input int len,
                                           output int msg_type, output int encap, output int vlan,
                                           output int two_step, output int sequence_id,
                                           output longint correction, output int comp_room,
                                           output int ptp_offset);
  import "DPI-C" function int zt_ptp_action(input byte unsigned frame[PTP_BYTES], input int len,
                                            input int mode);
  import "DPI-C" function void zt_ptp_restamp(inout byte unsigned frame[PTP_BYTES], input int len,
                                              input int da_index, input int sequence_id,
                                              input int source_port, input longint correction,
                                              input int bad_fcs);
  import "DPI-C" function void zt_ptp_fix(inout byte unsigned frame[PTP_BYTES], input int len,
                                          input int bad_fcs);
  import "DPI-C" function int zt_ptp_pcap_open(input string path);
  import "DPI-C" function void zt_ptp_pcap_close();
  import "DPI-C" function void zt_ptp_stats_clear();
  import "DPI-C" function void zt_ptp_stats(output int count, output int failures,
                                            output real max_ns, output real mean_ns,
                                            output real stamp_ns, output real residence_max_ns);
  import "DPI-C" function void zt_ptp_port_stats(input int port, output int count, output real mean_ns);

  // ===========================================================================
  // Parsed message
  // ===========================================================================

  class zt_ptp_msg;
    bit      found;
    int      msg_type;
    int      encap;
    int      vlan;
    int      two_step;
    int      sequence_id;
    longint  correction;
    int      comp_room;
    int      offset;
  endclass

  function automatic zt_ptp_msg ptp_parse(const ref byte unsigned data[]);
    byte unsigned buffer[PTP_BYTES];
    zt_ptp_msg    msg = new();
    int           n = data.size() < PTP_BYTES ? data.size() : PTP_BYTES;
    for (int i = 0; i < n; i++)
      buffer[i] = data[i];
    msg.found = zt_ptp_parse(buffer, n, msg.msg_type, msg.encap, msg.vlan, msg.two_step,
                             msg.sequence_id, msg.correction, msg.comp_room, msg.offset) != 0;
    return msg;
  endfunction

  function automatic int ptp_action(const ref byte unsigned data[], input int mode);
    byte unsigned buffer[PTP_BYTES];
    foreach (data[i])
      buffer[i] = data[i];
    return zt_ptp_action(buffer, data.size(), mode);
  endfunction

  // ===========================================================================
  // Stimulus templates
  // ===========================================================================

  // Frames written by dv/tests/gen_ptp.py, one file per encapsulation
  string       ptp_cases_dir = "";
  bytes_t      ptp_store [string];

  function automatic bit ptp_find_cases();
    string candidates[4] = '{"dv/tests/cases", "../dv/tests/cases", "../../dv/tests/cases",
                             "../../../dv/tests/cases"};
    int    fd;
    if ($value$plusargs("PTP_CASES=%s", ptp_cases_dir))
      return 1'b1;
    foreach (candidates[i]) begin
      fd = $fopen({candidates[i], "/ptp_l2.hex"}, "r");
      if (fd != 0) begin
        $fclose(fd);
        ptp_cases_dir = candidates[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit ptp_load(string encap);
    string path;
    string line;
    string name;
    int    fd;
    int    len;
    int    value;

    if (ptp_cases_dir == "" && !ptp_find_cases()) begin
      tb_error("PTP stimulus folder dv/tests/cases not found (set +PTP_CASES=)");
      return 1'b0;
    end
    path = {ptp_cases_dir, "/ptp_", encap, ".hex"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return 1'b0;
    end
    void'($fgets(line, fd));
    while ($fscanf(fd, "%s %d", name, len) == 2) begin
      bytes_t data = new[len];
      for (int i = 0; i < len; i++) begin
        void'($fscanf(fd, "%h", value));
        data[i] = byte'(value);
      end
      ptp_store[{encap, "/", name}] = data;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Template with DA index, sequenceId, source port number and correction set,
  // padded to pad_to bytes, UDP checksum and FCS recomputed
  function automatic bytes_t ptp_frame(string encap, string name, int da_index, int sequence_id,
                                       int source_port, longint correction = 0,
                                       bit bad_fcs = 1'b0, int pad_to = 0);
    byte unsigned buffer[PTP_BYTES];
    bytes_t       data;
    string        key = {encap, "/", name};
    int           len;

    if (!ptp_store.exists(key) && !ptp_load(encap))
      return data;
    if (!ptp_store.exists(key)) begin
      tb_error($sformatf("no PTP template %s", key));
      return data;
    end
    data = ptp_store[key];
    len = data.size();
    foreach (data[i])
      buffer[i] = data[i];
    if (pad_to > len) begin
      for (int i = len - 4; i < pad_to; i++)
        buffer[i] = 8'h00;
      len = pad_to;
    end
    zt_ptp_restamp(buffer, len, da_index, sequence_id, source_port, correction, bad_fcs);
    data = new[len];
    foreach (data[i])
      data[i] = buffer[i];
    return data;
  endfunction

  function automatic void ptp_refresh(ref bytes_t data, input bit bad_fcs = 1'b0);
    byte unsigned buffer[PTP_BYTES];
    foreach (data[i])
      buffer[i] = data[i];
    zt_ptp_fix(buffer, data.size(), bad_fcs);
    foreach (data[i])
      data[i] = buffer[i];
  endfunction

  // ===========================================================================
  // Field access
  // ===========================================================================

  // PTP timestamp of a time in ps: seconds, nanoseconds, fraction in 2^-16 ns
  function automatic void ptp_time_split(input realtime t_ps, output longint seconds,
                                         output longint nanoseconds, output longint fraction);
    real ns_total = t_ps / 1000.0;
    real whole = $floor(ns_total);
    seconds = longint'($floor(whole / 1.0e9));
    nanoseconds = longint'(whole - real'(seconds) * 1.0e9);
    fraction = longint'((ns_total - whole) * 65536.0);
  endfunction

  function automatic void ptp_put_timestamp(ref bytes_t data, input int offset, input realtime t_ps,
                                            output longint fraction);
    longint seconds, nanoseconds;
    ptp_time_split(t_ps, seconds, nanoseconds, fraction);
    for (int i = 0; i < 6; i++)
      data[offset + i] = byte'(seconds >> (40 - 8 * i));
    for (int i = 0; i < 4; i++)
      data[offset + 6 + i] = byte'(nanoseconds >> (24 - 8 * i));
  endfunction

  function automatic realtime ptp_get_timestamp(const ref byte unsigned data[], input int offset);
    longint seconds = 0;
    longint nanoseconds = 0;
    for (int i = 0; i < 6; i++)
      seconds = (seconds << 8) | data[offset + i];
    for (int i = 0; i < 4; i++)
      nanoseconds = (nanoseconds << 8) | data[offset + 6 + i];
    return (real'(seconds) * 1.0e9 + real'(nanoseconds)) * 1000.0;
  endfunction

  function automatic void ptp_put_correction(ref bytes_t data, input int offset, input longint value);
    for (int i = 0; i < 8; i++)
      data[offset + 8 + i] = byte'(value >> (56 - 8 * i));
  endfunction

  // ===========================================================================
  // Ideal grandmaster
  // ===========================================================================

  // Its clock is simulation time plus offset_ps. A two-step Sync is followed by
  // a Follow_Up with the exact departure. A one-step Sync carries the time of
  // the send request, because the departure is known only after the PHY has
  // sent it; the slave takes one-step departures from the record instead.
  class zt_tb_gm extends zt_tx_listener;
    int            port;
    int            slave_da;
    int            source_port;
    string         encap;
    bit            two_step;
    realtime       offset_ps;
    int            sequence_id;
    realtime       departure_ps [int];
    zt_tx_frame    requests [$];
    int unsigned   answered;

    function new(int port, int slave_da, string encap, bit two_step, realtime offset_ps);
      this.port        = port;
      this.slave_da    = slave_da;
      this.encap       = encap;
      this.two_step    = two_step;
      this.offset_ps   = offset_ps;
      this.source_port = 'h100 + port;
      this.sequence_id = 0;
    endfunction

    virtual function void observe(zt_tx_frame f);
      zt_ptp_msg msg;
      if (f.port != port)
        return;
      msg = ptp_parse(f.data);
      if (msg.found && msg.msg_type == MSG_DELAY_REQ)
        requests.push_back(f);
    endfunction

    task automatic send_sync();
      zt_rx_frame f = new();
      bytes_t     data;
      longint     fraction;
      int         offset;
      zt_ptp_msg  msg;

      data = ptp_frame(encap, two_step ? "sync_two_step" : "sync", slave_da, sequence_id, source_port);
      msg = ptp_parse(data);
      offset = msg.offset;
      ptp_put_timestamp(data, offset + BODY_OFFSET, $realtime + offset_ps, fraction);
      ptp_refresh(data);
      f.port = port;
      f.data = data;
      phy_send_wait(f);
      departure_ps[sequence_id] = f.sfd_ps;

      if (two_step) begin
        zt_rx_frame follow = new();
        data = ptp_frame(encap, "follow_up", slave_da, sequence_id, source_port);
        ptp_put_timestamp(data, offset + BODY_OFFSET, f.sfd_ps + offset_ps, fraction);
        ptp_put_correction(data, offset, fraction);
        ptp_refresh(data);
        follow.port = port;
        follow.data = data;
        phy_send(follow);
      end
      sequence_id = (sequence_id + 1) & 'hFFFF;
    endtask

    // Delay_Resp with t4 at this port's wire and the request's correction
    task automatic serve();
      forever begin
        zt_tx_frame request;
        zt_ptp_msg  msg;
        zt_rx_frame f = new();
        bytes_t     data;
        longint     fraction;
        int         offset;

        wait (requests.size() != 0);
        request = requests.pop_front();
        msg = ptp_parse(request.data);
        data = ptp_frame(encap, "delay_resp", slave_da, msg.sequence_id, source_port);
        offset = ptp_parse(data).offset;
        ptp_put_timestamp(data, offset + BODY_OFFSET, request.sfd_ps + offset_ps, fraction);
        ptp_put_correction(data, offset, msg.correction - fraction);
        for (int i = 0; i < 10; i++)
          data[offset + REQUESTING_PORT + i] = request.data[msg.offset + 20 + i];
        ptp_refresh(data);
        f.port = port;
        f.data = data;
        phy_send(f);
        answered++;
      end
    endtask
  endclass

  // ===========================================================================
  // Ideal slave
  // ===========================================================================

  // Stamps Sync and its own Delay_Req at its wire in simulation time, so its
  // offset from the grandmaster must come out as -offset_ps.
  class zt_tb_slave extends zt_tx_listener;
    int            port;
    int            gm_da;
    string         encap;
    zt_tb_gm       gm;
    int            sequence_id;
    realtime       sync_rx_ps   [int];
    real           sync_corr_ns [int];
    real           last_ms_ns;
    bit            have_ms;
    realtime       request_tx_ps[int];
    real           path_ns;
    bit            path_valid;
    real           offset_error_max_ns;
    int unsigned   offsets;
    int unsigned   responses;

    function new(int port, int gm_da, string encap, zt_tb_gm gm);
      this.port  = port;
      this.gm_da = gm_da;
      this.encap = encap;
      this.gm    = gm;
    endfunction

    function void use_sync(int sequence_id, realtime origin_ps, real correction_ns);
      real t_ms_ns = (sync_rx_ps[sequence_id] - origin_ps) / 1000.0 - correction_ns;
      last_ms_ns = t_ms_ns;
      have_ms = 1'b1;
      if (path_valid) begin
        real offset_ns = t_ms_ns - path_ns;
        real error_ns = offset_ns + gm.offset_ps / 1000.0;
        if (error_ns < 0.0)
          error_ns = -error_ns;
        if (error_ns > offset_error_max_ns)
          offset_error_max_ns = error_ns;
        offsets++;
      end
    endfunction

    virtual function void observe(zt_tx_frame f);
      zt_ptp_msg msg;
      if (f.port != port)
        return;
      msg = ptp_parse(f.data);
      if (!msg.found)
        return;
      case (msg.msg_type)
        MSG_SYNC: begin
          sync_rx_ps[msg.sequence_id] = f.sfd_ps;
          if (!msg.two_step && gm.departure_ps.exists(msg.sequence_id))
            use_sync(msg.sequence_id, gm.departure_ps[msg.sequence_id] + gm.offset_ps,
                     real'(msg.correction) / 65536.0);
          else if (msg.two_step)
            sync_corr_ns[msg.sequence_id] = real'(msg.correction) / 65536.0;
        end
        MSG_FOLLOW_UP: begin
          if (sync_rx_ps.exists(msg.sequence_id) && sync_corr_ns.exists(msg.sequence_id))
            use_sync(msg.sequence_id, ptp_get_timestamp(f.data, msg.offset + BODY_OFFSET),
                     sync_corr_ns[msg.sequence_id] + real'(msg.correction) / 65536.0);
        end
        MSG_DELAY_RESP: begin
          if (request_tx_ps.exists(msg.sequence_id)) begin
            real t_sm_ns = (ptp_get_timestamp(f.data, msg.offset + BODY_OFFSET) -
                            request_tx_ps[msg.sequence_id]) / 1000.0 - real'(msg.correction) / 65536.0;
            if (have_ms) begin
              path_ns = (last_ms_ns + t_sm_ns) / 2.0;
              path_valid = 1'b1;
            end
            responses++;
          end
        end
        default: ;
      endcase
    endfunction

    task automatic send_delay_req();
      zt_rx_frame f = new();
      bytes_t     data;
      data = ptp_frame(encap, "delay_req", gm_da, sequence_id, 'h200 + port);
      f.port = port;
      f.data = data;
      phy_send_wait(f);
      request_tx_ps[sequence_id] = f.sfd_ps;
      sequence_id = (sequence_id + 1) & 'hFFFF;
    endtask
  endclass

endpackage
