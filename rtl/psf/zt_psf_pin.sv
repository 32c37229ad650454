// =============================================================================
// zt_psf_pin.sv : lookup owner and slot pins of one lane
// =============================================================================

module zt_psf_pin
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane beats, lookup requests and answers, decisions
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the framing of a beat, the valid of a request and the stream
    // handle of an answer are used
    input rx_beat_t            i_rx_beat,
    input lkp_req_t            i_lkp_req,
    input lkp_rsp_t            i_lkp_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                i_dec_take,
    input logic     [SH_W-1:0] i_dec_sh,

    // Answer that loads or keeps a slot, and the end of a runt that holds one
    output logic o_load,
    output logic o_cancel,

    // Lane slots
    input  logic [LANE_SLOTS-1:0]           i_slot_used,
    input  logic [LANE_SLOTS-1:0][SH_W-1:0] i_slot_sh,
    output logic [LANE_SLOTS-1:0]           o_pin
);

  localparam int BYTES_W = $clog2(MIN_FRAME + 1);
  localparam int PINS = ENDED_SLOTS + 2;
  localparam int PIN_W = $clog2(PINS + 1);

  // ===========================================================================
  // Frames of the lane
  // ===========================================================================

  logic               in_frame_r;
  logic [BYTES_W-1:0] cnt_r;
  logic               seq_r;
  logic               seq_seen_r;
  logic               last_runt_r;
  logic [BYTES_W-1:0] bytes;
  logic [BYTES_W-1:0] cnt_add;
  logic [  BYTES_W:0] sum;
  logic               frame_end;
  logic               live_end;
  logic               end_runt;

  assign bytes     = i_rx_beat.hi_valid ? BYTES_W'(2) : BYTES_W'(1);
  assign sum       = (BYTES_W + 1)'(i_rx_beat.sof ? '0 : cnt_r) + (BYTES_W + 1)'(bytes);
  assign cnt_add   = (sum > (BYTES_W + 1)'(MIN_FRAME)) ? BYTES_W'(MIN_FRAME) : sum[BYTES_W-1:0];
  assign frame_end = i_rx_beat.valid && i_rx_beat.eof && (i_rx_beat.sof || in_frame_r);
  assign live_end  = frame_end && !i_rx_beat.sof;
  assign end_runt  = cnt_add < BYTES_W'(MIN_FRAME);

  // The parser registers the beat and then its request, so a request names
  // the frame of the beat two cycles before it. seq_seen_r is the frame
  // count as it stood after that beat.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r  <= 1'b0;
      cnt_r       <= '0;
      seq_r       <= 1'b0;
      seq_seen_r  <= 1'b0;
      last_runt_r <= 1'b0;
    end else begin
      seq_seen_r <= seq_r;
      if (i_rx_beat.valid && (i_rx_beat.sof || in_frame_r)) begin
        cnt_r      <= cnt_add;
        in_frame_r <= !i_rx_beat.eof;
        if (i_rx_beat.sof) begin
          seq_r <= !seq_r;
        end
        if (frame_end) begin
          last_runt_r <= end_runt;
        end
      end
    end
  end

  // ===========================================================================
  // Owner of the lookup out
  // ===========================================================================

  // The lane has one lookup out at a time, and its answer belongs to the
  // frame that asked for it. The record follows that frame to its end, so an
  // answer for a runt that has ended loads and pins nothing.
  logic out_r;
  logic out_live_r;
  logic out_runt_r;
  logic req_live;
  logic req_runt;
  logic rsp_live;
  logic rsp_runt;

  assign req_live = (seq_r == seq_seen_r) && in_frame_r;
  assign req_runt = req_live ? (live_end && end_runt) : last_runt_r;
  assign rsp_live = out_live_r && !live_end;
  assign rsp_runt = out_live_r ? (live_end && end_runt) : out_runt_r;

  assign o_load   = i_lkp_rsp.valid && i_lkp_rsp.sh_valid && out_r && !rsp_runt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r      <= 1'b0;
      out_live_r <= 1'b0;
      out_runt_r <= 1'b0;
    end else begin
      if (i_lkp_req.valid) begin
        out_r      <= 1'b1;
        out_live_r <= req_live && !live_end;
        out_runt_r <= req_runt;
      end else begin
        if (i_lkp_rsp.valid) begin
          out_r <= 1'b0;
        end
        if (out_live_r && live_end) begin
          out_live_r <= 1'b0;
          out_runt_r <= end_runt;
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
  // stream, and every older pin, whose frames are decided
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

  // open_r marks the newest pin as the frame in reception, which drops it if
  // it ends as a runt
  assign o_cancel = live_end && end_runt && open_r;

  always_comb begin
    logic placed;
    logic dropped;

    pin_vld_nxt = pin_vld_r;
    pin_sh_nxt  = pin_sh_r;
    open_nxt    = open_r;

    // Decided frames
    if (dec_found) begin
      pin_vld_nxt = pin_vld_r >> dec_count;
      pin_sh_nxt  = pin_sh_r >> (32'(dec_count) * SH_W);
      if (pin_vld_nxt == '0) begin
        open_nxt = 1'b0;
      end
    end

    // Runt in reception that ends
    dropped = 1'b0;
    for (int k = PINS - 1; k >= 0; k--) begin
      if (o_cancel && !dropped && pin_vld_nxt[k]) begin
        pin_vld_nxt[k] = 1'b0;
        dropped        = 1'b1;
      end
    end
    if (live_end) begin
      open_nxt = 1'b0;
    end

    // Answered frame
    placed = 1'b0;
    for (int k = 0; k < PINS; k++) begin
      if (o_load && !placed && !pin_vld_nxt[k]) begin
        pin_vld_nxt[k] = 1'b1;
        pin_sh_nxt[k]  = i_lkp_rsp.sh;
        placed         = 1'b1;
      end
    end
    if (o_load) begin
      open_nxt = rsp_live;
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
    o_load && !dec_found |-> !pin_vld_r[PINS-1]);

  a_pin_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pin_vld_r & (pin_vld_r + PINS'(1))) == '0);

  // One lookup out, answered after its request, and asked by a frame that
  // had not ended two cycles before
  a_req_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_req.valid |-> !out_r);

  a_rsp_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_rsp.valid |-> out_r);

  a_req_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lkp_req.valid |-> (seq_r == seq_seen_r));

  a_open_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> (pin_vld_r != '0));
`endif

endmodule
