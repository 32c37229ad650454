// =============================================================================
// tb_chain.sv : two switches between grandmaster and slave
// =============================================================================

module tb_chain;

  timeunit 1ps;
  timeprecision 1fs;

  import zt_pkg::HTX_USER_W;
  import zt_pkg::HRX_USER_W;
  import zt_tb_pkg::*;
  import zt_tb_gm_pkg::*;
  import zt_tb_peer_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int      SWITCHES   = 2;
  localparam int      GM_PORT    = 0;
  localparam int      SLAVE_PORT = 1;
  localparam int      BG_A_PORT  = 2;
  localparam int      BG_B_PORT  = 3;
  localparam int      LINK_A     = 7;
  localparam int      LINK_B     = 6;
  localparam realtime LINK_PS    = 95000.0;

  localparam real     OFFSET_LIMIT_NS = 40.0;
  localparam real     SHIFT_LIMIT_NS  = 8.0;

  // Phases of a run
  localparam int      PHASES       = 4;
  localparam int      PHASE_LOCK   = 0;
  localparam int      PHASE_IDLE   = 1;
  localparam int      PHASE_SETTLE = 2;
  localparam int      PHASE_LOAD   = 3;

  // Core clocks of the two switches against the grandmaster
  localparam real     SW_PPM [SWITCHES] = '{63.0, -81.0};

  localparam int TC_P2P          = 1;
  localparam int TC_TWO_STEP     = 2;
  localparam int TC_RR_AUTO_BIT  = 4;

  localparam int SV_CTRL         = 'h4000;
  localparam int SV_STATUS       = 'h4008;
  localparam int SV_KP           = 'h4014;
  localparam int SV_KI           = 'h4018;
  localparam int SV_SLEW_MAX     = 'h401C;
  localparam int SV_ADJUST       = 'h4034;
  localparam int SV_SYNC_COUNT   = 'h4054;
  localparam int PD_SRC_MAC_LO   = 'h3004;
  localparam int PD_SRC_MAC_HI   = 'h3008;
  localparam int PD_RR_WINDOW    = 'h300C;
  localparam int PD_PORT         = 'h3100;
  localparam int TOD_SET_NS      = 'h0118;
  localparam int TOD_SET_SEC_LO  = 'h011C;
  localparam int TOD_SET_SEC_HI  = 'h0120;
  localparam int TOD_TIME_CMD    = 'h0124;

  // ===========================================================================
  // Clocks and DUT signals
  // ===========================================================================

  logic [SWITCHES-1:0]                  clk = '0;
  logic                                 rst_n = 1'b0;
  wire  [SWITCHES-1:0][7:0]             rx_clk;
  wire  [SWITCHES-1:0][7:0]             rx_rst_n;
  wire  [SWITCHES-1:0][7:0][15:0]       rx_data;
  wire  [SWITCHES-1:0][7:0][1:0]        rx_dv;
  wire  [SWITCHES-1:0][7:0][1:0]        rx_er;
  wire  [SWITCHES-1:0][7:0][15:0]       tx_data;
  wire  [SWITCHES-1:0][7:0][1:0]        tx_en;
  wire  [SWITCHES-1:0][7:0][1:0]        tx_er;
  logic [SWITCHES-1:0]                  psel;
  logic [SWITCHES-1:0]                  penable;
  logic [SWITCHES-1:0]                  pwrite;
  logic [SWITCHES-1:0][15:0]            paddr;
  logic [SWITCHES-1:0][31:0]            pwdata;
  logic [SWITCHES-1:0]                  pready;
  logic [SWITCHES-1:0][31:0]            prdata;
  logic [SWITCHES-1:0]                  pslverr;
  logic [SWITCHES-1:0]                  htx_tready;
  logic [SWITCHES-1:0]                  hrx_tvalid;
  logic [SWITCHES-1:0][31:0]            hrx_tdata;
  logic [SWITCHES-1:0][3:0]             hrx_tkeep;
  logic [SWITCHES-1:0]                  hrx_tlast;
  logic [SWITCHES-1:0][HRX_USER_W-1:0]  hrx_tuser;
  logic [SWITCHES-1:0]                  pps;
  logic [SWITCHES-1:0]                  irq;

  always #(CYCLE_PS * (1.0 + SW_PPM[0] * 1.0e-6) / 2.0) clk[0] = ~clk[0];
  always #(CYCLE_PS * (1.0 + SW_PPM[1] * 1.0e-6) / 2.0) clk[1] = ~clk[1];

  longint unsigned cycle;

  always @(posedge clk[0])
    cycle <= cycle + 1;

  for (genvar s = 0; s < SWITCHES; s++) begin : g_sw
    zt_top u_dut (
      .i_clk        (clk[s]),
      .i_rst_n      (rst_n),
      .i_rx_clk     (rx_clk[s]),
      .i_rx_rst_n   (rx_rst_n[s]),
      .i_rx_data    (rx_data[s]),
      .i_rx_dv      (rx_dv[s]),
      .i_rx_er      (rx_er[s]),
      .o_tx_data    (tx_data[s]),
      .o_tx_en      (tx_en[s]),
      .o_tx_er      (tx_er[s]),
      .i_psel       (psel[s]),
      .i_penable    (penable[s]),
      .i_pwrite     (pwrite[s]),
      .i_paddr      (paddr[s]),
      .i_pwdata     (pwdata[s]),
      .i_pstrb      (4'hF),
      .i_pprot      (3'b000),
      .o_pready     (pready[s]),
      .o_prdata     (prdata[s]),
      .o_pslverr    (pslverr[s]),
      .i_htx_tvalid (1'b0),
      .o_htx_tready (htx_tready[s]),
      .i_htx_tdata  (32'h0),
      .i_htx_tkeep  (4'h0),
      .i_htx_tlast  (1'b0),
      .i_htx_tuser  ('0),
      .o_hrx_tvalid (hrx_tvalid[s]),
      .i_hrx_tready (1'b1),
      .o_hrx_tdata  (hrx_tdata[s]),
      .o_hrx_tkeep  (hrx_tkeep[s]),
      .o_hrx_tlast  (hrx_tlast[s]),
      .o_hrx_tuser  (hrx_tuser[s]),
      .o_pps        (pps[s]),
      .i_capture    (2'b00),
      .o_irq        (irq[s])
    );
  end

  // ===========================================================================
  // Edge ports: grandmaster and background A on switch 0, slave and
  // background B on switch 1, through the testbench PHY models
  // ===========================================================================

  zt_tb_phy #(.PORT(GM_PORT)) u_phy_gm (
    .i_clk      (clk[0]),
    .i_rst_n    (rst_n),
    .o_rx_clk   (rx_clk[0][GM_PORT]),
    .o_rx_rst_n (rx_rst_n[0][GM_PORT]),
    .o_rx_data  (rx_data[0][GM_PORT]),
    .o_rx_dv    (rx_dv[0][GM_PORT]),
    .o_rx_er    (rx_er[0][GM_PORT]),
    .i_tx_data  (tx_data[0][GM_PORT]),
    .i_tx_en    (tx_en[0][GM_PORT]),
    .i_tx_er    (tx_er[0][GM_PORT])
  );

  zt_tb_phy #(.PORT(BG_A_PORT)) u_phy_bg_a (
    .i_clk      (clk[0]),
    .i_rst_n    (rst_n),
    .o_rx_clk   (rx_clk[0][BG_A_PORT]),
    .o_rx_rst_n (rx_rst_n[0][BG_A_PORT]),
    .o_rx_data  (rx_data[0][BG_A_PORT]),
    .o_rx_dv    (rx_dv[0][BG_A_PORT]),
    .o_rx_er    (rx_er[0][BG_A_PORT]),
    .i_tx_data  (tx_data[0][BG_A_PORT]),
    .i_tx_en    (tx_en[0][BG_A_PORT]),
    .i_tx_er    (tx_er[0][BG_A_PORT])
  );

  zt_tb_phy #(.PORT(SLAVE_PORT)) u_phy_slave (
    .i_clk      (clk[1]),
    .i_rst_n    (rst_n),
    .o_rx_clk   (rx_clk[1][SLAVE_PORT]),
    .o_rx_rst_n (rx_rst_n[1][SLAVE_PORT]),
    .o_rx_data  (rx_data[1][SLAVE_PORT]),
    .o_rx_dv    (rx_dv[1][SLAVE_PORT]),
    .o_rx_er    (rx_er[1][SLAVE_PORT]),
    .i_tx_data  (tx_data[1][SLAVE_PORT]),
    .i_tx_en    (tx_en[1][SLAVE_PORT]),
    .i_tx_er    (tx_er[1][SLAVE_PORT])
  );

  zt_tb_phy #(.PORT(BG_B_PORT)) u_phy_bg_b (
    .i_clk      (clk[1]),
    .i_rst_n    (rst_n),
    .o_rx_clk   (rx_clk[1][BG_B_PORT]),
    .o_rx_rst_n (rx_rst_n[1][BG_B_PORT]),
    .o_rx_data  (rx_data[1][BG_B_PORT]),
    .o_rx_dv    (rx_dv[1][BG_B_PORT]),
    .o_rx_er    (rx_er[1][BG_B_PORT]),
    .i_tx_data  (tx_data[1][BG_B_PORT]),
    .i_tx_en    (tx_en[1][BG_B_PORT]),
    .i_tx_er    (tx_er[1][BG_B_PORT])
  );

  // Unused receive ports idle, their receive clock running with the core's
  for (genvar s = 0; s < SWITCHES; s++) begin : g_idle
    for (genvar p = 0; p < 8; p++) begin : g_port
      if (!(s == 0 && (p == GM_PORT || p == BG_A_PORT || p == LINK_A)) &&
          !(s == 1 && (p == SLAVE_PORT || p == BG_B_PORT || p == LINK_B))) begin : g_unused
        assign rx_clk[s][p]   = clk[s];
        assign rx_rst_n[s][p] = rst_n;
        assign rx_data[s][p]  = '0;
        assign rx_dv[s][p]    = '0;
        assign rx_er[s][p]    = '0;
      end
    end
  end

  // ===========================================================================
  // Link between the switches
  // ===========================================================================

  // Data travel LINK_PS and the clock half a period more, so each direction
  // has the same delay of LINK_PS plus half a period
  zt_tb_link #(.DELAY_PS(LINK_PS)) u_link_a_to_b (
    .i_clk     (clk[0]),
    .i_tx_data (tx_data[0][LINK_A]),
    .i_tx_en   (tx_en[0][LINK_A]),
    .i_tx_er   (tx_er[0][LINK_A]),
    .o_rx_clk  (rx_clk[1][LINK_B]),
    .o_rx_data (rx_data[1][LINK_B]),
    .o_rx_dv   (rx_dv[1][LINK_B]),
    .o_rx_er   (rx_er[1][LINK_B])
  );

  zt_tb_link #(.DELAY_PS(LINK_PS)) u_link_b_to_a (
    .i_clk     (clk[1]),
    .i_tx_data (tx_data[1][LINK_B]),
    .i_tx_en   (tx_en[1][LINK_B]),
    .i_tx_er   (tx_er[1][LINK_B]),
    .o_rx_clk  (rx_clk[0][LINK_A]),
    .o_rx_data (rx_data[0][LINK_A]),
    .o_rx_dv   (rx_dv[0][LINK_A]),
    .o_rx_er   (rx_er[0][LINK_A])
  );

  assign rx_rst_n[1][LINK_B] = rst_n;
  assign rx_rst_n[0][LINK_A] = rst_n;

  // ===========================================================================
  // Register access, one driver per switch
  // ===========================================================================

  semaphore apb_lock [SWITCHES];

  task automatic sw_clock(input int s);
    if (s == 0)
      @(posedge clk[0]);
    else
      @(posedge clk[1]);
  endtask

  task automatic sw_access(input int s, input bit write, input int addr, input int wdata, output int rdata);
    int waits = 0;
    apb_lock[s].get(1);
    sw_clock(s);
    psel[s]    <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s]  <= write;
    paddr[s]   <= 16'(addr);
    pwdata[s]  <= wdata;
    sw_clock(s);
    penable[s] <= 1'b1;
    do begin
      sw_clock(s);
      waits++;
    end while (!pready[s] && waits < 200);
    rdata = prdata[s];
    if (!pready[s] || pslverr[s])
      tb_error($sformatf("switch %0d: APB %s 0x%04x %s", s, write ? "write" : "read", addr,
                         pready[s] ? "PSLVERR" : "never completed"));
    psel[s]    <= 1'b0;
    penable[s] <= 1'b0;
    apb_lock[s].put(1);
  endtask

  task automatic sw_write(input int s, input int addr, input int data);
    int rdata;
    sw_access(s, 1'b1, addr, data, rdata);
  endtask

  task automatic sw_read(input int s, input int addr, output int data);
    sw_access(s, 1'b0, addr, 0, data);
  endtask

  // Offset of a switch's ToD from the grandmaster, from one snapshot that
  // holds the value of the edge two cycles before the read completes
  task automatic sw_offset(input int s, zt_tb_rate_gm gm, output real offset_ns);
    int      ns, sec;
    realtime at_ps;
    sw_read(s, 'h0100, ns);
    at_ps = $realtime - 2.0 * CYCLE_PS * (1.0 + SW_PPM[s] * 1.0e-6);
    sw_read(s, 'h0104, sec);
    offset_ns = real'(sec) * 1.0e9 + real'(ns & 'h3FFF_FFFF) + 0.5 - gm.gm_time(at_ps) / 1000.0;
  endtask

  task automatic sw_load_tod(input int s, zt_tb_rate_gm gm, input real offset_ns);
    realtime at_ps = $realtime + 4.0 * CYCLE_PS;
    real     t_ns = gm.gm_time(at_ps) / 1000.0 + offset_ns;
    longint  seconds = longint'($floor(t_ns / 1.0e9));
    sw_write(s, TOD_SET_SEC_HI, int'(seconds >> 32));
    sw_write(s, TOD_SET_SEC_LO, int'(seconds));
    sw_write(s, TOD_SET_NS, int'(t_ns - real'(seconds) * 1.0e9));
    sw_write(s, TOD_TIME_CMD, 1);
    repeat (12) sw_clock(s);
  endtask

  // ToD set to the grandmaster's time plus offset_ns. The set lands a fixed
  // number of cycles after its value is computed, so the offset is measured
  // and the set repeated with that error taken out. The servo stops on an
  // offset beyond OFFSET_LIMIT, so a switch must start within it.
  task automatic sw_set_tod(input int s, zt_tb_rate_gm gm, input real offset_ns);
    real measured_ns;
    sw_load_tod(s, gm, offset_ns);
    sw_offset(s, gm, measured_ns);
    sw_load_tod(s, gm, 2.0 * offset_ns - measured_ns);
    sw_offset(s, gm, measured_ns);
    $display("switch %0d: ToD set %0.3f ns from the grandmaster for %0.3f ns", s, measured_ns, offset_ns);
  endtask

  // ===========================================================================
  // Ideal slave
  // ===========================================================================

  // Its clock is simulation time. It pairs each two-step Sync with its
  // Follow_Up and, end to end, uses its own Delay_Req exchanges; peer to peer
  // its link to switch 1 has no delay. The offset it computes should be
  // the grandmaster's offset from simulation time.
  class zt_chain_slave extends zt_tx_listener;
    int          port;
    bit          e2e;
    zt_tb_rate_gm gm;
    realtime     sync_rx_ps [int];
    real         sync_corr_ns [int];
    realtime     request_ps [int];
    real         ms_ns;
    bit          have_ms;
    real         path_ns;
    bit          have_path;
    int          sequence_id;
    int          phase;
    real         errors [PHASES][$];

    function new(int port, bit e2e, zt_tb_rate_gm gm);
      this.port = port;
      this.e2e  = e2e;
      this.gm   = gm;
    endfunction

    virtual function void observe(zt_tx_frame f);
      zt_ptp_msg msg;
      if (f.port != port || f.data.size() < 60)
        return;
      msg = ptp_parse(f.data);
      if (!msg.found)
        return;
      case (msg.msg_type)
        MSG_SYNC: begin
          sync_rx_ps[msg.sequence_id]   = f.sfd_ps;
          sync_corr_ns[msg.sequence_id] = real'(msg.correction) / 65536.0;
        end
        MSG_FOLLOW_UP: begin
          if (sync_rx_ps.exists(msg.sequence_id)) begin
            real origin_ns = ptp_get_timestamp(f.data, msg.offset + BODY_OFFSET) / 1000.0;
            real t2_ns = sync_rx_ps[msg.sequence_id] / 1000.0;
            real corr_ns = sync_corr_ns[msg.sequence_id] + real'(msg.correction) / 65536.0;
            ms_ns = t2_ns - origin_ns - corr_ns;
            have_ms = 1'b1;
            if (have_path || !e2e) begin
              real offset_ns = ms_ns - (e2e ? path_ns : 0.0);
              real truth_ns = t2_ns - gm.gm_time(sync_rx_ps[msg.sequence_id]) / 1000.0;
              errors[phase].push_back(offset_ns - truth_ns);
            end
          end
        end
        MSG_DELAY_RESP: begin
          bit [79:0] requester = peer_get_identity(f.data, msg.offset + PTP_REQUESTING);
          if (requester == {64'h0200_5AFF_FE53_4C00, 16'd1} && request_ps.exists(msg.sequence_id) && have_ms) begin
            real t4_ns = ptp_get_timestamp(f.data, msg.offset + BODY_OFFSET) / 1000.0;
            real sm_ns = t4_ns - request_ps[msg.sequence_id] / 1000.0 - real'(msg.correction) / 65536.0;
            path_ns = (ms_ns + sm_ns) / 2.0;
            have_path = 1'b1;
          end
        end
        default: ;
      endcase
    endfunction

    task automatic send_delay_req();
      zt_rx_frame f = new();
      bytes_t     data = ptp_frame("l2", "delay_req", -1, sequence_id, 1);
      peer_put_identity(data, 14 + PTP_SOURCE, 64'h0200_5AFF_FE53_4C00, 1);
      peer_put_correction(data, 14, 0);
      ptp_refresh(data);
      f.port = port;
      f.data = data;
      phy_send_wait(f);
      request_ps[sequence_id] = f.sfd_ps;
      sequence_id = (sequence_id + 1) & 'hFFFF;
    endtask
  endclass

  // Bytes delivered to the background ports, for the load figure
  class zt_chain_count extends zt_tx_listener;
    longint bytes [8];

    virtual function void observe(zt_tx_frame f);
      bytes[f.port] += f.data.size() + 20;
    endfunction
  endclass

  zt_chain_count delivered;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function automatic bit [47:0] chain_mac(int index);
    return {8'h02, 8'h5A, 8'h54, 8'hC0, 8'h00, 8'(index)};
  endfunction

  task automatic sw_fdb(input int s, input bit [47:0] mac, input int mask);
    int value;
    sw_write(s, REG_FDB_MAC_LO, mac[31:0]);
    sw_write(s, REG_FDB_MAC_HI, (1 << 16) | mac[47:32]);
    sw_write(s, REG_FDB_DATA, (1 << 17) | (1 << 16) | mask);
    sw_write(s, REG_FDB_CMD, 1);
    sw_read(s, REG_FDB_CMD, value);
    if (value[31])
      tb_error($sformatf("switch %0d: static entry refused", s));
  endtask

  task automatic sw_setup(input int s, input int mode, input int interval, input bit warm);
    int     gm_port = s == 0 ? GM_PORT : LINK_B;
    longint kp = longint'(0.7 * 1099511627776.0 / real'(interval) + 0.5);
    longint ki = longint'(0.3 * 1099511627776.0 / real'(interval) + 0.5);
    int     status;

    for (int p = 0; p < 8; p++) begin
      sw_write(s, port_reg(p, PR_PTP_TC), 7);
      sw_write(s, port_reg(p, PR_VLAN), 1);
      sw_write(s, port_reg(p, PR_RX_PHY_LAT), 0);
      sw_write(s, port_reg(p, PR_TX_PHY_LAT), 0);
      sw_write(s, port_reg(p, PR_LINK_DELAY), 0);
    end
    sw_write(s, REG_CLOCK_ID_LO, 32'hFE00_0000 | s);
    sw_write(s, REG_CLOCK_ID_HI, 32'h025A_54FF);
    sw_write(s, PD_SRC_MAC_LO, 32'h5400_5C00 | s);
    sw_write(s, PD_SRC_MAC_HI, 16'h025A);
    sw_write(s, PD_RR_WINDOW, 16);
    sw_write(s, REG_TC_MODE, mode | TC_RR_AUTO_BIT | (gm_port << 8));

    // Background: A behind switch 0 port 2, B behind switch 1 port 3
    sw_fdb(s, chain_mac(1), s == 0 ? 1 << LINK_A : 1 << BG_B_PORT);
    sw_fdb(s, chain_mac(2), s == 0 ? 1 << BG_A_PORT : 1 << LINK_B);

    // Peer delay toward the grandmaster side in peer-to-peer mode
    if (mode & TC_P2P) begin
      sw_write(s, PD_PORT + 'h20 * gm_port + 'h04, 8192);
      sw_write(s, PD_PORT + 'h20 * gm_port + 'h08, 6000);
      sw_write(s, PD_PORT + 'h20 * gm_port, (4 << 16) | (1 << 8) | 'h3);
    end

    sw_write(s, SV_KP, int'(kp));
    sw_write(s, SV_KI, int'(ki));
    sw_write(s, SV_SLEW_MAX, 'h7FFF_FFFF);
    if (warm)
      sw_write(s, SV_ADJUST, int'(16.0 * SW_PPM[s] * 1.0e-6 * 4294967296.0));
    sw_write(s, SV_CTRL, ((mode & TC_P2P) ? 2 : 0) | (4 << 8) | (2 << 2) | 1);
    sw_read(s, SV_STATUS, status);
  endtask

  // Frames of 1,518 bytes back to back in both directions, in class 0
  bit      background_on;
  bit      warm_start;
  realtime load_start_ps;

  task automatic background(input int port, input int src_index, input int dst_index);
    while (background_on) begin
      zt_rx_frame f = new();
      f.port = port;
      f.data = make_frame(chain_mac(dst_index), chain_mac(src_index), 1518);
      f.gap_beats = 6;
      phy_send_wait(f);
    end
  endtask

  // ===========================================================================
  // One run: lock, measure idle, start the background, measure loaded
  // ===========================================================================

  task automatic chain_run(input string label, input int mode, input int interval, input int lock_syncs,
                           input int measure_syncs);
    zt_tb_rate_gm  gm;
    zt_tb_peer     gm_peer;
    zt_chain_slave slave;
    real           sw_worst [PHASES][SWITCHES];
    real           mean_ns [PHASES];
    real           worst_ns [PHASES];
    int            syncs = lock_syncs + 2 * measure_syncs + 1;
    real           sw_now [SWITCHES];

    gm = new(GM_PORT, -1, "l2", 0.0, 9.0e12 + 2.5e6);
    gm.link_ps = 0.0;
    slave = new(SLAVE_PORT, !(mode & TC_P2P), gm);
    add_tx_listener(gm);
    add_tx_listener(slave);
    gm_peer = new(GM_PORT, 0.0, 0.0, 1'b1);
    gm_peer.offset_ps = 9.0e12 + 2.5e6;
    add_tx_listener(gm_peer);
    fork
      gm.serve();
      gm_peer.serve();
    join_none

    // A warm start seeds ADJ with the rate of the switch's clock, as a switch
    // that was locked before keeps it, and sets the ToD within a hundredth of
    // the cold-start offsets. It shortens the lock, which servo_lock covers.
    for (int s = 0; s < SWITCHES; s++)
      sw_set_tod(s, gm, (s ? -1200.0 : 1500.0) * (warm_start ? 0.01 : 1.0));
    for (int s = 0; s < SWITCHES; s++)
      sw_setup(s, mode, interval, warm_start);
    foreach (sw_worst[phase, s])
      sw_worst[phase][s] = 0.0;
    background_on = 1'b0;

    // The Sync after the idle span is not counted, so that the background
    // queues are full before the loaded span starts
    for (int k = 0; k < syncs; k++) begin
      zt_rx_frame f;
      realtime    next_ps = $realtime + interval * CYCLE_PS;
      int         phase;

      if (k < lock_syncs)
        phase = PHASE_LOCK;
      else if (k < lock_syncs + measure_syncs)
        phase = PHASE_IDLE;
      else if (k == lock_syncs + measure_syncs)
        phase = PHASE_SETTLE;
      else
        phase = PHASE_LOAD;

      if (phase == PHASE_SETTLE) begin
        foreach (delivered.bytes[p])
          delivered.bytes[p] = 0;
        load_start_ps = $realtime;
        background_on = 1'b1;
        fork
          background(BG_A_PORT, 2, 1);
          background(BG_B_PORT, 1, 2);
        join_none
      end

      slave.phase = phase;
      gm.send_sync(f);
      if (!(mode & TC_P2P) && k % 4 == 2)
        slave.send_delay_req();
      for (int s = 0; s < SWITCHES; s++) begin
        real magnitude;
        sw_offset(s, gm, sw_now[s]);
        magnitude = sw_now[s] < 0.0 ? -sw_now[s] : sw_now[s];
        if ((phase == PHASE_IDLE || phase == PHASE_LOAD) && magnitude > sw_worst[phase][s])
          sw_worst[phase][s] = magnitude;
      end
      while ($realtime < next_ps)
        @(posedge clk[0]);

      // Progress of a long run, with the newest slave offset error
      $display("PROGRESS %s Sync %0d of %0d, cycle %0d, switch ToD offsets %0.3f %0.3f ns, slave error %s",
               label, k + 1, syncs, cycle, sw_now[0], sw_now[1],
               slave.errors[phase].size() ? $sformatf("%0.3f ns (%0d in span)", slave.errors[phase][$],
                                                      slave.errors[phase].size()) : "none");
    end
    background_on = 1'b0;
    $display("MEASURE %s_load_link_load_a_to_b %0.3f", label,
             real'(delivered.bytes[BG_B_PORT]) * 8.0 / (($realtime - load_start_ps) / 1000.0));
    $display("MEASURE %s_load_link_load_b_to_a %0.3f", label,
             real'(delivered.bytes[BG_A_PORT]) * 8.0 / (($realtime - load_start_ps) / 1000.0));
    repeat (2000) @(posedge clk[0]);

    // Slave and switch offsets of the idle and the loaded span
    foreach (mean_ns[phase]) begin
      string name;
      real   sum = 0.0;
      int    count = 0;

      if (phase != PHASE_IDLE && phase != PHASE_LOAD)
        continue;
      name = {label, phase == PHASE_IDLE ? "_idle" : "_load"};
      worst_ns[phase] = 0.0;
      foreach (slave.errors[phase][i]) begin
        real e = slave.errors[phase][i];
        sum += e;
        count++;
        if (e < 0.0) e = -e;
        if (e > worst_ns[phase]) worst_ns[phase] = e;
      end
      mean_ns[phase] = count ? sum / count : 0.0;
      $display("MEASURE %s_slave_offsets %0d", name, count);
      $display("MEASURE %s_slave_offset_max_ns %0.3f", name, worst_ns[phase]);
      $display("MEASURE %s_slave_offset_mean_ns %0.3f", name, mean_ns[phase]);
      for (int s = 0; s < SWITCHES; s++) begin
        $display("MEASURE %s_switch%0d_tod_offset_max_ns %0.3f", name, s, sw_worst[phase][s]);
        if (sw_worst[phase][s] > OFFSET_LIMIT_NS)
          tb_error($sformatf("%s: switch %0d ToD off the grandmaster by up to %0.3f ns", name, s,
                             sw_worst[phase][s]));
      end
      if (count < measure_syncs / 2)
        tb_error($sformatf("%s: the slave computed %0d offsets in %0d Syncs", name, count, measure_syncs));
      if (worst_ns[phase] > OFFSET_LIMIT_NS)
        tb_error($sformatf("%s: slave offset error up to %0.3f ns", name, worst_ns[phase]));
    end

    $display("MEASURE %s_mean_shift_ns %0.3f", label, mean_ns[PHASE_LOAD] - mean_ns[PHASE_IDLE]);
    if (mean_ns[PHASE_LOAD] - mean_ns[PHASE_IDLE] > SHIFT_LIMIT_NS ||
        mean_ns[PHASE_IDLE] - mean_ns[PHASE_LOAD] > SHIFT_LIMIT_NS)
      tb_error($sformatf("%s: mean slave offset moved by %0.3f ns under load", label,
                         mean_ns[PHASE_LOAD] - mean_ns[PHASE_IDLE]));

    disable fork;
    gm.port = -1;
    gm_peer.port = -1;
    slave.port = -1;
    for (int s = 0; s < SWITCHES; s++)
      sw_write(s, SV_CTRL, 0);
  endtask

  // ===========================================================================
  // Watchdog and main
  // ===========================================================================

  string           test_name = "";
  int              seed = 1;
  longint unsigned budget_cycles = 0;

  always @(posedge clk[0]) begin
    if (budget_cycles != 0 && cycle > budget_cycles) begin
      tb_error($sformatf("cycle budget of %0d exceeded", budget_cycles));
      finish_test();
    end
  end

  task automatic finish_test();
    $display("SUMMARY test %s seed %0d cycles %0d errors %0d : %s", test_name, seed, cycle, tb_error_count,
             tb_error_count == 0 ? "PASS" : "FAIL");
    if (tb_error_count != 0)
      $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  initial begin
    automatic int    interval = 4096;
    automatic int    lock_syncs = 24;
    automatic int    measure_syncs = 24;
    automatic string modes = "both";
    automatic int    runs;

    tb_pkg_init();
    sb_enabled = 1'b0;
    delivered = new();
    add_tx_listener(delivered);
    for (int s = 0; s < SWITCHES; s++)
      apb_lock[s] = new(1);
    psel = '0;
    penable = '0;
    if (!$value$plusargs("TEST=%s", test_name))
      test_name = "";
    if (!$value$plusargs("SEED=%d", seed))
      seed = 1;
    tb_seed_main(seed);
    rx_ppm_drift = 0.0;
    foreach (rx_ppm[p])
      rx_ppm[p] = 0.0;
    rx_ppm[SLAVE_PORT] = SW_PPM[1];
    rx_ppm[BG_B_PORT] = SW_PPM[1];
    rx_ppm[GM_PORT] = 0.0;
    rx_ppm[BG_A_PORT] = SW_PPM[0];
    $display("TEST %s seed %0d", test_name, seed);

    case (test_name)
      "chain_short": begin
        budget_cycles = 4000000;
      end
      "chain_full": begin
        interval = 488281;
        lock_syncs = 48;
        measure_syncs = 128;
        warm_start = 1'b1;
      end
      default: begin
        tb_error($sformatf("unknown test '%s'", test_name));
        finish_test();
      end
    endcase

    // Span and modes of a release run, both modes unless one is named
    void'($value$plusargs("LOCK_SYNCS=%d", lock_syncs));
    void'($value$plusargs("MEASURE_SYNCS=%d", measure_syncs));
    void'($value$plusargs("CHAIN_MODES=%s", modes));
    if (modes != "both" && modes != "e2e" && modes != "p2p") begin
      tb_error($sformatf("unknown CHAIN_MODES '%s'", modes));
      finish_test();
    end
    if (lock_syncs < 1 || measure_syncs < 2) begin
      tb_error($sformatf("span of %0d Syncs to lock and %0d measured too short", lock_syncs, measure_syncs));
      finish_test();
    end
    runs = modes == "both" ? 2 : 1;
    if (test_name == "chain_full")
      budget_cycles = longint'(runs) * longint'(lock_syncs + 2 * measure_syncs + 2) * longint'(interval) + 2000000;
    $display("MEASURE %s_span lock %0d measure %0d interval %0d modes %s", test_name, lock_syncs, measure_syncs,
             interval, modes);

    repeat (20) @(posedge clk[0]);
    rst_n = 1'b1;
    core_pending = 1'b0;
    repeat (1500) @(posedge clk[0]);
    zt_model_reset(to_fs($realtime));

    if (modes != "p2p")
      chain_run({test_name, "_e2e_one_step"}, 0, interval, lock_syncs, measure_syncs);
    if (modes != "e2e")
      chain_run({test_name, "_p2p_two_step"}, TC_P2P | TC_TWO_STEP, interval, lock_syncs, measure_syncs);
    finish_test();
  end

endmodule
