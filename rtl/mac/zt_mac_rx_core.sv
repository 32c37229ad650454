// =============================================================================
// zt_mac_rx_core.sv : receive beats and SFD stamps in the core domain
// =============================================================================

module zt_mac_rx_core
  import zt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and status
    input port_cfg_t i_cfg,
    input logic      i_core_ready,
    input timebus_t  i_timebus,
    input logic [EPS_W-1:0] i_eps,

    // FIFO read side
    input  logic     i_fifo_valid,
    input  rx_beat_t i_fifo_beat,
    input  logic     i_fifo_sfd_hi,
    input  logic     i_fifo_busy,
    output logic     o_fifo_pop,

    // SFD toggle from the receive domain
    input logic i_sfd_toggle,

    // Core
    output rx_beat_t  o_rx_beat,
    output rx_stamp_t o_rx_stamp,
    output port_evt_t o_evt,
    output len_evt_t  o_len_evt
);

  // Mean time from the SFD sampling edge to the reported core cycle, in ns.
  // One receive cycle to the toggle flop, one core cycle through the
  // synchronizer, and half of the 8 ns sampling grid.
  localparam int SYNC_LAT_NS = 36;

  localparam int ADJ_W = 18;
  localparam int DIFF_W = NS_W + 1;

  // ===========================================================================
  // Stamp synchronizer
  // ===========================================================================

  logic seen;
  logic fell;

  zt_sync_stamp u_sync_stamp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_toggle(i_sfd_toggle),
      .o_seen  (seen),
      .o_fell  (fell)
  );

  // ===========================================================================
  // Latency constants
  // ===========================================================================

  // Subtrahend for lane 0 is the latency plus 8 ns if the falling edge saw
  // the toggle first. Lane 1 refers 8 ns later, so its subtrahend is 8 less.
  // The wrap addends are 10^9 less each subtrahend.
  logic [ADJ_W-1:0] lat_lo_r;
  logic [ADJ_W-1:0] lat_mid_r;
  logic [ADJ_W-1:0] lat_hi_r;
  logic [ NS_W-1:0] wrap_lo_r;
  logic [ NS_W-1:0] wrap_mid_r;
  logic [ NS_W-1:0] wrap_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_lo_r   <= '0;
      lat_mid_r  <= '0;
      lat_hi_r   <= '0;
      wrap_lo_r  <= NS_W'(NS_PER_SEC);
      wrap_mid_r <= NS_W'(NS_PER_SEC);
      wrap_hi_r  <= NS_W'(NS_PER_SEC);
    end else begin
      lat_lo_r   <= ADJ_W'(i_cfg.rx_phy_lat) + ADJ_W'(SYNC_LAT_NS - LANE_NS);
      lat_mid_r  <= ADJ_W'(i_cfg.rx_phy_lat) + ADJ_W'(SYNC_LAT_NS);
      lat_hi_r   <= ADJ_W'(i_cfg.rx_phy_lat) + ADJ_W'(SYNC_LAT_NS + LANE_NS);
      wrap_lo_r  <= NS_W'(NS_PER_SEC - SYNC_LAT_NS + LANE_NS) - NS_W'(i_cfg.rx_phy_lat);
      wrap_mid_r <= NS_W'(NS_PER_SEC - SYNC_LAT_NS) - NS_W'(i_cfg.rx_phy_lat);
      wrap_hi_r  <= NS_W'(NS_PER_SEC - SYNC_LAT_NS - LANE_NS) - NS_W'(i_cfg.rx_phy_lat);
    end
  end

  // ===========================================================================
  // Receive PHY term
  // ===========================================================================

  // The term follows RR_EPS three cycles late. The SFD reaches the MAC in the
  // third core cycle before the one that sees its toggle: one receive cycle to
  // the toggle flop, up to one core cycle to the first synchronizer stage and
  // one more to the second. The stamp therefore takes the latency at the
  // RR_EPS in force when the SFD was received.
  logic [PHY_LAT_W-1:0] rx_lat_r;
  logic [EPS_W-1:0]     eps_r;
  phy_term_t            term_r;
  phy_term_t            term_sfd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_lat_r   <= '0;
      eps_r      <= '0;
      term_r     <= '0;
      term_sfd_r <= '0;
    end else begin
      rx_lat_r   <= i_cfg.rx_phy_lat;
      eps_r      <= i_eps;
      term_r     <= phy_term(rx_lat_r, eps_r);
      term_sfd_r <= term_r;
    end
  end

  // ===========================================================================
  // Stamp capture
  // ===========================================================================

  // Both lanes are stamped and wrapped in the cycle that sees the toggle,
  // the difference and its wrapped value side by side, so the sof cycle only
  // selects. The sof can leave the FIFO one cycle after the toggle is seen.
  // The receive term is taken off RR_ACC in the sof cycle, between registers,
  // to keep the subtraction off the time bus input.
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [SEC_W-1:0] sec_less;
    logic [SUB_W-1:0] sub;
    logic [NS_W-1:0]  ns0;
    logic [NS_W-1:0]  ns1;
    logic             borrow0;
    logic             borrow1;
  } capture_t;

  function automatic capture_t capture_time(
      input tod_t now, input logic [ADJ_W-1:0] sub0, input logic [ADJ_W-1:0] sub1,
      input logic [NS_W-1:0] wrap0, input logic [NS_W-1:0] wrap1);
    capture_t              value;
    logic     [DIFF_W-1:0] diff0;
    logic     [DIFF_W-1:0] diff1;
    logic     [  NS_W-1:0] wrapped0;
    logic     [  NS_W-1:0] wrapped1;
    diff0          = DIFF_W'(now.ns) - DIFF_W'(sub0);
    diff1          = DIFF_W'(now.ns) - DIFF_W'(sub1);
    wrapped0       = now.ns + wrap0;
    wrapped1       = now.ns + wrap1;
    value.sec      = now.sec;
    value.sec_less = now.sec - SEC_W'(1);
    value.sub      = now.frac[FRAC_W-1-:SUB_W];
    value.borrow0  = diff0[DIFF_W-1];
    value.borrow1  = diff1[DIFF_W-1];
    value.ns0      = diff0[DIFF_W-1] ? wrapped0 : NS_W'(diff0);
    value.ns1      = diff1[DIFF_W-1] ? wrapped1 : NS_W'(diff1);
    return value;
  endfunction

  logic     [   ADJ_W-1:0] sub_lane0;
  logic     [   ADJ_W-1:0] sub_lane1;
  logic     [    NS_W-1:0] wrap_lane0;
  logic     [    NS_W-1:0] wrap_lane1;

  capture_t                rc_cap_r;
  capture_t                tod_cap_r;
  logic     [RR_ACC_W-1:0] rr_acc_r;
  phy_term_t               term_cap_r;
  logic                    accept_r;

  assign sub_lane0  = fell ? lat_hi_r : lat_mid_r;
  assign sub_lane1  = fell ? lat_mid_r : lat_lo_r;
  assign wrap_lane0 = fell ? wrap_hi_r : wrap_mid_r;
  assign wrap_lane1 = fell ? wrap_mid_r : wrap_lo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= 1'b0;
    end else if (seen) begin
      accept_r <= i_core_ready && i_cfg.rx_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seen) begin
      rc_cap_r   <= capture_time(i_timebus.rc, sub_lane0, sub_lane1, wrap_lane0, wrap_lane1);
      tod_cap_r  <= capture_time(i_timebus.tod, sub_lane0, sub_lane1, wrap_lane0, wrap_lane1);
      rr_acc_r   <= i_timebus.rr_acc;
      term_cap_r <= term_sfd_r;
    end
  end

  // ===========================================================================
  // Lane select
  // ===========================================================================

  function automatic stamp_t lane_stamp(input capture_t cap, input logic hi);
    stamp_t value;
    logic   borrow;
    borrow    = hi ? cap.borrow1 : cap.borrow0;
    value.sub = cap.sub;
    value.ns  = hi ? cap.ns1 : cap.ns0;
    value.sec = borrow ? cap.sec_less : cap.sec;
    return value;
  endfunction

  stamp_t rc_stamp;
  stamp_t tod_stamp;

  assign rc_stamp  = lane_stamp(rc_cap_r, i_fifo_sfd_hi);
  assign tod_stamp = lane_stamp(tod_cap_r, i_fifo_sfd_hi);

  // ===========================================================================
  // Beat delivery
  // ===========================================================================

  logic                  pop;
  logic                  deliver;
  logic                  in_frame_r;
  logic                  in_frame_nxt;
  logic                  pass_r;
  logic                  pass_nxt;
  logic                  cut;
  rx_beat_t              beat_nxt;
  rx_stamp_t             stamp_nxt;
  port_evt_t             evt_nxt;

  // Frame length with FCS, held at its maximum
  logic      [LEN_W-1:0] len_r;
  logic      [LEN_W-1:0] len_nxt;
  logic      [LEN_W-1:0] len_sum;
  logic      [      1:0] beat_bytes;
  len_evt_t              len_evt_nxt;

  assign beat_bytes = i_fifo_beat.hi_valid ? 2'd2 : 2'd1;
  assign len_sum    = (len_r >= LEN_W'((1 << LEN_W) - 2)) ? '1 : len_r + LEN_W'(beat_bytes);

  assign pop        = i_fifo_valid;
  assign o_fifo_pop = pop;

  // A frame passes if its SFD was seen while the core was ready and the port
  // enabled. The choice holds until its eof.
  assign deliver    = pop && (i_fifo_beat.sof ? accept_r : pass_r);

  // The write side was reset in mid-frame, so end the frame here
  assign cut        = i_fifo_busy && in_frame_r;

  always_comb begin
    in_frame_nxt = in_frame_r;
    pass_nxt     = pass_r;
    beat_nxt     = '0;
    stamp_nxt    = '0;
    evt_nxt      = '0;
    len_nxt      = len_r;
    len_evt_nxt  = '0;

    if (cut) begin
      beat_nxt.valid    = 1'b1;
      beat_nxt.eof      = 1'b1;
      beat_nxt.hi_valid = 1'b0;
      beat_nxt.err      = FERR_RESET;
      evt_nxt.rx_reset  = 1'b1;
      in_frame_nxt      = 1'b0;
      pass_nxt          = 1'b0;
    end else if (pop) begin
      if (i_fifo_beat.sof) begin
        pass_nxt = accept_r && !i_fifo_beat.eof;
      end else if (i_fifo_beat.eof) begin
        pass_nxt = 1'b0;
      end
      in_frame_nxt = pass_nxt;

      if (deliver) begin
        beat_nxt       = i_fifo_beat;
        beat_nxt.valid = 1'b1;
        len_nxt        = i_fifo_beat.sof ? LEN_W'(beat_bytes) : len_sum;
        if (i_fifo_beat.sof) begin
          stamp_nxt.valid  = 1'b1;
          stamp_nxt.rc     = rc_stamp;
          stamp_nxt.tod    = tod_stamp;
          stamp_nxt.rr_acc = rr_acc_r - RR_ACC_W'(term_cap_r);
        end
        if (i_fifo_beat.eof) begin
          evt_nxt.rx_frame  = (i_fifo_beat.err == FERR_NONE);
          evt_nxt.rx_fcs    = (i_fifo_beat.err == FERR_FCS);
          evt_nxt.rx_runt   = (i_fifo_beat.err == FERR_RUNT);
          evt_nxt.rx_jabber = (i_fifo_beat.err == FERR_JABBER);
          evt_nxt.rx_phy    = (i_fifo_beat.err == FERR_PHY);
          len_evt_nxt.rx_valid = (i_fifo_beat.err == FERR_NONE);
          len_evt_nxt.rx_len   = len_nxt;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      pass_r     <= 1'b0;
      o_rx_beat  <= '0;
      o_rx_stamp <= '0;
      o_evt      <= '0;
      o_len_evt  <= '0;
      len_r      <= '0;
    end else begin
      in_frame_r <= in_frame_nxt;
      pass_r     <= pass_nxt;
      o_rx_beat  <= beat_nxt;
      o_rx_stamp <= stamp_nxt;
      o_evt      <= evt_nxt;
      o_len_evt  <= len_evt_nxt;
      len_r      <= len_nxt;
    end
  end

  // ===========================================================================
  // Unused configuration
  // ===========================================================================

  logic unused;
  assign unused = ^{i_cfg.tx_en, i_cfg.learn_en, i_cfg.max_len, i_cfg.pvid, i_cfg.def_tc,
                    i_cfg.ptp_tc, i_cfg.flood_mask, i_cfg.tx_phy_lat, i_cfg.link_delay,
                    i_timebus.rc.frac[FRAC_W-SUB_W-1:0], i_timebus.tod.frac[FRAC_W-SUB_W-1:0],
                    i_timebus.addend, i_timebus.tod_set, i_fifo_beat.valid};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_sof_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rx_beat.valid && o_rx_beat.sof) |-> !$past(
      in_frame_r
  ));

  a_body_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rx_beat.valid && !o_rx_beat.sof) |-> $past(
      in_frame_r
  ));

  a_stamp_with_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_stamp.valid == (o_rx_beat.valid && o_rx_beat.sof));

  a_half_only_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rx_beat.valid && !o_rx_beat.hi_valid) |-> o_rx_beat.eof);

  a_err_only_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rx_beat.valid && !o_rx_beat.eof) |-> o_rx_beat.err == FERR_NONE);

  // Every popped beat belongs to a frame whose sof was popped, whether the
  // frame passes or not
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_fifo_busy) begin
      open_r <= 1'b0;
    end else if (pop) begin
      open_r <= !i_fifo_beat.eof;
    end
  end

  a_pop_sof_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop && i_fifo_beat.sof) |-> !open_r);

  a_pop_body_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop && !i_fifo_beat.sof) |-> open_r);

  a_stamp_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_stamp.valid |-> (o_rx_stamp.rc.ns < NS_W'(NS_PER_SEC) &&
                          o_rx_stamp.tod.ns < NS_W'(NS_PER_SEC)));

  // The capture registers load at the end of the cycle that sees the toggle
  a_stamp_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen |-> !(pop && i_fifo_beat.sof));

  // A first beat never follows a last beat in the next cycle. The framer
  // writes them at least three receive cycles apart. With both clocks within
  // 100 ppm the read side loses a cycle to the writes at most once in 5,000
  // beats, and a frame has at most 1,024, so the last beat's wait and the
  // gap cannot both lose one.
  a_frame_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_beat.valid && o_rx_beat.eof |=> !(o_rx_beat.valid && o_rx_beat.sof));
`endif

endmodule
