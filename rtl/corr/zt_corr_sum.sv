// =============================================================================
// zt_corr_sum.sv : slot summary of a frame descriptor
// =============================================================================

module zt_corr_sum
  import zt_pkg::*;
  import zt_corr_pkg::*;
(
  input  desc_t           i_desc,
  input  logic            i_local_src,
  input  logic [TC_W-1:0] i_tc,
  input  logic            i_gm_lane,
  output slot_desc_t      o_summary
);


  // Time of day and parse details stay in the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_desc_t summary(input desc_t d, input logic local_src,
                                         input logic [TC_W-1:0] tc, input logic gm_lane);
    /* verilator lint_on UNUSEDSIGNAL */
    slot_desc_t s;
    logic       edit_ok;
    logic       edit;
    logic       follow;
    logic       dresp;
    edit_ok = (d.ptp.enc != ENC_NONE) && ((d.ptp.enc != ENC_IPV6) || d.ptp.comp_ok);
    follow  = d.ptp.ts_lookup && (d.ptp.msg_type == PTP_FOLLOW_UP);
    dresp   = d.ptp.ts_lookup && (d.ptp.msg_type == PTP_DELAY_RESP);
    edit    = edit_ok && (dresp ? d.ts_hit : (d.ptp.corr_en && !follow));
    s.in_port   = d.in_port;
    s.ts_req    = d.ts_req;
    s.tag       = d.tag;
    s.rc_sec    = d.rc_sec;
    s.rc_ns     = d.rc_ns;
    s.rc_sub    = d.rc_sub;
    s.rr_acc    = d.rr_acc;
    s.add_link  = d.ptp.add_link;
    s.event_msg = d.ptp.is_ptp && !d.ptp.msg_type[3] && !d.ptp.ts_insert;
    s.corr      = edit;
    s.cks_zero  = edit && (d.ptp.enc == ENC_IPV4);
    s.comp_edit = edit && (d.ptp.enc == ENC_IPV6);
    s.comp_odd  = d.ptp.msg_len[0];
    s.corr_pos  = POS_W'(d.ptp.ptp_off) + POS_W'(8);
    s.cks_pos   = POS_W'(d.ptp.ptp_off) - POS_W'(2);
    s.comp_pos  = POS_W'(d.ptp.ptp_off) + POS_W'(d.ptp.msg_len);
    s.tc        = tc;
    s.local_src = local_src;
    s.edit_ok   = edit_ok;
    s.edit_v4   = edit_ok && (d.ptp.enc == ENC_IPV4);
    s.edit_v6   = edit_ok && (d.ptp.enc == ENC_IPV6);
    s.two_step  = d.ptp.mode.two_step;
    s.ts_insert = d.ptp.ts_insert && ((d.ptp.msg_type != PTP_DELAY_REQ) || gm_lane);
    s.fu_lookup = follow;
    s.ts_add    = d.ptp.ts_lookup;
    s.ts_value  = d.ts_corr;
    s.key       = d.key;
    return s;
  endfunction

  assign o_summary = summary(i_desc, i_local_src, i_tc, i_gm_lane);

endmodule
