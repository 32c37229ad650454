// =============================================================================
// zt_mac_rx.sv : receive framer in the PHY clock domain
// =============================================================================

module zt_mac_rx
  import zt_pkg::*;
  import zt_mac_crc::*;
(
    input logic i_rx_clk,
    input logic i_rx_rst_n,

    // PHY
    input logic [15:0] i_rx_data,
    input logic [ 1:0] i_rx_dv,
    input logic [ 1:0] i_rx_er,

    // Configuration, core domain, quasi-static
    input logic [LEN_W-1:0] i_max_len,
    input logic             i_rx_en,

    // FIFO write side
    input  logic     i_fifo_busy,
    output logic     o_fifo_wr,
    output rx_beat_t o_fifo_beat,
    output logic     o_fifo_sfd_hi,

    // SFD toggle to the stamp synchronizer
    output logic o_sfd_toggle
);

  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD = 8'hD5;
  localparam int MIN_PRE = 2;

  typedef enum logic [1:0] {
    RX_WAIT = 2'd0,
    RX_IDLE = 2'd1,
    RX_PRE  = 2'd2,
    RX_DATA = 2'd3
  } rx_state_e;

  // ===========================================================================
  // Pin registers
  // ===========================================================================

  logic [15:0] pin_data_r;
  logic [ 1:0] pin_dv_r;
  logic [ 1:0] pin_er_r;

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      pin_data_r <= '0;
      pin_dv_r   <= '0;
      pin_er_r   <= '0;
    end else begin
      pin_data_r <= i_rx_data;
      pin_dv_r   <= i_rx_dv;
      pin_er_r   <= i_rx_er;
    end
  end

  // ===========================================================================
  // Configuration crossing
  // ===========================================================================

  logic [LEN_W-1:0] max_len;
  logic             rx_en;

  // Not cleared by the receive reset, so a frame right after that reset sees
  // the configuration. The reset lasts longer than the chain.
  zt_sync #(
      .WIDTH (LEN_W + 1),
      .STAGES(2),
      .SETTLE(1'b1)
  ) u_sync_cfg (
      .i_clk  (i_rx_clk),
      .i_rst_n(1'b1),
      .i_d    ({i_rx_en, i_max_len}),
      .o_q    ({rx_en, max_len})
  );

  // ===========================================================================
  // Framer
  // ===========================================================================

  rx_state_e             state_r;
  rx_state_e             state_nxt;
  logic                  held_valid_r;
  logic                  held_valid_nxt;
  logic      [      1:0] pre_cnt_r;
  logic      [      1:0] pre_cnt_nxt;
  logic                  pre_err_r;
  logic                  pre_err_nxt;
  logic      [LEN_W-1:0] count_r;
  logic      [LEN_W-1:0] count_nxt;
  logic                  phy_r;
  logic                  phy_nxt;
  logic                  jabber_r;
  logic                  jabber_nxt;
  logic                  sfd_hi_r;
  logic                  sfd_hi_nxt;
  logic                  toggle_r;
  logic                  toggle_nxt;
  logic      [      1:0] at_max_r;
  logic      [      1:0] at_max_nxt;
  logic      [      1:0] lane_byte;
  logic                  frame_start;
  logic                  frame_end;
  logic                  frame_abort;
  logic      [      7:0] lane_data;
  logic                  lane_full;
  logic                  lane_taken;
  logic                  phy_end;

  // ===========================================================================
  // Length limits
  // ===========================================================================

  // at_max_r[k] is set when count_r + k has reached max_len, so neither lane
  // waits for a count increment before its length check.
  logic      [      3:0] count_ge;
  logic      [      3:0] start_ge;
  logic      [      1:0] count_added;
  logic      [      1:0] at_idx;
  logic      [LEN_W-1:0] count_base;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      count_ge[j] = ((LEN_W + 1)'(count_r) + (LEN_W + 1)'(j)) >= (LEN_W + 1)'(max_len);
    end
    for (int j = 0; j < 4; j++) begin
      start_ge[j] = LEN_W'(j) >= max_len;
    end
  end

  // Lanes are taken in wire order, lane 0 first, each from the state that the
  // lane before it left.
  always_comb begin
    state_nxt   = state_r;
    pre_cnt_nxt = pre_cnt_r;
    pre_err_nxt = pre_err_r;
    count_nxt   = count_r;
    phy_nxt     = phy_r;
    jabber_nxt  = jabber_r;
    sfd_hi_nxt  = sfd_hi_r;
    toggle_nxt  = toggle_r;
    lane_byte   = '0;
    frame_start = 1'b0;
    frame_end   = 1'b0;
    lane_data   = '0;
    lane_full   = 1'b0;
    lane_taken  = 1'b0;
    phy_end     = 1'b0;

    for (int l = 0; l < 2; l++) begin
      lane_data = pin_data_r[8*l+:8];

      // Bytes before this lane, from a frame that started in lane 0 or from
      // count_r plus a byte taken in lane 0
      if (frame_start) begin
        lane_full  = start_ge[0];
        lane_taken = 1'b0;
      end else if (lane_byte[0]) begin
        lane_full  = at_max_r[1];
        lane_taken = 1'b1;
      end else begin
        lane_full  = at_max_r[0];
        lane_taken = |count_r;
      end

      // A PHY error ends the frame in front of the errored byte, as a jabber
      // does. An error in the preamble or the first byte keeps that byte,
      // because a frame with no byte cannot be delivered or counted.
      phy_end = (pin_er_r[l] || phy_nxt) && lane_taken;
      unique case (state_nxt)
        RX_WAIT: begin
          if (!pin_dv_r[l]) begin
            state_nxt = RX_IDLE;
          end
        end

        RX_IDLE: begin
          if (pin_dv_r[l]) begin
            if (lane_data == PREAMBLE) begin
              state_nxt   = RX_PRE;
              pre_cnt_nxt = 2'd1;
              pre_err_nxt = pin_er_r[l];
            end else begin
              state_nxt = RX_WAIT;
            end
          end
        end

        RX_PRE: begin
          if (!pin_dv_r[l]) begin
            state_nxt = RX_IDLE;
          end else if (lane_data == PREAMBLE) begin
            pre_cnt_nxt = (pre_cnt_nxt == 2'(MIN_PRE)) ? pre_cnt_nxt : pre_cnt_nxt + 2'd1;
            pre_err_nxt = pre_err_nxt | pin_er_r[l];
          end else if (lane_data == SFD && pre_cnt_nxt == 2'(MIN_PRE) && rx_en) begin
            state_nxt   = RX_DATA;
            frame_start = 1'b1;
            sfd_hi_nxt  = 1'(l);
            phy_nxt     = pre_err_nxt | pin_er_r[l];
            jabber_nxt  = 1'b0;
            toggle_nxt  = !toggle_r;
          end else begin
            state_nxt = RX_WAIT;
          end
        end

        RX_DATA: begin
          if (!pin_dv_r[l]) begin
            state_nxt = RX_IDLE;
            frame_end = 1'b1;
          end else if (lane_full) begin
            state_nxt  = RX_WAIT;
            frame_end  = 1'b1;
            jabber_nxt = 1'b1;
          end else if (phy_end) begin
            state_nxt = RX_WAIT;
            frame_end = 1'b1;
            phy_nxt   = 1'b1;
          end else begin
            lane_byte[l] = 1'b1;
            phy_nxt      = phy_nxt | pin_er_r[l];
          end
        end

        default: begin
          state_nxt = RX_WAIT;
        end
      endcase
    end

    // Count and limit flags, one adder after both lanes
    count_base  = frame_start ? '0 : count_r;
    count_added = 2'(lane_byte[0]) + 2'(lane_byte[1]);
    count_nxt   = count_base + LEN_W'(count_added);
    for (int k = 0; k < 2; k++) begin
      at_idx        = count_added + 2'(k);
      at_max_nxt[k] = frame_start ? start_ge[at_idx] : count_ge[at_idx];
    end

    // The FIFO went into reset under a frame, so the frame is given up. A
    // frame that starts while the FIFO still ends a reset handshake is kept
    // if the FIFO is free by its first write.
    frame_abort = i_fifo_busy && held_valid_r;
    if (frame_abort && state_nxt == RX_DATA) begin
      state_nxt = RX_WAIT;
    end
  end

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      state_r   <= RX_WAIT;
      pre_cnt_r <= '0;
      pre_err_r <= 1'b0;
      count_r   <= '0;
      at_max_r  <= '0;
      phy_r     <= 1'b0;
      jabber_r  <= 1'b0;
      sfd_hi_r  <= 1'b0;
      toggle_r  <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      pre_cnt_r <= pre_cnt_nxt;
      pre_err_r <= pre_err_nxt;
      count_r   <= count_nxt;
      at_max_r  <= at_max_nxt;
      phy_r     <= phy_nxt;
      jabber_r  <= jabber_nxt;
      sfd_hi_r  <= sfd_hi_nxt;
      toggle_r  <= toggle_nxt;
    end
  end

  // ===========================================================================
  // Lane alignment
  // ===========================================================================

  // Bytes of one frame queue up as pending byte, then this beat's lanes. Two
  // of them make a beat, which waits in held until the next beat or the end
  // of the frame says whether it is the last.
  logic        pend_valid_r;
  logic        pend_valid_nxt;
  logic [ 7:0] pend_byte_r;
  logic [ 7:0] pend_byte_nxt;
  logic        held_sof_r;
  logic        held_sof_nxt;
  logic        held_hi_r;
  logic        held_hi_nxt;
  logic [15:0] held_data_r;
  logic [15:0] held_data_nxt;
  logic        held_last_r;
  logic        held_last_nxt;
  logic        first_r;
  logic        first_nxt;

  logic [ 1:0] total;
  logic [ 7:0] byte0;
  logic [ 7:0] byte1;
  logic [ 7:0] byte2;
  logic [ 7:0] first_new;
  logic        beat_new;
  logic        beat_full;
  logic        write;

  always_comb begin
    first_new = lane_byte[0] ? pin_data_r[7:0] : pin_data_r[15:8];
    total     = 2'(pend_valid_r) + 2'(lane_byte[0]) + 2'(lane_byte[1]);
    if (pend_valid_r) begin
      byte0 = pend_byte_r;
      byte1 = first_new;
      byte2 = pin_data_r[15:8];
    end else begin
      byte0 = first_new;
      byte1 = pin_data_r[15:8];
      byte2 = pin_data_r[15:8];
    end

    beat_full      = (total >= 2'd2);
    beat_new       = beat_full || (frame_end && total == 2'd1);
    write          = held_valid_r && (beat_new || held_last_r) && !frame_abort;

    pend_valid_nxt = pend_valid_r;
    pend_byte_nxt  = pend_byte_r;
    held_valid_nxt = held_valid_r;
    held_sof_nxt   = held_sof_r;
    held_hi_nxt    = held_hi_r;
    held_data_nxt  = held_data_r;
    held_last_nxt  = held_last_r;
    first_nxt      = first_r;

    if (write) begin
      held_valid_nxt = 1'b0;
      held_last_nxt  = 1'b0;
    end

    if (frame_start) begin
      first_nxt = 1'b1;
    end

    if (beat_new) begin
      held_valid_nxt = 1'b1;
      held_sof_nxt   = first_r;
      held_hi_nxt    = beat_full;
      held_data_nxt  = {beat_full ? byte1 : 8'h00, byte0};
      held_last_nxt  = frame_end;
      first_nxt      = 1'b0;
    end else if (frame_end && held_valid_r) begin
      held_last_nxt = 1'b1;
    end

    if (total == 2'd3) begin
      pend_valid_nxt = 1'b1;
      pend_byte_nxt  = byte2;
    end else if (total == 2'd1 && !frame_end) begin
      pend_valid_nxt = 1'b1;
      pend_byte_nxt  = byte0;
    end else begin
      pend_valid_nxt = 1'b0;
    end

    if (frame_abort || frame_start) begin
      pend_valid_nxt = frame_start && lane_byte[1];
      pend_byte_nxt  = pin_data_r[15:8];
    end

    if (frame_abort) begin
      held_valid_nxt = 1'b0;
      held_last_nxt  = 1'b0;
      first_nxt      = 1'b0;
    end
  end

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      pend_valid_r <= 1'b0;
      held_valid_r <= 1'b0;
      held_last_r  <= 1'b0;
      first_r      <= 1'b0;
      held_sof_r   <= 1'b0;
      held_hi_r    <= 1'b0;
    end else begin
      pend_valid_r <= pend_valid_nxt;
      held_valid_r <= held_valid_nxt;
      held_last_r  <= held_last_nxt;
      first_r      <= first_nxt;
      held_sof_r   <= held_sof_nxt;
      held_hi_r    <= held_hi_nxt;
    end
  end

  always_ff @(posedge i_rx_clk) begin
    pend_byte_r <= pend_byte_nxt;
    held_data_r <= held_data_nxt;
  end

  // ===========================================================================
  // FCS and frame status
  // ===========================================================================

  logic  [CRC_W-1:0] crc_r;
  logic  [CRC_W-1:0] crc_nxt;
  ferr_e             status;

  assign crc_nxt = crc_beat(held_sof_r ? CRC_INIT : crc_r, held_data_r, held_hi_r);

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      crc_r <= CRC_INIT;
    end else if (write) begin
      crc_r <= crc_nxt;
    end
  end

  always_comb begin
    if (phy_r) begin
      status = FERR_PHY;
    end else if (jabber_r) begin
      status = FERR_JABBER;
    end else if (count_r < LEN_W'(MIN_FRAME)) begin
      status = FERR_RUNT;
    end else if (crc_nxt != CRC_RESIDUE) begin
      status = FERR_FCS;
    end else begin
      status = FERR_NONE;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    o_fifo_beat          = '0;
    o_fifo_beat.valid    = 1'b1;
    o_fifo_beat.sof      = held_sof_r;
    o_fifo_beat.eof      = held_last_r;
    o_fifo_beat.hi_valid = held_hi_r;
    o_fifo_beat.data     = held_data_r;
    o_fifo_beat.err      = held_last_r ? status : FERR_NONE;
  end

  assign o_fifo_wr     = write;
  assign o_fifo_sfd_hi = sfd_hi_r;
  assign o_sfd_toggle  = toggle_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_drained :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n)
    frame_start |-> !held_valid_r && !pend_valid_r);

  a_end_not_two :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n) frame_end |-> total <= 2'd2);

  a_last_drains :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n)
    (held_last_r && held_valid_r && !frame_abort) |-> write);

  a_hi_only_last :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n)
    (write && !held_hi_r) |-> held_last_r);

  a_at_max :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n) ($stable(
      max_len
  ) && $past(
      i_rx_rst_n
  )) |-> (at_max_r ==
          {(LEN_W + 1)'(count_r) + (LEN_W + 1)'(1) >= (LEN_W + 1)'(max_len), count_r >= max_len}));

  a_phy_ends :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n)
    (state_r == RX_DATA && phy_r) |-> count_r <= LEN_W'(1));

  a_count_bound :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n)
    (state_r == RX_DATA) |-> count_r <= max_len);
`endif

endmodule
