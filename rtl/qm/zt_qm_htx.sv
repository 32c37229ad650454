// =============================================================================
// zt_qm_htx.sv : host transmit stream to ingress beats
// =============================================================================

module zt_qm_htx
  import zt_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_ready,
    input  timebus_t                   i_timebus,
    input  logic                       i_tvalid,
    output logic                       o_tready,
    input  logic      [          31:0] i_tdata,
    input  logic      [           3:0] i_tkeep,
    input  logic                       i_tlast,
    input  logic      [HTX_USER_W-1:0] i_tuser,
    output rx_beat_t                   o_beat,
    output rx_stamp_t                  o_stamp,
    output htx_user_t                  o_user
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int QUEUE_BYTES = 8;
  localparam int QCNT_W = 4;
  localparam int POS_W = LEN_W;
  localparam int PAD_BYTES = MIN_FRAME - 4;
  localparam int CUT_BYTES = MAX_FRAME - 4;
  localparam int ACCEPT_MAX = QUEUE_BYTES - 4;

  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef enum logic {
    ST_DATA = 1'b0,
    ST_FCS  = 1'b1
  } state_e;

  // ===========================================================================
  // CRC-32, reflected, one byte
  // ===========================================================================

  function automatic logic [31:0] crc_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] value;
    value = crc;
    for (int b = 0; b < 8; b++) begin
      value = (value[0] ^ data[b]) ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic      [QUEUE_BYTES-1:0][7:0] queue_r;
  logic      [QUEUE_BYTES-1:0][7:0] queue_nxt;
  logic      [     QCNT_W-1:0]      count_r;
  logic      [     QCNT_W-1:0]      count_nxt;
  state_e                           state_r;
  state_e                           state_nxt;
  logic      [      POS_W-1:0]      pos_r;
  logic      [      POS_W-1:0]      pos_nxt;
  logic      [           31:0]      crc_r;
  logic      [           31:0]      crc_nxt;
  logic      [           31:0]      fcs_r;
  logic      [           31:0]      fcs_nxt;
  logic      [            1:0]      fcs_left_r;
  logic      [            1:0]      fcs_left_nxt;
  logic                             cut_r;
  logic                             cut_nxt;
  logic                             last_r;
  logic                             last_nxt;
  logic                             drop_r;
  logic                             drop_nxt;
  logic                             first_in_r;
  logic                             first_in_nxt;
  logic                             sof_pend_r;
  logic                             sof_pend_nxt;
  htx_user_t                        user_r;
  htx_user_t                        user_nxt;

  rx_beat_t                         beat_r;
  rx_beat_t                         beat_nxt;
  rx_stamp_t                        stamp_r;
  rx_stamp_t                        stamp_nxt;
  htx_user_t                        out_user_r;
  htx_user_t                        out_user_nxt;

  // ===========================================================================
  // Input side
  // ===========================================================================

  logic                             accept;
  logic      [            2:0]      push_n;
  logic      [            1:0]      pop_n;
  logic                             flush;

  assign o_tready = i_ready && (drop_r || (state_r == ST_DATA && !last_r &&
                                           count_r <= QCNT_W'(ACCEPT_MAX)));
  assign accept = i_tvalid && o_tready;
  assign push_n = (accept && !drop_r) ? 3'($countones(i_tkeep)) : 3'd0;

  // ===========================================================================
  // Byte queue
  // ===========================================================================

  always_comb begin
    logic [QCNT_W-1:0] base;

    queue_nxt = queue_r >> (8 * int'(pop_n));
    base      = count_r - QCNT_W'(pop_n);
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < push_n && (int'(base) + k) < QUEUE_BYTES) begin
        queue_nxt[int'(base)+k] = i_tdata[8*k+:8];
      end
    end
    count_nxt = base + QCNT_W'(push_n);
    if (flush) begin
      count_nxt = '0;
    end
  end

  // ===========================================================================
  // Frame output
  // ===========================================================================

  always_comb begin
    logic [31:0] crc_one;
    logic        emit;
    logic [ 7:0] byte_lo;
    logic [ 7:0] byte_hi;
    logic        hi_valid;
    logic        eof;

    state_nxt    = state_r;
    pos_nxt      = pos_r;
    crc_nxt      = crc_r;
    fcs_nxt      = fcs_r;
    fcs_left_nxt = fcs_left_r;
    cut_nxt      = cut_r;
    last_nxt     = last_r;
    drop_nxt     = drop_r;
    first_in_nxt = first_in_r;
    sof_pend_nxt = sof_pend_r;
    user_nxt     = user_r;
    pop_n        = 2'd0;
    flush        = 1'b0;
    emit         = 1'b0;
    byte_lo      = '0;
    byte_hi      = '0;
    hi_valid     = 1'b1;
    eof          = 1'b0;
    crc_one      = crc_byte(crc_r, queue_r[0]);

    // Input bookkeeping
    if (accept && drop_r) begin
      if (i_tlast) begin
        drop_nxt = 1'b0;
      end
    end else if (accept) begin
      if (first_in_r) begin
        user_nxt     = htx_user_t'(i_tuser);
        first_in_nxt = 1'b0;
      end
      if (i_tlast) begin
        last_nxt = 1'b1;
      end
    end

    // Data, padding, cut
    if (state_r == ST_DATA) begin
      if (pos_r == POS_W'(CUT_BYTES) && count_r != '0) begin
        // A frame past 1,996 data bytes ends here with its FCS inverted and a
        // jabber error, so the core drops it. The rest of it is discarded up
        // to and including the beat with tlast.
        emit         = 1'b1;
        byte_lo      = crc_r[7:0];
        byte_hi      = crc_r[15:8];
        fcs_nxt      = crc_r;
        fcs_left_nxt = 2'd2;
        cut_nxt      = 1'b1;
        flush        = 1'b1;
        state_nxt    = ST_FCS;
        if (!last_r && !(accept && !drop_r && i_tlast)) begin
          drop_nxt = 1'b1;
        end
      end else if (count_r >= QCNT_W'(2)) begin
        emit    = 1'b1;
        byte_lo = queue_r[0];
        byte_hi = queue_r[1];
        pop_n   = 2'd2;
        crc_nxt = crc_byte(crc_one, queue_r[1]);
        pos_nxt = pos_r + POS_W'(2);
      end else if (count_r == QCNT_W'(1) && last_r) begin
        emit    = 1'b1;
        byte_lo = queue_r[0];
        pop_n   = 2'd1;
        if (pos_r < POS_W'(PAD_BYTES)) begin
          crc_nxt = crc_byte(crc_one, 8'h00);
          pos_nxt = pos_r + POS_W'(2);
        end else begin
          byte_hi      = ~crc_one[7:0];
          fcs_nxt      = ~crc_one;
          fcs_left_nxt = 2'd3;
          state_nxt    = ST_FCS;
        end
      end else if (count_r == '0 && last_r) begin
        emit = 1'b1;
        if (pos_r < POS_W'(PAD_BYTES)) begin
          crc_nxt = crc_byte(crc_byte(crc_r, 8'h00), 8'h00);
          pos_nxt = pos_r + POS_W'(2);
        end else begin
          byte_lo      = ~crc_r[7:0];
          byte_hi      = ~crc_r[15:8];
          fcs_nxt      = ~crc_r;
          fcs_left_nxt = 2'd2;
          state_nxt    = ST_FCS;
        end
      end
    end else begin

      // FCS tail
      emit = 1'b1;
      case (fcs_left_r)
        2'd3: begin
          byte_lo      = fcs_r[15:8];
          byte_hi      = fcs_r[23:16];
          fcs_left_nxt = 2'd1;
        end
        2'd2: begin
          byte_lo = fcs_r[23:16];
          byte_hi = fcs_r[31:24];
          eof     = 1'b1;
        end
        default: begin
          byte_lo  = fcs_r[31:24];
          hi_valid = 1'b0;
          eof      = 1'b1;
        end
      endcase
      if (eof) begin
        state_nxt    = ST_DATA;
        pos_nxt      = '0;
        crc_nxt      = CRC_INIT;
        fcs_left_nxt = '0;
        cut_nxt      = 1'b0;
        last_nxt     = 1'b0;
        first_in_nxt = 1'b1;
        sof_pend_nxt = 1'b1;
      end
    end

    // Beat, stamp and sideband
    beat_nxt          = '0;
    beat_nxt.valid    = emit;
    beat_nxt.sof      = emit && sof_pend_r;
    beat_nxt.eof      = eof;
    beat_nxt.hi_valid = hi_valid;
    beat_nxt.data     = {byte_hi, byte_lo};
    beat_nxt.err      = (eof && cut_r) ? FERR_JABBER : FERR_NONE;
    if (emit) begin
      sof_pend_nxt = eof;
    end

    stamp_nxt    = '0;
    out_user_nxt = out_user_r;
    if (emit && sof_pend_r) begin
      stamp_nxt.valid   = 1'b1;
      stamp_nxt.rc.sec  = i_timebus.rc.sec;
      stamp_nxt.rc.ns   = i_timebus.rc.ns;
      stamp_nxt.rc.sub  = i_timebus.rc.frac[FRAC_W-1-:SUB_W];
      stamp_nxt.tod.sec = i_timebus.tod.sec;
      stamp_nxt.tod.ns  = i_timebus.tod.ns;
      stamp_nxt.tod.sub = i_timebus.tod.frac[FRAC_W-1-:SUB_W];
      stamp_nxt.rr_acc  = i_timebus.rr_acc;
      out_user_nxt      = user_r;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      state_r    <= ST_DATA;
      pos_r      <= '0;
      crc_r      <= CRC_INIT;
      fcs_r      <= '0;
      fcs_left_r <= '0;
      cut_r      <= 1'b0;
      last_r     <= 1'b0;
      drop_r     <= 1'b0;
      first_in_r <= 1'b1;
      sof_pend_r <= 1'b1;
      user_r     <= '0;
      beat_r     <= '0;
      stamp_r    <= '0;
      out_user_r <= '0;
    end else begin
      count_r    <= count_nxt;
      state_r    <= state_nxt;
      pos_r      <= pos_nxt;
      crc_r      <= crc_nxt;
      fcs_r      <= fcs_nxt;
      fcs_left_r <= fcs_left_nxt;
      cut_r      <= cut_nxt;
      last_r     <= last_nxt;
      drop_r     <= drop_nxt;
      first_in_r <= first_in_nxt;
      sof_pend_r <= sof_pend_nxt;
      user_r     <= user_nxt;
      beat_r     <= beat_nxt;
      stamp_r    <= stamp_nxt;
      out_user_r <= out_user_nxt;
    end
  end

  // Queue bytes carry no control
  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  assign o_beat  = beat_r;
  assign o_stamp = stamp_r;
  assign o_user  = out_user_r;

  // ===========================================================================
  // Unused time bus fields
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_timebus;
  assign unused_timebus = ^{i_timebus.addend, i_timebus.tod_set, i_timebus.rc.frac[FRAC_W-SUB_W-1:0],
                            i_timebus.tod.frac[FRAC_W-SUB_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Byte queue bound
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= QCNT_W'(QUEUE_BYTES));

  // Contiguous tkeep from bit 0
  a_tkeep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tvalid && o_tready) |-> (i_tkeep inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111}));

  // AXI4-Stream source holds its beat
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tvalid && !o_tready) |=> (i_tvalid && $stable(
      i_tdata
  ) && $stable(
      i_tkeep
  ) && $stable(
      i_tlast
  )));

  // Never ready while the core is not
  a_ready_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ready |-> !o_tready);

  // Frame length bound, FCS included
  a_frame_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_r <= POS_W'(CUT_BYTES));

  // Stamp and sideband only with sof
  a_stamp_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stamp.valid == (o_beat.valid && o_beat.sof));

`endif

endmodule
