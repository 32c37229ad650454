// =============================================================================
// zt_gcl.sv : gate engines and transmission selection
// =============================================================================

module zt_gcl
  import zt_pkg::*;
  import zt_gcl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Only the ToD, its set pulse and PTP_TC of the MAC ports are used
  /* verilator lint_off UNUSEDSIGNAL */
  input timebus_t                   i_timebus,
  input port_cfg_t [NUM_BPORTS-1:0] i_port_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Sources and the egress lanes
  input  qhead_t    [NUM_PORTS-1:0][NUM_TC-1:0] i_qhead,
  input  qhead_t    [NUM_PORTS-1:0]             i_local_head,
  input  logic      [NUM_PORTS-1:0]             i_sel_req,
  output eg_grant_t [NUM_PORTS-1:0]             o_grant,

  // Transmit beats toward the MACs
  input tx_beat_t [NUM_PORTS-1:0] i_tx_beat,
  input logic     [NUM_PORTS-1:0] i_tx_ready,

  // Register window
  input  reg_req_t i_reg_req,
  output reg_rsp_t o_reg_rsp,
  output logic     o_irq,

  output port_evt_t [NUM_PORTS-1:0] o_evt
);

  // ===========================================================================
  // Time
  // ===========================================================================

  gtime_t now;
  gtime_t limit_r;

  assign now = to_gtime(i_timebus.tod);

  // The horizon is taken from the ToD of the cycle before, which keeps the
  // sum off the fetch step. It only ends the horizon one cycle nearer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      limit_r <= time_add(now, IVL_W'(FETCH_AHEAD));
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  sched_status_t [NUM_PORTS-1:0] status;
  logic          [NUM_PORTS-1:0] swap;
  sched_t        [NUM_PORTS-1:0] admin;
  logic          [NUM_PORTS-1:0] change;
  sel_cfg_t      [NUM_PORTS-1:0] sel_cfg;
  list_req_t                     list_req;
  logic          [NUM_PORTS-1:0] list_ack;
  entry_t        [NUM_PORTS-1:0] list_rdata;

  zt_gcl_regs u_regs (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_reg_req   (i_reg_req),
    .o_reg_rsp   (o_reg_rsp),
    .o_irq       (o_irq),
    .i_status    (status),
    .i_swap      (swap),
    .o_admin     (admin),
    .o_change    (change),
    .o_sel_cfg   (sel_cfg),
    .o_list_req  (list_req),
    .i_list_ack  (list_ack),
    .i_list_rdata(list_rdata)
  );

  // ===========================================================================
  // Port engines
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    list_req_t                          port_list_req;
    logic      [NUM_TC-1:0]             gates;
    logic      [NUM_TC-1:0][OPEN_W-1:0] open_left;
    logic                               busy;
    logic                               gb_hold;
    logic                               tx_overrun;

    always_comb begin
      port_list_req       = list_req;
      port_list_req.valid = list_req.valid && (list_req.port == 3'(p));
    end

    zt_gcl_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_now       (now),
      .i_limit     (limit_r),
      .i_tod_set   (i_timebus.tod_set),
      .i_admin     (admin[p]),
      .i_change    (change[p]),
      .i_list_req  (port_list_req),
      .o_list_ack  (list_ack[p]),
      .o_list_rdata(list_rdata[p]),
      .o_status    (status[p]),
      .o_swap      (swap[p]),
      .o_gates     (gates),
      .o_open_left (open_left),
      .o_busy      (busy)
    );

    zt_gcl_sel u_sel (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_gates     (gates),
      .i_open_left (open_left),
      .i_busy      (busy),
      .i_cfg       (sel_cfg[p]),
      .i_ptp_tc    (i_port_cfg[p].ptp_tc),
      .i_qhead     (i_qhead[p]),
      .i_local_head(i_local_head[p]),
      .i_sel_req   (i_sel_req[p]),
      .o_grant     (o_grant[p]),
      .i_tx_beat   (i_tx_beat[p]),
      .i_tx_ready  (i_tx_ready[p]),
      .o_gb_hold   (gb_hold),
      .o_tx_overrun(tx_overrun)
    );

    always_comb begin
      o_evt[p]            = '0;
      o_evt[p].gb_hold    = gb_hold;
      o_evt[p].tx_overrun = tx_overrun;
    end
  end

endmodule
