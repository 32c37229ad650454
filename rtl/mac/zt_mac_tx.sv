// =============================================================================
// zt_mac_tx.sv : transmit framing, gap and egress SFD stamp
// =============================================================================

module zt_mac_tx
  import zt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and time
    input port_cfg_t i_cfg,
    input timebus_t  i_timebus,

    // Beats from the egress editor
    input  tx_beat_t   i_tx_beat,
    output logic       o_tx_ready,
    output tx_commit_t o_tx_commit,
    output tx_stamp_t  o_tx_stamp,
    output logic       o_tx_frame,
    output len_evt_t   o_len_evt,

    // PHY
    output logic [15:0] o_tx_data,
    output logic [ 1:0] o_tx_en,
    output logic [ 1:0] o_tx_er
);

  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD = 8'hD5;
  localparam int GAP = 12;
  localparam int GAP_W = 4;
  localparam int SUM_W = 32;

  // Commit to SFD, counted from the cycle that shows o_tx_commit
  localparam logic [2:0] SFD_CYCLES_LANE1 = 3'd3;
  localparam logic [2:0] SFD_CYCLES_LANE0 = 3'd4;

  typedef enum logic [1:0] {
    TX_IDLE = 2'd0,
    TX_PRE  = 2'd1,
    TX_DATA = 2'd2,
    TX_TAIL = 2'd3
  } tx_state_e;

  // ===========================================================================
  // Framing
  // ===========================================================================

  // With lane_r clear the preamble starts in lane 0, the SFD falls in lane 1
  // and beats go out as they come. With lane_r set everything is one byte
  // later and the high byte of each beat waits in hold_byte_r.
  tx_state_e             state_r;
  tx_state_e             state_nxt;
  logic                  lane_r;
  logic                  lane_nxt;
  logic      [      1:0] pre_cnt_r;
  logic      [      1:0] pre_cnt_nxt;
  logic      [GAP_W-1:0] gap_r;
  logic      [GAP_W-1:0] gap_nxt;
  logic                  first_r;
  logic                  first_nxt;
  logic      [      7:0] hold_byte_r;
  logic      [      7:0] hold_byte_nxt;
  logic                  hold_err_r;
  logic                  hold_err_nxt;

  logic      [     15:0] data_nxt;
  logic      [      1:0] en_nxt;
  logic      [      1:0] er_nxt;
  logic                  sfd_nxt;
  logic                  commit;
  logic                  consume;
  logic                  last;

  // Length with FCS of the frame being sent, held at its maximum
  logic      [LEN_W-1:0] len_r;
  logic      [LEN_W-1:0] len_sum;

  assign len_sum = (len_r >= LEN_W'((1 << LEN_W) - 2)) ? '1 :
                   len_r + (i_tx_beat.hi_valid ? LEN_W'(2) : LEN_W'(1));

  assign consume = (state_r == TX_DATA);
  assign last = consume && i_tx_beat.eof;
  assign commit = (state_r == TX_IDLE) && i_tx_beat.valid && i_tx_beat.sof && (gap_r <= GAP_W'(1));

  always_comb begin
    state_nxt     = state_r;
    lane_nxt      = lane_r;
    pre_cnt_nxt   = pre_cnt_r;
    gap_nxt       = gap_r;
    first_nxt     = first_r;
    hold_byte_nxt = hold_byte_r;
    hold_err_nxt  = hold_err_r;
    data_nxt      = '0;
    en_nxt        = '0;
    er_nxt        = '0;
    sfd_nxt       = 1'b0;

    unique case (state_r)
      TX_IDLE: begin
        gap_nxt = (gap_r > GAP_W'(2)) ? gap_r - GAP_W'(2) : '0;
        if (commit) begin
          state_nxt   = TX_PRE;
          lane_nxt    = (gap_r == GAP_W'(1));
          pre_cnt_nxt = '0;
          first_nxt   = 1'b1;
          data_nxt    = {PREAMBLE, PREAMBLE};
          en_nxt      = lane_nxt ? 2'b10 : 2'b11;
        end
      end

      TX_PRE: begin
        pre_cnt_nxt = pre_cnt_r + 2'd1;
        data_nxt    = {PREAMBLE, PREAMBLE};
        en_nxt      = 2'b11;
        if (pre_cnt_r == 2'd2) begin
          state_nxt = TX_DATA;
          if (!lane_r) begin
            data_nxt = {SFD, PREAMBLE};
            sfd_nxt  = 1'b1;
          end
        end
      end

      TX_DATA: begin
        first_nxt = 1'b0;
        if (!lane_r) begin
          data_nxt = i_tx_beat.data;
          en_nxt   = {i_tx_beat.hi_valid, 1'b1};
          er_nxt   = {i_tx_beat.hi_valid, 1'b1} & {2{i_tx_beat.err}};
          if (i_tx_beat.eof) begin
            state_nxt = TX_IDLE;
            gap_nxt   = i_tx_beat.hi_valid ? GAP_W'(GAP) : GAP_W'(GAP - 1);
          end
        end else begin
          data_nxt      = {i_tx_beat.data[7:0], first_r ? SFD : hold_byte_r};
          en_nxt        = 2'b11;
          er_nxt        = {i_tx_beat.err, first_r ? 1'b0 : hold_err_r};
          sfd_nxt       = first_r;
          hold_byte_nxt = i_tx_beat.data[15:8];
          hold_err_nxt  = i_tx_beat.err;
          if (i_tx_beat.eof) begin
            state_nxt = i_tx_beat.hi_valid ? TX_TAIL : TX_IDLE;
            gap_nxt   = GAP_W'(GAP);
          end
        end
      end

      TX_TAIL: begin
        data_nxt  = {8'h00, hold_byte_r};
        en_nxt    = 2'b01;
        er_nxt    = {1'b0, hold_err_r};
        state_nxt = TX_IDLE;
        gap_nxt   = GAP_W'(GAP - 1);
      end

      default: begin
        state_nxt = TX_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= TX_IDLE;
      lane_r      <= 1'b0;
      pre_cnt_r   <= '0;
      gap_r       <= '0;
      first_r     <= 1'b0;
      hold_err_r  <= 1'b0;
      o_tx_data   <= '0;
      o_tx_en     <= '0;
      o_tx_er     <= '0;
      o_tx_commit <= '0;
      o_tx_frame  <= 1'b0;
      o_len_evt   <= '0;
      len_r       <= '0;
    end else begin
      state_r <= state_nxt;
      lane_r <= lane_nxt;
      pre_cnt_r <= pre_cnt_nxt;
      gap_r <= gap_nxt;
      first_r <= first_nxt;
      hold_err_r <= hold_err_nxt;
      o_tx_data <= data_nxt;
      o_tx_en <= en_nxt;
      o_tx_er <= er_nxt;
      o_tx_commit.valid <= commit;
      o_tx_commit.cycles <= commit ? ((gap_r == GAP_W'(1)) ? SFD_CYCLES_LANE0 : SFD_CYCLES_LANE1)
                                   : 3'd0;
      o_tx_commit.sfd_hi <= commit && (gap_r != GAP_W'(1));
      o_tx_frame <= last;
      o_len_evt.tx_valid <= last;
      o_len_evt.tx_len <= last ? len_sum : '0;
      if (commit) begin
        len_r <= '0;
      end else if (consume) begin
        len_r <= len_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hold_byte_r <= hold_byte_nxt;
  end

  assign o_tx_ready = consume;

  // ===========================================================================
  // Egress stamp
  // ===========================================================================

  // Offsets are kept ready with and without the lane delay, and once more less
  // a second, so the add and the wrap test run side by side.
  logic [SUM_W-1:0] adj_lane0_r;
  logic [SUM_W-1:0] adj_lane1_r;
  logic [SUM_W-1:0] adj_wrap0_r;
  logic [SUM_W-1:0] adj_wrap1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adj_lane0_r <= '0;
      adj_lane1_r <= '0;
      adj_wrap0_r <= '0;
      adj_wrap1_r <= '0;
    end else begin
      adj_lane0_r <= SUM_W'(i_cfg.tx_phy_lat);
      adj_lane1_r <= SUM_W'(i_cfg.tx_phy_lat) + SUM_W'(LANE_NS);
      adj_wrap0_r <= SUM_W'(i_cfg.tx_phy_lat) - SUM_W'(NS_PER_SEC);
      adj_wrap1_r <= SUM_W'(i_cfg.tx_phy_lat) + SUM_W'(LANE_NS) - SUM_W'(NS_PER_SEC);
    end
  end

  // Stage 1, counter in the launch cycle
  logic             sfd_r;
  logic             sfd_hi_r;
  logic             cap_valid_r;
  tod_t             cap_rc_r;
  tod_t             cap_tod_r;
  logic [SUM_W-1:0] cap_adj_r;
  logic [SUM_W-1:0] cap_wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfd_r       <= 1'b0;
      sfd_hi_r    <= 1'b0;
      cap_valid_r <= 1'b0;
    end else begin
      sfd_r       <= sfd_nxt;
      sfd_hi_r    <= !lane_r;
      cap_valid_r <= sfd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sfd_r) begin
      cap_rc_r   <= i_timebus.rc;
      cap_tod_r  <= i_timebus.tod;
      cap_adj_r  <= sfd_hi_r ? adj_lane1_r : adj_lane0_r;
      cap_wrap_r <= sfd_hi_r ? adj_wrap1_r : adj_wrap0_r;
    end
  end

  // Stage 2, sums
  logic             sum_valid_r;
  logic [SUM_W-1:0] rc_sum_r;
  logic [SUM_W-1:0] rc_wrap_r;
  logic [SUM_W-1:0] tod_sum_r;
  logic [SUM_W-1:0] tod_wrap_r;
  logic [SEC_W-1:0] rc_sec_r;
  logic [SEC_W-1:0] tod_sec_r;
  logic [SUB_W-1:0] rc_sub_r;
  logic [SUB_W-1:0] tod_sub_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= cap_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_valid_r) begin
      rc_sum_r   <= SUM_W'(cap_rc_r.ns) + cap_adj_r;
      rc_wrap_r  <= SUM_W'(cap_rc_r.ns) + cap_wrap_r;
      tod_sum_r  <= SUM_W'(cap_tod_r.ns) + cap_adj_r;
      tod_wrap_r <= SUM_W'(cap_tod_r.ns) + cap_wrap_r;
      rc_sec_r   <= cap_rc_r.sec;
      tod_sec_r  <= cap_tod_r.sec;
      rc_sub_r   <= cap_rc_r.frac[FRAC_W-1-:SUB_W];
      tod_sub_r  <= cap_tod_r.frac[FRAC_W-1-:SUB_W];
    end
  end

  // Stage 3, wrap at one second
  function automatic stamp_t wrap_stamp(input logic [SEC_W-1:0] sec, input logic [SUB_W-1:0] sub,
                                        input logic [NS_W-1:0] sum, input logic [SUM_W-1:0] wrap);
    stamp_t value;
    value.sub = sub;
    if (!wrap[SUM_W-1]) begin
      value.ns  = NS_W'(wrap);
      value.sec = sec + SEC_W'(1);
    end else begin
      value.ns  = sum;
      value.sec = sec;
    end
    return value;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tx_stamp <= '0;
    end else begin
      o_tx_stamp.valid <= sum_valid_r;
      o_tx_stamp.rc    <= wrap_stamp(rc_sec_r, rc_sub_r, rc_sum_r[NS_W-1:0], rc_wrap_r);
      o_tx_stamp.tod   <= wrap_stamp(tod_sec_r, tod_sub_r, tod_sum_r[NS_W-1:0], tod_wrap_r);
    end
  end

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused;
  assign unused = ^{i_cfg.rx_en, i_cfg.tx_en, i_cfg.learn_en, i_cfg.max_len, i_cfg.pvid,
                    i_cfg.def_tc, i_cfg.ptp_tc, i_cfg.flood_mask, i_cfg.rx_phy_lat,
                    i_cfg.link_delay, i_timebus.rr_acc, i_timebus.addend, i_timebus.tod_set,
                    cap_rc_r.frac[FRAC_W-SUB_W-1:0], cap_tod_r.frac[FRAC_W-SUB_W-1:0],
                    rc_sum_r[SUM_W-1:NS_W], tod_sum_r[SUM_W-1:NS_W], rc_wrap_r[NS_W+:1],
                    tod_wrap_r[NS_W+:1]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pull_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_ready |-> i_tx_beat.valid);

  a_pull_first_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_ready && first_r) |-> i_tx_beat.sof);

  a_pull_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_ready && !first_r) |-> !i_tx_beat.sof);

  a_half_only_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_ready && !i_tx_beat.hi_valid) |-> i_tx_beat.eof);

  a_commit_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> gap_r <= GAP_W'(1));

  a_sfd_lane1_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_commit.valid && o_tx_commit.cycles == SFD_CYCLES_LANE1) |-> ##3 (sfd_r && sfd_hi_r));

  a_sfd_lane0_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_commit.valid && o_tx_commit.cycles == SFD_CYCLES_LANE0) |-> ##4 (sfd_r && !sfd_hi_r));
`endif

endmodule
