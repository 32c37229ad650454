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
                                           input int eg_sub, input longint eg_rr);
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
  // Device under test
  // ===========================================================================

  port_cfg_t [NUM_BPORTS-1:0] port_cfg;
  eg_grant_t                  grant;
  logic                       sel_req;
  eg_word_t                   eg_word;
  desc_t                      eg_desc;
  logic                       eg_ready;
  logic                       local_ready;
  tx_beat_t                   tx_beat;
  logic                       tx_ready;
  tx_commit_t                 tx_commit;
  tx_stamp_t                  tx_stamp;
  host_ts_t                   host_ts;
  port_evt_t                  evt;

  zt_corr_lane #(
    .PORT (0)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_timebus     (timebus),
    .i_rr_step     (RR_STEP_W'(RR_STEP)),
    .i_port_cfg    (port_cfg),
    .i_grant       (grant),
    .o_sel_req     (sel_req),
    .i_eg_word     (eg_word),
    .i_eg_desc     (eg_desc),
    .o_eg_ready    (eg_ready),
    .i_local_word  ('0),
    .i_local_desc  ('0),
    .o_local_ready (local_ready),
    .o_tx_beat     (tx_beat),
    .i_tx_ready    (tx_ready),
    .i_tx_commit   (tx_commit),
    .i_tx_stamp    (tx_stamp),
    .o_host_ts     (host_ts),
    .o_evt         (evt)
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
    grant <= '{valid: 1'b1, local_src: 1'b0, tc: 3'd7};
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
    sent_q.push_back(f);
    if (f.ts_req) begin
      exp_host_ts.push_back(f.tag);
    end
    words = (f.len + 15) / 16;
    w = 0;
    forever begin
      eg_word.valid  <= 1'b1;
      eg_word.sof    <= (w == 0);
      eg_word.eof    <= (w == words - 1);
      eg_word.skip   <= 1'b0;
      eg_word.nbytes <= (w == words - 1) ? 5'(f.len - 16 * w) : 5'd16;
      eg_word.err    <= (w == words - 1) ? f.err : FERR_NONE;
      for (int b = 0; b < 16; b++) begin
        eg_word.data[8*b +: 8] <= (16 * w + b < f.len) ? f.data[16 * w + b] : 8'h00;
      end
      eg_desc <= (w == 0) ? desc_of(f) : '0;
      do @(posedge clk); while (!(eg_word.valid && eg_ready));
      w++;
      if (w == words) begin
        break;
      end
      if (w == f.stall_word) begin
        eg_word.valid <= 1'b0;
        repeat (f.stall_cycles) @(posedge clk);
      end else if (f.gap_max > 0 && (f.gap_min > 1 || $urandom_range(3) == 0)) begin
        gap = $urandom_range(f.gap_max, f.gap_min);
        eg_word.valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
    eg_word <= '0;
    eg_desc <= '0;
  endtask

  initial begin
    grant   = '0;
    eg_word = '0;
    eg_desc = '0;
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

  function automatic stamp_t stamp_of(longint unsigned sec, longint unsigned nf);
    stamp_t          s;
    longint unsigned add_nf;
    add_nf = longint'(PHY_LAT + (sfd_hi ? 8 : 0)) << 32;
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
    tx_commit <= '0;
    tx_stamp  <= '0;
    if (!rst_n) begin
      tx_ready  <= 1'b0;
      mac_state <= MAC_IDLE;
    end else begin
      case (mac_state)
        MAC_IDLE: begin
          if (ifg_left > 0) begin
            ifg_left <= ifg_left - 1;
          end else if (tx_beat.valid && tx_beat.sof) begin
            sfd_cycles = 3 + $urandom_range(2);
            sfd_hi     = 1'($urandom_range(1));
            tx_commit  <= '{valid: 1'b1, cycles: 3'(sfd_cycles), sfd_hi: sfd_hi};
            commit_count++;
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

  task automatic check_frame();
    tb_frame      f;
    frame_bytes_t expect_bytes;
    int           mismatch;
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
    bad = (f.err != FERR_NONE);
    event_msg = f.is_ptp && f.msg_type < 8;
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
    if (got_len != f.len) begin
      $error("frame %0d: length %0d, expected %0d", frames_checked, got_len, f.len);
      errors++;
      return;
    end
    void'(model_expect(f.data, expect_bytes, f.len, f.enc, f.l3, f.ptp_off, f.msg_len,
                       int'(corr), int'(f.add_link), int'(port_cfg[f.in_port].link_delay),
                       int'(bad), f.in_sec, f.in_ns, f.in_sub, f.in_rr, int'(mac_rc.sec[1:0]),
                       int'(mac_rc.ns), int'(mac_rc.sub), longint'(mac_rr)));
    mismatch = model_compare(expect_bytes, got, f.len,
                             (corr && f.enc == 2) ? f.ptp_off + f.msg_len : -1);
    if (mismatch >= 0) begin
      $error("frame %0d enc %0d: byte %0d is %02x, expected %02x", frames_checked, f.enc,
             mismatch, got[mismatch], expect_bytes[mismatch]);
      errors++;
    end
    if (model_fcs_good(got, f.len) == int'(bad)) begin
      $error("frame %0d: FCS state wrong", frames_checked);
      errors++;
    end
    if (f.enc == 2 && f.is_ptp && model_udp6_good(got, f.l3) == 0) begin
      $error("frame %0d: IPv6 UDP checksum broken", frames_checked);
      errors++;
    end
    exp_bad_fcs += bad;
    exp_corrected += corr;
    exp_uncorrected += event_msg && !corr;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      got_corrected   += evt.ptp_corrected;
      got_uncorrected += evt.ptp_uncorrected;
      got_bad_fcs     += evt.tx_bad_fcs;
      got_underrun    += evt.tx_underrun;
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
        got_bad_fcs != exp_bad_fcs || got_underrun != exp_underrun) begin
      $error("%s: counters corrected %0d/%0d uncorrected %0d/%0d bad_fcs %0d/%0d underrun %0d/%0d",
             name, got_corrected, exp_corrected, got_uncorrected, exp_uncorrected, got_bad_fcs,
             exp_bad_fcs, got_underrun, exp_underrun);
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
      port_cfg[p].link_delay = $urandom;
    end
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
