// =============================================================================
// tb_corr.sv : eight lanes and the two-step table at line rate
// =============================================================================

`timescale 1ns / 1ps

module tb_corr;

  import zt_pkg::*;
  import zt_corr_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  localparam int FRAME_LEN = 64;

  import "DPI-C" function void model_finish(inout byte unsigned frame[], input int len,
                                            input int enc, input int l3);
  import "DPI-C" function longint model_add(input int add_link, input int link_delay,
                                            input int in_sec, input int in_ns, input int in_sub,
                                            input longint in_rr, input int eg_sec,
                                            input int eg_ns, input int eg_sub,
                                            input longint eg_rr, input int tx_lat,
                                            input int tx_eps);
  import "DPI-C" function longint model_phy_term(input int lat, input int eps);
  import "DPI-C" function int model_fcs_good(input byte unsigned frame[], input int len);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int     PAIRS     = 40;
  localparam int     PHASES    = 9;
  localparam longint ADDEND_NF = (64'd16 << 32) | 64'h0000_5A5A;
  localparam longint SEC_NF    = 64'd4_294_967_296_000_000_000;
  localparam longint SUB_PER_S = 64'd65_536_000_000_000;
  localparam int     WATCHDOG  = 400_000;
  localparam int     SRC_DELAY = 4;

  // RR_EPS is in units of 2^-41, and RR_ACC keeps 57 bits below 2^-16 ns
  localparam int     EPS_SHIFT = 41;
  localparam int     RR_LOW_W  = 57;

  // Ingress stamps are taken up to 375 cycles back. A phase with a new
  // RR_EPS waits out that history.
  localparam int     HISTORY   = 1024;
  localparam int     BACK_MIN  = 63;
  localparam int     BACK_MAX  = 375;
  localparam int     SETTLE    = 400;

  // The value may stray from the residence times RR by the floors of RR_ACC
  // at both ends, of the two PHY terms and of the product here, by the RR_ACC
  // step carried over the 3 cycles to the SFD and by the unit of the egress
  // stamp, 9 units of 2^-16 ns in all. The bound is checked in the phases
  // that hold RR_EPS.
  localparam longint SPEC_TOL  = 9;

  // ===========================================================================
  // Clock, reset and time bus
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #8 clk = ~clk;

  // RR_ACC advances by the addend times RR_EPS, held exactly in 2^-73 ns
  longint unsigned     bus_sec;
  longint unsigned     bus_nf;
  logic signed [127:0] rr_exact;
  logic [RR_ACC_W-1:0] bus_rr;
  logic [EPS_W-1:0]    rr_eps;
  timebus_t            timebus;
  longint              cycle = 0;

  assign bus_rr = rr_exact[RR_LOW_W+:RR_ACC_W];

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bus_sec  <= 64'd7;
      bus_nf   <= 64'd500_000_000 << 32;
      rr_exact <= 128'h1000_0000 << RR_LOW_W;
    end else begin
      if (bus_nf + ADDEND_NF >= SEC_NF) begin
        bus_nf  <= bus_nf + ADDEND_NF - SEC_NF;
        bus_sec <= bus_sec + 1;
      end else begin
        bus_nf <= bus_nf + ADDEND_NF;
      end
      rr_exact <= rr_exact + 128'(ADDEND_NF) * 128'(signed'(rr_eps));
    end
  end

  always_comb begin
    timebus             = '0;
    timebus.rc.sec      = bus_sec[SEC_W-1:0];
    timebus.rc.ns       = bus_nf[61:32];
    timebus.rc.frac     = bus_nf[31:0];
    timebus.tod.sec     = bus_sec[SEC_W-1:0];
    timebus.tod.ns      = bus_nf[61:32];
    timebus.tod.frac    = bus_nf[31:0];
    timebus.rr_acc      = bus_rr;
    timebus.addend.ns   = ADDEND_NF[39:32];
    timebus.addend.frac = ADDEND_NF[31:0];
  end

  // Counter values and RR_EPS of the past cycles, for the ingress pins
  longint unsigned     hist_sec[HISTORY];
  longint unsigned     hist_nf[HISTORY];
  logic [RR_ACC_W-1:0] hist_rr[HISTORY];
  logic [EPS_W-1:0]    hist_eps[HISTORY];

  always @(posedge clk) begin
    hist_sec[cycle % HISTORY] = bus_sec;
    hist_nf[cycle % HISTORY]  = bus_nf;
    hist_rr[cycle % HISTORY]  = bus_rr;
    hist_eps[cycle % HISTORY] = rr_eps;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  port_cfg_t   [NUM_BPORTS-1:0] port_cfg;
  tc_cfg_t                      tc_cfg;
  eg_grant_t   [NUM_PORTS-1:0]  grant;
  logic        [NUM_PORTS-1:0]  sel_req;
  eg_word_t    [NUM_PORTS-1:0]  eg_word;
  desc_t       [NUM_PORTS-1:0]  eg_desc;
  logic        [NUM_PORTS-1:0]  eg_ready;
  logic        [NUM_PORTS-1:0]  local_ready;
  tx_beat_t    [NUM_PORTS-1:0]  tx_beat;
  logic        [NUM_PORTS-1:0]  tx_ready;
  tx_commit_t  [NUM_PORTS-1:0]  tx_commit;
  tx_stamp_t   [NUM_PORTS-1:0]  tx_stamp;
  host_ts_t    [NUM_PORTS-1:0]  host_ts;
  tx_stamp_t   [NUM_PORTS-1:0]  local_stamp;
  ts_lkp_req_t [NUM_BPORTS-1:0] ts_lkp_req;
  ts_lkp_rsp_t [NUM_BPORTS-1:0] ts_lkp_rsp;
  reg_req_t                     reg_req;
  reg_rsp_t                     reg_rsp;
  logic                         irq;
  port_evt_t   [NUM_PORTS-1:0]  evt;
  class_evt_t  [NUM_PORTS-1:0]  class_evt;
  glob_evt_t                    glob_evt;

  zt_corr dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_timebus     (timebus),
    .i_rr_eps      (rr_eps),
    .i_port_cfg    (port_cfg),
    .i_tc_cfg      (tc_cfg),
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
    .o_local_stamp (local_stamp),
    .i_ts_lkp_req  (ts_lkp_req),
    .o_ts_lkp_rsp  (ts_lkp_rsp),
    .i_reg_req     (reg_req),
    .o_reg_rsp     (reg_rsp),
    .o_irq         (irq),
    .o_evt         (evt),
    .o_class_evt   (class_evt),
    .o_glob_evt    (glob_evt)
  );

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Two-step phases send Sync and Follow_Up pairs, one-step phases Syncs alone.
  // Drawn phases draw RR_EPS, and every latency that the plan leaves at 0. In
  // the moving phases RR_EPS takes a new drawn value every 1 to 30 cycles.
  typedef struct packed {
    bit one_step;
    bit host_only;
    bit drawn;
    bit moving;
    int eps;
    int lat;
  } phase_t;

  localparam phase_t PLAN[PHASES] = '{
    '{one_step: 1'b0, host_only: 1'b1, drawn: 1'b0, moving: 1'b0, eps: 0, lat: 0},
    '{one_step: 1'b1, host_only: 1'b0, drawn: 1'b0, moving: 1'b0, eps: 32'h7FFF_FFFF, lat: 16'hFFFF},
    '{one_step: 1'b0, host_only: 1'b0, drawn: 1'b0, moving: 1'b0, eps: 32'h7FFF_FFFF, lat: 16'hFFFF},
    '{one_step: 1'b1, host_only: 1'b0, drawn: 1'b0, moving: 1'b0, eps: 32'h8000_0001, lat: 16'hFFFF},
    '{one_step: 1'b0, host_only: 1'b0, drawn: 1'b0, moving: 1'b0, eps: 32'h8000_0001, lat: 16'hFFFF},
    '{one_step: 1'b1, host_only: 1'b0, drawn: 1'b1, moving: 1'b0, eps: 0, lat: 0},
    '{one_step: 1'b0, host_only: 1'b0, drawn: 1'b1, moving: 1'b0, eps: 0, lat: 0},
    '{one_step: 1'b1, host_only: 1'b0, drawn: 1'b1, moving: 1'b1, eps: 0, lat: 0},
    '{one_step: 1'b0, host_only: 1'b0, drawn: 1'b1, moving: 1'b1, eps: 0, lat: 16'hFFFF}
  };

  int                         phase = 0;
  bit                         one_step = 1'b0;
  bit                         host_only = 1'b1;
  bit                         moving = 1'b0;
  int                         eps_hold = 0;
  int                         eps_wait = 0;

  always @(posedge clk) begin
    if (!moving) begin
      rr_eps <= EPS_W'(eps_hold);
    end else if (eps_wait > 0) begin
      eps_wait--;
    end else begin
      rr_eps   <= EPS_W'($urandom);
      eps_wait = $urandom_range(29);
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  typedef byte unsigned frame_bytes_t[FRAME_LEN];

  localparam logic [79:0] SOURCE = 80'h0011_22FF_FE33_4455_0001;

  typedef struct {
    desc_t           desc;
    int              n;
    int              seq;
    bit              one_step;
    longint          old_corr;
    longint unsigned in_sec;
    int              rx_lat;
  } sent_t;

  int errors = 0;
  int checked = 0;

  // Minimum-size Sync, or in two-step mode a Sync (n even) or its Follow_Up
  // (n odd). The ingress pin is a past cycle. As the receive MAC gives them,
  // the RC stamp is RX_PHY_LAT before it and RR_ACC is less RX_PHY_LAT times
  // the RR_EPS of that cycle. The host has no receive PHY.
  function automatic void build(int n, int seq, int in_port, output frame_bytes_t f,
                                output sent_t rec);
    bit              follow;
    int              k;
    longint unsigned sec;
    longint unsigned nf;
    longint unsigned lat_nf;
    desc_t           d;
    follow = n[0] && !one_step;
    for (int i = 0; i < FRAME_LEN; i++) begin
      f[i] = 8'($urandom);
    end
    f[0] = 8'h01;
    f[1] = 8'h1B;
    f[2] = 8'h19;
    f[12] = 8'h88;
    f[13] = 8'hF7;
    f[14] = follow ? 8'h08 : 8'h00;
    f[15] = 8'h02;
    f[16] = 8'h00;
    f[17] = 8'd44;
    f[18] = 8'h00;
    f[20] = (follow || one_step) ? 8'h00 : 8'h02;
    for (int i = 0; i < 10; i++) begin
      f[34 + i] = SOURCE[8*(9-i)+:8];
    end
    f[44] = 8'(seq >> 8);
    f[45] = 8'(seq);
    model_finish(f, FRAME_LEN, 0, 14);

    rec.rx_lat = (in_port < NUM_PORTS) ? int'(port_cfg[in_port].rx_phy_lat) : 0;
    k = int'((cycle - longint'($urandom_range(BACK_MAX, BACK_MIN))) % HISTORY);
    sec = hist_sec[k];
    nf = hist_nf[k];
    lat_nf = longint'(rec.rx_lat) << 32;
    if (nf < lat_nf) begin
      nf  = nf + SEC_NF - lat_nf;
      sec = sec - 1;
    end else begin
      nf = nf - lat_nf;
    end

    d = '0;
    d.in_port           = PORT_W'(in_port);
    d.rc_sec            = sec[1:0];
    d.rc_ns             = nf[61:32];
    d.rc_sub            = nf[31:16];
    d.rr_acc            = hist_rr[k] - RR_ACC_W'(model_phy_term(rec.rx_lat, int'(hist_eps[k])));
    d.ptp.is_ptp        = 1'b1;
    d.ptp.supported     = 1'b1;
    d.ptp.enc           = ENC_L2;
    d.ptp.ptp_off       = 7'd14;
    d.ptp.msg_type      = follow ? PTP_FOLLOW_UP : PTP_SYNC;
    d.ptp.two_step_flag = !follow && !one_step;
    d.ptp.msg_len       = 11'd44;
    d.ptp.corr_en       = one_step;
    d.ptp.ts_insert     = !follow && !one_step;
    d.ptp.ts_lookup     = follow;
    d.ptp.mode.two_step = !one_step;
    d.key               = '{is_dreq: 1'b0, domain: 8'd0, port_id: SOURCE, seq_id: 16'(seq)};

    rec.desc     = d;
    rec.n        = n;
    rec.seq      = seq;
    rec.one_step = one_step;
    rec.in_sec   = sec;
    rec.old_corr = 0;
    for (int i = 0; i < 8; i++) begin
      rec.old_corr = (rec.old_corr << 8) | longint'(f[22 + i]);
    end
  endfunction

  // ===========================================================================
  // Sources, one per port, sending frames back to back
  // ===========================================================================

  sent_t sent_q[NUM_PORTS][$];
  int    left[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_src
    initial begin
      frame_bytes_t f;
      sent_t        rec;
      int           n;
      int           in_port;
      eg_word[p] = '0;
      eg_desc[p] = '0;
      grant[p]   = '0;
      left[p]    = 0;
      wait (rst_n);
      forever begin
        @(posedge clk);
        if (left[p] != 0) begin
          while (!sel_req[p]) @(posedge clk);
          grant[p] <= '{valid: 1'b1, local_src: 1'b0, tc: 3'd7, max_sdu: '0};
          @(posedge clk);
          grant[p] <= '0;
          repeat (SRC_DELAY) @(posedge clk);
          n = 2 * PAIRS - left[p];
          in_port = host_only ? HOST_PORT : $urandom_range(NUM_BPORTS - 1);
          build(n, phase * 2 * PAIRS + n / 2, in_port, f, rec);
          sent_q[p].push_back(rec);
          for (int w = 0; w < FRAME_LEN / 16; w++) begin
            eg_word[p].valid  <= 1'b1;
            eg_word[p].sof    <= (w == 0);
            eg_word[p].eof    <= (w == FRAME_LEN / 16 - 1);
            eg_word[p].skip   <= 1'b0;
            eg_word[p].nbytes <= 5'd16;
            eg_word[p].err    <= FERR_NONE;
            for (int b = 0; b < 16; b++) begin
              eg_word[p].data[8*b+:8] <= f[16*w+b];
            end
            eg_desc[p] <= (w == 0) ? rec.desc : '0;
            do @(posedge clk); while (!(eg_word[p].valid && eg_ready[p]));
          end
          eg_word[p] <= '0;
          eg_desc[p] <= '0;
          left[p]--;
        end
      end
    end
  end

  // ===========================================================================
  // MACs
  // ===========================================================================

  // The egress stamp is TX_PHY_LAT after the SFD leaves. The lane carries
  // RR_ACC from the commit to the SFD by the step of the cycle before, and
  // the exact model is given RR_ACC taken that way, with the RR_EPS in force
  // in the commit cycle.
  int starved[NUM_PORTS];
  int frames_out[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mac
    int                  state = 0;
    int                  ifg_left = 0;
    int                  pre_left = 0;
    int                  sfd_left = 0;
    int                  got_len = 0;
    frame_bytes_t        got;
    stamp_t              mac_rc;
    longint unsigned     mac_sec;
    longint unsigned     mac_nf;
    logic [RR_ACC_W-1:0] mac_rr;
    logic [EPS_W-1:0]    mac_eps;

    always @(posedge clk) begin
      if (tx_commit[p].valid) begin
        mac_eps = rr_eps;
      end
      tx_commit[p] <= '0;
      tx_stamp[p]  <= '0;
      if (!rst_n) begin
        tx_ready[p] <= 1'b0;
        state = 0;
      end else begin
        if (state == 0) begin
          if (ifg_left > 0) begin
            ifg_left--;
          end else if (tx_beat[p].valid && tx_beat[p].sof) begin
            tx_commit[p] <= '{valid: 1'b1, cycles: 3'd3, sfd_hi: 1'b0};
            state    = 1;
            pre_left = 0;
            sfd_left = 6;
            got_len  = 0;
          end else if (frames_out[p] > 0 && left[p] + sent_q[p].size() != 0) begin
            starved[p]++;
          end
        end else if (state == 1) begin
          pre_left++;
          if (pre_left == 1) begin
            tx_ready[p] <= 1'b1;
            state = 2;
          end
        end

        if (sfd_left > 0) begin
          sfd_left--;
          if (sfd_left == 1) begin
            mac_sec = bus_sec;
            mac_nf  = bus_nf + (longint'(port_cfg[p].tx_phy_lat) << 32);
            if (mac_nf >= SEC_NF) begin
              mac_nf  = mac_nf - SEC_NF;
              mac_sec = mac_sec + 1;
            end
            mac_rc.sec = mac_sec[SEC_W-1:0];
            mac_rc.ns  = mac_nf[61:32];
            mac_rc.sub = mac_nf[31:16];
            mac_rr     = hist_rr[(cycle - 3) % HISTORY] +
                         3 * (hist_rr[(cycle - 4) % HISTORY] - hist_rr[(cycle - 5) % HISTORY]);
          end
          if (sfd_left == 0) begin
            tx_stamp[p] <= '{valid: 1'b1, rc: mac_rc, tod: mac_rc};
          end
        end

        if (state == 2 && tx_ready[p]) begin
          got[got_len]     = tx_beat[p].data[7:0];
          got[got_len + 1] = tx_beat[p].data[15:8];
          got_len += 2;
          if (tx_beat[p].eof) begin
            tx_ready[p] <= 1'b0;
            state = 0;
            ifg_left = 6;
            frames_out[p]++;
            check(p, got, got_len, mac_sec, mac_rc, mac_rr, mac_eps);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Each value is checked exactly against the model, and while RR_EPS holds
  // also within SPEC_TOL against the residence between the two stamps times
  // RR = 1 + RR_EPS x 2^-41. A moving RR_EPS has no such closed form, so the
  // moving phases check against the model alone.
  longint insert_exact[NUM_PORTS][int];
  longint insert_spec[NUM_PORTS][int];
  longint worst = 0;

  function automatic longint spec_value(sent_t rec, longint unsigned eg_sec, stamp_t eg);
    longint              residence;
    logic signed [127:0] scaled;
    residence = longint'(eg_sec - rec.in_sec) * longint'(SUB_PER_S) +
                ((longint'(eg.ns) << 16) | longint'(eg.sub)) -
                ((longint'(rec.desc.rc_ns) << 16) | longint'(rec.desc.rc_sub));
    scaled = (128'(residence) * 128'(eps_hold)) >>> EPS_SHIFT;
    return residence + longint'(scaled);
  endfunction

  function automatic void compare(int p, sent_t rec, longint got, longint exact, longint spec);
    longint dev;
    dev = got - spec;
    if (dev < 0) begin
      dev = -dev;
    end
    if (dev > worst) begin
      worst = dev;
    end
    if (got != exact || (!moving && dev > SPEC_TOL)) begin
      $error("port %0d in %0d seq %0d: added %0d, model %0d, residence times RR %0d", p,
             rec.desc.in_port, rec.seq, got, exact, spec);
      errors++;
    end
  endfunction

  function automatic void check(int p, frame_bytes_t got, int len, longint unsigned eg_sec,
                                stamp_t eg, logic [RR_ACC_W-1:0] eg_rr, logic [EPS_W-1:0] eg_eps);
    sent_t  rec;
    longint now;
    longint exact;
    longint spec;
    if (sent_q[p].size() == 0) begin
      $error("port %0d: frame out with none sent", p);
      errors++;
      return;
    end
    rec = sent_q[p].pop_front();
    checked++;
    if (len != FRAME_LEN || model_fcs_good(got, len) == 0) begin
      $error("port %0d frame %0d: length %0d or FCS wrong", p, rec.n, len);
      errors++;
      return;
    end
    now = 0;
    for (int i = 0; i < 8; i++) begin
      now = (now << 8) | longint'(got[22 + i]);
    end
    if (rec.one_step || rec.n % 2 == 0) begin
      exact = model_add(0, 0, int'(rec.desc.rc_sec), int'(rec.desc.rc_ns), int'(rec.desc.rc_sub),
                        longint'(rec.desc.rr_acc), int'(eg.sec[1:0]), int'(eg.ns), int'(eg.sub),
                        longint'(eg_rr), int'(port_cfg[p].tx_phy_lat), int'(eg_eps));
      spec = spec_value(rec, eg_sec, eg);
    end
    if (rec.one_step) begin
      compare(p, rec, now - rec.old_corr, exact, spec);
    end else if (rec.n % 2 == 0) begin
      insert_exact[p][rec.seq] = exact;
      insert_spec[p][rec.seq]  = spec;
    end else if (!insert_exact[p].exists(rec.seq)) begin
      $error("port %0d Follow_Up %0d: no Sync", p, rec.seq);
      errors++;
    end else begin
      compare(p, rec, now - rec.old_corr, insert_exact[p][rec.seq], insert_spec[p][rec.seq]);
    end
  endfunction

  int ts_miss = 0;
  int set_full = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        ts_miss += evt[p].ts_miss;
      end
      set_full += glob_evt.ts_set_full;
      if (cycle > WATCHDOG) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          $display("port %0d: %0d frames out, %0d left to send, %0d in flight", p, frames_out[p],
                   left[p], sent_q[p].size());
        end
        $error("watchdog");
        errors++;
        $finish;
      end
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    int quiet;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    port_cfg = '0;
    tc_cfg   = '0;
    tc_cfg.mode.two_step = 1'b1;
    reg_req  = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      ts_lkp_req[p] = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int ph = 0; ph < PHASES; ph++) begin
      // Settings, then the history and the terms settle
      eps_hold  = PLAN[ph].drawn ? int'($urandom) : PLAN[ph].eps;
      one_step  = PLAN[ph].one_step;
      host_only = PLAN[ph].host_only;
      moving    = PLAN[ph].moving;
      for (int p = 0; p < NUM_BPORTS; p++) begin
        port_cfg[p].rx_phy_lat = 16'(PLAN[ph].lat != 0 ? PLAN[ph].lat :
                                     PLAN[ph].drawn ? $urandom : 0);
        port_cfg[p].tx_phy_lat = 16'(PLAN[ph].lat != 0 ? PLAN[ph].lat :
                                     PLAN[ph].drawn ? $urandom : 0);
      end
      repeat (SETTLE) @(posedge clk);

      phase = ph;
      worst = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        frames_out[p] = 0;
        left[p]       = 2 * PAIRS;
      end
      quiet = 0;
      while (quiet < 50) begin
        automatic bit busy = 0;
        @(posedge clk);
        for (int p = 0; p < NUM_PORTS; p++) begin
          busy |= left[p] != 0 || sent_q[p].size() != 0;
        end
        quiet = busy ? 0 : quiet + 1;
      end
      if (moving) begin
        $display("phase %0d, %s, RR_EPS moving: %0d frames checked, %0d errors", ph,
                 one_step ? "one-step" : "two-step", checked, errors);
      end else begin
        $display("phase %0d, %s, RR_EPS %08h: %0d frames checked, largest deviation %0d, %0d errors",
                 ph, one_step ? "one-step" : "two-step", eps_hold, checked, worst, errors);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (starved[p] != 0) begin
        $error("port %0d: the MAC waited %0d cycles for a frame", p, starved[p]);
        errors++;
      end
    end
    if (ts_miss != 0 || set_full != 0 || checked != PHASES * NUM_PORTS * 2 * PAIRS) begin
      $error("%0d frames checked, %0d misses, %0d refused inserts", checked, ts_miss, set_full);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: %0d frames on %0d ports", checked, NUM_PORTS);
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
