// =============================================================================
// zt_tb_pkg.sv : testbench classes, model imports and scoreboard
// =============================================================================

// =============================================================================
// API
// =============================================================================
//
// Ingress frame (MAC port)
//   zt_rx_frame f = new(); f.port, f.data (DA to FCS), f.gap_beats, f.lane,
//   f.start_ps, f.phy_er_pos
//   phy_send(f)           queue and return
//   phy_send_wait(f)      return after the last byte
//   filled in             f.first_ps, f.sfd_ps (wire), f.id (model)
//
// Host frame
//   zt_host_frame h = new(); h.data (no FCS), h.lookup, h.port_mask, h.tc,
//   h.ts_req, h.tag, h.gap_cycles
//   host_send(h), host_send_wait(h)
//
// Egress frames, ports 0 to 7 and host 8
//   zt_tx_frame           data (DA to FCS), port, sfd_ps, first_ps, tx_er,
//                         hrx_user
//   tx_mbx_en[p] = 1      then tx_mbx[p].get(f)
//   add_tx_listener(l)    l extends zt_tx_listener, observe(f) per frame
//
// APB
//   apb_write(addr, data), apb_write_strb(addr, data, strb), apb_read(addr, data)
//   apb_access(write, addr, wdata, strb, rdata, slverr, waits)
//   every write is mirrored into the model
//
// Model
//   zt_model_* imports below, called by the drivers for every ingress frame
//   scoreboard            sb, checks every egress frame through zt_model_check
//
// Times
//   realtime in ps, the model takes int64 fs (to_fs)

