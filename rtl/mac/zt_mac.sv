// =============================================================================
// zt_mac.sv : Ethernet MAC of one switch port
// =============================================================================

module zt_mac
  import zt_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Receive PHY, own clock domain
    input logic        i_rx_clk,
    input logic        i_rx_rst_n,
    input logic [15:0] i_rx_data,
    input logic [ 1:0] i_rx_dv,
    input logic [ 1:0] i_rx_er,

    // Transmit PHY
    output logic [15:0] o_tx_data,
    output logic [ 1:0] o_tx_en,
    output logic [ 1:0] o_tx_er,

    // Configuration, status and time
    input port_cfg_t i_cfg,
    input logic      i_core_ready,
    input timebus_t  i_timebus,
    input logic [EPS_W-1:0] i_rr_eps,

    // Receive to the core
    output rx_beat_t  o_rx_beat,
    output rx_stamp_t o_rx_stamp,

    // Transmit from the core
    input  tx_beat_t   i_tx_beat,
    output logic       o_tx_ready,
    output tx_commit_t o_tx_commit,
    output tx_stamp_t  o_tx_stamp,

    // Statistics
    output port_evt_t o_evt,
    output len_evt_t  o_len_evt
);

  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_W = $bits(rx_beat_t) + 1;

  // ===========================================================================
  // Receive reset tree
  // ===========================================================================

  localparam int RX_RST_MAC = 0;
  localparam int RX_RST_FIFO = 1;
  localparam int RX_RST_COPIES = 2;

  logic [RX_RST_COPIES-1:0] rx_rst_n;

  zt_rst_sync #(
      .COPIES(RX_RST_COPIES)
  ) u_rx_rst (
      .i_clk  (i_rx_clk),
      .i_rst_n(i_rx_rst_n),
      .o_rst_n(rx_rst_n)
  );

  // ===========================================================================
  // Receive domain
  // ===========================================================================

  logic     wr_busy;
  logic     wr_en;
  rx_beat_t wr_beat;
  logic     wr_sfd_hi;
  logic     wr_full;
  logic     sfd_toggle;

  zt_mac_rx u_rx (
      .i_rx_clk     (i_rx_clk),
      .i_rx_rst_n   (rx_rst_n[RX_RST_MAC]),
      .i_rx_data    (i_rx_data),
      .i_rx_dv      (i_rx_dv),
      .i_rx_er      (i_rx_er),
      .i_max_len    (i_cfg.max_len),
      .i_rx_en      (i_cfg.rx_en),
      .i_fifo_busy  (wr_busy),
      .o_fifo_wr    (wr_en),
      .o_fifo_beat  (wr_beat),
      .o_fifo_sfd_hi(wr_sfd_hi),
      .o_sfd_toggle (sfd_toggle)
  );

  // ===========================================================================
  // Clock crossing
  // ===========================================================================

  logic     rd_busy;
  logic     rd_valid;
  logic     rd_pop;
  rx_beat_t rd_beat;
  logic     rd_sfd_hi;

  zt_cdc_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_wr_clk  (i_rx_clk),
      .i_wr_rst_n(rx_rst_n[RX_RST_FIFO]),
      .i_wr_en   (wr_en),
      .i_wr_data ({wr_sfd_hi, wr_beat}),
      .o_wr_full (wr_full),
      .o_wr_busy (wr_busy),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .i_rd_en   (rd_pop),
      .o_rd_data ({rd_sfd_hi, rd_beat}),
      .o_rd_valid(rd_valid),
      .o_rd_busy (rd_busy)
  );

  // ===========================================================================
  // Core domain, receive
  // ===========================================================================

  port_evt_t rx_evt;
  len_evt_t  rx_len_evt;

  zt_mac_rx_core u_rx_core (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_core_ready (i_core_ready),
      .i_timebus    (i_timebus),
      .i_eps        (i_rr_eps),
      .i_fifo_valid (rd_valid),
      .i_fifo_beat  (rd_beat),
      .i_fifo_sfd_hi(rd_sfd_hi),
      .i_fifo_busy  (rd_busy),
      .o_fifo_pop   (rd_pop),
      .i_sfd_toggle (sfd_toggle),
      .o_rx_beat    (o_rx_beat),
      .o_rx_stamp   (o_rx_stamp),
      .o_evt        (rx_evt),
      .o_len_evt    (rx_len_evt)
  );

  // ===========================================================================
  // Core domain, transmit
  // ===========================================================================

  logic     tx_frame;
  len_evt_t tx_len_evt;

  zt_mac_tx u_tx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_timebus  (i_timebus),
      .i_tx_beat  (i_tx_beat),
      .o_tx_ready (o_tx_ready),
      .o_tx_commit(o_tx_commit),
      .o_tx_stamp (o_tx_stamp),
      .o_tx_frame (tx_frame),
      .o_len_evt  (tx_len_evt),
      .o_tx_data  (o_tx_data),
      .o_tx_en    (o_tx_en),
      .o_tx_er    (o_tx_er)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    o_evt          = rx_evt;
    o_evt.tx_frame = tx_frame;
  end

  always_comb begin
    o_len_evt          = rx_len_evt;
    o_len_evt.tx_valid = tx_len_evt.tx_valid;
    o_len_evt.tx_len   = tx_len_evt.tx_len;
  end

  logic unused;
  assign unused = ^{wr_full, PORT, tx_len_evt.rx_valid, tx_len_evt.rx_len};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The read side drains one beat per core cycle and the write side makes at
  // most one per receive cycle, so the FIFO never fills.
  a_fifo_room :
  assert property (@(posedge i_rx_clk) disable iff (!rx_rst_n[RX_RST_FIFO]) wr_en |-> !wr_full);

  a_evt_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_evt.rx_frame, o_evt.rx_fcs, o_evt.rx_runt, o_evt.rx_jabber, o_evt.rx_phy, o_evt.rx_reset}
  ));
`endif

endmodule
