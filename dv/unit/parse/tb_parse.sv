// =============================================================================
// tb_parse.sv : unit testbench of the ingress parser
// =============================================================================

`timescale 1ns / 1ps

module tb_parse;

  import zt_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int LANES = NUM_BPORTS;
  localparam int PHASES = 12;
  localparam int FRAMES = 40;
  localparam int DEC_LAT = 3;
  localparam int LKP_SLACK = 20;
  localparam int WATCHDOG = 400_000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                       clk;
  logic                       rst_n;
  port_cfg_t  [    LANES-1:0] port_cfg;
  tc_cfg_t                    tc_cfg;
  rx_beat_t   [    LANES-1:0] rx_beat;
  rx_stamp_t  [    LANES-1:0] rx_stamp;
  frame_id_t  [    LANES-1:0] frame_id;
  htx_user_t                  host_user;
  lkp_req_t   [    LANES-1:0] lkp_req;
  lkp_rsp_t   [    LANES-1:0] lkp_rsp;
  learn_req_t [    LANES-1:0] learn;
  dec_t       [    LANES-1:0] dec;
  logic       [    LANES-1:0] dec_taken;
  ptp_rec_t   [NUM_PORTS-1:0] ptp_rec;
  port_evt_t  [    LANES-1:0] evt;
  ts_lkp_req_t [   LANES-1:0] ts_req;
  ts_lkp_rsp_t [   LANES-1:0] ts_rsp;

  zt_parse u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_port_cfg (port_cfg),
      .i_tc_cfg   (tc_cfg),
      .i_rx_beat  (rx_beat),
      .i_rx_stamp (rx_stamp),
      .i_frame_id (frame_id),
      .i_host_user(host_user),
      .o_lkp_req  (lkp_req),
      .i_lkp_rsp  (lkp_rsp),
      .o_learn    (learn),
      .o_dec      (dec),
      .i_dec_taken(dec_taken),
      .o_ts_lkp_req(ts_req),
      .i_ts_lkp_rsp(ts_rsp),
      .o_ptp_rec  (ptp_rec),
      .o_evt      (evt)
  );

  // Each lane is driven by its own process, so the drives are kept in
  // unpacked arrays and packed onto the ports here.
  rx_beat_t  beat_drv [LANES];
  rx_stamp_t stamp_drv[LANES];
  frame_id_t id_drv   [LANES];
  lkp_rsp_t  rsp_drv  [LANES];
  logic      ready_drv[LANES];
  logic      taken_drv[LANES] = '{default: 1'b0};
  ts_lkp_rsp_t ts_drv [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_drv
    assign rx_beat[l]   = beat_drv[l];
    assign rx_stamp[l]  = stamp_drv[l];
    assign frame_id[l]  = id_drv[l];
    assign lkp_rsp[l]   = rsp_drv[l];
    assign dec_taken[l] = arb_on ? arb_taken[l] : taken_drv[l];
    assign ts_rsp[l]    = ts_drv[l];
  end

  // Decision arbiter of the switch, with admission taking one decision every
  // ADMIT_GAP cycles and holding now and then for HOLD_LEN cycles, the wait
  // that the parser's queue absorbs beyond its bound. The arbiter drives the
  // lanes' taken pulses only while arb_on is set. Otherwise each lane's
  // decision is picked in a cycle in which ready_drv is high, except in the
  // cycle of its pulse, and the pulse follows a cycle later.
  localparam int ADMIT_GAP = 3;
  localparam int HOLD_LEN = 44;
  localparam int ROUND_PASS = 2 * (LANES - 1);

  bit               arb_on = 1'b0;
  logic [LANES-1:0] arb_taken;
  dec_t             arb_dec;
  logic             admit_ready;

  zt_fdb_arb #(
      .LANES(LANES)
  ) u_arb (
      .i_clk      (clk),
      .i_rst_n    (rst_n && arb_on),
      .i_dec      (arb_on ? dec : '0),
      .o_dec_taken(arb_taken),
      .o_dec      (arb_dec),
      .i_dec_ready(admit_ready)
  );

  initial clk = 1'b0;
  always #8 clk = ~clk;

  int unsigned cycle;
  int          errors;
  int          checked_dec;
  int          checked_full;
  int          checked_lkp;
  int          checked_learn;
  int          checked_prio = 0;
  int          checked_rec;
  int          checked_switch;
  bit          storm_on = 1'b0;
  bit          hold_all = 1'b0;
  bit          host_tight = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, msg);
  endtask

  function automatic string dec_diff(dec_t g, dec_t e);
    string s = "";
    if (g.id != e.id) s = {s, $sformatf(" id %0d/%0d", g.id, e.id)};
    if (g.in_port != e.in_port) s = {s, $sformatf(" in_port %0d/%0d", g.in_port, e.in_port)};
    if (g.dest != e.dest) s = {s, $sformatf(" dest %h/%h", g.dest, e.dest)};
    if (g.tc != e.tc) s = {s, $sformatf(" tc %0d/%0d", g.tc, e.tc)};
    if (g.urgent != e.urgent) s = {s, $sformatf(" urgent %0d/%0d", g.urgent, e.urgent)};
    if (g.drop != e.drop) s = {s, $sformatf(" drop %s/%s", g.drop.name(), e.drop.name())};
    if (g.reason != e.reason) s = {s, $sformatf(" reason %s/%s", g.reason.name(), e.reason.name())};
    if (g.sh_valid != e.sh_valid || g.sh != e.sh)
      s = {s, $sformatf(" sh %0d:%h/%0d:%h", g.sh_valid, g.sh, e.sh_valid, e.sh)};
    if (g.ts_req != e.ts_req || g.tag != e.tag) s = {s, " ts_req/tag"};
    if (g.ptp.is_ptp != e.ptp.is_ptp)
      s = {s, $sformatf(" is_ptp %0d/%0d", g.ptp.is_ptp, e.ptp.is_ptp)};
    if (g.ptp.supported != e.ptp.supported)
      s = {s, $sformatf(" supported %0d/%0d", g.ptp.supported, e.ptp.supported)};
    if (g.ptp.enc != e.ptp.enc) s = {s, $sformatf(" enc %0d/%0d", g.ptp.enc, e.ptp.enc)};
    if (g.ptp.vlan != e.ptp.vlan) s = {s, " vlan"};
    if (g.ptp.ptp_off != e.ptp.ptp_off)
      s = {s, $sformatf(" ptp_off %0d/%0d", g.ptp.ptp_off, e.ptp.ptp_off)};
    if (g.ptp.msg_type != e.ptp.msg_type)
      s = {s, $sformatf(" msg_type %h/%h", g.ptp.msg_type, e.ptp.msg_type)};
    if (g.ptp.domain != e.ptp.domain) s = {s, " domain"};
    if (g.ptp.two_step_flag != e.ptp.two_step_flag) s = {s, " two_step_flag"};
    if (g.ptp.msg_len != e.ptp.msg_len) s = {s, " msg_len"};
    if (g.ptp.comp_ok != e.ptp.comp_ok)
      s = {s, $sformatf(" comp_ok %0d/%0d", g.ptp.comp_ok, e.ptp.comp_ok)};
    if (g.ptp.corr_en != e.ptp.corr_en)
      s = {s, $sformatf(" corr_en %0d/%0d", g.ptp.corr_en, e.ptp.corr_en)};
    if (g.ptp.add_link != e.ptp.add_link) s = {s, " add_link"};
    if (g.ptp.ts_insert != e.ptp.ts_insert)
      s = {s, $sformatf(" ts_insert %0d/%0d", g.ptp.ts_insert, e.ptp.ts_insert)};
    if (g.ptp.ts_lookup != e.ptp.ts_lookup) s = {s, " ts_lookup"};
    if (g.ptp.mode != e.ptp.mode) s = {s, " mode"};
    if (g.key.is_dreq != e.key.is_dreq) s = {s, " key.is_dreq"};
    if (g.key.domain != e.key.domain) s = {s, " key.domain"};
    if (g.key.port_id != e.key.port_id)
      s = {s, $sformatf(" key.port_id %h/%h", g.key.port_id, e.key.port_id)};
    if (g.key.seq_id != e.key.seq_id) s = {s, " key.seq_id"};
    if (g.ts_hit != e.ts_hit || g.ts_corr != e.ts_corr)
      s = {s, $sformatf(" ts %0d:%h/%0d:%h", g.ts_hit, g.ts_corr, e.ts_hit, e.ts_corr)};
    return s;
  endfunction

  // ===========================================================================
  // Expected records
  // ===========================================================================

  typedef struct {
    dec_t        d;
    bit          full;
    bit          lkp_late;
    bit          ts_late;
    bit          count_disc;
    int unsigned dp_cycle;
  } exp_dec_t;

  // A runt's lookup is optional, because a request held behind an earlier
  // answer is never sent once its frame has ended
  typedef struct {
    lkp_req_t r;
    bit       optional;
  } exp_lkp_t;

  exp_dec_t   exp_dec   [LANES][$];
  exp_lkp_t   exp_lkp   [LANES][$];
  learn_req_t exp_learn [LANES][$];
  ptp_rec_t   exp_rec   [NUM_PORTS][$];

  // Forwarding table of the lookup model, key {vid, da}
  lkp_rsp_t   table_q   [bit [59:0]];
  bit [47:0]  da_pool   [8];

  // ===========================================================================
  // Frame builder and reference classification
  // ===========================================================================

  typedef enum int {
    K_RAW  = 0,
    K_L2   = 1,
    K_IPV4 = 2,
    K_IPV6 = 3
  } kind_e;

  class frame_c;
    int                     lane;
    int                     ntag;
    bit        [      11:0] vid;
    bit        [       2:0] pcp;
    kind_e                  kind;
    int                     ihl;
    bit                     ip_bad;
    bit        [       7:0] proto;
    bit        [      15:0] dport;
    bit        [       3:0] msg_type;
    bit        [       3:0] version;
    bit        [       7:0] domain;
    bit        [      15:0] flags;
    bit        [      63:0] corr;
    bit        [      79:0] src_port;
    bit        [      15:0] seq;
    int                     body_len;
    bit        [      15:0] msg_len;
    bit        [      15:0] udp_len;
    bit        [      47:0] da;
    bit        [      47:0] sa;
    bit        [       7:0] bytes    [$];
    int                     ptp_off;
    int                     l3;
    int                     udp;
    ferr_e                  err;
    htx_user_t              user;
    bit        [CELL_W-1:0] id;
    rx_stamp_t              stamp;
    tc_mode_t               mode;

    function automatic bit [7:0] rnd8();
      return 8'($urandom);
    endfunction

    function automatic void push16(bit [15:0] v);
      bytes.push_back(v[15:8]);
      bytes.push_back(v[7:0]);
    endfunction

    function automatic void push_n(bit [79:0] v, int n);
      for (int i = n - 1; i >= 0; i--) bytes.push_back(v[8*i+:8]);
    endfunction

    // Random frame of the given lane
    function automatic void pick(int l);
      int r;
      lane = l;
      r = $urandom_range(0, 99);
      ntag = (r < 55) ? 0 : (r < 92) ? 1 : (r < 98) ? 2 : 3;
      vid = ($urandom_range(0, 5) == 0) ? 12'd0 : 12'($urandom);
      pcp = 3'($urandom);
      r = $urandom_range(0, 99);
      kind = (r < 20) ? K_RAW : (r < 50) ? K_L2 : (r < 75) ? K_IPV4 : K_IPV6;
      ihl = ($urandom_range(0, 9) == 0) ? $urandom_range(6, 15) : 5;
      proto = ($urandom_range(0, 9) == 0) ? 8'd6 : 8'd17;
      ip_bad = $urandom_range(0, 29) == 0;
      r = $urandom_range(0, 9);
      dport = (r < 5) ? 16'd319 : (r < 9) ? 16'd320 : 16'd1234;
      r = $urandom_range(0, 14);
      case (r)
        0, 1:    msg_type = 4'h0;
        2:       msg_type = 4'h1;
        3:       msg_type = 4'h2;
        4:       msg_type = 4'h3;
        5, 6:    msg_type = 4'h8;
        7, 8:    msg_type = 4'h9;
        9:       msg_type = 4'hA;
        10:      msg_type = 4'hB;
        11:      msg_type = 4'hC;
        12:      msg_type = 4'hD;
        default: msg_type = 4'($urandom);
      endcase
      version = ($urandom_range(0, 14) == 0) ? 4'd1 : 4'd2;
      domain = 8'($urandom);
      flags = 16'($urandom);
      corr = {$urandom, $urandom};
      src_port = {16'($urandom), $urandom, $urandom};
      seq = 16'($urandom);
      body_len = (msg_type == 4'h9) ? $urandom_range(54, 70) : $urandom_range(44, 70);
      msg_len = ($urandom_range(0, 4) == 0) ? 16'($urandom_range(34, 90)) : 16'(body_len);
      r = $urandom_range(0, 3);
      udp_len = 16'(8 + body_len + ((r == 0) ? 0 : (r == 1) ? 1 : 2));
      da = ($urandom_range(0, 1) == 0) ? da_pool[$urandom_range(0, 7)] :
          {$urandom_range(0, 3) == 0 ? 8'hFF : 8'($urandom), 8'($urandom), $urandom};
      if (da[47:40] == 8'hFF) da = '1;
      sa = {8'($urandom), 8'($urandom), $urandom};
      if ($urandom_range(0, 9) == 0) sa[40] = 1'b1;
      user           = '0;
      user.lookup    = $urandom_range(0, 1);
      user.port_mask = 8'($urandom);
      user.tc        = 3'($urandom);
      user.ts_req    = $urandom_range(0, 1);
      user.tag       = 8'($urandom);
      stamp          = '0;
      stamp.valid    = 1'b1;
      stamp.rc.sec   = {16'($urandom), $urandom};
      stamp.rc.ns    = 30'($urandom);
      stamp.tod.ns   = 30'($urandom);
      stamp.rr_acc   = {16'($urandom), $urandom};
      mode           = tc_cfg.mode;
      r              = $urandom_range(0, 99);
      err            = FERR_NONE;
      if (lane != HOST_PORT) begin
        if (r < 6) err = FERR_FCS;
        else if (r < 8) err = FERR_PHY;
        else if (r < 9) err = FERR_RESET;
        else if (r < 15) err = FERR_RUNT;
      end
    endfunction

    function automatic void build();
      bytes.delete();
      ptp_off = -1;
      udp = -1;
      push_n(80'(da), 6);
      push_n(80'(sa), 6);
      for (int t = 0; t < ntag; t++) begin
        push16(16'h8100);
        push16({pcp, 1'b0, (t == 0) ? vid : 12'($urandom)});
      end
      l3 = bytes.size() + 2;
      case (kind)
        K_RAW: begin
          bit [15:0] et;
          do
          et = 16'($urandom);
          while (et == 16'h8100 || et == 16'h0800 || et == 16'h86DD || et == 16'h88F7);
          push16(et);
        end
        K_L2: begin
          push16(16'h88F7);
          ptp_off = bytes.size();
        end
        K_IPV4: begin
          push16(16'h0800);
          bytes.push_back(ip_bad ? (($urandom_range(0, 1) == 0) ? 8'h44 : 8'h55) : 8'(8'h40 | ihl));
          bytes.push_back(rnd8());
          push16(16'(ihl * 4 + udp_len));
          push16(16'($urandom));
          push16(16'h0000);
          bytes.push_back(8'd64);
          bytes.push_back(proto);
          push16(16'($urandom));
          push_n(80'($urandom), 4);
          push_n(80'($urandom), 4);
          for (int i = 0; i < (ihl - 5) * 4; i++) bytes.push_back(rnd8());
        end
        default: begin
          push16(16'h86DD);
          bytes.push_back(ip_bad ? 8'h45 : 8'h60);
          bytes.push_back(rnd8());
          push16(16'($urandom));
          push16(udp_len);
          bytes.push_back(proto);
          bytes.push_back(8'd64);
          for (int i = 0; i < 32; i++) bytes.push_back(rnd8());
        end
      endcase
      if (kind == K_IPV4 || kind == K_IPV6) begin
        udp = bytes.size();
        push16(16'($urandom));
        push16(dport);
        push16(udp_len);
        push16(16'($urandom));
        ptp_off = bytes.size();
      end
      if (kind != K_RAW) begin
        bytes.push_back({4'($urandom), msg_type});
        bytes.push_back({4'($urandom), version});
        push16(msg_len);
        bytes.push_back(domain);
        bytes.push_back(rnd8());
        push16(flags);
        push_n(80'(corr), 8);
        push_n(80'($urandom), 4);
        push_n(src_port, 10);
        push16(seq);
        while (bytes.size() < ptp_off + body_len) bytes.push_back(rnd8());
        if (kind == K_IPV6) begin
          bytes.push_back(rnd8());
          bytes.push_back(rnd8());
        end
      end
      while (bytes.size() < 60 + $urandom_range(
          0, 1
      ) * $urandom_range(
          0, 30
      ))
      bytes.push_back(rnd8());
      for (int i = 0; i < 4; i++) bytes.push_back(rnd8());
      if (err == FERR_RUNT) begin
        int keep = $urandom_range(2, 63);
        while (bytes.size() > keep) void'(bytes.pop_back());
      end
    endfunction

    function automatic bit [7:0] ptp_byte(int k);
      int at = ptp_off + k;
      return (at < bytes.size()) ? bytes[at] : 8'h00;
    endfunction

    function automatic bit [79:0] ptp_field(int k, int n);
      bit [79:0] v = '0;
      for (int i = 0; i < n; i++) v = {v[71:0], ptp_byte(k + i)};
      return v;
    endfunction
  endclass

  // Reference classification, written from the interface rules
  function automatic void expect_frame(frame_c f, output exp_dec_t e, output bit lkp,
                                       output lkp_req_t lr, output int dp);
    port_cfg_t                  cfg = port_cfg[f.lane];
    bit                         direct = (f.lane == HOST_PORT) && !f.user.lookup;
    bit                         is_ptp;
    bit                         supported;
    int                         known;
    int                         len = f.bytes.size();
    int                         beats = (len + 1) / 2;
    bit                         ended;
    bit                         act;
    bit                         two_step_ins;
    bit                         corr;
    bit                         add;
    bit                         ins;
    bit                         lkup;
    bit                         disc;
    bit                         cnt;
    bit                         trap;
    bit                         copy;
    bit                         comp_ok;
    bit                         hit;
    lkp_rsp_t                   t;
    bit        [NUM_BPORTS-1:0] base;
    bit        [NUM_BPORTS-1:0] reach;
    bit        [NUM_BPORTS-1:0] txm;
    bit        [          11:0] vid_eff;
    bit        [           2:0] tc;
    gen_act_e                   g;

    // Recognition
    is_ptp = 1'b0;
    if (f.ntag <= 2) begin
      case (f.kind)
        K_L2: is_ptp = 1'b1;
        K_IPV4:
        is_ptp = !f.ip_bad && f.proto == 8'd17 && (f.dport == 16'd319 || f.dport == 16'd320);
        K_IPV6:
        is_ptp = !f.ip_bad && f.proto == 8'd17 && (f.dport == 16'd319 || f.dport == 16'd320);
        default: is_ptp = 1'b0;
      endcase
    end
    supported = is_ptp && f.version == 4'd2 && f.ntag <= 1 && !(f.kind == K_IPV4 && f.ihl != 5);
    two_step_ins = f.mode.two_step &&
                   ((f.msg_type == 4'h0 && f.flags[9]) || (f.msg_type == 4'h1 && !f.mode.p2p));

    // Byte count at which the needed fields are complete
    if (f.ntag == 3) begin
      known = 22;
    end else if (f.kind == K_RAW) begin
      known = f.l3;
    end else if ((f.kind == K_IPV4 || f.kind == K_IPV6) && f.ip_bad) begin
      known = f.l3 + 2;
    end else if (f.kind == K_IPV4 && f.proto != 8'd17) begin
      known = f.l3 + 10;
    end else if (f.kind == K_IPV6 && f.proto != 8'd17) begin
      known = f.l3 + 8;
    end else if (!is_ptp) begin
      known = f.udp + 4;
    end else if (!supported) begin
      known = f.ptp_off + 2;
    end else if (f.msg_type[3:2] == 2'b00) begin
      known = f.ptp_off + (two_step_ins ? 32 : 8);
    end else if (f.msg_type == 4'h8) begin
      known = f.ptp_off + 32;
    end else if (f.msg_type == 4'h9) begin
      known = f.ptp_off + 54;
    end else begin
      known = f.ptp_off + 8;
    end
    dp = (known > 64) ? known : 64;
    if (len < dp) dp = len;
    ended = ((len - 1) / 2) == ((dp - 1) / 2);

    // Lookup
    // A priority-tagged frame is classified to the PVID and keeps its PCP
    vid_eff = (f.ntag >= 1 && f.vid != 12'd0) ? f.vid : cfg.pvid;
    lkp = !direct && beats >= 10;
    if (f.ntag >= 1 && f.vid == 12'd0 && lkp) checked_prio++;
    lr = '0;
    lr.valid = 1'b1;
    lr.da = f.da;
    lr.vid = vid_eff;
    lr.urgent = (((f.ntag >= 1) ? f.pcp : cfg.def_tc) == cfg.ptp_tc) || (f.kind == K_L2 && f.ntag <= 1 && len >= f.l3);
    t = table_q.exists({vid_eff, f.da}) ? table_q[{vid_eff, f.da}] : lkp_rsp_t'('0);
    hit = t.hit;

    // PTP actions
    act = !direct && supported;
    corr = 0;
    add = 0;
    ins = 0;
    lkup = 0;
    disc = 0;
    cnt = 0;
    trap = 0;
    copy = 0;
    g = GACT_FORWARD;
    if (act) begin
      case (f.msg_type)
        4'h0: begin
          add = f.mode.p2p;
          if (f.mode.two_step && f.flags[9]) ins = 1;
          else corr = 1;
        end
        4'h1: begin
          if (f.mode.p2p) begin
            disc = 1;
            cnt  = 1;
          end else if (f.mode.two_step) ins = 1;
          else corr = 1;
        end
        4'h2, 4'h3: begin
          if (f.mode.p2p) disc = 1;
          else corr = 1;
        end
        4'h8: lkup = 1;
        4'h9: begin
          if (f.mode.p2p) begin
            disc = 1;
            cnt  = 1;
          end else lkup = 1;
        end
        4'hA: disc = f.mode.p2p;
        4'hB, 4'hC, 4'hD: begin
          g = (f.msg_type == 4'hB) ? tc_cfg.announce :
              (f.msg_type == 4'hC) ? tc_cfg.signaling : tc_cfg.management;
          copy = g == GACT_COPY;
          trap = g == GACT_TRAP;
          disc = g == GACT_DROP;
          cnt = g == GACT_DROP;
        end
        default: ;
      endcase
    end
    comp_ok = f.kind == K_IPV6 && is_ptp && (int'(f.udp_len) >= 8 + int'(f.msg_len) + 2);
    if (f.kind == K_IPV6 && !comp_ok) corr = 0;

    // Destination
    for (int p = 0; p < NUM_BPORTS; p++) txm[p] = port_cfg[p].tx_en;
    if (direct) base = {1'b0, f.user.port_mask};
    else if (hit) base = t.port_mask;
    else base = cfg.flood_mask;
    reach = trap ? 9'h100 : copy ? (base | 9'h100) : base;
    e.d = '0;
    e.d.valid = 1'b1;
    e.d.id = f.id;
    e.d.in_port = PORT_W'(f.lane);
    e.d.dest = reach & ~(NUM_BPORTS'(1) << f.lane) & txm;
    if (ended && f.err != FERR_NONE) e.d.drop = DROP_RX_ERR;
    else if (!cfg.rx_en) e.d.drop = DROP_PORT_OFF;
    else if (disc) e.d.drop = DROP_PTP_DISC;
    else if (e.d.dest == '0) e.d.drop = DROP_NO_DEST;
    else e.d.drop = DROP_NONE;
    if (!e.d.dest[8]) e.d.reason = RSN_NONE;
    else if (trap) e.d.reason = RSN_PTP_TRAP;
    else if (copy) e.d.reason = RSN_PTP_COPY;
    else if (!hit) e.d.reason = RSN_FLOOD;
    else e.d.reason = RSN_FDB;
    if (direct) tc = f.user.tc;
    else if (supported) tc = cfg.ptp_tc;
    else if (f.ntag >= 1) tc = f.pcp;
    else tc = cfg.def_tc;
    e.d.tc = tc;
    e.d.urgent = supported || tc == cfg.ptp_tc;
    e.d.sh_valid = !direct && hit && t.sh_valid;
    e.d.sh = e.d.sh_valid ? t.sh : '0;
    if (f.lane == HOST_PORT) begin
      e.d.ts_req = f.user.ts_req;
      e.d.tag = f.user.tag;
    end
    e.d.ptp.is_ptp = is_ptp;
    e.d.ptp.supported = supported;
    e.d.ptp.enc = !is_ptp ? ENC_NONE : (f.kind == K_L2) ? ENC_L2 : (f.kind == K_IPV4) ? ENC_IPV4 : ENC_IPV6;
    e.d.ptp.vlan = f.ntag != 0;
    e.d.ptp.ptp_off = is_ptp ? 7'(f.ptp_off) : '0;
    e.d.ptp.msg_type = is_ptp ? ptp_msg_e'(f.msg_type) : PTP_SYNC;
    if (supported) begin
      e.d.ptp.domain = f.domain;
      e.d.ptp.two_step_flag = f.flags[9];
      e.d.ptp.msg_len = f.msg_len[10:0];
      e.d.ptp.comp_ok = comp_ok;
    end
    if (ins || lkup) begin
      e.d.key.is_dreq = f.msg_type == 4'h1 || f.msg_type == 4'h9;
      e.d.key.domain  = f.domain;
      e.d.key.port_id = (f.msg_type == 4'h9) ? f.ptp_field(44, 10) : f.src_port;
      e.d.key.seq_id  = f.seq;
    end
    e.d.ptp.corr_en = corr;
    e.d.ptp.add_link = add;
    e.d.ptp.ts_insert = ins;
    e.d.ptp.ts_lookup = lkup;
    e.d.ptp.mode = f.mode;
    e.full = !(ended && f.err != FERR_NONE);

    // Two-step lookup of a Delay_Resp with its whole key, answered by the
    // stand-in below from the key alone
    e.ts_late = lkup && f.msg_type == 4'h9 && e.full && len >= f.ptp_off + 54;
    e.d.ts_hit = e.ts_late && ts_hit_of(e.d.key);
    e.d.ts_corr = e.d.ts_hit ? ts_value_of(e.d.key) : '0;
    e.lkp_late = lkp && (storm_on || (ended && len < 64));
    e.count_disc = e.d.drop == DROP_PTP_DISC && cnt;
  endfunction

  // ===========================================================================
  // Lane drivers
  // ===========================================================================

  int frames_left[LANES];
  int id_next    [LANES];

  task automatic send_frame(frame_c f);
    exp_dec_t e;
    bit       lkp;
    lkp_req_t lr;
    int       dp;
    int       len;
    int       dp_beat;
    int       l = f.lane;

    f.id = CELL_W'(id_next[l]);
    id_next[l] = (id_next[l] + 7) % NUM_CELLS;
    expect_frame(f, e, lkp, lr, dp);
    len = f.bytes.size();
    dp_beat = (dp - 1) / 2;
    if (lkp) exp_lkp[l].push_back('{r: lr, optional: len < MIN_FRAME});
    if (l != HOST_PORT && f.err == FERR_NONE && port_cfg[l].learn_en && !f.sa[40]) begin
      learn_req_t lq;
      lq = '0;
      lq.valid = 1'b1;
      lq.sa = f.sa;
      lq.vid = lr.vid;
      lq.port = PORT_W'(l);
      exp_learn[l].push_back(lq);
    end
    if (l != HOST_PORT && f.err == FERR_NONE && e.d.ptp.supported) begin
      ptp_rec_t rq;
      rq = '0;
      rq.valid = 1'b1;
      rq.port = PORT_W'(l);
      rq.msg_type = ptp_msg_e'(f.msg_type);
      rq.domain = f.domain;
      rq.flags = f.flags;
      rq.corr = f.corr;
      rq.src_port_id = f.src_port;
      rq.seq_id = f.seq;
      rq.body_ts = (len >= f.ptp_off + 44) ? f.ptp_field(34, 10) : '0;
      rq.req_port_id = (len >= f.ptp_off + 54) ? f.ptp_field(44, 10) : '0;
      rq.stamp = f.stamp;
      exp_rec[l].push_back(rq);
    end

    for (int k = 0; k < (len + 1) / 2; k++) begin
      rx_beat_t b;
      b = '0;
      b.valid = 1'b1;
      b.sof = k == 0;
      b.eof = k == (len + 1) / 2 - 1;
      b.hi_valid = !(b.eof && (len % 2 == 1));
      b.data[7:0] = f.bytes[2*k];
      b.data[15:8] = b.hi_valid ? f.bytes[2*k+1] : 8'h00;
      b.err = b.eof ? f.err : FERR_NONE;
      beat_drv[l]  <= b;
      stamp_drv[l] <= b.sof ? f.stamp : rx_stamp_t'('0);
      if (l == HOST_PORT) host_user <= b.sof ? f.user : htx_user_t'('0);
      if (k == dp_beat && len >= MIN_FRAME) begin
        e.dp_cycle = cycle;
        exp_dec[l].push_back(e);
      end
      @(negedge clk);
      beat_drv[l]  <= '0;
      stamp_drv[l] <= '0;
      if (k == 0) begin
        id_drv[l] <= '{valid: 1'b1, id: f.id};
      end else begin
        id_drv[l] <= '0;
      end
      if (l == HOST_PORT && !b.eof && !host_tight) begin
        int gap = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
        for (int g = 0; g < gap; g++) begin
          @(negedge clk);
          id_drv[l] <= '0;
        end
      end
    end
    if (len <= 2) begin
      @(negedge clk);
      id_drv[l] <= '0;
    end
  endtask

  task automatic run_lane(int l, int n);
    for (int i = 0; i < n; i++) begin
      frame_c f = new();
      f.pick(l);
      f.build();
      send_frame(f);
      if (l == HOST_PORT) begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end else begin
        repeat ($urandom_range(10, 30)) @(negedge clk);
      end
    end
  endtask

  // ===========================================================================
  // Lookup model
  // ===========================================================================

  int rsp_delay[LANES];
  lkp_req_t rsp_req[LANES];

  // Two-step table stand-in, answering 3 to 29 cycles after the request
  function automatic bit ts_hit_of(ts_key_t k);
    return k.seq_id[0] ^ k.port_id[3];
  endfunction

  function automatic logic [CORR_W-1:0] ts_value_of(ts_key_t k);
    return {k.seq_id, k.port_id[47:0]};
  endfunction

  int          ts_delay[LANES];
  ts_key_t     ts_key[LANES];
  int          checked_ts = 0;
  int          ts_fixed = 0;

  always @(negedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      ts_drv[l] <= '0;
      if (!rst_n) begin
        ts_delay[l] = 0;
      end else if (ts_delay[l] > 0) begin
        ts_delay[l]--;
        if (ts_delay[l] == 0) begin
          ts_drv[l] <= '{valid: 1'b1, hit: ts_hit_of(ts_key[l]),
                         corr: ts_hit_of(ts_key[l]) ? ts_value_of(ts_key[l]) : '0};
        end
      end else if (ts_req[l].valid && !ts_drv[l].valid) begin
        checked_ts++;
        if (ts_req[l].port != PORT_W'(l)) begin
          fail($sformatf("lane %0d: two-step lookup for port %0d", l, ts_req[l].port));
        end
        ts_key[l]   = ts_req[l].key;
        ts_delay[l] = (ts_fixed != 0) ? ts_fixed : 2 + $urandom_range(0, 26);
      end
    end
  end

  always @(negedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      rsp_drv[l] <= '0;
      if (rsp_delay[l] > 0) begin
        rsp_delay[l]--;
        if (rsp_delay[l] == 0) begin
          lkp_rsp_t r;
          bit [59:0] key;
          key = {rsp_req[l].vid, rsp_req[l].da};
          r = table_q.exists(key) ? table_q[key] : lkp_rsp_t'('0);
          r.valid = 1'b1;
          rsp_drv[l] <= r;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (lkp_req[l].valid) begin
          lkp_req_t x;
          checked_lkp++;
          while (exp_lkp[l].size() > 1 && exp_lkp[l][0].optional &&
                 exp_lkp[l][0].r != lkp_req[l]) begin
            void'(exp_lkp[l].pop_front());
          end
          if (exp_lkp[l].size() == 0) begin
            fail($sformatf("lane %0d: unexpected lookup", l));
          end else begin
            x = exp_lkp[l].pop_front().r;
            if (x != lkp_req[l]) begin
              fail($sformatf(
                   "lane %0d: lookup da %h/%h vid %h/%h urgent %0d/%0d (got/exp)",
                   l,
                   lkp_req[l].da,
                   x.da,
                   lkp_req[l].vid,
                   x.vid,
                   lkp_req[l].urgent,
                   x.urgent
                   ));
            end
          end
          rsp_req[l]   = lkp_req[l];
          rsp_delay[l] = $urandom_range(1, 15);
        end
      end
    end
  end

  // ===========================================================================
  // Decision, learn and record monitors
  // ===========================================================================

  bit stall_hist[LANES] [256];
  bit dec_seen  [LANES];
  int unsigned last_take[LANES];
  int checked_queued = 0;
  int stall_len [LANES];
  int disc_cnt  [LANES];
  int dest_cnt  [LANES];

  always @(negedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (hold_all) begin
        ready_drv[l] <= 1'b0;
      end else if (stall_len[l] > 0) begin
        stall_len[l]--;
        ready_drv[l] <= 1'b0;
      end else if ($urandom_range(0, 199) == 0) begin
        stall_len[l] = $urandom_range(1, 40);
        ready_drv[l] <= 1'b0;
      end else begin
        ready_drv[l] <= $urandom_range(0, 3) != 0;
      end
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      taken_drv[l] <= rst_n && !arb_on && dec[l].valid && ready_drv[l] && !taken_drv[l];
    end
  end

  function automatic bit stalled_between(int l, int unsigned from, int unsigned upto);
    for (int unsigned c = from; c < upto; c++) begin
      if (stall_hist[l][c%256]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        // The cycle before a taken pulse is the take, not a stall
        stall_hist[l][cycle%256] = dec[l].valid && !dec_taken[l];
        if (dec_taken[l]) stall_hist[l][(cycle+255)%256] = 1'b0;
        if (evt[l].ptp_discarded) disc_cnt[l]++;
        if (evt[l].drop_dest) dest_cnt[l]++;
        if (dec[l].valid && !dec_seen[l]) begin
          exp_dec_t e;
          dec_t     got;
          checked_dec++;
          if (exp_dec[l].size() == 0) begin
            fail($sformatf("lane %0d: unexpected decision %p", l, dec[l]));
          end else begin
            int unsigned base;
            e   = exp_dec[l].pop_front();
            got = dec[l];
            // A decision that queued behind an older one of its lane is
            // offered in the cycle after that one's taken pulse
            base = e.dp_cycle + DEC_LAT;
            if (last_take[l] + 1 > base) begin
              base = last_take[l] + 1;
              checked_queued++;
            end
            if (cycle < e.dp_cycle + DEC_LAT) begin
              fail($sformatf("lane %0d: decision at %0d before its point %0d", l, cycle, e.dp_cycle
                   ));
            end else if (e.ts_late) begin
              if (cycle < e.dp_cycle + DEC_LAT + 3 ||
                  (cycle > e.dp_cycle + DEC_LAT + 32 && !stalled_between(l, e.dp_cycle, cycle))) begin
                fail($sformatf("lane %0d: Delay_Resp decision at %0d, point %0d", l, cycle,
                               e.dp_cycle));
              end
            end else if (cycle != base && !e.lkp_late && !stalled_between(
                    l, e.dp_cycle, cycle
                )) begin
              fail($sformatf("lane %0d: decision at %0d, point %0d", l, cycle, e.dp_cycle));
            end else if (e.lkp_late && cycle > base + LKP_SLACK && !stalled_between(
                    l, e.dp_cycle, cycle
                )) begin
              fail($sformatf("lane %0d: late decision at %0d, point %0d", l, cycle, e.dp_cycle));
            end
            if (e.full) begin
              checked_full++;
              if (got != e.d) begin
                fail($sformatf("lane %0d: decision (got/exp)%s", l, dec_diff(got, e.d)));
              end
              if (evt[l].ptp_discarded != e.count_disc || evt[l].drop_dest != (e.d.drop == DROP_NO_DEST)) begin
                fail($sformatf("lane %0d: events %b %b", l, evt[l].ptp_discarded, evt[l].drop_dest
                     ));
              end
            end else begin
              if (got.id != e.d.id || got.in_port != e.d.in_port || got.drop != DROP_RX_ERR) begin
                fail($sformatf("lane %0d: error decision (got/exp)%s", l, dec_diff(got, e.d)));
              end
            end
          end
        end
        dec_seen[l] = dec[l].valid && !dec_taken[l];
        if (dec[l].valid && dec_taken[l]) last_take[l] = cycle;
      end

      for (int l = 0; l < LANES; l++) begin
        if (learn[l].valid) begin
          learn_req_t x;
          checked_learn++;
          if (exp_learn[l].size() == 0) fail($sformatf("lane %0d: unexpected learn", l));
          else begin
            x = exp_learn[l].pop_front();
            if (x != learn[l]) fail($sformatf("lane %0d: learn %p, expected %p", l, learn[l], x));
          end
        end
      end

      for (int l = 0; l < NUM_PORTS; l++) begin
        if (ptp_rec[l].valid) begin
          ptp_rec_t x;
          checked_rec++;
          if (exp_rec[l].size() == 0) fail($sformatf("lane %0d: unexpected PTP record", l));
          else begin
            x = exp_rec[l].pop_front();
            if (x.body_ts == '0) x.body_ts = ptp_rec[l].body_ts;
            if (x.req_port_id == '0) x.req_port_id = ptp_rec[l].req_port_id;
            if (x != ptp_rec[l])
              fail($sformatf("lane %0d: record\n  got %p\n  exp %p", l, ptp_rec[l], x));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  task automatic configure(int phase);
    table_q.delete();
    for (int i = 0; i < 8; i++) begin
      da_pool[i] = {(i == 7) ? 8'h01 : 8'h02, 8'($urandom), $urandom};
    end
    for (int l = 0; l < LANES; l++) begin
      port_cfg[l]            = '0;
      port_cfg[l].rx_en      = (phase % 5 == 4 && l == 3) ? 1'b0 : 1'b1;
      port_cfg[l].tx_en      = $urandom_range(0, 9) != 0;
      port_cfg[l].learn_en   = $urandom_range(0, 3) != 0;
      port_cfg[l].max_len    = 11'd2000;
      port_cfg[l].pvid       = 12'($urandom_range(1, 3));
      port_cfg[l].def_tc     = 3'($urandom);
      port_cfg[l].ptp_tc     = 3'($urandom);
      port_cfg[l].flood_mask = 9'($urandom);
    end
    for (int i = 0; i < 8; i++) begin
      for (int v = 0; v < 4; v++) begin
        if ($urandom_range(0, 2) != 0) begin
          lkp_rsp_t r;
          r = '0;
          r.hit = 1'b1;
          r.port_mask = 9'($urandom);
          r.sh_valid = $urandom_range(0, 1);
          r.sh = 8'($urandom);
          table_q[{12'(v), da_pool[i]}] = r;
        end
      end
    end
    tc_cfg = '0;
    tc_cfg.mode.p2p = phase[0];
    tc_cfg.mode.two_step = phase[1];
    tc_cfg.announce = gen_act_e'($urandom_range(0, 3));
    tc_cfg.signaling = gen_act_e'($urandom_range(0, 3));
    tc_cfg.management = gen_act_e'($urandom_range(0, 3));
  endtask

  // Expected queues empty once the lanes are quiet
  task automatic drain();
    repeat (120) @(negedge clk);
    for (int l = 0; l < LANES; l++) begin
      if (exp_dec[l].size() != 0)
        fail($sformatf("lane %0d: %0d decisions missing", l, exp_dec[l].size()));
      while (exp_lkp[l].size() != 0 && exp_lkp[l][$].optional) void'(exp_lkp[l].pop_back());
      if (exp_lkp[l].size() != 0)
        fail($sformatf("lane %0d: %0d lookups missing", l, exp_lkp[l].size()));
      if (exp_learn[l].size() != 0)
        fail($sformatf("lane %0d: %0d learns missing", l, exp_learn[l].size()));
      exp_dec[l].delete();
      exp_lkp[l].delete();
      exp_learn[l].delete();
    end
    for (int l = 0; l < NUM_PORTS; l++) begin
      if (exp_rec[l].size() != 0)
        fail($sformatf("lane %0d: %0d records missing", l, exp_rec[l].size()));
      exp_rec[l].delete();
    end
  endtask

  // ===========================================================================
  // Mode change within a frame
  // ===========================================================================

  // Beat of the frame whose mode the lane keeps. An event message takes the
  // mode with its flags word, one cycle after that beat is on the port
  // because the lane registers its input. A general message takes the mode
  // when its decision is formed, one cycle before the decision is presented.
  function automatic int mode_beat(frame_c f, int dp);
    if (f.msg_type[3:2] == 2'b00) return (f.ptp_off + 7) / 2 + 1;
    return (dp - 1) / 2 + DEC_LAT - 1;
  endfunction

  // Sync with and without twoStepFlag, Delay_Req and Follow_Up, with the
  // mode changed at every beat from before the flags to after the decision
  task automatic test_mode_switch();
    bit [3:0] kinds[4] = '{4'h0, 4'h0, 4'h1, 4'h8};
    for (int m = 0; m < 4; m++) begin
      for (int from = 0; from < 4; from ++) begin
        for (int to = 0; to < 4; to++) begin
          for (int at = 8; at <= 36; at++) begin
            frame_c   f = new();
            exp_dec_t e;
            bit       lkp;
            lkp_req_t lr;
            int       dp;
            if (to == from) continue;

            tc_cfg.mode = tc_mode_t'(from);
            f.pick(0);
            f.kind     = K_L2;
            f.ntag     = 0;
            f.version  = 4'd2;
            f.err      = FERR_NONE;
            f.msg_type = kinds[m];
            f.flags[9] = m == 1;
            f.build();
            expect_frame(f, e, lkp, lr, dp);
            f.mode = (at <= mode_beat(f, dp)) ? tc_mode_t'(to) : tc_mode_t'(from);

            fork
              send_frame(f);
              begin
                repeat (at) @(negedge clk);
                tc_cfg.mode = tc_mode_t'(to);
              end
            join
            repeat (12) @(negedge clk);
            checked_switch++;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Runts behind a waiting Delay_Resp
  // ===========================================================================

  // A Delay_Resp whose two-step answer comes late, followed on its lane by
  // two runts of one beat with a gap of about 20 byte times
  int checked_runts = 0;

  task automatic test_dresp_runts();
    ts_fixed = 28;
    for (int n = 0; n < 24; n++) begin
      int       lane = n % NUM_PORTS;
      frame_c   f = new();
      f.pick(lane);
      f.kind     = K_L2;
      f.ntag     = n % 2;
      f.version  = 4'd2;
      f.err      = FERR_NONE;
      f.msg_type = 4'h9;
      f.body_len = $urandom_range(54, 70);
      f.msg_len  = 16'(f.body_len);
      f.build();
      send_frame(f);
      for (int r = 0; r < 2; r++) begin
        frame_c g = new();
        repeat (9 + n % 3) @(negedge clk);
        g.pick(lane);
        g.err = FERR_RUNT;
        g.build();
        while (g.bytes.size() > 2) void'(g.bytes.pop_back());
        send_frame(g);
        checked_runts++;
      end
      repeat (80) @(negedge clk);
    end
    ts_fixed = 0;
  endtask

  // ===========================================================================
  // Runts at short gaps
  // ===========================================================================

  // Runts of every length from 1 to 63 bytes on one lane, each followed by
  // gap idle cycles, with a frame of 64 bytes or more after every 21st runt.
  // The MAC leaves at least two idle cycles between frames, so a gap of one
  // is below its minimum.
  int checked_storm = 0;
  int storm_long    = 0;

  task automatic storm_lane(int l, int gap);
    for (int len = 1; len < MIN_FRAME; len++) begin
      frame_c f = new();
      f.pick(l);
      f.err = FERR_NONE;
      f.build();
      while (f.bytes.size() > len) void'(f.bytes.pop_back());
      f.err = (len % 5 == 0) ? FERR_PHY : (len % 7 == 0) ? FERR_RESET : FERR_RUNT;
      send_frame(f);
      checked_storm++;
      repeat (gap) @(negedge clk);
      if (len % 21 == 0) begin
        frame_c g = new();
        g.pick(l);
        if (g.err == FERR_RUNT) g.err = FERR_NONE;
        g.build();
        send_frame(g);
        storm_long++;
        repeat (gap) @(negedge clk);
      end
    end
  endtask

  // First pass with every decision held off until the runts are over, second
  // pass with the random stalls
  task automatic test_runt_storm();
    storm_on = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      hold_all = pass == 0;
      for (int l = 0; l < NUM_PORTS; l++) begin
        automatic int lane = l;
        automatic int gap = 1 + (lane + pass) % 3;
        fork
          storm_lane(lane, gap);
        join_none
      end
      wait fork;
      hold_all = 1'b0;
      drain();
    end
    storm_on = 1'b0;
  endtask

  // ===========================================================================
  // Runts on every lane behind a busy arbiter
  // ===========================================================================

  // One MAC lane carries runts of every length from 1 to 63 bytes at the
  // MAC's minimum gap, each followed by a best-effort frame of 64 bytes. The
  // other MAC lanes carry urgent frames of 64 to 70 bytes, each followed by a
  // runt of a rotating length, also at the minimum gap, and the host lane
  // carries frames of 64 bytes back to back with no idle beat. Admission
  // takes one decision every three cycles and holds for HOLD_LEN cycles as
  // often as HOLD_SPACE allows, so that no decision meets more than one hold.
  // No lane may wait behind more than ROUND_PASS decisions of other lanes.
  localparam int MAC_GAP = 2;
  localparam int HOLD_SPACE = 84;

  // With +long_holds, admission holds for 32 to 96 cycles at random instead,
  // which is more than the parser's queue absorbs (a known issue)
  bit long_holds = $test$plusargs("long_holds");

  int admit_wait = 0;
  int admit_hold = 0;
  int admit_space = 0;
  int admit_holds = 0;
  int busy_taken = 0;
  int busy_passed[LANES];
  int busy_most_passed = 0;
  int busy_urgent = 0;
  int checked_busy_runts = 0;
  int checked_busy_urgent = 0;

  always @(negedge clk) begin
    if (admit_space > 0) admit_space--;
    if (!arb_on) begin
      admit_ready <= 1'b0;
      admit_wait  = 0;
      admit_hold  = 0;
      admit_space = 0;
    end else if (admit_hold > 0) begin
      admit_hold--;
      admit_ready <= 1'b0;
    end else if (admit_wait > 0) begin
      admit_wait--;
      admit_ready <= 1'b0;
    end else if (long_holds && $urandom_range(0, 399) == 0) begin
      admit_hold = $urandom_range(32, 96);
      admit_holds++;
      admit_ready <= 1'b0;
    end else if (!long_holds && admit_space == 0 && $urandom_range(0, 3) == 0) begin
      admit_hold  = HOLD_LEN - 1;
      admit_space = HOLD_LEN + HOLD_SPACE;
      admit_holds++;
      admit_ready <= 1'b0;
    end else begin
      admit_ready <= 1'b1;
    end
  end

  // A take shows as the taken pulse a cycle later, so a pulse counts against
  // the lanes that offered a decision in the cycle before. A lane does not
  // offer in the cycle of its own pulse.
  logic [LANES-1:0] busy_offered = '0;

  always @(posedge clk) begin
    if (arb_on && rst_n) begin
      automatic bit taken = |dec_taken;
      if (arb_dec.valid && admit_ready) begin
        admit_wait = ADMIT_GAP - 1;
        busy_taken++;
        if (arb_dec.urgent) busy_urgent++;
      end
      for (int l = 0; l < LANES; l++) begin
        if (!busy_offered[l] || dec_taken[l]) begin
          busy_passed[l] = 0;
        end else if (taken) begin
          busy_passed[l]++;
          if (busy_passed[l] > busy_most_passed) busy_most_passed = busy_passed[l];
          if (busy_passed[l] == ROUND_PASS + 1) begin
            fail($sformatf("lane %0d: passed over by %0d decisions of other lanes", l,
                           busy_passed[l]));
          end
        end
        busy_offered[l] = dec[l].valid && !dec_taken[l];
      end
    end else begin
      busy_offered = '0;
    end
  end

  task automatic busy_frame(int l, bit urgent, int len);
    frame_c f = new();
    f.pick(l);
    f.ntag = 0;
    f.kind = K_RAW;
    f.err  = FERR_NONE;
    f.build();
    while (f.bytes.size() > len) void'(f.bytes.pop_back());
    send_frame(f);
    if (urgent) checked_busy_urgent++;
  endtask

  task automatic busy_runt(int l, int len);
    frame_c f = new();
    f.pick(l);
    f.err = FERR_NONE;
    f.build();
    while (f.bytes.size() > len) void'(f.bytes.pop_back());
    f.err = (len % 5 == 0) ? FERR_PHY : (len % 7 == 0) ? FERR_RESET : FERR_RUNT;
    send_frame(f);
    checked_busy_runts++;
  endtask

  task automatic busy_lane(int l, int victim);
    if (l == victim) begin
      for (int len = 1; len < MIN_FRAME; len++) begin
        busy_runt(l, len);
        repeat (MAC_GAP) @(negedge clk);
        busy_frame(l, 1'b0, MIN_FRAME);
        repeat (MAC_GAP) @(negedge clk);
      end
    end else if (l == HOST_PORT) begin
      for (int n = 0; n < 120; n++) begin
        busy_frame(l, 1'b0, MIN_FRAME);
      end
    end else begin
      for (int n = 0; n < 63; n++) begin
        busy_frame(l, 1'b1, MIN_FRAME + 2 * ((n + l) % 4));
        repeat (MAC_GAP) @(negedge clk);
        busy_runt(l, 1 + (n * 7 + l * 5) % (MIN_FRAME - 1));
        repeat (MAC_GAP) @(negedge clk);
      end
    end
  endtask

  // One pass for each MAC lane as the best-effort lane, the others urgent
  task automatic test_busy_arbiter();
    storm_on   = 1'b1;
    arb_on     = 1'b1;
    host_tight = 1'b1;
    for (int victim = 0; victim < NUM_PORTS; victim++) begin
      for (int l = 0; l < LANES; l++) begin
        port_cfg[l].ptp_tc = (l == victim) ? ~port_cfg[l].def_tc : port_cfg[l].def_tc;
        port_cfg[l].rx_en  = 1'b1;
      end
      for (int l = 0; l < LANES; l++) begin
        automatic int lane = l;
        automatic int best = victim;
        fork
          busy_lane(lane, best);
        join_none
      end
      wait fork;
      drain();
    end
    arb_on     = 1'b0;
    storm_on   = 1'b0;
    host_tight = 1'b0;
  endtask

  // Most decisions held by one lane
  int most_pending = 0;

  for (genvar l = 0; l < LANES; l++) begin : g_pend_watch
    always @(posedge clk) begin
      if (int'(u_dut.g_lane[l].u_lane.u_dec.pend_count) > most_pending) begin
        most_pending = int'(u_dut.g_lane[l].u_lane.u_dec.pend_count);
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      beat_drv[l] = '0;
      stamp_drv[l] = '0;
      id_drv[l] = '0;
      rsp_drv[l] = '0;
      ts_drv[l] = '0;
      ready_drv[l] = 1'b1;
    end
    host_user = '0;
    configure(0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int phase = 0; phase < PHASES; phase++) begin
      configure(phase);
      for (int l = 0; l < LANES; l++) begin
        automatic int lane = l;
        fork
          run_lane(lane, FRAMES);
        join_none
      end
      wait fork;
      drain();
    end

    configure(0);
    test_mode_switch();
    drain();

    configure(0);
    test_dresp_runts();
    drain();

    configure(0);
    test_runt_storm();

    configure(0);
    test_busy_arbiter();

    $display("decisions %0d (full %0d), lookups %0d, two-step lookups %0d, learns %0d, records %0d, errors %0d",
             checked_dec, checked_full, checked_lkp, checked_ts, checked_learn, checked_rec, errors);
    $display("mode changes within a frame %0d, priority-tagged lookups %0d, queued decisions %0d",
             checked_switch, checked_prio, checked_queued);
    $display("runts behind a Delay_Resp %0d, most decisions pending in one lane %0d",
             checked_runts, most_pending);
    $display("runts at short gaps %0d, longer frames among them %0d", checked_storm, storm_long);
    $display("busy arbiter: runts %0d, urgent frames %0d, decisions %0d (urgent %0d), holds %0d, most passed over %0d",
             checked_busy_runts, checked_busy_urgent, busy_taken, busy_urgent, admit_holds,
             busy_most_passed);
    if (errors != 0 || checked_full == 0 || checked_prio == 0 || most_pending < 2 ||
        checked_storm == 0 || checked_busy_runts == 0 || busy_urgent == 0) begin
      $error("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