package zt_tb_pkg;

  timeunit 1ps;
  timeprecision 1fs;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int      NUM_PORTS   = 8;
  localparam int      HOST        = 8;
  localparam int      EG_PORTS    = 9;
  localparam realtime CYCLE_PS    = 16000.0;
  localparam realtime LANE_PS     = 8000.0;

  localparam int REG_ID           = 'h0000;
  localparam int REG_CTRL         = 'h0004;
  localparam int REG_STATUS       = 'h0008;
  localparam int REG_IRQ_STATUS   = 'h000C;
  localparam int REG_IRQ_ENABLE   = 'h0010;
  localparam int REG_AGE_PERIOD   = 'h0014;
  localparam int REG_TC_MODE      = 'h0020;
  localparam int REG_GEN_ACTION   = 'h0024;
  localparam int REG_RR_EPS       = 'h0028;
  localparam int REG_CLOCK_ID_LO  = 'h002C;
  localparam int REG_CLOCK_ID_HI  = 'h0030;
  localparam int TC_RR_AUTO       = 'h4;
  localparam int TC_GM_PORT_SHIFT = 8;
  localparam int REG_TOD_NS       = 'h0100;
  localparam int REG_FDB_CMD      = 'h0200;
  localparam int REG_FDB_MAC_LO   = 'h0204;
  localparam int REG_FDB_MAC_HI   = 'h0208;
  localparam int REG_FDB_DATA     = 'h020C;
  localparam int REG_FDB_INDEX    = 'h0210;
  localparam int REG_GCOUNTER     = 'h0300;
  localparam int REG_QCFG         = 'h0400;
  localparam int REG_PORT         = 'h1000;

  localparam int PR_CTRL          = 'h00;
  localparam int PR_MAX_LEN       = 'h04;
  localparam int PR_VLAN          = 'h08;
  localparam int PR_PTP_TC        = 'h0C;
  localparam int PR_FLOOD         = 'h10;
  localparam int PR_RX_PHY_LAT    = 'h14;
  localparam int PR_TX_PHY_LAT    = 'h18;
  localparam int PR_LINK_DELAY    = 'h1C;
  localparam int PR_COUNTER       = 'h40;

  localparam int CNT_RX_FRAME     = 0;
  localparam int CNT_RX_FCS       = 1;
  localparam int CNT_RX_RUNT      = 2;
  localparam int CNT_RX_JABBER    = 3;
  localparam int CNT_RX_PHY       = 4;
  localparam int CNT_RX_RESET     = 5;
  localparam int CNT_DROP_NO_CELL = 6;
  localparam int CNT_DROP_DEST    = 7;
  localparam int CNT_TX_FRAME     = 8;
  localparam int CNT_TX_BAD_FCS   = 9;
  localparam int CNT_TX_UNDERRUN  = 10;

  localparam int GCNT_LEARN_REFUSED = 0;
  localparam int GCNT_LEARN_NEW     = 1;
  localparam int GCNT_AGE_REMOVED   = 2;

  localparam int ERR_NONE         = 0;
  localparam int ERR_PHY          = 1;
  localparam int ERR_RESET        = 2;

  localparam int HINT_IDLE_EGRESS = 1;
  localparam int HINT_CORE_WINDOW = 2;
  localparam int HINT_NO_DELIVERY = 4;

  localparam int CHECK_PASS       = 0;
  localparam int CHECK_MISMATCH   = 1;
  localparam int CHECK_OTHER      = 2;

  typedef byte unsigned bytes_t[];

  // DPI byte buffers are fixed-size arrays, because open arrays are not
  // accepted by every simulator. Frames are copied in before each call.
  localparam int        DPI_BYTES = 4096;
  typedef byte unsigned dpi_bytes_t[DPI_BYTES];

  // ===========================================================================
  // Model imports
  // ===========================================================================

  import "DPI-C" function void zt_model_reset(input longint time_fs);
  import "DPI-C" function void zt_model_apb_write(input int addr, input int data, input int strb,
                                                  input longint time_fs);
  import "DPI-C" function int zt_model_reg_expect(input int addr, output int value, output int mask);
  import "DPI-C" function int zt_model_reg_listed(input int addr);
  import "DPI-C" function int zt_model_ingress(input int port, input dpi_bytes_t data, input int len,
                                               input longint sfd_fs, input longint end_fs,
                                               input int err_kind, input int err_pos, input int hints);
  import "DPI-C" function int zt_model_host_ingress(input dpi_bytes_t data, input int len,
                                                    input int tuser, input longint time_fs);
  import "DPI-C" function void zt_model_dest(input int id, output int must, output int may, output int tc,
                                             output int flags);
  import "DPI-C" function void zt_model_info(input int id, output int in_port, output longint decision_fs);
  import "DPI-C" function int zt_model_check(input int id, input int port, input dpi_bytes_t obs,
                                             input int len, input longint sfd_fs, input int tx_er,
                                             input int host_info);
  import "DPI-C" function string zt_model_message();
  import "DPI-C" function void zt_model_counter(input int port, input int idx, output int lo, output int hi);
  import "DPI-C" function void zt_model_sync(input longint time_fs);
  import "DPI-C" function int zt_model_crc32(input dpi_bytes_t data, input int len);
  import "DPI-C" function void zt_model_set_lossy(input int port, input int class_mask);
  import "DPI-C" function void zt_model_fdb_expect(input int mac_hi, input int mac_lo, input int vid,
                                                   input longint time_fs, output int state, output int mask);
  import "DPI-C" function int zt_model_fdb_set(input int mac_hi, input int mac_lo, input int vid);

  function automatic void to_dpi(const ref byte unsigned data[], output dpi_bytes_t buffer);
    for (int i = 0; i < data.size() && i < DPI_BYTES; i++)
      buffer[i] = data[i];
  endfunction

  function automatic int model_crc32(const ref byte unsigned data[], input int len);
    dpi_bytes_t buffer;
    to_dpi(data, buffer);
    return zt_model_crc32(buffer, len);
  endfunction

  // Cover points, set by the cover monitor when it is present
  class zt_cover_hook;
    virtual function void ingress(const ref byte unsigned data[]);
    endfunction
    virtual function void egress(int port, realtime first_ps, realtime end_ps);
    endfunction
    virtual function void apb(bit write, int addr, int wdata, int rdata, bit slverr, realtime now_ps);
    endfunction
    virtual function void gate_hold(int port);
    endfunction
  endclass

  zt_cover_hook cover_hook;

  function automatic int model_ingress(int port, const ref byte unsigned data[], input longint sfd_fs,
                                       input longint end_fs, input int err_kind, input int err_pos,
                                       input int hints);
    dpi_bytes_t buffer;
    to_dpi(data, buffer);
    return zt_model_ingress(port, buffer, data.size(), sfd_fs, end_fs, err_kind, err_pos, hints);
  endfunction

  function automatic int model_host_ingress(const ref byte unsigned data[], input int tuser, input longint time_fs);
    dpi_bytes_t buffer;
    to_dpi(data, buffer);
    return zt_model_host_ingress(buffer, data.size(), tuser, time_fs);
  endfunction

  // ===========================================================================
  // Errors and time
  // ===========================================================================

  int unsigned tb_error_count;
  int unsigned tb_error_print_limit = 40;

  function automatic void tb_error(string text);
    tb_error_count++;
    if (tb_error_count <= tb_error_print_limit)
      $display("ERROR %0t ps: %s", $realtime, text);
    else if (tb_error_count == tb_error_print_limit + 1)
      $display("ERROR further errors not printed");
  endfunction

  function automatic longint to_fs(realtime t_ps);
    return longint'(t_ps * 1000.0);
  endfunction

  function automatic int port_reg(int port, int offset);
    return REG_PORT + 'h100 * port + offset;
  endfunction

  // ===========================================================================
  // Random streams
  // ===========================================================================

  // Each process that draws random values seeds its own generator from +SEED
  // and a fixed name of the process. Under Verilator a process that owns a
  // generator is otherwise seeded from a fixed value, and the others share
  // one generator in the order in which they run.
  function automatic int unsigned tb_plus_seed();
    int value;
    if (!$value$plusargs("SEED=%d", value))
      value = 1;
    return value;
  endfunction

  function automatic int unsigned tb_stream_seed(string name);
    int unsigned hash = 32'h811C9DC5;
    foreach (name[i])
      hash = (hash ^ name[i]) * 32'h01000193;
    return hash ^ (tb_plus_seed() * 32'h9E3779B9);
  endfunction

  function automatic void tb_seed_stream(string name);
    process self = process::self();
    self.srandom(tb_stream_seed(name));
  endfunction

  // The main process takes +SEED itself. The call of $urandom with the seed
  // after it gives the simulator the same stream as before, and seeds the
  // generator that Verilator shares among processes without one of their own.
  function automatic void tb_seed_main(int seed);
    process self = process::self();
    self.srandom(seed);
    void'($urandom(seed));
  endfunction

  // ===========================================================================
  // Core and receive reset state
  // ===========================================================================

  // Edges from a reset input to the logic behind it, in every domain, for
  // the release and for the assertion
  localparam int RST_LATENCY = 3;
  localparam int RST_ASSERT_LATENCY = 1;

  // APB wait states: a register access, a window access at least and at
  // most, and a read set up in cycle 0 of a core reset
  localparam int APB_WAITS = 1;
  localparam int APB_WIN_WAITS_MIN = 2;
  localparam int APB_WIN_WAITS_MAX = 33;
  localparam int APB_RESET_WAITS = 4;

  // Core state as the testbench sees it: pending from reset until a STATUS
  // poll returns INIT_DONE
  bit      core_pending = 1'b1;
  realtime core_reset_start_ps;
  realtime core_reset_end_ps;
  realtime init_lo_ps;
  realtime init_hi_ps;

  // Planned receive resets, window of sampling edges in ps
  realtime rx_reset_lo_ps      [NUM_PORTS];
  realtime rx_reset_hi_ps      [NUM_PORTS];
  realtime rx_reset_at_ps      [NUM_PORTS];
  realtime rx_reset_release_ps [NUM_PORTS];
  realtime rx_reset_done_ps    [NUM_PORTS];

  // PHY settings
  realtime phy_rx_lat_ps  [NUM_PORTS];
  realtime phy_tx_lat_ps  [NUM_PORTS];
  real     rx_ppm         [NUM_PORTS];
  real     rx_ppm_drift   = 2.0;
  int      hrx_ready_pct  = 100;

  // ===========================================================================
  // Frame classes
  // ===========================================================================

  class zt_rx_frame;
    int            port;
    byte unsigned  data[];
    int            gap_beats     = 6;
    int            lane          = 0;
    realtime       start_ps      = 0.0;
    int            phy_er_pos    = -1;
    int            preamble_len  = 7;
    int            hints         = 0;
    realtime       first_ps;
    realtime       sfd_ps;
    realtime       end_ps;
    int            id            = -1;
    bit            sent;
    mailbox #(int) done;
  endclass

  class zt_host_frame;
    byte unsigned  data[];
    bit            lookup        = 1'b0;
    int            port_mask     = 0;
    int            tc            = 0;
    bit            ts_req        = 1'b0;
    int            tag           = 0;
    int            gap_cycles    = 0;
    int            pause_beat    = -1;
    int            pause_cycles  = 0;
    int            id            = -1;
    realtime       start_ps;
    bit            sent;
    mailbox #(int) done;

    function automatic int tuser();
      return (int'(lookup) << 20) | ((port_mask & 'hFF) << 12) | ((tc & 7) << 9) |
             (int'(ts_req) << 8) | (tag & 'hFF);
    endfunction
  endclass

  class zt_tx_frame;
    int            port;
    byte unsigned  data[];
    realtime       first_ps;
    realtime       sfd_ps;
    bit            tx_er;
    bit [87:0]     hrx_user;
  endclass

  class zt_tx_listener;
    virtual function void observe(zt_tx_frame f);
    endfunction
  endclass

  // ===========================================================================
  // Frame helpers
  // ===========================================================================

  function automatic void fcs_append(ref byte unsigned data[]);
    int n = data.size();
    int crc = model_crc32(data, n);
    data = new[n + 4](data);
    for (int i = 0; i < 4; i++)
      data[n + i] = byte'(crc >> (8 * i));
  endfunction

  function automatic bit fcs_ok(const ref byte unsigned data[]);
    int n = data.size();
    byte unsigned body[];
    int crc;
    if (n < 5)
      return 1'b0;
    body = new[n - 4](data);
    crc = model_crc32(body, n - 4);
    return crc == {data[n - 1], data[n - 2], data[n - 3], data[n - 4]};
  endfunction

  // Station address of index s behind port p
  function automatic bit [47:0] station_mac(int port, int station);
    return {8'h02, 8'h00, 8'h00, 8'h5A, 8'(port), 8'(station)};
  endfunction

  // Ethernet frame with FCS: DA, SA, optional tag, type, payload with a sequence stamp
  function automatic bytes_t make_frame(bit [47:0] da, bit [47:0] sa, int len, int vid = -1, int pcp = 0,
                                        int seq = 0, int ethertype = 'h88B5);
    byte unsigned data[];
    int pos = 0;
    int body = len - 4;
    if (body < 18)
      body = 18;
    data = new[body];
    for (int i = 0; i < 6; i++) data[pos++] = da[47 - 8 * i -: 8];
    for (int i = 0; i < 6; i++) data[pos++] = sa[47 - 8 * i -: 8];
    if (vid >= 0) begin
      data[pos++] = 8'h81;
      data[pos++] = 8'h00;
      data[pos++] = byte'((pcp << 5) | ((vid >> 8) & 'hF));
      data[pos++] = byte'(vid);
    end
    data[pos++] = byte'(ethertype >> 8);
    data[pos++] = byte'(ethertype);
    for (int i = 0; i < 4 && pos < body; i++) data[pos++] = byte'(seq >> (24 - 8 * i));
    while (pos < body) begin
      data[pos] = byte'($urandom);
      pos++;
    end
    fcs_append(data);
    return data;
  endfunction

  function automatic string hex_of(const ref byte unsigned data[], input int max = 32);
    string s = "";
    for (int i = 0; i < data.size() && i < max; i++)
      s = {s, $sformatf("%02x", data[i])};
    return s;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  class zt_sb_entry;
    int      id;
    bit      must;
    bit      errored;
    int      in_port;
    realtime decision_ps;
  endclass

  // Frames of one class from different ingress ports whose decisions lie
  // closer than this may leave in either order.
  localparam realtime ORDER_SLACK_PS = 64 * CYCLE_PS;

  // Frames the switch makes itself (peer delay, Delay_Req) carry this source
  // address and are checked by the tests, not by the model
  bit [47:0] local_src_mac;
  bit        local_src_valid;

  class zt_scoreboard;
    zt_sb_entry  queue[EG_PORTS][8][$];
    int unsigned local_frames  [EG_PORTS];
    int unsigned seen_frames   [EG_PORTS];
    int unsigned seen_bad_fcs  [EG_PORTS];
    int unsigned seen_tx_er    [EG_PORTS];
    int unsigned matched       [EG_PORTS];
    int unsigned skipped       [EG_PORTS];
    int unsigned errored_left  [EG_PORTS];
    int unsigned truncated     [EG_PORTS];
    int unsigned expected_total;
    realtime     last_frame_ps;
    dpi_bytes_t  obs_buffer;
    zt_sb_entry  history[EG_PORTS][$];
    bit          history_left[EG_PORTS][$];

    function void remember(int p, zt_sb_entry e, bit left);
      history[p].push_back(e);
      history_left[p].push_back(left);
      if (history[p].size() > 256) begin
        void'(history[p].pop_front());
        void'(history_left[p].pop_front());
      end
    endfunction

    // Name an unexpected frame from the entries already resolved
    function string diagnose(zt_tx_frame f);
      for (int i = history[f.port].size() - 1; i >= 0; i--) begin
        int r = check_one(history[f.port][i], f);
        if (r == CHECK_PASS || r == CHECK_MISMATCH)
          return history_left[f.port][i] ?
                 $sformatf("duplicate of frame %0d from port %0d", history[f.port][i].id, history[f.port][i].in_port) :
                 $sformatf("frame %0d from port %0d, left after a later frame of its class and ingress port",
                           history[f.port][i].id, history[f.port][i].in_port);
      end
      return "no copy of it is expected on this port";
    endfunction

    function void add(int id);
      int     must, may, tc, flags, in_port;
      longint decision_fs;
      zt_model_dest(id, must, may, tc, flags);
      zt_model_info(id, in_port, decision_fs);
      for (int p = 0; p < EG_PORTS; p++) begin
        if (((must | may) >> p) & 1) begin
          zt_sb_entry e = new();
          e.id = id;
          e.must = (must >> p) & 1;
          e.errored = flags != 0;
          e.in_port = in_port;
          e.decision_ps = real'(decision_fs) / 1000.0;
          queue[p][p == HOST ? 0 : tc].push_back(e);
          expected_total++;
        end
      end
    endfunction

    function int check_one(zt_sb_entry e, zt_tx_frame f);
      int host_info = int'(f.hrx_user[87:80]);
      return zt_model_check(e.id, f.port, obs_buffer, f.data.size(), to_fs(f.sfd_ps), int'(f.tx_er), host_info);
    endfunction

    function void observe(zt_tx_frame f);
      int    p = f.port;
      int    hit_class = -1;
      int    hit_index = -1;
      int    bad_class = -1;
      int    bad_index = -1;
      string bad_text;
      int    r;

      to_dpi(f.data, obs_buffer);
      last_frame_ps = $realtime;
      seen_frames[p]++;
      if (f.tx_er)
        seen_tx_er[p]++;
      if (!fcs_ok(f.data))
        seen_bad_fcs[p]++;
      if (f.tx_er)
        tb_error($sformatf("port %0d: frame sent with tx_er (underrun), %0d bytes", p, f.data.size()));
      if (local_src_valid && f.data.size() >= 12 &&
          {f.data[6], f.data[7], f.data[8], f.data[9], f.data[10], f.data[11]} == local_src_mac) begin
        local_frames[p]++;
        return;
      end

      for (int c = 0; c < 8 && hit_class < 0; c++) begin
        for (int i = 0; i < queue[p][c].size(); i++) begin
          r = check_one(queue[p][c][i], f);
          if (r == CHECK_PASS) begin
            hit_class = c;
            hit_index = i;
            break;
          end
          if (r == CHECK_MISMATCH && bad_class < 0) begin
            bad_class = c;
            bad_index = i;
            bad_text = zt_model_message();
          end
        end
      end

      if (hit_class >= 0) begin
        consume(p, hit_class, hit_index);
      end else if (bad_class >= 0) begin
        tb_error($sformatf("port %0d: %s", p, bad_text));
        consume(p, bad_class, bad_index);
      end else begin
        tb_error($sformatf("port %0d: unexpected frame (%s), %0d bytes, FCS %s, tx_er %0d, starts %s", p,
                           diagnose(f), f.data.size(), fcs_ok(f.data) ? "good" : "bad", f.tx_er,
                           hex_of(f.data, 40)));
      end
    endfunction

    // Remove a matched entry. Earlier entries of its class that must have
    // been admitted before it are resolved: a required one is an ordering or
    // loss error, an optional one was dropped.
    function void consume(int p, int c, int index);
      zt_sb_entry m = queue[p][c][index];
      zt_sb_entry kept[$];
      for (int i = 0; i < index; i++) begin
        zt_sb_entry e = queue[p][c][i];
        if (e.in_port == m.in_port || e.decision_ps < m.decision_ps - ORDER_SLACK_PS) begin
          if (e.must)
            tb_error($sformatf("port %0d: frame %0d (class %0d, from port %0d) missing, frame %0d from port %0d left after it",
                               p, e.id, c, e.in_port, m.id, m.in_port));
          else
            count_left(p, e);
          remember(p, e, 1'b0);
        end else begin
          kept.push_back(e);
        end
      end
      for (int i = index + 1; i < queue[p][c].size(); i++)
        kept.push_back(queue[p][c][i]);
      remember(p, m, 1'b1);
      queue[p][c] = kept;
      matched[p]++;
    endfunction

    function int optional_outstanding();
      int n = 0;
      for (int p = 0; p < EG_PORTS; p++)
        for (int c = 0; c < 8; c++)
          for (int i = 0; i < queue[p][c].size(); i++)
            if (!queue[p][c][i].must)
              n++;
      return n;
    endfunction

    function int outstanding();
      int n = 0;
      for (int p = 0; p < EG_PORTS; p++)
        for (int c = 0; c < 8; c++)
          for (int i = 0; i < queue[p][c].size(); i++)
            if (queue[p][c][i].must)
              n++;
      return n;
    endfunction

    function void report_missing();
      for (int p = 0; p < EG_PORTS; p++)
        for (int c = 0; c < 8; c++)
          for (int i = 0; i < queue[p][c].size(); i++)
            if (queue[p][c][i].must)
              tb_error($sformatf("port %0d: frame %0d (class %0d, from port %0d) never left", p, queue[p][c][i].id, c,
                                 queue[p][c][i].in_port));
    endfunction

    // An optional copy of a frame with a receive or SDU error may be dropped
    // for that error, so only the others count as refused at admission.
    function void count_left(int p, zt_sb_entry e);
      if (e.errored)
        errored_left[p]++;
      else
        skipped[p]++;
    endfunction

    // Optional copies still queued never left
    function void close_optional();
      for (int p = 0; p < EG_PORTS; p++)
        for (int c = 0; c < 8; c++)
          for (int i = 0; i < queue[p][c].size(); i++)
            if (!queue[p][c][i].must)
              count_left(p, queue[p][c][i]);
    endfunction

    function void flush();
      for (int p = 0; p < EG_PORTS; p++) begin
        for (int c = 0; c < 8; c++)
          queue[p][c].delete();
        history[p].delete();
        history_left[p].delete();
      end
    endfunction

    function void clear_counts();
      for (int p = 0; p < EG_PORTS; p++) begin
        seen_frames[p]  = 0;
        seen_bad_fcs[p] = 0;
        seen_tx_er[p]   = 0;
        matched[p]      = 0;
        skipped[p]      = 0;
        errored_left[p] = 0;
        truncated[p]    = 0;
      end
    endfunction
  endclass

  zt_scoreboard sb;

  // ===========================================================================
  // Mailboxes and listeners
  // ===========================================================================

  mailbox #(zt_rx_frame)   rx_mbx [NUM_PORTS];
  mailbox #(zt_host_frame) htx_mbx;
  mailbox #(zt_tx_frame)   tx_mbx [EG_PORTS];
  bit                      tx_mbx_en [EG_PORTS];
  zt_tx_listener           listeners [$];
  int unsigned             rx_pending [NUM_PORTS];
  int unsigned             htx_pending;

  function automatic void add_tx_listener(zt_tx_listener l);
    listeners.push_back(l);
  endfunction

  // Plan a receive reset of one port, edges at or after the given times
  function automatic void rx_reset_plan(int port, realtime at_ps, realtime release_ps);
    rx_reset_lo_ps[port]      = at_ps + (1 + RST_ASSERT_LATENCY) * CYCLE_PS;
    rx_reset_hi_ps[port]      = release_ps + (1 + RST_LATENCY) * CYCLE_PS;
    rx_reset_release_ps[port] = release_ps;
    rx_reset_at_ps[port]      = at_ps;
  endfunction

  // The two-switch chain has no frame model, so its scoreboard is off
  bit                      sb_enabled = 1'b1;

  function automatic void tx_publish(zt_tx_frame f);
    if (cover_hook != null)
      cover_hook.egress(f.port, f.first_ps, $realtime);
    if (sb_enabled)
      sb.observe(f);
    if (tx_mbx_en[f.port])
      void'(tx_mbx[f.port].try_put(f));
    foreach (listeners[i])
      listeners[i].observe(f);
  endfunction

  task automatic phy_send(zt_rx_frame f);
    if (cover_hook != null)
      cover_hook.ingress(f.data);
    rx_pending[f.port]++;
    rx_mbx[f.port].put(f);
  endtask

  task automatic phy_send_wait(zt_rx_frame f);
    int token;
    f.done = new();
    phy_send(f);
    f.done.get(token);
  endtask

  task automatic host_send(zt_host_frame h);
    htx_pending++;
    htx_mbx.put(h);
  endtask

  task automatic host_send_wait(zt_host_frame h);
    int token;
    h.done = new();
    host_send(h);
    h.done.get(token);
  endtask

  // ===========================================================================
  // APB requests
  // ===========================================================================

  class zt_apb_req;
    bit            write;
    int            addr;
    int            wdata;
    int            strb = 'hF;
    int            rdata;
    bit            slverr;
    int            waits;
    mailbox #(int) done;
  endclass

  mailbox #(zt_apb_req) apb_mbx;

  task automatic apb_access(input bit write, input int addr, input int wdata, input int strb,
                            output int rdata, output bit slverr, output int waits);
    zt_apb_req req = new();
    int token;
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    req.strb  = strb;
    req.done  = new();
    apb_mbx.put(req);
    req.done.get(token);
    if (cover_hook != null)
      cover_hook.apb(write, addr, wdata, req.rdata, req.slverr, $realtime);
    rdata  = req.rdata;
    slverr = req.slverr;
    waits  = req.waits;
    if (write)
      zt_model_apb_write(addr, wdata, strb, to_fs($realtime));
  endtask

  task automatic apb_write_strb(input int addr, input int data, input int strb);
    int rdata, waits;
    bit slverr;
    apb_access(1'b1, addr, data, strb, rdata, slverr, waits);
    if (slverr && zt_model_reg_listed(addr))
      tb_error($sformatf("APB write 0x%04x: PSLVERR on a listed register", addr));
  endtask

  task automatic apb_write(input int addr, input int data);
    apb_write_strb(addr, data, 'hF);
  endtask

  task automatic apb_read(input int addr, output int data);
    int waits;
    bit slverr;
    apb_access(1'b0, addr, 0, 0, data, slverr, waits);
    if (slverr && zt_model_reg_listed(addr))
      tb_error($sformatf("APB read 0x%04x: PSLVERR on a listed register", addr));
  endtask

  // Read a counter and compare it with the model's range
  task automatic check_counter(input int port, input int idx, input string name);
    int value, lo, hi;
    zt_model_counter(port, idx, lo, hi);
    if (port < 0)
      apb_read(REG_GCOUNTER + 4 * idx, value);
    else
      apb_read(port_reg(port, PR_COUNTER + 4 * idx), value);
    if (value < lo || value > hi)
      tb_error($sformatf("counter %s of port %0d is %0d, model expects %0d to %0d", name, port, value, lo, hi));
  endtask

  // ===========================================================================
  // Initialization
  // ===========================================================================

  function automatic void tb_pkg_init();
    sb = new();
    apb_mbx = new();
    htx_mbx = new();
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_mbx[p] = new();
      rx_reset_lo_ps[p] = -1.0;
      rx_reset_hi_ps[p] = -1.0;
      rx_reset_at_ps[p] = 0.0;
      rx_reset_release_ps[p] = 0.0;
      rx_reset_done_ps[p] = 0.0;
      phy_rx_lat_ps[p] = 0.0;
      phy_tx_lat_ps[p] = 0.0;
    end
    for (int p = 0; p < EG_PORTS; p++)
      tx_mbx[p] = new();
  endfunction

endpackage
