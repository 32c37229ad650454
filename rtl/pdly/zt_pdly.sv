// =============================================================================
// zt_pdly.sv : peer delay, rate ratio and local PTP frames
// =============================================================================

module zt_pdly
  import zt_pkg::*;
  import zt_pdly_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  input  timebus_t                          i_timebus,
  // Only the link delay and PTP class of the MAC ports are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  port_cfg_t  [NUM_BPORTS-1:0]       i_port_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  tc_cfg_t                           i_tc_cfg,
  input  ptp_rec_t   [NUM_PORTS-1:0]        i_ptp_rec,

  // Local frames toward zt_gcl and zt_corr
  output qhead_t     [NUM_PORTS-1:0]        o_local_head,
  output eg_word_t   [NUM_PORTS-1:0]        o_local_word,
  output desc_t      [NUM_PORTS-1:0]        o_local_desc,
  input  logic       [NUM_PORTS-1:0]        i_local_ready,
  input  tx_stamp_t  [NUM_PORTS-1:0]        i_local_stamp,

  // Servo
  input  dreq_cmd_t                         i_dreq,
  output dreq_sent_t                        o_dreq_sent,
  output logic       [NUM_PORTS-1:0][31:0]  o_link_delay,
  output logic       [EPS_W-1:0]            o_eps,

  // Register window
  input  reg_req_t                          i_reg_req,
  output reg_rsp_t                          o_reg_rsp,
  output logic                              o_irq,

  output port_evt_t  [NUM_PORTS-1:0]        o_evt,
  output glob_evt_t                         o_glob_evt
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  pdly_cfg_t    [NUM_PORTS-1:0]   cfg;
  pdly_status_t [NUM_PORTS-1:0]   status;
  logic         [NUM_PORTS-1:0]   discard;
  logic         [MAC_W-1:0]       src_mac;
  logic         [7:0]             domain;
  logic         [7:0]             rr_domain;
  logic         [15:0]            rr_window;
  logic signed  [RATIO_W-1:0]     eps_meas;
  logic                           rr_valid;
  logic                           rr_update;
  logic                           rr_reject;

  zt_pdly_regs u_regs (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_reg_req   (i_reg_req),
    .o_reg_rsp   (o_reg_rsp),
    .o_cfg       (cfg),
    .o_src_mac   (src_mac),
    .o_domain    (domain),
    .o_rr_domain (rr_domain),
    .o_rr_window (rr_window),
    .i_status    (status),
    .i_discard   (discard),
    .i_eps_meas  (eps_meas),
    .i_rr_valid  (rr_valid),
    .i_rr_update (rr_update),
    .i_rr_reject (rr_reject),
    .o_irq       (o_irq)
  );

  // ===========================================================================
  // Shared arithmetic
  // ===========================================================================

  arith_req_t [NUM_CLIENTS-1:0] arith_req;
  logic       [NUM_CLIENTS-1:0] arith_done;
  arith_rsp_t                   arith_rsp;

  zt_pdly_arith u_arith (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (arith_req),
    .o_done  (arith_done),
    .o_rsp   (arith_rsp)
  );

  // ===========================================================================
  // Port engines and formatters
  // ===========================================================================

  dreq_sent_t [NUM_PORTS-1:0] dreq_sent;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    resp_cmd_t  resp;
    logic       preq;
    logic [15:0] preq_seq;
    preq_sent_t preq_sent;
    logic       preq_lost;
    dreq_cmd_t  dreq;

    assign dreq.valid  = i_dreq.valid && (i_tc_cfg.gm_port == PORT_W'(p));
    assign dreq.seq_id = i_dreq.seq_id;

    zt_pdly_port #(
        .PORT(p)
    ) u_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg[p]),
      .i_mode          (i_tc_cfg.mode),
      .i_clock_id      (i_tc_cfg.clock_id),
      .i_link_delay_sw (i_port_cfg[p].link_delay),
      .i_rec           (i_ptp_rec[p]),
      .o_resp          (resp),
      .o_preq          (preq),
      .o_preq_seq      (preq_seq),
      .i_preq_sent     (preq_sent),
      .i_preq_lost     (preq_lost),
      .o_arith         (arith_req[p]),
      .i_arith_done    (arith_done[p]),
      .i_arith_rsp     (arith_rsp),
      .o_status        (status[p]),
      .o_link_delay    (o_link_delay[p]),
      .o_evt           (o_evt[p])
    );

    zt_pdly_fmt #(
        .PORT(p)
    ) u_fmt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_src_mac      (src_mac),
      .i_clock_id     (i_tc_cfg.clock_id),
      .i_domain       (domain),
      .i_log_interval (cfg[p].log_interval),
      .i_ptp_tc       (i_port_cfg[p].ptp_tc),
      .i_resp         (resp),
      .i_preq         (preq),
      .i_preq_seq     (preq_seq),
      .i_dreq         (dreq),
      .o_head         (o_local_head[p]),
      .o_word         (o_local_word[p]),
      .o_desc         (o_local_desc[p]),
      .i_ready        (i_local_ready[p]),
      .i_stamp        (i_local_stamp[p]),
      .o_preq_sent    (preq_sent),
      .o_preq_lost    (preq_lost),
      .o_dreq_sent    (dreq_sent[p])
    );

    assign discard[p] = o_evt[p].pdly_discard;
  end

  // Only the formatter toward the grandmaster sends Delay_Req
  always_comb begin
    o_dreq_sent = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dreq_sent[p].valid) begin
        o_dreq_sent = dreq_sent[p];
      end
    end
  end

  // ===========================================================================
  // Rate ratio
  // ===========================================================================

  zt_pdly_rr u_rr (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_timebus    (i_timebus),
    .i_tc_cfg     (i_tc_cfg),
    .i_ptp_rec    (i_ptp_rec),
    .i_window     (rr_window),
    .i_domain     (rr_domain),
    .o_arith      (arith_req[RR_CLIENT]),
    .i_arith_done (arith_done[RR_CLIENT]),
    .i_arith_rsp  (arith_rsp),
    .o_eps        (o_eps),
    .o_eps_meas   (eps_meas),
    .o_valid      (rr_valid),
    .o_update     (rr_update),
    .o_reject     (rr_reject)
  );

  always_comb begin
    o_glob_evt           = '0;
    o_glob_evt.rr_update = rr_update;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_dreq_sent_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dreq_sent_valid()))
  else $error("Delay_Req stamps from two ports at once");

  function automatic logic [NUM_PORTS-1:0] dreq_sent_valid();
    logic [NUM_PORTS-1:0] v;
    for (int p = 0; p < NUM_PORTS; p++) begin
      v[p] = dreq_sent[p].valid;
    end
    return v;
  endfunction
`endif

endmodule
