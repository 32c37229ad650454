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
                                            input longint eg_rr);
  import "DPI-C" function int model_fcs_good(input byte unsigned frame[], input int len);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int     PAIRS     = 40;
  localparam longint ADDEND_NF = (64'd16 << 32) | 64'h0000_5A5A;
  localparam longint RR_STEP   = 23;
  localparam longint SEC_NF    = 64'd4_294_967_296_000_000_000;
  localparam int     WATCHDOG  = 100_000;
  localparam int     SRC_DELAY = 4;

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
      bus_sec <= 64'd7;
      bus_nf  <= 64'd500_000_000 << 32;
      bus_rr  <= 64'h0000_0000_1000_0000;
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
    timebus             = '0;
    timebus.rc.sec      = bus_sec[SEC_W-1:0];
    timebus.rc.ns       = bus_nf[61:32];
    timebus.rc.frac     = bus_nf[31:0];
    timebus.tod.sec     = bus_sec[SEC_W-1:0];
    timebus.tod.ns      = bus_nf[61:32];
    timebus.tod.frac    = bus_nf[31:0];
    timebus.rr_acc      = bus_rr[RR_ACC_W-1:0];
    timebus.addend.ns   = ADDEND_NF[39:32];
    timebus.addend.frac = ADDEND_NF[31:0];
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
  // Frames
  // ===========================================================================

  typedef byte unsigned frame_bytes_t[FRAME_LEN];

  localparam logic [79:0] SOURCE = 80'h0011_22FF_FE33_4455_0001;

  int errors = 0;
  int checked = 0;

  // Minimum-size two-step Sync (n even) or its Follow_Up (n odd)
  function automatic void build(int n, output frame_bytes_t f, output desc_t d,
                                input longint unsigned now_ns);
    longint unsigned then_ns;
    bit              follow;
    follow = n[0];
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
    f[20] = follow ? 8'h00 : 8'h02;
    for (int i = 0; i < 10; i++) begin
      f[34 + i] = SOURCE[8*(9-i)+:8];
    end
    f[44] = 8'((n / 2) >> 8);
    f[45] = 8'(n / 2);
    model_finish(f, FRAME_LEN, 0, 14);

    then_ns = now_ns - 64'd1000 - 64'($urandom_range(5000));
    d = '0;
    d.in_port           = 4'd8;
    d.rc_sec            = 2'((then_ns / 64'd1_000_000_000) % 4);
    d.rc_ns             = NS_W'(then_ns % 64'd1_000_000_000);
    d.rc_sub            = SUB_W'($urandom);
    d.rr_acc            = RR_ACC_W'({$urandom, $urandom});
    d.ptp.is_ptp        = 1'b1;
    d.ptp.supported     = 1'b1;
    d.ptp.enc           = ENC_L2;
    d.ptp.ptp_off       = 7'd14;
    d.ptp.msg_type      = follow ? PTP_FOLLOW_UP : PTP_SYNC;
    d.ptp.two_step_flag = !follow;
    d.ptp.msg_len       = 11'd44;
    d.ptp.ts_insert     = !follow;
    d.ptp.ts_lookup     = follow;
    d.ptp.mode.two_step = 1'b1;
    d.key               = '{is_dreq: 1'b0, domain: 8'd0, port_id: SOURCE, seq_id: 16'(n / 2)};
  endfunction

  // ===========================================================================
  // Sources, one per port, sending Sync and Follow_Up pairs back to back
  // ===========================================================================

  desc_t  sent_desc[NUM_PORTS][$];
  int     sent_n[NUM_PORTS][$];
  longint sent_old[NUM_PORTS][$];
  int     left[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_src
    initial begin
      frame_bytes_t f;
      desc_t        d;
      eg_word[p] = '0;
      eg_desc[p] = '0;
      grant[p]   = '0;
      left[p]    = 2 * PAIRS;
      wait (rst_n);
      for (int n = 0; n < 2 * PAIRS; n++) begin
        @(posedge clk);
        while (!sel_req[p]) @(posedge clk);
        grant[p] <= '{valid: 1'b1, local_src: 1'b0, tc: 3'd7, max_sdu: '0};
        @(posedge clk);
        grant[p] <= '0;
        repeat (SRC_DELAY) @(posedge clk);
        build(n, f, d, bus_sec * 64'd1_000_000_000 + (bus_nf >> 32));
        sent_desc[p].push_back(d);
        sent_n[p].push_back(n);
        if (n % 2 == 1) begin
          automatic longint v = 0;
          for (int i = 0; i < 8; i++) begin
            v = (v << 8) | longint'(f[22 + i]);
          end
          sent_old[p].push_back(v);
        end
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
          eg_desc[p] <= (w == 0) ? d : '0;
          do @(posedge clk); while (!(eg_word[p].valid && eg_ready[p]));
        end
        eg_word[p] <= '0;
        eg_desc[p] <= '0;
        left[p]--;
      end
    end
  end

  // ===========================================================================
  // MACs
  // ===========================================================================

  int           starved[NUM_PORTS];
  int           frames_out[NUM_PORTS];
  longint       insert_value[NUM_PORTS][int];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mac
    int           state = 0;
    int           ifg_left = 0;
    int           pre_left = 0;
    int           sfd_left = 0;
    int           got_len = 0;
    frame_bytes_t got;
    stamp_t       mac_rc;
    longint       mac_rr;

    always @(posedge clk) begin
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
          end else if (frames_out[p] > 0 && left[p] + sent_desc[p].size() != 0) begin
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
            mac_rc.sec = bus_sec[SEC_W-1:0];
            mac_rc.ns  = bus_nf[61:32];
            mac_rc.sub = bus_nf[31:16];
            mac_rr     = longint'(bus_rr);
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
            check(p, got, got_len, mac_rc, mac_rr);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(int p, frame_bytes_t got, int len, stamp_t rc, longint rr);
    desc_t  d;
    int     n;
    longint old;
    longint now;
    longint want;
    if (sent_desc[p].size() == 0) begin
      $error("port %0d: frame out with none sent", p);
      errors++;
      return;
    end
    d = sent_desc[p].pop_front();
    n = sent_n[p].pop_front();
    checked++;
    if (len != FRAME_LEN || model_fcs_good(got, len) == 0) begin
      $error("port %0d frame %0d: length %0d or FCS wrong", p, n, len);
      errors++;
      return;
    end
    old = 0;
    for (int i = 0; i < 8; i++) begin
      old = (old << 8) | longint'(got[22 + i]);
    end
    if (n % 2 == 0) begin
      insert_value[p][n / 2] = model_add(0, 0, int'(d.rc_sec), int'(d.rc_ns), int'(d.rc_sub),
                                         longint'(d.rr_acc), int'(rc.sec[1:0]), int'(rc.ns),
                                         int'(rc.sub), rr);
    end else begin
      now  = old;
      want = sent_old[p].pop_front() + insert_value[p][n / 2];
      if (now != want) begin
        $error("port %0d Follow_Up %0d: correctionField %0h, expected %0h", p, n / 2, now, want);
        errors++;
      end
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
                   left[p], sent_desc[p].size());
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

    quiet = 0;
    while (quiet < 50) begin
      automatic bit busy = 0;
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        busy |= left[p] != 0 || sent_desc[p].size() != 0;
      end
      quiet = busy ? 0 : quiet + 1;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (starved[p] != 0) begin
        $error("port %0d: the MAC waited %0d cycles for a frame", p, starved[p]);
        errors++;
      end
    end
    if (ts_miss != 0 || set_full != 0 || checked != NUM_PORTS * 2 * PAIRS) begin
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
