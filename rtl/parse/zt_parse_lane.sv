// =============================================================================
// zt_parse_lane.sv : header parser of one ingress lane
// =============================================================================

module zt_parse_lane
  import zt_pkg::*;
  import zt_parse_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  port_cfg_t  [NUM_BPORTS-1:0] i_port_cfg,
    input  tc_cfg_t                     i_tc_cfg,
    input  rx_beat_t                    i_rx_beat,
    input  rx_stamp_t                   i_rx_stamp,
    input  frame_id_t                   i_frame_id,
    input  htx_user_t                   i_host_user,
    output lkp_req_t                    o_lkp_req,
    input  lkp_rsp_t                    i_lkp_rsp,
    output learn_req_t                  o_learn,
    output dec_t                        o_dec,
    input  logic                        i_dec_taken,
    output ts_lkp_req_t                 o_ts_lkp_req,
    input  ts_lkp_rsp_t                 i_ts_lkp_rsp,
    output ptp_rec_t                    o_ptp_rec,
    output port_evt_t                   o_evt
);

  localparam bit IS_HOST = (LANE == HOST_PORT);
  localparam logic [PORT_W-1:0] IN_PORT = PORT_W'(LANE);

  // Configuration records are shared by all units, and a lane reads only part
  /* verilator lint_off UNUSEDSIGNAL */
  port_cfg_t cfg;
  tc_cfg_t   tc_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg    = i_port_cfg[LANE];
  assign tc_cfg = i_tc_cfg;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  rx_beat_t  beat_r;
  htx_user_t user_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r <= i_rx_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_beat.valid && i_rx_beat.sof) begin
      user_in_r <= i_host_user;
    end
  end

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  logic        in_frame_r;

  logic        step;
  logic        first;
  logic        live;
  logic        last;
  logic [ 7:0] byte_lo;
  logic [ 7:0] byte_hi;
  logic [15:0] word;

  assign step    = beat_r.valid;
  assign first   = step && beat_r.sof;
  assign live    = step && (first || in_frame_r);
  assign last    = live && beat_r.eof;
  assign byte_lo = beat_r.data[7:0];
  assign byte_hi = beat_r.data[15:8];
  assign word    = {byte_lo, byte_hi};

  // ===========================================================================
  // Header walk and field capture
  // ===========================================================================

  seg_e                 seg_cur;
  logic     [      4:0] rel_cur;
  logic     [      6:0] idx;
  logic     [      6:0] count_nxt;
  logic                 need_nxt;
  logic     [      1:0] ntag_r;
  ptp_enc_e             enc_r;
  logic                 is_ptp_r;
  logic                 is_ptp_nxt;
  logic                 supported_r;
  logic                 supported_nxt;
  logic     [      6:0] ptp_off_r;
  logic                 mode_lock_r;
  tc_mode_t             mode_r;
  logic                 in_ptp;
  logic                 stored_dresp;
  logic     [      3:0] msg_type_r;
  logic     [MAC_W-1:0] da_r;
  logic     [MAC_W-1:0] sa_r;
  logic     [VID_W-1:0] vid_r;
  logic     [ TC_W-1:0] pcp_r;
  // Only the low 11 bits of the message length are read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     15:0] msg_len_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 comp_ok_r;
  logic     [      7:0] domain_r;
  logic     [     15:0] flags_r;
  logic     [     63:0] corr_r;
  logic     [     79:0] src_port_r;
  logic     [     15:0] seq_r;
  logic     [     79:0] body_ts_r;
  logic     [     79:0] req_port_r;

  zt_parse_hdr u_hdr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mode         (tc_cfg.mode),
      .i_first        (first),
      .i_live         (live),
      .i_word         (word),
      .o_seg_cur      (seg_cur),
      .o_rel_cur      (rel_cur),
      .o_idx          (idx),
      .o_count_nxt    (count_nxt),
      .o_need_nxt     (need_nxt),
      .o_ntag         (ntag_r),
      .o_enc          (enc_r),
      .o_is_ptp       (is_ptp_r),
      .o_is_ptp_nxt   (is_ptp_nxt),
      .o_supported    (supported_r),
      .o_supported_nxt(supported_nxt),
      .o_ptp_off      (ptp_off_r),
      .o_mode_lock    (mode_lock_r),
      .o_mode         (mode_r),
      .o_in_ptp       (in_ptp),
      .o_stored_dresp (stored_dresp),
      .o_msg_type     (msg_type_r),
      .o_da           (da_r),
      .o_sa           (sa_r),
      .o_vid          (vid_r),
      .o_pcp          (pcp_r),
      .o_msg_len      (msg_len_r),
      .o_comp_ok      (comp_ok_r),
      .o_domain       (domain_r),
      .o_flags        (flags_r),
      .o_corr         (corr_r),
      .o_src_port     (src_port_r),
      .o_seq          (seq_r),
      .o_body_ts      (body_ts_r),
      .o_req_port     (req_port_r)
  );

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic                   at_min_nxt;
  logic                   short_end;
  logic                   trig_nxt;
  logic                   trig_r;
  logic                   trig_done_r;
  logic                   ended_r;
  ferr_e                  err_r;
  logic                   direct;
  htx_user_t              user_r;
  logic      [CELL_W-1:0] id_r;

  // A frame that ends short of MIN_FRAME takes no decision. The buffer writer
  // applies the same length test and frees it at its end, so no decision
  // queue ever holds a runt.
  assign at_min_nxt = count_nxt >= 7'(MIN_BEATS);
  assign short_end  = last && (count_nxt < 7'(MIN_BEATS) ||
                               (count_nxt == 7'(MIN_BEATS) && !beat_r.hi_valid));
  assign trig_nxt   = live && (first || !trig_done_r) && !short_end &&
                      ((at_min_nxt && need_nxt) || beat_r.eof);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r  <= 1'b0;
      trig_r      <= 1'b0;
      trig_done_r <= 1'b0;
      ended_r     <= 1'b0;
      err_r       <= FERR_NONE;
    end else begin
      trig_r <= trig_nxt;
      if (live) begin
        in_frame_r  <= !beat_r.eof;
        trig_done_r <= (first ? 1'b0 : trig_done_r) || trig_nxt;
        ended_r     <= beat_r.eof;
        err_r       <= beat_r.eof ? beat_r.err : FERR_NONE;
      end
    end
  end

  assign direct = IS_HOST && !user_r.lookup;

  always_ff @(posedge i_clk) begin
    if (first) begin
      user_r <= user_in_r;
    end
    if (i_frame_id.valid) begin
      id_r <= i_frame_id.id;
    end
  end

  // ===========================================================================
  // Forwarding lookup
  // ===========================================================================

  logic                 lkp_want;
  logic                 lkp_block;
  logic                 lkp_fire;
  logic                 lkp_hold_r;
  logic                 lk_stale_r;
  logic                 lkp_valid_r;
  logic                 lkp_urgent_r;
  logic     [VID_W-1:0] lkp_vid_r;
  logic                 lk_need_r;
  logic                 lk_got_r;
  logic                 lk_out_r;
  lkp_rsp_t             lk_r;
  logic                 pend_wait;
  logic                 rsp_to_cur;
  logic                 l2_ptp_now;
  logic     [ TC_W-1:0] tc_now;
  logic     [VID_W-1:0] vid_now;

  // A lane has one lookup out at a time. A frame whose lookup point comes
  // while an earlier answer is still due holds its request until the answer,
  // which only happens behind a runt at a short gap.
  assign lkp_want   = live && !first && idx == 7'(LKP_BEAT) && !direct && !beat_r.eof;
  assign lkp_block  = lk_out_r && !i_lkp_rsp.valid;
  assign lkp_fire   = (lkp_want || (lkp_hold_r && !last)) && !lkp_block;
  assign l2_ptp_now = is_ptp_r || (seg_cur == SEG_TAG && rel_cur == 5'd1 && word == ET_PTP);
  assign tc_now     = (ntag_r != '0) ? pcp_r : cfg.def_tc;

  // A priority tag (VID 0) keeps its PCP but takes the port's VLAN
  assign vid_now    = (ntag_r != '0 && vid_r != '0) ? vid_r : cfg.pvid;
  assign rsp_to_cur = i_lkp_rsp.valid && !pend_wait && !lk_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_valid_r <= 1'b0;
      lkp_hold_r  <= 1'b0;
      lk_stale_r  <= 1'b0;
      lk_need_r   <= 1'b0;
      lk_got_r    <= 1'b0;
      lk_out_r    <= 1'b0;
    end else begin
      lkp_valid_r <= lkp_fire;
      lkp_hold_r  <= (lkp_want || lkp_hold_r) && lkp_block && !last;

      // The answer to a runt's lookup has no decision to go to. A runt of one
      // beat has issued no lookup, and the flags still belong to the frame
      // before it, whose answer may have gone to its waiting decision.
      if (short_end && !first && lk_need_r && !lk_got_r && !i_lkp_rsp.valid) begin
        lk_stale_r <= 1'b1;
      end else if (i_lkp_rsp.valid) begin
        lk_stale_r <= 1'b0;
      end

      if (first) begin
        lk_need_r <= 1'b0;
        lk_got_r  <= 1'b0;
      end else begin
        lk_need_r <= lk_need_r || lkp_fire;
        lk_got_r  <= lk_got_r || rsp_to_cur;
      end
      if (lkp_fire) begin
        lk_out_r <= 1'b1;
      end else if (i_lkp_rsp.valid) begin
        lk_out_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lkp_fire) begin
      lkp_urgent_r <= tc_now == cfg.ptp_tc || l2_ptp_now;
      lkp_vid_r    <= vid_now;
    end
    if (rsp_to_cur) begin
      lk_r <= i_lkp_rsp;
    end
  end

  always_comb begin
    o_lkp_req        = '0;
    o_lkp_req.valid  = lkp_valid_r;
    o_lkp_req.urgent = lkp_urgent_r;
    o_lkp_req.da     = da_r;
    o_lkp_req.vid    = lkp_vid_r;
  end

  // ===========================================================================
  // PTP actions
  // ===========================================================================

  tc_mode_t mode_use;
  logic     act_on;
  logic     is_dreq;
  logic     is_dresp;
  logic     corr_en;
  logic     add_link;
  logic     ts_insert;
  logic     ts_lookup;
  logic     discard;
  logic     discard_count;
  logic     trap;
  logic     copy;

  assign mode_use = mode_lock_r ? mode_r : tc_cfg.mode;
  assign act_on   = !direct && is_ptp_r && supported_r;
  assign is_dreq  = msg_type_r == PTP_DELAY_REQ;
  assign is_dresp = stored_dresp;

  zt_parse_act u_act (
      .i_enable       (act_on),
      .i_msg_type     (msg_type_r),
      .i_two_step_flag(flags_r[9]),
      .i_no_room      (enc_r == ENC_IPV6 && !comp_ok_r),
      .i_mode         (mode_use),
      .i_announce     (tc_cfg.announce),
      .i_signaling    (tc_cfg.signaling),
      .i_management   (tc_cfg.management),
      .o_corr_en      (corr_en),
      .o_add_link     (add_link),
      .o_ts_insert    (ts_insert),
      .o_ts_lookup    (ts_lookup),
      .o_discard      (discard),
      .o_discard_count(discard_count),
      .o_trap         (trap),
      .o_copy         (copy)
  );

  // ===========================================================================
  // Two-step lookup of a Delay_Resp
  // ===========================================================================

  // Issued once requestingPortIdentity is in, so its decision waits in the
  // pending slot for the answer
  logic        key_done_r;
  logic        ts_fire;
  ts_lkp_req_t ts_req_r;
  pre_dec_t    pre;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_done_r <= 1'b0;
    end else if (first) begin
      key_done_r <= 1'b0;
    end else if (in_ptp && rel_cur == PB_REQ_HI) begin
      key_done_r <= 1'b1;
    end
  end

  assign ts_fire = trig_r && ts_lookup && is_dresp && key_done_r &&
                   !(ended_r && err_r != FERR_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_req_r <= '0;
    end else if (ts_fire) begin
      ts_req_r.valid <= 1'b1;
      ts_req_r.port  <= IN_PORT;
      ts_req_r.key   <= pre.key;
    end else if (i_ts_lkp_rsp.valid) begin
      ts_req_r.valid <= 1'b0;
    end
  end

  assign o_ts_lkp_req = ts_req_r;

  // ===========================================================================
  // Decision record
  // ===========================================================================

  logic     ptp_class;

  assign ptp_class = is_ptp_r && supported_r;

  always_comb begin
    pre               = '0;
    pre.direct        = direct;
    pre.host_mask     = user_r.port_mask;
    pre.id            = id_r;
    pre.rx_err        = ended_r && err_r != FERR_NONE;
    pre.trap          = trap;
    pre.copy          = copy;
    pre.discard       = discard;
    pre.discard_count = discard_count;
    pre.lk_need       = lk_need_r;
    pre.lk_wait       = lk_need_r && !lk_got_r && !rsp_to_cur;
    pre.lk            = rsp_to_cur ? i_lkp_rsp : lk_r;

    if (IS_HOST) begin
      pre.ts_req = user_r.ts_req;
      pre.tag    = user_r.tag;
    end

    // Traffic class
    if (direct) begin
      pre.tc = user_r.tc;
    end else if (ptp_class) begin
      pre.tc = cfg.ptp_tc;
    end else if (ntag_r != '0) begin
      pre.tc = pcp_r;
    end else begin
      pre.tc = cfg.def_tc;
    end
    pre.urgent            = ptp_class || pre.tc == cfg.ptp_tc;

    // PTP summary
    pre.ptp.is_ptp        = is_ptp_r;
    pre.ptp.supported     = supported_r;
    pre.ptp.enc           = is_ptp_r ? enc_r : ENC_NONE;
    pre.ptp.vlan          = ntag_r != '0;
    pre.ptp.ptp_off       = ptp_off_r;
    pre.ptp.msg_type      = ptp_msg_e'(msg_type_r);
    pre.ptp.domain        = domain_r;
    pre.ptp.two_step_flag = flags_r[9];
    pre.ptp.msg_len       = msg_len_r[10:0];
    pre.ptp.comp_ok       = enc_r == ENC_IPV6 && comp_ok_r;
    pre.ptp.corr_en       = corr_en;
    pre.ptp.add_link      = add_link;
    pre.ptp.ts_insert     = ts_insert;
    pre.ptp.ts_lookup     = ts_lookup;
    pre.ptp.mode          = mode_use;

    // Two-step key, the requester's for a Delay_Resp
    if (pre.ptp.ts_insert || pre.ptp.ts_lookup) begin
      pre.key.is_dreq = is_dreq || is_dresp;
      pre.key.domain  = domain_r;
      pre.key.port_id = is_dresp ? req_port_r : src_port_r;
      pre.key.seq_id  = seq_r;
    end
    pre.ts_wait = ts_fire;
  end

  zt_parse_dec #(
      .LANE(LANE)
  ) u_dec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_port_cfg (i_port_cfg),
      .i_pre_valid(trig_r),
      .i_pre      (pre),
      .i_lkp_rsp  (i_lkp_rsp),
      .i_ts_lkp_rsp(i_ts_lkp_rsp),
      .o_pend_wait(pend_wait),
      .o_dec      (o_dec),
      .i_dec_taken(i_dec_taken),
      .o_evt      (o_evt)
  );

  // ===========================================================================
  // Learn and PTP record at the end of a good frame
  // ===========================================================================

  logic      good_end;
  logic      learn_r;
  logic      rec_r;
  rx_stamp_t stamp_r;

  assign good_end = last && beat_r.err == FERR_NONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learn_r <= 1'b0;
      rec_r   <= 1'b0;
    end else begin
      learn_r <= !IS_HOST && good_end && cfg.learn_en && !sa_r[40];
      rec_r   <= !IS_HOST && good_end && is_ptp_nxt && supported_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_beat.valid && i_rx_beat.sof) begin
      stamp_r <= i_rx_stamp;
    end
  end

  always_comb begin
    o_learn       = '0;
    o_learn.valid = learn_r;
    o_learn.sa    = sa_r;
    o_learn.vid   = vid_now;
    o_learn.port  = IN_PORT;
  end

  always_comb begin
    o_ptp_rec             = '0;
    o_ptp_rec.valid       = rec_r;
    o_ptp_rec.port        = IN_PORT;
    o_ptp_rec.msg_type    = ptp_msg_e'(msg_type_r);
    o_ptp_rec.domain      = domain_r;
    o_ptp_rec.flags       = flags_r;
    o_ptp_rec.corr        = corr_r;
    o_ptp_rec.src_port_id = src_port_r;
    o_ptp_rec.seq_id      = seq_r;
    o_ptp_rec.body_ts     = body_ts_r;
    o_ptp_rec.req_port_id = req_port_r;
    o_ptp_rec.stamp       = stamp_r;
    o_ptp_rec.stamp.valid = rec_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Frames open and close in pairs
  a_sof_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first |-> !in_frame_r);

  a_beat_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> first || in_frame_r);

  // Frame id one cycle after the sof beat
  a_id_after_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_id.valid |-> first);

  a_sof_gets_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first |-> i_frame_id.valid);

  // One lookup at a time, answered within 16 cycles
  a_lkp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lkp_fire |-> !lk_out_r || i_lkp_rsp.valid);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_rsp.valid |-> lk_out_r);

  a_rsp_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lkp_req.valid |-> ##[1:16] i_lkp_rsp.valid);

  // One Delay_Resp lookup at a time, held until its answer
  a_ts_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ts_fire |-> !ts_req_r.valid);

  a_ts_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ts_lkp_rsp.valid |-> ts_req_r.valid);

  a_no_direct_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lkp_req.valid |-> !direct);

  // One decision trigger per frame
  a_trig_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_nxt && !first |-> !trig_done_r);

  a_trig_by_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last && !short_end |-> trig_nxt || (!first && trig_done_r));

  // A frame short of MIN_FRAME never has a decision
  a_short_no_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    short_end |-> !trig_nxt && (first || !trig_done_r));

  // A stale answer is never taken by a frame or a waiting decision
  a_stale_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_stale_r |-> !pend_wait);

  // Decision points of one lane at least MIN_BEATS cycles apart, which the
  // depth of every decision queue rests on
  localparam int SPACE_W = $clog2(MIN_BEATS + 1);

  logic [SPACE_W-1:0] since_trig_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_trig_r <= SPACE_W'(MIN_BEATS);
    end else if (trig_r) begin
      since_trig_r <= SPACE_W'(1);
    end else if (since_trig_r != SPACE_W'(MIN_BEATS)) begin
      since_trig_r <= since_trig_r + SPACE_W'(1);
    end
  end

  a_trig_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_r |-> since_trig_r == SPACE_W'(MIN_BEATS));

  // A held lookup is out before its frame's decision
  a_hold_before_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_nxt |-> !lkp_hold_r);

  if (!IS_HOST) begin : g_mac_checks
    // The record and stamp are read after eof, so a MAC lane needs a gap
    a_mac_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_beat.valid && i_rx_beat.eof |=> !(i_rx_beat.valid && i_rx_beat.sof));

    a_stamp_with_sof :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_beat.valid && i_rx_beat.sof |-> i_rx_stamp.valid);
  end

`endif

endmodule
