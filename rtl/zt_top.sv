// =============================================================================
// zt_top.sv : Zanzibar-TSN eight-port time-triggered switch
// =============================================================================

module zt_top
  import zt_pkg::*;
(
  // Core clock and reset
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Receive GMII, one clock domain per port
  input  logic [NUM_PORTS-1:0]                   i_rx_clk,
  input  logic [NUM_PORTS-1:0]                   i_rx_rst_n,
  input  logic [NUM_PORTS-1:0][15:0]             i_rx_data,
  input  logic [NUM_PORTS-1:0][1:0]              i_rx_dv,
  input  logic [NUM_PORTS-1:0][1:0]              i_rx_er,

  // Transmit GMII, core clock
  output logic [NUM_PORTS-1:0][15:0]             o_tx_data,
  output logic [NUM_PORTS-1:0][1:0]              o_tx_en,
  output logic [NUM_PORTS-1:0][1:0]              o_tx_er,

  // APB4 slave
  input  logic                                   i_psel,
  input  logic                                   i_penable,
  input  logic                                   i_pwrite,
  input  logic [15:0]                            i_paddr,
  input  logic [31:0]                            i_pwdata,
  input  logic [3:0]                             i_pstrb,
  input  logic [2:0]                             i_pprot,
  output logic                                   o_pready,
  output logic [31:0]                            o_prdata,
  output logic                                   o_pslverr,

  // Host transmit stream, host to switch
  input  logic                                   i_htx_tvalid,
  output logic                                   o_htx_tready,
  input  logic [31:0]                            i_htx_tdata,
  input  logic [3:0]                             i_htx_tkeep,
  input  logic                                   i_htx_tlast,
  input  logic [HTX_USER_W-1:0]                  i_htx_tuser,

  // Host receive stream, switch to host
  output logic                                   o_hrx_tvalid,
  input  logic                                   i_hrx_tready,
  output logic [31:0]                            o_hrx_tdata,
  output logic [3:0]                             o_hrx_tkeep,
  output logic                                   o_hrx_tlast,
  output logic [HRX_USER_W-1:0]                  o_hrx_tuser,

  // Time base
  output logic                                   o_pps,
  input  logic [1:0]                             i_capture,

  // Interrupt
  output logic                                   o_irq
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  timebus_t                             timebus;
  logic                                 qm_ready;
  logic                                 fdb_ready;
  logic                                 core_ready;

  port_cfg_t  [NUM_BPORTS-1:0]          port_cfg;
  tc_cfg_t                              tc_cfg;
  fdb_cfg_t                             fdb_cfg;
  qcfg_t      [NUM_QUEUES:0]            qcfg;
  tod_cfg_t                             tod_cfg;
  tod_cmd_t                             tod_cmd;

  rx_beat_t   [NUM_BPORTS-1:0]          rx_beat;
  rx_stamp_t  [NUM_BPORTS-1:0]          rx_stamp;
  frame_id_t  [NUM_BPORTS-1:0]          frame_id;
  htx_user_t                            host_user;

  lkp_req_t   [NUM_BPORTS-1:0]          lkp_req;
  lkp_rsp_t   [NUM_BPORTS-1:0]          lkp_rsp;
  learn_req_t [NUM_BPORTS-1:0]          learn_req;
  dec_t       [NUM_BPORTS-1:0]          lane_dec;
  logic       [NUM_BPORTS-1:0]          lane_dec_taken;
  dec_t                                 fdb_dec;
  logic                                 fdb_dec_ready;
  dec_t                                 dec;
  logic                                 dec_ready;
  logic       [NUM_BPORTS-1:0]          sdu_err;
  port_evt_t  [NUM_BPORTS-1:0]          psf_evt;
  ptp_rec_t   [NUM_PORTS-1:0]           ptp_rec;

  qhead_t     [NUM_PORTS-1:0][NUM_TC-1:0] qhead;
  eg_grant_t  [NUM_PORTS-1:0]           grant;
  logic       [NUM_PORTS-1:0]           sel_req;
  eg_word_t   [NUM_PORTS-1:0]           eg_word;
  desc_t      [NUM_PORTS-1:0]           eg_desc;
  logic       [NUM_PORTS-1:0]           eg_ready;
  eg_word_t   [NUM_PORTS-1:0]           local_word;
  desc_t      [NUM_PORTS-1:0]           local_desc;
  logic       [NUM_PORTS-1:0]           local_ready;

  tx_beat_t   [NUM_PORTS-1:0]           tx_beat;
  logic       [NUM_PORTS-1:0]           tx_ready;
  tx_commit_t [NUM_PORTS-1:0]           tx_commit;
  tx_stamp_t  [NUM_PORTS-1:0]           tx_stamp;
  host_ts_t   [NUM_PORTS-1:0]           host_ts;

  rx_stamp_t  [1:0]                     capture;
  servo_adj_t                           servo_adj;
  logic                                 servo_en;
  tod_cfg_t                             tod_cfg_used;
  logic       [EPS_W-1:0]               rr_eps;
  dreq_cmd_t                            dreq;
  dreq_sent_t                           dreq_sent;
  logic       [NUM_PORTS-1:0][31:0]     link_delay;
  port_cfg_t  [NUM_BPORTS-1:0]          eg_port_cfg;

  ts_lkp_req_t [NUM_BPORTS-1:0]         ts_lkp_req;
  ts_lkp_rsp_t [NUM_BPORTS-1:0]         ts_lkp_rsp;
  qhead_t     [NUM_PORTS-1:0]           local_head;
  tx_stamp_t  [NUM_PORTS-1:0]           local_stamp;
  class_evt_t [NUM_PORTS-1:0]           corr_class_evt;

  reg_req_t   [NUM_WIN-1:0]             reg_req;
  reg_rsp_t   [NUM_WIN-1:0]             reg_rsp;
  logic       [NUM_WIN-1:0]             unit_irq;
  len_evt_t   [NUM_BPORTS-1:0]          len_evt;
  class_evt_t [NUM_PORTS-1:0]           qm_class_evt;
  qm_stat_t                             qm_stat;
  class_evt_t [NUM_PORTS-1:0]           class_evt;

  tbl_req_t                             tbl_req;
  tbl_rsp_t                             fdb_tbl_rsp;
  port_evt_t  [NUM_PORTS-1:0]           gcl_evt;

  port_evt_t  [NUM_BPORTS-1:0]          mac_evt;
  port_evt_t  [NUM_BPORTS-1:0]          parse_evt;
  port_evt_t  [NUM_BPORTS-1:0]          qm_evt;
  port_evt_t  [NUM_BPORTS-1:0]          corr_evt;
  port_evt_t  [NUM_BPORTS-1:0]          pdly_evt;
  port_evt_t  [NUM_BPORTS-1:0]          port_evt;
  glob_evt_t                            fdb_evt;
  glob_evt_t                            corr_glob_evt;
  glob_evt_t                            pdly_glob_evt;
  glob_evt_t                            glob_evt;

  // ===========================================================================
  // Core reset tree
  // ===========================================================================

  // One registered copy per unit instance, MACs first
  localparam int RST_PARSE = NUM_PORTS;
  localparam int RST_FDB = NUM_PORTS + 1;
  localparam int RST_PSF = NUM_PORTS + 2;
  localparam int RST_QM = NUM_PORTS + 3;
  localparam int RST_GCL = NUM_PORTS + 4;
  localparam int RST_CORR = NUM_PORTS + 5;
  localparam int RST_PDLY = NUM_PORTS + 6;
  localparam int RST_SERVO = NUM_PORTS + 7;
  localparam int RST_TOD = NUM_PORTS + 8;
  localparam int RST_CSR = NUM_PORTS + 9;
  localparam int RST_COPIES = NUM_PORTS + 10;

  logic [RST_COPIES-1:0] rst_n;

  zt_rst_sync #(
    .COPIES (RST_COPIES)
  ) u_rst (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .o_rst_n (rst_n)
  );

  // Buffer free list filled and forwarding table cleared
  assign core_ready = qm_ready & fdb_ready;

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mac
    zt_mac #(
      .PORT (p)
    ) u_mac (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n[p]),
      .i_rx_clk     (i_rx_clk[p]),
      .i_rx_rst_n   (i_rx_rst_n[p]),
      .i_rx_data    (i_rx_data[p]),
      .i_rx_dv      (i_rx_dv[p]),
      .i_rx_er      (i_rx_er[p]),
      .o_tx_data    (o_tx_data[p]),
      .o_tx_en      (o_tx_en[p]),
      .o_tx_er      (o_tx_er[p]),
      .i_cfg        (port_cfg[p]),
      .i_core_ready (core_ready),
      .i_timebus    (timebus),
      .i_rr_eps     (rr_eps),
      .o_rx_beat    (rx_beat[p]),
      .o_rx_stamp   (rx_stamp[p]),
      .i_tx_beat    (tx_beat[p]),
      .o_tx_ready   (tx_ready[p]),
      .o_tx_commit  (tx_commit[p]),
      .o_tx_stamp   (tx_stamp[p]),
      .o_evt        (mac_evt[p]),
      .o_len_evt    (len_evt[p])
    );
  end

  assign mac_evt[HOST_PORT] = '0;
  assign len_evt[HOST_PORT] = '0;

  // ===========================================================================
  // Ingress classification and forwarding
  // ===========================================================================

  zt_parse u_parse (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_PARSE]),
    .i_port_cfg     (port_cfg),
    .i_tc_cfg       (tc_cfg),
    .i_rx_beat      (rx_beat),
    .i_rx_stamp     (rx_stamp),
    .i_frame_id     (frame_id),
    .i_host_user    (host_user),
    .o_lkp_req      (lkp_req),
    .i_lkp_rsp      (lkp_rsp),
    .o_learn        (learn_req),
    .o_dec          (lane_dec),
    .i_dec_taken    (lane_dec_taken),
    .o_ts_lkp_req   (ts_lkp_req),
    .i_ts_lkp_rsp   (ts_lkp_rsp),
    .o_ptp_rec      (ptp_rec),
    .o_evt          (parse_evt)
  );

  zt_fdb u_fdb (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_FDB]),
    .i_cfg          (fdb_cfg),
    .o_ready        (fdb_ready),
    .i_lkp_req      (lkp_req),
    .o_lkp_rsp      (lkp_rsp),
    .i_learn        (learn_req),
    .i_dec          (lane_dec),
    .o_dec_taken    (lane_dec_taken),
    .o_dec          (fdb_dec),
    .i_dec_ready    (fdb_dec_ready),
    .i_tbl_req      (tbl_req),
    .o_tbl_rsp      (fdb_tbl_rsp),
    .o_evt          (fdb_evt)
  );

  zt_psf u_psf (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_PSF]),
    .i_timebus      (timebus),
    .i_port_cfg     (port_cfg),
    .i_lkp_req      (lkp_req),
    .i_lkp_rsp      (lkp_rsp),
    .i_rx_beat      (rx_beat),
    .i_dec          (fdb_dec),
    .o_dec_ready    (fdb_dec_ready),
    .o_dec          (dec),
    .i_dec_ready    (dec_ready),
    .o_sdu_err      (sdu_err),
    .i_reg_req      (reg_req[WIN_PSF]),
    .o_reg_rsp      (reg_rsp[WIN_PSF]),
    .o_irq          (unit_irq[WIN_PSF]),
    .o_evt          (psf_evt)
  );

  // ===========================================================================
  // Cell buffer and queues
  // ===========================================================================

  zt_qm u_qm (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_QM]),
    .o_ready        (qm_ready),
    .i_core_ready   (core_ready),
    .i_timebus      (timebus),
    .i_qcfg         (qcfg),
    .i_port_cfg     (port_cfg),
    .i_rx_beat      (rx_beat[NUM_PORTS-1:0]),
    .i_rx_stamp     (rx_stamp[NUM_PORTS-1:0]),
    .o_host_beat    (rx_beat[HOST_PORT]),
    .o_host_stamp   (rx_stamp[HOST_PORT]),
    .o_host_user    (host_user),
    .o_frame_id     (frame_id),
    .i_dec          (dec),
    .o_dec_ready    (dec_ready),
    .i_sdu_err      (sdu_err),
    .o_qhead        (qhead),
    .i_grant        (grant),
    .o_eg_word      (eg_word),
    .o_eg_desc      (eg_desc),
    .i_eg_ready     (eg_ready),
    .i_htx_tvalid   (i_htx_tvalid),
    .o_htx_tready   (o_htx_tready),
    .i_htx_tdata    (i_htx_tdata),
    .i_htx_tkeep    (i_htx_tkeep),
    .i_htx_tlast    (i_htx_tlast),
    .i_htx_tuser    (i_htx_tuser),
    .o_hrx_tvalid   (o_hrx_tvalid),
    .i_hrx_tready   (i_hrx_tready),
    .o_hrx_tdata    (o_hrx_tdata),
    .o_hrx_tkeep    (o_hrx_tkeep),
    .o_hrx_tlast    (o_hrx_tlast),
    .o_hrx_tuser    (o_hrx_tuser),
    .o_evt          (qm_evt),
    .o_class_evt    (qm_class_evt),
    .o_stat         (qm_stat)
  );

  // ===========================================================================
  // Transmission selection
  // ===========================================================================


  zt_gcl u_gcl (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_GCL]),
    .i_timebus      (timebus),
    .i_port_cfg     (port_cfg),
    .i_qhead        (qhead),
    .i_local_head   (local_head),
    .i_sel_req      (sel_req),
    .o_grant        (grant),
    .i_tx_beat      (tx_beat),
    .i_tx_ready     (tx_ready),
    .i_reg_req      (reg_req[WIN_GCL]),
    .o_reg_rsp      (reg_rsp[WIN_GCL]),
    .o_irq          (unit_irq[WIN_GCL]),
    .o_evt          (gcl_evt)
  );


  // ===========================================================================
  // Egress editing
  // ===========================================================================

  zt_corr u_corr (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_CORR]),
    .i_timebus      (timebus),
    .i_rr_eps       (rr_eps),
    .i_port_cfg     (eg_port_cfg),
    .i_tc_cfg       (tc_cfg),
    .i_grant        (grant),
    .o_sel_req      (sel_req),
    .i_eg_word      (eg_word),
    .i_eg_desc      (eg_desc),
    .o_eg_ready     (eg_ready),
    .i_local_word   (local_word),
    .i_local_desc   (local_desc),
    .o_local_ready  (local_ready),
    .o_tx_beat      (tx_beat),
    .i_tx_ready     (tx_ready),
    .i_tx_commit    (tx_commit),
    .i_tx_stamp     (tx_stamp),
    .o_host_ts      (host_ts),
    .o_local_stamp  (local_stamp),
    .i_ts_lkp_req   (ts_lkp_req),
    .o_ts_lkp_rsp   (ts_lkp_rsp),
    .i_reg_req      (reg_req[WIN_TS]),
    .o_reg_rsp      (reg_rsp[WIN_TS]),
    .o_irq          (unit_irq[WIN_TS]),
    .o_evt          (corr_evt[NUM_PORTS-1:0]),
    .o_class_evt    (corr_class_evt),
    .o_glob_evt     (corr_glob_evt)
  );

  // Peer-to-peer Syncs take the link delay that the peer-delay engines measure
  always_comb begin
    eg_port_cfg = port_cfg;
    for (int p = 0; p < NUM_PORTS; p++) begin
      eg_port_cfg[p].link_delay = link_delay[p];
    end
  end

  // ===========================================================================
  // Peer delay, rate ratio and servo
  // ===========================================================================

  zt_pdly u_pdly (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_PDLY]),
    .i_timebus      (timebus),
    .i_port_cfg     (port_cfg),
    .i_tc_cfg       (tc_cfg),
    .i_ptp_rec      (ptp_rec),
    .o_local_head   (local_head),
    .o_local_word   (local_word),
    .o_local_desc   (local_desc),
    .i_local_ready  (local_ready),
    .i_local_stamp  (local_stamp),
    .i_dreq         (dreq),
    .o_dreq_sent    (dreq_sent),
    .o_link_delay   (link_delay),
    .o_eps          (rr_eps),
    .i_reg_req      (reg_req[WIN_PDLY]),
    .o_reg_rsp      (reg_rsp[WIN_PDLY]),
    .o_irq          (unit_irq[WIN_PDLY]),
    .o_evt          (pdly_evt[NUM_PORTS-1:0]),
    .o_glob_evt     (pdly_glob_evt)
  );

  assign pdly_evt[HOST_PORT] = '0;

  zt_servo u_servo (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_SERVO]),
    .i_timebus      (timebus),
    .i_tc_cfg       (tc_cfg),
    .i_ptp_rec      (ptp_rec),
    .i_link_delay   (link_delay),
    .o_dreq         (dreq),
    .i_dreq_sent    (dreq_sent),
    .o_servo        (servo_adj),
    .o_servo_en     (servo_en),
    .i_reg_req      (reg_req[WIN_SERVO]),
    .o_reg_rsp      (reg_rsp[WIN_SERVO]),
    .o_irq          (unit_irq[WIN_SERVO])
  );

  assign corr_evt[HOST_PORT] = '0;

  // ===========================================================================
  // Time base
  // ===========================================================================

  // The servo's own enable hands the addend and slew to it
  always_comb begin
    tod_cfg_used          = tod_cfg;
    tod_cfg_used.servo_en = servo_en;
  end

  zt_tod u_tod (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_TOD]),
    .i_cfg          (tod_cfg_used),
    .i_cmd          (tod_cmd),
    .i_eps          (rr_eps),
    .i_servo        (servo_adj),
    .i_capture      (i_capture),
    .o_capture      (capture),
    .o_pps          (o_pps),
    .o_timebus      (timebus)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_BPORTS; p++) begin
      port_evt[p] = mac_evt[p] | parse_evt[p] | qm_evt[p] | corr_evt[p] | pdly_evt[p] |
                    psf_evt[p];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_evt[p] = port_evt[p] | gcl_evt[p];
    end
    glob_evt = fdb_evt | corr_glob_evt | pdly_glob_evt;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      class_evt[p] = qm_class_evt[p] | corr_class_evt[p];
    end
  end

  zt_csr u_csr (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n[RST_CSR]),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_pready       (o_pready),
    .o_prdata       (o_prdata),
    .o_pslverr      (o_pslverr),
    .i_core_ready   (core_ready),
    .i_timebus      (timebus),
    .i_capture      (capture),
    .o_port_cfg     (port_cfg),
    .o_tc_cfg       (tc_cfg),
    .o_fdb_cfg      (fdb_cfg),
    .o_qcfg         (qcfg),
    .o_tod_cfg      (tod_cfg),
    .o_tod_cmd      (tod_cmd),
    .o_tbl_req      (tbl_req),
    .i_fdb_tbl_rsp  (fdb_tbl_rsp),
    .o_reg_req      (reg_req),
    .i_reg_rsp      (reg_rsp),
    .i_unit_irq     (unit_irq),
    .i_port_evt     (port_evt),
    .i_len_evt      (len_evt),
    .i_class_evt    (class_evt),
    .i_glob_evt     (glob_evt),
    .i_host_ts      (host_ts),
    .i_qm_stat      (qm_stat),
    .o_irq          (o_irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every decision that a parser lane holds, in its pending places and its
  // output register, can be for a frame that has already ended
  initial begin
    assert (zt_psf_pkg::ENDED_SLOTS >= zt_parse_pkg::PEND_SLOTS + 1)
    else $error("stream filter keeps fewer ended frames than a parser lane holds decisions");
  end
`endif

endmodule
