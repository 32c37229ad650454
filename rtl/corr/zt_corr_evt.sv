// =============================================================================
// zt_corr_evt.sv : egress stamps and transmit events of one lane
// =============================================================================

module zt_corr_evt
  import zt_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic            i_clk,
  input  logic            i_rst_n,

  // Frame being committed and its SFD stamp
  input  logic            i_commit,
  input  tx_stamp_t       i_tx_stamp,
  input  logic            i_ts_req,
  input  logic [7:0]      i_tag,
  input  logic            i_local_src,

  // Last beat of a frame handed to the MAC
  input  logic            i_frame_end,
  input  logic            i_bad,
  input  logic            i_trunc,
  input  logic            i_corr,
  input  logic            i_event_msg,
  input  logic [TC_W-1:0] i_tc,

  // Underrun of the frame being sent
  input  logic            i_underrun,
  input  logic            i_underrun_event,
  input  logic [TC_W-1:0] i_underrun_tc,

  input  logic            i_ts_miss,

  output host_ts_t        o_host_ts,
  output tx_stamp_t       o_local_stamp,
  output port_evt_t       o_evt,
  output class_evt_t      o_class_evt
);

  // ===========================================================================
  // Host and local stamps
  // ===========================================================================

  logic       ts_pending_r;
  logic       local_pending_r;
  logic [7:0] ts_tag_r;
  host_ts_t   host_ts_r;
  tx_stamp_t  local_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_pending_r    <= 1'b0;
      local_pending_r <= 1'b0;
      ts_tag_r        <= '0;
      host_ts_r       <= '0;
      local_stamp_r   <= '0;
    end else begin
      host_ts_r.valid     <= 1'b0;
      local_stamp_r.valid <= 1'b0;
      if (i_commit) begin
        ts_pending_r    <= i_ts_req;
        local_pending_r <= i_local_src;
        ts_tag_r        <= i_tag;
      end else if (i_tx_stamp.valid) begin
        ts_pending_r        <= 1'b0;
        local_pending_r     <= 1'b0;
        local_stamp_r.valid <= local_pending_r;
        local_stamp_r.rc    <= i_tx_stamp.rc;
        local_stamp_r.tod   <= i_tx_stamp.tod;
        host_ts_r.valid     <= ts_pending_r;
        host_ts_r.port      <= PORT_W'(PORT);
        host_ts_r.tag       <= ts_tag_r;
        host_ts_r.sec       <= i_tx_stamp.tod.sec;
        host_ts_r.ns        <= i_tx_stamp.tod.ns;
      end
    end
  end

  assign o_host_ts     = host_ts_r;
  assign o_local_stamp = local_stamp_r;

  // ===========================================================================
  // Events
  // ===========================================================================

  port_evt_t  evt_r;
  port_evt_t  evt_nxt;
  class_evt_t class_evt_r;
  class_evt_t class_evt_nxt;

  always_comb begin
    evt_nxt       = '0;
    class_evt_nxt = '0;
    if (i_frame_end) begin
      evt_nxt.tx_bad_fcs          = i_bad;
      evt_nxt.tx_trunc            = i_trunc;
      evt_nxt.ptp_corrected       = i_corr && i_event_msg;
      evt_nxt.ptp_uncorrected     = i_event_msg && !i_corr;
      class_evt_nxt.tx_frame[i_tc] = 1'b1;
    end
    if (i_underrun) begin
      evt_nxt.tx_bad_fcs                    = 1'b1;
      evt_nxt.tx_underrun                   = 1'b1;
      evt_nxt.ptp_uncorrected               = i_underrun_event;
      class_evt_nxt.tx_frame[i_underrun_tc] = 1'b1;
    end
    evt_nxt.ts_miss = i_ts_miss;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r       <= '0;
      class_evt_r <= '0;
    end else begin
      evt_r       <= evt_nxt;
      class_evt_r <= class_evt_nxt;
    end
  end

  assign o_evt       = evt_r;
  assign o_class_evt = class_evt_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_end_or_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_frame_end && i_underrun))
  else $error("frame end and underrun in one cycle");

  a_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(class_evt_r.tx_frame))
  else $error("more than one class sent in a cycle");
`endif

endmodule
