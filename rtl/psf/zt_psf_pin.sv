// =============================================================================
// zt_psf_pin.sv : slot pins of one lane's undecided frames
// =============================================================================

module zt_psf_pin
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane beats, lookup answers and decisions
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the framing of a beat and the stream handle of an answer are used
    input rx_beat_t            i_rx_beat,
    input lkp_rsp_t            i_lkp_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                i_dec_take,
    input logic     [SH_W-1:0] i_dec_sh,

    // Lane slots
    input  logic [LANE_SLOTS-1:0]           i_slot_used,
    input  logic [LANE_SLOTS-1:0][SH_W-1:0] i_slot_sh,
    output logic [LANE_SLOTS-1:0]           o_pin
);

  // Lookup point of the parser, the beat that completes byte 18
  localparam int LKP_BYTES = 18;
  localparam int BYTES_W = $clog2(MIN_FRAME + 1);
  localparam int OWED_W = $clog2(LKP_ANSWER_CYCLES + 1);
  localparam int PINS = ENDED_SLOTS + 2;
  localparam int PIN_W = $clog2(PINS + 1);

  // ===========================================================================
  // Frame of each lookup answer
  // ===========================================================================

  logic               in_frame_r;
  logic [BYTES_W-1:0] cnt_r;
  logic               asked_r;
  logic               answered_r;
  logic               last_runt_r;
  logic [ OWED_W-1:0] owed_r;
  logic [BYTES_W-1:0] bytes;
  logic [BYTES_W-1:0] cnt_add;
  logic [  BYTES_W:0] sum;
  logic               frame_end;
  logic               end_runt;
  logic               rsp_current;
  logic               rsp_pin;

  assign bytes       = i_rx_beat.hi_valid ? BYTES_W'(2) : BYTES_W'(1);
  assign sum         = (BYTES_W + 1)'(i_rx_beat.sof ? '0 : cnt_r) + (BYTES_W + 1)'(bytes);
  assign cnt_add     = (sum > (BYTES_W + 1)'(MIN_FRAME)) ? BYTES_W'(MIN_FRAME) : sum[BYTES_W-1:0];
  assign frame_end   = i_rx_beat.valid && i_rx_beat.eof && (i_rx_beat.sof || in_frame_r);
  assign end_runt    = cnt_add < BYTES_W'(MIN_FRAME);

  // The lane has one lookup out at a time. An answer goes to the frame in
  // reception once that frame has passed its lookup point, unless an ended
  // frame may still be owed its answer, and otherwise to the frame that ended
  // last. A frame whose answer is owed gets it within LKP_ANSWER_CYCLES of
  // its end or never, because a request still held at the end is dropped.
  assign rsp_current = i_lkp_rsp.valid && in_frame_r && asked_r && !answered_r && (owed_r == '0);
  assign rsp_pin     = i_lkp_rsp.valid && i_lkp_rsp.sh_valid && (rsp_current || !last_runt_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r  <= 1'b0;
      cnt_r       <= '0;
      asked_r     <= 1'b0;
      answered_r  <= 1'b0;
      last_runt_r <= 1'b0;
      owed_r      <= '0;
    end else begin
      if (i_lkp_rsp.valid && !rsp_current) begin
        owed_r <= '0;
      end else if (owed_r != '0) begin
        owed_r <= owed_r - OWED_W'(1);
      end
      if (rsp_current) begin
        answered_r <= 1'b1;
      end

      if (i_rx_beat.valid && (i_rx_beat.sof || in_frame_r)) begin
        cnt_r      <= cnt_add;
        in_frame_r <= !i_rx_beat.eof;
        if (i_rx_beat.sof) begin
          asked_r    <= 1'b0;
          answered_r <= 1'b0;
        end else if (!i_rx_beat.eof && (cnt_add >= BYTES_W'(LKP_BYTES))) begin
          asked_r <= 1'b1;
        end
        if (frame_end) begin
          last_runt_r <= end_runt;
          if (!i_rx_beat.sof && asked_r && !answered_r && !rsp_current) begin
            owed_r <= OWED_W'(LKP_ANSWER_CYCLES);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Pins, oldest frame first
  // ===========================================================================

  logic [ PINS-1:0]           pin_vld_r;
  logic [ PINS-1:0][SH_W-1:0] pin_sh_r;
  logic                       open_r;
  logic [ PINS-1:0]           pin_vld_nxt;
  logic [ PINS-1:0][SH_W-1:0] pin_sh_nxt;
  logic                       open_nxt;
  logic [ PINS-1:0]           dec_match;
  logic [PIN_W-1:0]           dec_count;
  logic                       dec_found;

  // A decision clears the pin of its own frame, the oldest that names its
  // stream, and every older pin, whose frames are decided or runts
  always_comb begin
    dec_found = 1'b0;
    dec_count = '0;
    for (int k = 0; k < PINS; k++) begin
      dec_match[k] = pin_vld_r[k] && (pin_sh_r[k] == i_dec_sh);
      if (i_dec_take && dec_match[k] && !dec_found) begin
        dec_found = 1'b1;
        dec_count = PIN_W'(k + 1);
      end
    end
  end

  always_comb begin
    logic placed;
    logic dropped;

    pin_vld_nxt = pin_vld_r;
    pin_sh_nxt  = pin_sh_r;
    open_nxt    = open_r;

    // Decided frames
    if (dec_found) begin
      pin_vld_nxt = pin_vld_r >> dec_count;
      for (int k = 0; k < PINS; k++) begin
        pin_sh_nxt[k] = ((32'(k) + 32'(dec_count)) < PINS) ? pin_sh_r[32'(k)+32'(dec_count)] : '0;
      end
      if (pin_vld_nxt == '0) begin
        open_nxt = 1'b0;
      end
    end

    // Answered frame
    placed = 1'b0;
    for (int k = 0; k < PINS; k++) begin
      if (rsp_pin && !placed && !pin_vld_nxt[k]) begin
        pin_vld_nxt[k] = 1'b1;
        pin_sh_nxt[k]  = i_lkp_rsp.sh;
        placed         = 1'b1;
      end
    end
    if (i_lkp_rsp.valid) begin
      open_nxt = rsp_pin && rsp_current;
    end

    // A runt drops its own pin at its end
    dropped = 1'b0;
    for (int k = PINS - 1; k >= 0; k--) begin
      if (frame_end && end_runt && open_nxt && !dropped && pin_vld_nxt[k]) begin
        pin_vld_nxt[k] = 1'b0;
        dropped        = 1'b1;
      end
    end
    if (frame_end || (i_rx_beat.valid && i_rx_beat.sof)) begin
      open_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_vld_r <= '0;
      pin_sh_r  <= '0;
      open_r    <= 1'b0;
    end else begin
      pin_vld_r <= pin_vld_nxt;
      pin_sh_r  <= pin_sh_nxt;
      open_r    <= open_nxt;
    end
  end

  always_comb begin
    for (int s = 0; s < LANE_SLOTS; s++) begin
      o_pin[s] = 1'b0;
      for (int k = 0; k < PINS; k++) begin
        if (i_slot_used[s] && pin_vld_r[k] && (pin_sh_r[k] == i_slot_sh[s])) begin
          o_pin[s] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_pin && !dec_found |-> !pin_vld_r[PINS-1]);

  a_pin_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pin_vld_r & (pin_vld_r + PINS'(1))) == '0);
`endif

endmodule
