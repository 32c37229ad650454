// =============================================================================
// tb_corr_lane.sv : unit testbench of one egress editor lane
// =============================================================================

`timescale 1ns / 1ps

module tb_corr_lane;

  import zt_pkg::*;
  import zt_corr_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  localparam int MAX_LEN = 2048;

  typedef byte unsigned frame_bytes_t[MAX_LEN];

  import "DPI-C" function void model_finish(inout byte unsigned frame[], input int len,
                                            input int enc, input int l3);
  import "DPI-C" function int model_expect(input byte unsigned in_frame[],
                                           inout byte unsigned out_frame[], input int len,
                                           input int enc, input int l3, input int ptp_off,
                                           input int msg_len, input int corr,
                                           input int add_link, input int link_delay,
                                           input int bad, input int in_sec, input int in_ns,
                                           input int in_sub, input longint in_rr,
                                           input int eg_sec, input int eg_ns,
                                           input int eg_sub, input longint eg_rr,
                                           input int tx_lat, input int tx_eps);
  import "DPI-C" function longint model_add(input int add_link, input int link_delay,
                                            input int in_sec, input int in_ns, input int in_sub,
                                            input longint in_rr, input int eg_sec,
                                            input int eg_ns, input int eg_sub,
                                            input longint eg_rr, input int tx_lat,
                                            input int tx_eps);
  import "DPI-C" function int model_expect_value(input byte unsigned in_frame[],
                                                 inout byte unsigned out_frame[], input int len,
                                                 input int enc, input int l3, input int ptp_off,
                                                 input int msg_len, input int corr,
                                                 input longint add, input int bad);
  import "DPI-C" function void model_truncate(inout byte unsigned frame[], input int max_sdu);
  import "DPI-C" function int model_compare(input byte unsigned exp_frame[],
                                            input byte unsigned got_frame[], input int len,
                                            input int comp_pos);
  import "DPI-C" function int model_fcs_good(input byte unsigned frame[], input int len);
  import "DPI-C" function int model_udp6_good(input byte unsigned frame[], input int l3);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int          PHY_LAT   = 37;
  localparam longint      ADDEND_NF = (64'd16 << 32) | 64'h0000_5A5A;
  localparam longint      RR_STEP   = 23;
  localparam longint      SEC_NF    = 64'd4_294_967_296_000_000_000;
  localparam int          WATCHDOG  = 400_000;

  // ===========================================================================
  // Clock, reset and time bus
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #8 clk = ~clk;

  longint unsigned bus_sec;
  longint unsigned bus_nf;
  longint unsigned bus_rr;
  timebus_t        timebus;
  longint          cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bus_sec <= 64'd5;
      bus_nf  <= 64'd999_990_000 << 32;
      bus_rr  <= 64'h0000_FFFF_FFFF_F000;
    end else if (bus_nf + ADDEND_NF >= SEC_NF) begin
      bus_nf  <= bus_nf + ADDEND_NF - SEC_NF;
      bus_sec <= bus_sec + 1;
    end else begin
      bus_nf <= bus_nf + ADDEND_NF;
    end
    if (rst_n) begin
      bus_rr <= (bus_rr + RR_STEP) & 64'hFFFF_FFFF_FFFF;
    end
  end

  always_comb begin
    timebus.rc.sec     = bus_sec[SEC_W-1:0];
    timebus.rc.ns      = bus_nf[61:32];
    timebus.rc.frac    = bus_nf[31:0];
    timebus.tod.sec    = bus_sec[SEC_W-1:0] + 48'd1000;
    timebus.tod.ns     = bus_nf[61:32];
    timebus.tod.frac   = bus_nf[31:0];
    timebus.rr_acc     = bus_rr[RR_ACC_W-1:0];
    timebus.addend.ns  = ADDEND_NF[39:32];
    timebus.addend.frac = ADDEND_NF[31:0];
    timebus.tod_set    = 1'b0;
  end

  // ===========================================================================
  // Port settings and RR_EPS
  // ===========================================================================

  port_cfg_t [NUM_BPORTS-1:0] port_cfg;
  logic      [EPS_W-1:0]      rr_eps;
  logic      [EPS_W-1:0]      eps_hold;

  // Either sign, with the ends of the range and the smallest magnitudes
  function automatic logic [EPS_W-1:0] draw_eps();
    case ($urandom_range(7))
      0: return 32'h7FFF_FFFF;
      1: return 32'h8000_0000;
      2: return $urandom_range(1) ? 32'h0000_0001 : 32'hFFFF_FFFF;
      default: return EPS_W'($urandom);
    endcase
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  eg_grant_t                  grant;
  logic                       sel_req;
  eg_word_t                   eg_word;
  desc_t                      eg_desc;
  eg_word_t                   local_word;
  desc_t                      local_desc;
  logic                       eg_ready;
  logic                       local_ready;
  tx_beat_t                   tx_beat;
  logic                       tx_ready;
  tx_commit_t                 tx_commit;
  tx_stamp_t                  tx_stamp;
  host_ts_t                   host_ts;
  port_evt_t                  evt;
  tx_stamp_t                  local_stamp;
  ts_ins_t                    ins;
  logic                       ins_gnt;
  ts_lkp_req_t                lkp;
  ts_lkp_rsp_t                lkp_rsp;
  class_evt_t                 class_evt;
  logic [PORT_W-1:0]          gm_port = 0;


  zt_corr_lane #(
    .PORT (0)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_timebus     (timebus),
    .i_rr_step     (RR_STEP_W'(RR_STEP)),
    .i_port_cfg    (port_cfg),
    .i_gm_port     (gm_port),
    .i_rr_eps      (rr_eps),
    .i_grant       (grant),
    .o_sel_req     (sel_req),
    .i_eg_word     (eg_word),
    .i_eg_desc     (eg_desc),
    .o_eg_ready    (eg_ready),
    .i_local_word  (local_word),
    .i_local_desc  (local_desc),
    .o_local_ready (local_ready),
    .o_tx_beat     (tx_beat),
    .i_tx_ready    (tx_ready),
    .i_tx_commit   (tx_commit),
    .i_tx_stamp    (tx_stamp),
    .o_host_ts     (host_ts),
    .o_local_stamp (local_stamp),
    .o_ins         (ins),
    .i_ins_gnt     (ins_gnt),
    .o_lkp         (lkp),
    .i_lkp_rsp     (lkp_rsp),
    .o_evt         (evt),
    .o_class_evt   (class_evt)
  );

  // ===========================================================================
  // Frames
  // ===========================================================================

  class tb_frame;
    frame_bytes_t data;
    int           len;
    int           enc;
    int           l3;
    int           ptp_off;
    int           msg_len;
    int           msg_type;
    bit           is_ptp;
    bit           corr_en;
    bit           comp_ok;
    bit           add_link;
    bit           skip;
    bit           ts_req;
    int           tag;
    int           in_port;
    ferr_e        err;
    int           stall_word;
    int           stall_cycles;
    int           gap_max;
    int           gap_min;
    bit           may_underrun;
    int           in_sec;
    int           in_ns;
    int           in_sub;
    longint       in_rr;
    longint       residence;
    int           tc;
    int           max_sdu;
    bit           local_src;
    bit           two_step;
    bit           ts_insert;
    bit           ins_expected;
    int           lookup;
    bit           ts_hit;
    longint       ts_value;
    bit           dropped;
    ts_key_t      key;
  endclass

  int errors = 0;
  int frames_checked = 0;

  function automatic void put16(tb_frame f, int at, int value);
    f.data[at]     = 8'(value >> 8);
    f.data[at + 1] = 8'(value);
  endfunction

  // Builds a frame. enc 0 L2, 1 IPv4, 2 IPv6, 3 plain data
  function automatic tb_frame build(int enc, bit vlan, int msg_type, bit comp, int msg_len,
                                    int extra);
    tb_frame f = new();
    int      at;
    int      ulen;
    f.enc = enc;
    f.msg_type = msg_type;
    f.msg_len = msg_len;
    f.err = FERR_NONE;
    f.stall_word = -1;
    f.gap_max = 0;
    f.gap_min = 1;
    f.may_underrun = 0;
    f.in_port = 1 + $urandom_range(6);
    f.tag = $urandom_range(255);
    f.tc = $urandom_range(7);
    f.key = {1'($urandom), 8'($urandom), {$urandom, $urandom, $urandom}, 16'($urandom)};
    for (int i = 0; i < MAX_LEN; i++) begin
      f.data[i] = 8'($urandom);
    end
    f.data[0] = 8'h01;
    f.data[1] = 8'h1B;
    f.data[2] = 8'h19;
    at = 12;
    if (vlan) begin
      put16(f, at, 16'h8100);
      put16(f, at + 2, 16'h6005);
      at += 4;
    end
    f.l3 = at + 2;
    case (enc)
      0: begin
        put16(f, at, 16'h88F7);
        f.ptp_off = at + 2;
      end
      1: begin
        put16(f, at, 16'h0800);
        ulen = 8 + msg_len + extra;
        f.data[f.l3] = 8'h45;
        f.data[f.l3 + 1] = 8'h00;
        put16(f, f.l3 + 2, 20 + ulen);
        put16(f, f.l3 + 6, 0);
        f.data[f.l3 + 8] = 8'd1;
        f.data[f.l3 + 9] = 8'd17;
        put16(f, f.l3 + 20, 319);
        put16(f, f.l3 + 22, 319);
        put16(f, f.l3 + 24, ulen);
        f.ptp_off = f.l3 + 28;
      end
      2: begin
        put16(f, at, 16'h86DD);
        ulen = 8 + msg_len + (comp ? 2 : 0) + extra;
        put16(f, f.l3, 16'h6000);
        put16(f, f.l3 + 2, 0);
        put16(f, f.l3 + 4, ulen);
        f.data[f.l3 + 6] = 8'd17;
        f.data[f.l3 + 7] = 8'd1;
        put16(f, f.l3 + 40, 319);
        put16(f, f.l3 + 42, 319);
        put16(f, f.l3 + 44, ulen);
        f.ptp_off = f.l3 + 48;
      end
      default: begin
        put16(f, at, 16'h0801);
        f.ptp_off = 0;
      end
    endcase
    f.is_ptp = (enc != 3);
    if (f.is_ptp) begin
      f.data[f.ptp_off] = 8'(msg_type);
      f.data[f.ptp_off + 1] = 8'h02;
      put16(f, f.ptp_off + 2, msg_len);
      f.data[f.ptp_off + 4] = 8'h00;
      f.len = f.ptp_off + msg_len + ((enc == 2 && comp) ? 2 : 0) + extra + 4;
    end else begin
      f.len = 64 + extra;
    end
    if (f.len < 64) begin
      f.len = 64;
    end
    f.comp_ok = (enc != 2) || comp;
    f.corr_en = f.is_ptp && (msg_type < 4) && f.comp_ok;
    f.add_link = f.corr_en && (msg_type == 0) && ($urandom_range(1) == 1);
    model_finish(f.data, f.len, enc, f.l3);
    return f;
  endfunction

  // Ingress stamp up to 2.9 s before now
  function automatic void stamp_ingress(tb_frame f, longint unsigned residence_ns);
    longint unsigned now_ns;
    longint unsigned then_ns;
    now_ns  = bus_sec * 64'd1_000_000_000 + (bus_nf >> 32);
    then_ns = now_ns - residence_ns;
    f.in_sec = int'((then_ns / 64'd1_000_000_000) % 4);
    f.in_ns  = int'(then_ns % 64'd1_000_000_000);
    f.in_sub = $urandom_range(65535);
    f.in_rr  = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF;
  endfunction

  function automatic desc_t desc_of(tb_frame f);
    desc_t d = '0;
    d.in_port          = PORT_W'(f.in_port);
    d.ts_req           = f.ts_req;
    d.tag              = 8'(f.tag);
    d.rc_sec           = 2'(f.in_sec);
    d.rc_ns            = NS_W'(f.in_ns);
    d.rc_sub           = SUB_W'(f.in_sub);
    d.rr_acc           = RR_ACC_W'(f.in_rr);
    d.ptp.is_ptp       = f.is_ptp;
    d.ptp.supported    = f.is_ptp;
    d.ptp.enc          = f.is_ptp ? ptp_enc_e'(f.enc) : ENC_NONE;
    d.ptp.vlan         = 1'b0;
    d.ptp.ptp_off      = 7'(f.ptp_off);
    d.ptp.msg_type     = ptp_msg_e'(f.msg_type);
    d.ptp.msg_len      = 11'(f.msg_len);
    d.ptp.comp_ok      = f.comp_ok;
    d.ptp.corr_en      = f.corr_en;
    d.ptp.add_link     = f.add_link;
    d.ptp.ts_insert    = f.ts_insert;
    d.ptp.ts_lookup    = (f.lookup != 0);
    d.ptp.mode.two_step = f.two_step;
    d.key              = (f.ts_insert || f.lookup != 0) ? f.key : '0;
    d.ts_hit           = (f.lookup == 2) && f.ts_hit;
    d.ts_corr          = (f.lookup == 2 && f.ts_hit) ? f.ts_value : '0;
    return d;
  endfunction

  // ===========================================================================
  // Source, selection and buffer reader
  // ===========================================================================

  tb_frame src_q[$];
  tb_frame sent_q[$];
  int      src_busy = 0;
  int      src_delay = -1;

  task automatic send_frame(tb_frame f);
    int words;
    int w;
    int gap;
    while (!sel_req) @(posedge clk);
    grant <= '{valid: 1'b1, local_src: f.local_src, tc: 3'(f.tc), max_sdu: 11'(f.max_sdu)};
    @(posedge clk);
    grant <= '0;
    repeat (src_delay >= 0 ? src_delay : $urandom_range(2)) @(posedge clk);
    if (f.skip) begin
      eg_word <= '{valid: 1'b1, sof: 1'b1, eof: 1'b1, skip: 1'b1, nbytes: 5'd1, data: '0,
                   err: FERR_NONE};
      eg_desc <= '0;
      do @(posedge clk); while (!(eg_word.valid && eg_ready));
      eg_word <= '0;
      return;
    end
    stamp_ingress(f, f.residence);
    if (f.lookup == 1) begin
      lkp_plan_q.push_back(f);
    end
    if (f.dropped) begin
      exp_ts_miss++;
    end else begin
      sent_q.push_back(f);
      exp_class[f.tc]++;
      if (f.ts_req) begin
        exp_host_ts.push_back(f.tag);
      end
    end
    words = (f.len + 15) / 16;
    w = 0;
    forever begin
      eg_word_t word;
      word.valid  = 1'b1;
      word.sof    = (w == 0);
      word.eof    = (w == words - 1);
      word.skip   = 1'b0;
      word.nbytes = (w == words - 1) ? 5'(f.len - 16 * w) : 5'd16;
      word.err    = (w == words - 1) ? f.err : FERR_NONE;
      for (int b = 0; b < 16; b++) begin
        word.data[8*b +: 8] = (16 * w + b < f.len) ? f.data[16 * w + b] : 8'h00;
      end
      if (f.local_src) begin
        local_word <= word;
        local_desc <= (w == 0) ? desc_of(f) : '0;
        do @(posedge clk); while (!(local_word.valid && local_ready));
      end else begin
        eg_word <= word;
        eg_desc <= (w == 0) ? desc_of(f) : '0;
        do @(posedge clk); while (!(eg_word.valid && eg_ready));
      end
      w++;
      if (w == words) begin
        break;
      end
      if (w == f.stall_word) begin
        eg_word.valid    <= 1'b0;
        local_word.valid <= 1'b0;
        repeat (f.stall_cycles) @(posedge clk);
      end else if (f.gap_max > 0 && (f.gap_min > 1 || $urandom_range(3) == 0)) begin
        gap = $urandom_range(f.gap_max, f.gap_min);
        eg_word.valid    <= 1'b0;
        local_word.valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
    eg_word    <= '0;
    eg_desc    <= '0;
    local_word <= '0;
    local_desc <= '0;
  endtask

  initial begin
    grant      = '0;
    eg_word    = '0;
    eg_desc    = '0;
    local_word = '0;
    local_desc = '0;
    forever begin
      @(posedge clk);
      if (rst_n && src_q.size() != 0) begin
        src_busy = 1;
        send_frame(src_q.pop_front());
        src_busy = 0;
      end
    end
  end

  // ===========================================================================
  // MAC
  // ===========================================================================

  typedef enum int {
    MAC_IDLE,
    MAC_PRE,
    MAC_DATA
  } mac_state_e;

  mac_state_e      mac_state = MAC_IDLE;
  int              ifg_left = 0;
  int              ifg_extra = 0;
  int              commit_count = 0;
  int              pre_left = 0;
  int              sfd_left = 0;
  int              sfd_cycles = 0;
  bit              sfd_hi = 0;
  frame_bytes_t    got;
  int              got_len = 0;
  bit              got_err = 0;
  int              starved = 0;
  bit              count_starved = 0;
  int              starve_base = 0;
  stamp_t          mac_rc;
  stamp_t          mac_tod;
  longint unsigned mac_rr;

  // RR_EPS of the commit cycle. With eps_lead set the MAC writes RR_EPS 0 to
  // 20 cycles before each commit and again in each of the 8 to 12 cycles after
  // it, while the pipeline runs.
  logic [EPS_W-1:0] mac_eps;
  bit               eps_lead = 0;
  int               lead_left = -1;
  int               churn_left = 0;
  int               lead_count[21];

  function automatic stamp_t stamp_of(longint unsigned sec, longint unsigned nf);
    stamp_t          s;
    longint unsigned add_nf;
    add_nf = longint'(int'(port_cfg[0].tx_phy_lat) + (sfd_hi ? 8 : 0)) << 32;
    nf = nf + add_nf;
    if (nf >= SEC_NF) begin
      nf  = nf - SEC_NF;
      sec = sec + 1;
    end
    s.sec = sec[SEC_W-1:0];
    s.ns  = nf[61:32];
    s.sub = nf[31:16];
    return s;
  endfunction

  always @(posedge clk) begin
    if (tx_commit.valid) begin
      mac_eps = rr_eps;
    end
    tx_commit <= '0;
    tx_stamp  <= '0;
    if (!rst_n) begin
      tx_ready  <= 1'b0;
      mac_state <= MAC_IDLE;
      rr_eps    <= eps_hold;
    end else begin
      if (churn_left > 0) begin
        rr_eps <= draw_eps();
        churn_left--;
      end else if (!eps_lead) begin
        rr_eps <= eps_hold;
      end
      case (mac_state)
        MAC_IDLE: begin
          if (ifg_left == 0 && tx_beat.valid && tx_beat.sof && eps_lead && lead_left < 0) begin
            lead_left = $urandom_range(20);
            lead_count[lead_left]++;
            rr_eps <= draw_eps();
          end
          if (ifg_left > 0) begin
            ifg_left <= ifg_left - 1;
          end else if (lead_left > 0) begin
            lead_left--;
          end else if (tx_beat.valid && tx_beat.sof) begin
            lead_left  = -1;
            churn_left = eps_lead ? 8 + $urandom_range(4) : 0;
            sfd_cycles = 3 + $urandom_range(2);
            sfd_hi     = 1'($urandom_range(1));
            tx_commit  <= '{valid: 1'b1, cycles: 3'(sfd_cycles), sfd_hi: sfd_hi};
            commit_count++;
            cur_local  = (sent_q.size() != 0) && sent_q[0].local_src;
            mac_state  <= MAC_PRE;
            pre_left   = 0;
            sfd_left   = sfd_cycles + 3;
            got_len    = 0;
            got_err    = 0;
          end else if (count_starved && commit_count > starve_base &&
                       src_q.size() + src_busy != 0) begin
            starved++;
          end
        end
        MAC_PRE: begin
          pre_left++;
          if (pre_left == sfd_cycles - 2) begin
            tx_ready <= 1'b1;
            mac_state <= MAC_DATA;
          end
        end
        default: begin
        end
      endcase

      // SFD stamp
      if (sfd_left > 0) begin
        sfd_left--;
        if (sfd_left == 1) begin
          mac_rc  = stamp_of(bus_sec, bus_nf);
          mac_tod = stamp_of(bus_sec + 1000, bus_nf);
          mac_rr  = bus_rr;
        end
        if (sfd_left == 0) begin
          tx_stamp <= '{valid: 1'b1, rc: mac_rc, tod: mac_tod};
        end
      end

      // Beats
      if (mac_state == MAC_DATA && tx_ready) begin
        if (!tx_beat.valid) begin
          $error("no beat while the MAC pulls");
          errors++;
        end
        got[got_len] = tx_beat.data[7:0];
        got_len++;
        if (tx_beat.hi_valid) begin
          got[got_len] = tx_beat.data[15:8];
          got_len++;
        end
        got_err |= tx_beat.err;
        if (tx_beat.eof) begin
          tx_ready  <= 1'b0;
          mac_state <= MAC_IDLE;
          ifg_left  <= 6 + ifg_extra;
          check_frame();
        end
      end
    end
  end

  // ===========================================================================
  // Two-step table stand-in
  // ===========================================================================

  typedef struct {
    ts_key_t key;
    longint  value;
  } ins_rec_t;

  tb_frame  lkp_plan_q[$];
  tb_frame  lkp_frame;
  ins_rec_t ins_got_q[$];
  int       ins_wait = 0;
  int       lkp_left = -1;
  int       lkp_max = 26;

  // Inserts are granted after up to 20 cycles, and a lookup is answered 4 to
  // lkp_max + 4 cycles after it is sent, as the table may
  assign ins_gnt = ins.valid && (ins_wait == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      ins_wait <= 0;
    end else if (!ins.valid) begin
      ins_wait <= $urandom_range(20);
    end else if (!ins_gnt) begin
      ins_wait <= ins_wait - 1;
    end
    if (rst_n && ins_gnt) begin
      ins_got_q.push_back('{key: ins.key, value: longint'(ins.value)});
      if (ins.port != PORT_W'(0)) begin
        $error("insert for port %0d", ins.port);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    lkp_rsp <= '0;
    if (!rst_n) begin
      lkp_left <= -1;
    end else if (lkp.valid && lkp_left < 0 && !lkp_rsp.valid) begin
      if (lkp_plan_q.size() == 0) begin
        $error("Follow_Up lookup not expected");
        errors++;
      end else begin
        lkp_frame = lkp_plan_q.pop_front();
        if (lkp.key != lkp_frame.key || lkp.port != PORT_W'(0)) begin
          $error("Follow_Up lookup with a wrong key or port");
          errors++;
        end
        lkp_left <= 1 + $urandom_range(lkp_max);
      end
    end else if (lkp_left > 0) begin
      lkp_left <= lkp_left - 1;
    end else if (lkp_left == 0) begin
      lkp_rsp  <= '{valid: 1'b1, hit: lkp_frame.ts_hit, corr: lkp_frame.ts_value};
      lkp_left <= -1;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int exp_corrected = 0;
  int exp_uncorrected = 0;
  int exp_bad_fcs = 0;
  int exp_underrun = 0;
  int got_corrected = 0;
  int got_uncorrected = 0;
  int got_bad_fcs = 0;
  int got_underrun = 0;
  int exp_host_ts[$];
  int host_ts_seen = 0;
  int exp_trunc = 0;
  int got_trunc = 0;
  int exp_ts_miss = 0;
  int got_ts_miss = 0;
  int exp_local = 0;
  int got_local = 0;
  int exp_class[NUM_TC];
  int got_class[NUM_TC];
  bit cur_local = 0;

  task automatic check_frame();
    tb_frame      f;
    frame_bytes_t expect_bytes;
    int           mismatch;
    int           exp_len;
    bit           trunc;
    bit           comp_cut;
    bit           corr;
    bit           bad;
    bit           event_msg;
    if (sent_q.size() == 0) begin
      $error("frame out with none sent");
      errors++;
      return;
    end
    f = sent_q.pop_front();
    frames_checked++;
    corr = f.corr_en && f.comp_ok;
    if (f.lookup != 0) begin
      corr = f.ts_hit && f.is_ptp && f.comp_ok;
    end
    trunc = (f.max_sdu != 0) && (f.len > f.max_sdu);
    exp_len = trunc ? f.max_sdu : f.len;
    if (trunc && (f.ptp_off + 20 > f.max_sdu)) begin
      corr = 1'b0;
    end
    comp_cut = trunc && corr && f.enc == 2 && (f.ptp_off + f.msg_len + 6 > f.max_sdu);
    bad = (f.err != FERR_NONE) || trunc;
    event_msg = f.is_ptp && f.msg_type < 8 && !f.ts_insert;
    if (f.ins_expected) begin
      if (ins_got_q.size() == 0) begin
        $error("frame %0d: no insert", frames_checked);
        errors++;
      end else begin
        ins_rec_t rec;
        longint   want;
        rec = ins_got_q.pop_front();
        want = model_add(int'(f.add_link), int'(port_cfg[f.in_port].link_delay), f.in_sec,
                         f.in_ns, f.in_sub, f.in_rr, int'(mac_rc.sec[1:0]), int'(mac_rc.ns),
                         int'(mac_rc.sub), longint'(mac_rr), int'(port_cfg[0].tx_phy_lat),
                         int'(mac_eps));
        if (rec.key != f.key || rec.value != want) begin
          $error("frame %0d: insert value %0d, expected %0d", frames_checked, rec.value, want);
          errors++;
        end
      end
    end
    if (cur_local != f.local_src) begin
      $error("frame %0d: local stamp flag wrong", frames_checked);
      errors++;
    end
    exp_local += f.local_src;
    if ((f.stall_word >= 0 && !f.may_underrun) || (f.may_underrun && got_err)) begin
      if (!got_err) begin
        $error("frame %0d: underrun expected", frames_checked);
        errors++;
      end
      exp_underrun++;
      exp_bad_fcs++;
      exp_uncorrected += event_msg;
      return;
    end

    if (got_err) begin
      $display("enc %0d len %0d got %0d ptp_off %0d msg_len %0d corr %0d gap %0d", f.enc, f.len,
               got_len, f.ptp_off, f.msg_len, corr, f.gap_max);
      $error("frame %0d: unexpected tx_er", frames_checked);
      errors++;
    end
    if (got_len != exp_len) begin
      $error("frame %0d: length %0d, expected %0d", frames_checked, got_len, exp_len);
      errors++;
      return;
    end
    if (f.lookup != 0) begin
      void'(model_expect_value(f.data, expect_bytes, f.len, f.enc, f.l3, f.ptp_off, f.msg_len,
                               int'(corr), f.ts_value, int'(bad)));
    end else begin
      void'(model_expect(f.data, expect_bytes, f.len, f.enc, f.l3, f.ptp_off, f.msg_len,
                         int'(corr), int'(f.add_link), int'(port_cfg[f.in_port].link_delay),
                         int'(bad), f.in_sec, f.in_ns, f.in_sub, f.in_rr, int'(mac_rc.sec[1:0]),
                         int'(mac_rc.ns), int'(mac_rc.sub), longint'(mac_rr),
                         int'(port_cfg[0].tx_phy_lat), int'(mac_eps)));
    end
    if (comp_cut) begin
      expect_bytes[f.ptp_off + f.msg_len]     = f.data[f.ptp_off + f.msg_len];
      expect_bytes[f.ptp_off + f.msg_len + 1] = f.data[f.ptp_off + f.msg_len + 1];
    end
    if (trunc) begin
      model_truncate(expect_bytes, f.max_sdu);
    end
    mismatch = model_compare(expect_bytes, got, exp_len,
                             (corr && f.enc == 2 && !comp_cut) ? f.ptp_off + f.msg_len : -1);
    if (mismatch >= 0) begin
      $error("frame %0d enc %0d: byte %0d is %02x, expected %02x", frames_checked, f.enc,
             mismatch, got[mismatch], expect_bytes[mismatch]);
      errors++;
    end
    if (model_fcs_good(got, exp_len) == int'(bad)) begin
      $error("frame %0d: FCS state wrong", frames_checked);
      errors++;
    end
    if (f.enc == 2 && f.is_ptp && !trunc && model_udp6_good(got, f.l3) == 0) begin
      $error("frame %0d: IPv6 UDP checksum broken", frames_checked);
      errors++;
    end
    exp_bad_fcs += bad;
    exp_trunc += trunc;
    exp_corrected += corr && event_msg;
    exp_uncorrected += event_msg && !corr;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      got_corrected   += evt.ptp_corrected;
      got_uncorrected += evt.ptp_uncorrected;
      got_bad_fcs     += evt.tx_bad_fcs;
      got_underrun    += evt.tx_underrun;
      got_trunc       += evt.tx_trunc;
      got_ts_miss     += evt.ts_miss;
      for (int c = 0; c < NUM_TC; c++) begin
        got_class[c] += class_evt.tx_frame[c];
      end
      if (class_evt.drop != '0) begin
        $error("class drop event from the lane");
        errors++;
      end
      if (local_stamp.valid) begin
        got_local++;
        if (local_stamp.rc != mac_rc || local_stamp.tod != mac_tod) begin
          $error("local stamp differs from the MAC stamp");
          errors++;
        end
      end
      if (host_ts.valid) begin
        host_ts_seen++;
        if (exp_host_ts.size() == 0) begin
          $error("host stamp without request");
          errors++;
        end else begin
          int tag;
          tag = exp_host_ts.pop_front();
          if (host_ts.tag != 8'(tag) || host_ts.ns != mac_tod.ns || host_ts.sec != mac_tod.sec) begin
            $error("host stamp tag %0d ns %0d, expected %0d ns %0d", host_ts.tag, host_ts.ns,
                   tag, mac_tod.ns);
            errors++;
          end
        end
      end
      if (cycle > WATCHDOG) begin
        $error("watchdog: %0d frames left", src_q.size() + sent_q.size());
        errors++;
        $finish;
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (src_q.size() == 0 && src_busy == 0 && sent_q.size() == 0 && mac_state == MAC_IDLE) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  function automatic void queue_frame(tb_frame f, longint unsigned residence_ns);
    f.residence = residence_ns;
    src_q.push_back(f);
  endfunction

  task automatic check_counts(string name);
    if (got_corrected != exp_corrected || got_uncorrected != exp_uncorrected ||
        got_bad_fcs != exp_bad_fcs || got_underrun != exp_underrun ||
        got_trunc != exp_trunc || got_ts_miss != exp_ts_miss || got_local != exp_local) begin
      $error("%s: counters corrected %0d/%0d uncorrected %0d/%0d bad_fcs %0d/%0d underrun %0d/%0d",
             name, got_corrected, exp_corrected, got_uncorrected, exp_uncorrected, got_bad_fcs,
             exp_bad_fcs, got_underrun, exp_underrun);
      $error("%s: counters trunc %0d/%0d ts_miss %0d/%0d local stamps %0d/%0d", name, got_trunc,
             exp_trunc, got_ts_miss, exp_ts_miss, got_local, exp_local);
      errors++;
    end
    for (int c = 0; c < NUM_TC; c++) begin
      if (got_class[c] != exp_class[c]) begin
        $error("%s: class %0d sent %0d frames, expected %0d", name, c, got_class[c], exp_class[c]);
        errors++;
      end
    end
    if (ins_got_q.size() != 0 || lkp_plan_q.size() != 0) begin
      $error("%s: %0d inserts and %0d lookups left over", name, ins_got_q.size(),
             lkp_plan_q.size());
      errors++;
    end
    if (exp_host_ts.size() != 0) begin
      $error("%s: %0d host stamps missing", name, exp_host_ts.size());
      errors++;
    end
    $display("%s: %0d frames checked, %0d errors", name, frames_checked, errors);
  endtask

  tb_frame fr;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    port_cfg = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      port_cfg[p].tx_phy_lat = (p == 0) ? 16'(PHY_LAT) : 16'($urandom_range(100));
      port_cfg[p].rx_phy_lat = 16'($urandom_range(100));
      port_cfg[p].link_delay = $urandom;
    end
    eps_hold = EPS_W'($urandom);
    tx_ready  = 1'b0;
    tx_commit = '0;
    tx_stamp  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Directed encapsulations
    queue_frame(build(0, 0, 0, 0, 44, 0), 64'd1_000);
    queue_frame(build(0, 1, 0, 0, 44, 0), 64'd2_000_000);
    queue_frame(build(1, 0, 0, 0, 44, 0), 64'd999_999_000);
    queue_frame(build(1, 1, 1, 0, 44, 6), 64'd1_500_000_000);
    queue_frame(build(2, 0, 0, 1, 44, 0), 64'd2_900_000_000);
    queue_frame(build(2, 1, 2, 1, 54, 0), 64'd7_777);
    fr = build(2, 0, 0, 0, 44, 0);
    queue_frame(fr, 64'd3_000);
    queue_frame(build(3, 0, 0, 0, 0, 33), 64'd0);
    queue_frame(build(0, 0, 8, 0, 44, 0), 64'd0);
    fr = build(0, 0, 0, 0, 44, 0);
    fr.add_link = 1'b1;
    queue_frame(fr, 64'd123_456);
    wait_idle();
    check_counts("encapsulations");

    // Bad FCS, skip and host stamp
    fr = build(0, 0, 0, 0, 44, 0);
    fr.err = FERR_FCS;
    queue_frame(fr, 64'd5_000);
    fr = build(3, 0, 0, 0, 0, 0);
    fr.skip = 1'b1;
    src_q.push_back(fr);
    fr = build(1, 0, 1, 0, 44, 11);
    fr.ts_req = 1'b1;
    queue_frame(fr, 64'd40_000);
    fr = build(2, 1, 0, 1, 44, 0);
    fr.err = FERR_RESET;
    queue_frame(fr, 64'd10);
    wait_idle();
    check_counts("errors");

    // Underrun
    fr = build(0, 0, 0, 0, 44, 100);
    fr.stall_word = 3;
    fr.stall_cycles = 60;
    queue_frame(fr, 64'd1_000);
    queue_frame(build(0, 0, 0, 0, 44, 0), 64'd1_000);
    wait_idle();
    check_counts("underrun");

    // Back-to-back untagged L2 Sync at line rate
    count_starved = 1'b1;
    starve_base = commit_count + 1;
    src_delay = 4;
    for (int i = 0; i < 24; i++) begin
      queue_frame(build(0, 0, 0, 0, 44, 0), 64'(1000 + i));
    end
    wait_idle();
    count_starved = 1'b0;
    src_delay = -1;
    $display("back-to-back: %0d starved cycles", starved);
    if (starved != 0) begin
      $error("back-to-back: MAC waited %0d cycles for a frame", starved);
      errors++;
    end
    check_counts("back-to-back");

    // Source at about line rate, FCS across the last two words. A frame may
    // underrun here, and every other frame must be exact.
    for (int i = 0; i < 40; i++) begin
      fr = build($urandom_range(1) ? 0 : 1, 1'($urandom_range(1)), 0, 0, 44,
                 32 + $urandom_range(40));
      fr.len = 16 * (fr.len / 16) + 1 + $urandom_range(2);
      model_finish(fr.data, fr.len, 0, fr.l3);
      if (fr.enc == 1) begin
        fr.enc = 0;
        fr.corr_en = 1'b0;
        fr.is_ptp = 1'b0;
      end
      fr.gap_min = 5;
      fr.gap_max = 7;
      fr.may_underrun = 1'b1;
      fr.stall_word = (fr.len - 1) / 16;
      fr.stall_cycles = 4 + i;
      queue_frame(fr, 64'd2_000);
    end
    wait_idle();
    check_counts("slow source");
    $display("slow source: %0d underruns", got_underrun - 1);

    // Random mix with gaps and gaps between frames
    for (int i = 0; i < 300; i++) begin
      int enc;
      enc = $urandom_range(3);
      fr = build(enc, 1'($urandom_range(1)), $urandom_range(1) ? 0 : $urandom_range(13),
                 1'($urandom_range(3) != 0), 34 + 2 * $urandom_range(20) + $urandom_range(1),
                 $urandom_range(3) == 0 ? $urandom_range(900) : $urandom_range(8));
      fr.gap_max = $urandom_range(1) ? 0 : 3;
      fr.ts_req = ($urandom_range(7) == 0);
      if ($urandom_range(15) == 0) begin
        fr.err = FERR_FCS;
      end
      if ($urandom_range(31) == 0) begin
        fr.skip = 1'b1;
        src_q.push_back(fr);
      end else begin
        queue_frame(fr, longint'($urandom_range(2_999_000_000)));
      end
      ifg_extra = $urandom_range(3) == 0 ? $urandom_range(20) : 0;
    end
    wait_idle();
    check_counts("random");

    // Two-step events, Follow_Up and Delay_Resp, port 0 toward the grandmaster
    // in the first half and port 3 in the second
    for (int half = 0; half < 2; half++) begin
      wait_idle();
      gm_port = (half == 0) ? 4'd0 : 4'd3;
      for (int i = 0; i < 150; i++) begin
        int kind;
        int msg;
        kind = $urandom_range(4);
        msg = (kind == 1) ? 1 : (kind == 2) ? 8 : (kind == 3) ? 9 : 0;
        fr = build($urandom_range(2), 1'($urandom_range(1)), msg, 1'($urandom_range(3) != 0),
                   (kind == 3) ? 54 : 44,
                   $urandom_range(3) == 0 ? $urandom_range(200) : $urandom_range(8));
        fr.two_step = 1'($urandom_range(1));
        if (kind <= 1) begin
          fr.two_step     = 1'b1;
          fr.ts_insert    = 1'b1;
          fr.corr_en      = 1'b0;
          fr.add_link     = (kind == 0) && fr.add_link;
          fr.ins_expected = (kind == 0) || (gm_port == 4'd0);
        end else if (kind <= 3) begin
          fr.lookup   = kind - 1;
          fr.ts_hit   = ($urandom_range(3) != 0);
          fr.ts_value = {$urandom_range(255), $urandom};
          fr.dropped  = !fr.ts_hit && fr.two_step;
        end
        fr.ts_req = ($urandom_range(7) == 0);
        if ($urandom_range(15) == 0) begin
          fr.err = FERR_FCS;
        end
        queue_frame(fr, longint'($urandom_range(2_000_000)));
        ifg_extra = $urandom_range(3) == 0 ? $urandom_range(20) : 0;
      end
      wait_idle();
      check_counts(half == 0 ? "two-step, grandmaster here" : "two-step, grandmaster away");
    end
    gm_port = '0;

    // Truncation at queueMaxSDU, around and past the frame length
    for (int i = 0; i < 120; i++) begin
      int enc;
      enc = $urandom_range(3);
      fr = build(enc, 1'($urandom_range(1)), $urandom_range(1) ? 0 : 8, 1'b1, 44,
                 $urandom_range(1) ? $urandom_range(400) : $urandom_range(40));
      case ($urandom_range(3))
        0: fr.max_sdu = fr.len;
        1: fr.max_sdu = fr.len - 1;
        default: fr.max_sdu = 64 + $urandom_range(fr.len - 64);
      endcase
      if (fr.max_sdu < 64) begin
        fr.max_sdu = 64;
      end
      if (fr.msg_type == 8 && $urandom_range(1) == 1) begin
        fr.lookup   = 1;
        fr.ts_hit   = 1'b1;
        fr.ts_value = {$urandom_range(255), $urandom};
      end
      fr.gap_max = $urandom_range(1) ? 0 : 3;
      queue_frame(fr, longint'($urandom_range(1_000_000)));
    end
    wait_idle();
    check_counts("truncation");

    // Local Pdelay_Resp frames with their turnaround, between buffer frames
    for (int i = 0; i < 40; i++) begin
      fr = build(0, 0, 3, 1'b0, 54, 0);
      fr.local_src = 1'b1;
      fr.in_port   = 0;
      fr.add_link  = 1'b0;
      fr.ts_req    = ($urandom_range(3) == 0);
      queue_frame(fr, longint'($urandom_range(5_000_000)));
      if ($urandom_range(1)) begin
        queue_frame(build($urandom_range(3), 0, 0, 1'b1, 44, $urandom_range(60)), 64'd3_000);
      end
    end
    wait_idle();
    check_counts("local");

    // Follow_Up lookups answered before the copy's first word can be taken,
    // behind long frames that fill the look-ahead
    lkp_max = 0;
    src_delay = 0;
    for (int i = 0; i < 30; i++) begin
      queue_frame(build(3, 0, 0, 0, 0, 100 + $urandom_range(300)), 64'd0);
      fr = build($urandom_range(2), 1'($urandom_range(1)), 8, 1'b1, 44, $urandom_range(8));
      fr.two_step = 1'($urandom_range(1));
      fr.lookup   = 1;
      fr.ts_hit   = ($urandom_range(3) != 0);
      fr.ts_value = {$urandom_range(255), $urandom};
      fr.dropped  = !fr.ts_hit && fr.two_step;
      queue_frame(fr, 64'd0);
    end
    wait_idle();
    src_delay = -1;
    check_counts("early answers");

    // Minimum-size two-step Sync and Follow_Up pairs back to back, answered
    // within the wait the table gives when eight lanes insert and look up at
    // once, with the sweep and a register command also waiting
    lkp_max = 17;
    count_starved = 1'b1;
    starve_base = commit_count + 1;
    starved = 0;
    src_delay = 4;
    for (int i = 0; i < 24; i++) begin
      fr = build(0, 0, 0, 0, 44, 0);
      fr.two_step     = 1'b1;
      fr.ts_insert    = 1'b1;
      fr.corr_en      = 1'b0;
      fr.add_link     = 1'b0;
      fr.ins_expected = 1'b1;
      queue_frame(fr, 64'(1000 + i));
      fr = build(0, 0, 8, 0, 44, 0);
      fr.two_step = 1'b1;
      fr.lookup   = 1;
      fr.ts_hit   = 1'b1;
      fr.ts_value = {$urandom_range(255), $urandom};
      queue_frame(fr, 64'd0);
    end
    wait_idle();
    count_starved = 1'b0;
    src_delay = -1;
    lkp_max = 26;
    $display("Sync and Follow_Up pairs: %0d starved cycles", starved);
    if (starved != 0) begin
      $error("Sync and Follow_Up pairs: MAC waited %0d cycles for a frame", starved);
      errors++;
    end
    check_counts("pairs");

    // Largest PHY latencies with RR_EPS near either end. One-step Syncs,
    // two-step Syncs and local Pdelay_Resp frames.
    for (int sign = 0; sign < 2; sign++) begin
      wait_idle();
      eps_hold = (sign == 0) ? 32'h7FFF_FFFF : 32'h8000_0001;
      for (int p = 0; p < NUM_BPORTS; p++) begin
        port_cfg[p].rx_phy_lat = 16'hFFFF;
        port_cfg[p].tx_phy_lat = 16'hFFFF;
      end
      for (int i = 0; i < 60; i++) begin
        int kind;
        kind = $urandom_range(3);
        if (kind <= 1) begin
          fr = build(kind == 0 ? 0 : $urandom_range(2), 0, 0, 1'b1, 44, 0);
          fr.in_port = $urandom_range(NUM_BPORTS - 1);
        end else if (kind == 2) begin
          fr = build(0, 0, 0, 0, 44, 0);
          fr.in_port      = $urandom_range(NUM_BPORTS - 1);
          fr.two_step     = 1'b1;
          fr.ts_insert    = 1'b1;
          fr.corr_en      = 1'b0;
          fr.ins_expected = 1'b1;
        end else begin
          fr = build(0, 0, 3, 1'b0, 54, 0);
          fr.local_src = 1'b1;
          fr.in_port   = 0;
          fr.add_link  = 1'b0;
        end
        queue_frame(fr, longint'($urandom_range(2_000_000)));
      end
      wait_idle();
      check_counts(sign == 0 ? "PHY latencies, RR_EPS positive" :
                               "PHY latencies, RR_EPS negative");
    end

    // RR_EPS written 0 to 20 cycles before each commit and in every cycle of
    // the pipeline after it. The transmit term must take the value of the
    // commit cycle, at the largest latency and at drawn ones.
    for (int half = 0; half < 2; half++) begin
      wait_idle();
      for (int p = 0; p < NUM_BPORTS; p++) begin
        port_cfg[p].rx_phy_lat = 16'($urandom);
        port_cfg[p].tx_phy_lat = (half == 0) ? 16'hFFFF : 16'($urandom);
      end
      eps_lead = 1'b1;
      for (int i = 0; i < 150; i++) begin
        int kind;
        kind = $urandom_range(3);
        if (kind <= 1) begin
          fr = build($urandom_range(2), 1'($urandom_range(1)), 0, 1'b1, 44, $urandom_range(8));
        end else if (kind == 2) begin
          fr = build(0, 0, 0, 0, 44, 0);
          fr.two_step     = 1'b1;
          fr.ts_insert    = 1'b1;
          fr.corr_en      = 1'b0;
          fr.ins_expected = 1'b1;
        end else begin
          fr = build(0, 0, 3, 1'b0, 54, 0);
          fr.local_src = 1'b1;
          fr.in_port   = 0;
          fr.add_link  = 1'b0;
        end
        queue_frame(fr, longint'($urandom_range(2_000_000)));
      end
      wait_idle();
      eps_lead = 1'b0;
      check_counts(half == 0 ? "RR_EPS around the commit, largest latency" :
                               "RR_EPS around the commit, drawn latencies");
    end
    foreach (lead_count[d]) begin
      if (lead_count[d] == 0) begin
        $error("no commit %0d cycles after a write of RR_EPS", d);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("PASS: %0d frames", frames_checked);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  final begin
    if (errors != 0) begin
      $error("testbench failed");
    end
  end

endmodule
