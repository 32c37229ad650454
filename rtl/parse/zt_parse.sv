// =============================================================================
// zt_parse.sv : ingress header parser, nine lanes
// =============================================================================

module zt_parse
  import zt_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  port_cfg_t  [NUM_BPORTS-1:0] i_port_cfg,
    input  tc_cfg_t                     i_tc_cfg,
    input  rx_beat_t   [NUM_BPORTS-1:0] i_rx_beat,
    input  rx_stamp_t  [NUM_BPORTS-1:0] i_rx_stamp,
    input  frame_id_t  [NUM_BPORTS-1:0] i_frame_id,
    input  htx_user_t                   i_host_user,
    output lkp_req_t   [NUM_BPORTS-1:0] o_lkp_req,
    input  lkp_rsp_t   [NUM_BPORTS-1:0] i_lkp_rsp,
    output learn_req_t [NUM_BPORTS-1:0] o_learn,
    output dec_t       [NUM_BPORTS-1:0] o_dec,
    input  logic       [NUM_BPORTS-1:0] i_dec_taken,
    output ts_lkp_req_t [NUM_BPORTS-1:0] o_ts_lkp_req,
    input  ts_lkp_rsp_t [NUM_BPORTS-1:0] i_ts_lkp_rsp,
    output ptp_rec_t   [ NUM_PORTS-1:0] o_ptp_rec,
    output port_evt_t  [NUM_BPORTS-1:0] o_evt
);

  // ===========================================================================
  // Lanes
  // ===========================================================================

  // The host lane builds no PTP record, so its record output is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  ptp_rec_t [NUM_BPORTS-1:0] lane_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < NUM_BPORTS; l++) begin : g_lane
    zt_parse_lane #(
        .LANE(l)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_port_cfg (i_port_cfg),
        .i_tc_cfg   (i_tc_cfg),
        .i_rx_beat  (i_rx_beat[l]),
        .i_rx_stamp (i_rx_stamp[l]),
        .i_frame_id (i_frame_id[l]),
        .i_host_user(i_host_user),
        .o_lkp_req  (o_lkp_req[l]),
        .i_lkp_rsp  (i_lkp_rsp[l]),
        .o_learn    (o_learn[l]),
        .o_dec      (o_dec[l]),
        .i_dec_taken(i_dec_taken[l]),
        .o_ts_lkp_req(o_ts_lkp_req[l]),
        .i_ts_lkp_rsp(i_ts_lkp_rsp[l]),
        .o_ptp_rec  (lane_rec[l]),
        .o_evt      (o_evt[l])
    );
  end

  assign o_ptp_rec = lane_rec[NUM_PORTS-1:0];

endmodule
