// =============================================================================
// zt_parse_hdr.sv : header walk and field capture of one lane
// =============================================================================

module zt_parse_hdr
  import zt_pkg::*;
  import zt_parse_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  tc_mode_t             i_mode,
    input  logic                 i_first,
    input  logic                 i_live,
    input  logic     [     15:0] i_word,
    output seg_e                 o_seg_cur,
    output logic     [      4:0] o_rel_cur,
    output logic     [      6:0] o_idx,
    output logic     [      6:0] o_count_nxt,
    output logic                 o_need_nxt,
    output logic     [      1:0] o_ntag,
    output ptp_enc_e             o_enc,
    output logic                 o_is_ptp,
    output logic                 o_is_ptp_nxt,
    output logic                 o_supported,
    output logic                 o_supported_nxt,
    output logic     [      6:0] o_ptp_off,
    output logic                 o_mode_lock,
    output tc_mode_t             o_mode,
    output logic                 o_in_ptp,
    output logic                 o_stored_dresp,
    output logic     [      3:0] o_msg_type,
    output logic     [MAC_W-1:0] o_da,
    output logic     [MAC_W-1:0] o_sa,
    output logic     [VID_W-1:0] o_vid,
    output logic     [ TC_W-1:0] o_pcp,
    output logic     [     15:0] o_msg_len,
    output logic                 o_comp_ok,
    output logic     [      7:0] o_domain,
    output logic     [     15:0] o_flags,
    output logic     [     63:0] o_corr,
    output logic     [     79:0] o_src_port,
    output logic     [     15:0] o_seq,
    output logic     [     79:0] o_body_ts,
    output logic     [     79:0] o_req_port
);

  localparam logic [6:0] BEAT_MAX = 7'h7F;

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  seg_e        seg_r;
  logic [ 4:0] rel_r;
  logic [ 6:0] count_r;

  logic        first;
  logic        live;
  logic [ 7:0] byte_lo;
  logic [ 7:0] byte_hi;
  logic [15:0] word;
  seg_e        seg_cur;
  logic [ 4:0] rel_cur;
  logic [ 6:0] idx;

  assign first   = i_first;
  assign live    = i_live;
  assign word    = i_word;
  assign byte_lo = i_word[15:8];
  assign byte_hi = i_word[7:0];
  assign seg_cur = first ? SEG_L2 : seg_r;
  assign rel_cur = first ? '0 : rel_r;
  assign idx     = first ? '0 : count_r;

  // ===========================================================================
  // Segment walk
  // ===========================================================================

  logic     [1:0] ntag_r;
  ptp_enc_e       enc_r;
  logic           ihl5_r;
  logic     [4:0] ip4_last_r;
  logic           is_ptp_r;
  logic           supported_r;
  logic     [6:0] ptp_off_r;
  logic           need_r;
  logic           ts_wait_r;
  logic           mode_lock_r;
  tc_mode_t       mode_r;
  logic     [3:0] msg_type_r;

  seg_e           seg_nxt;
  logic     [4:0] rel_nxt;
  logic     [6:0] count_nxt;
  logic     [1:0] ntag_cur;
  logic     [1:0] ntag_nxt;
  ptp_enc_e       enc_nxt;
  logic           is_ptp_nxt;
  logic           supported_nxt;
  logic     [6:0] ptp_off_nxt;
  logic           need_set;
  logic           need_nxt;
  logic           ts_wait_nxt;
  logic           mode_lock_nxt;
  logic           ptp_ok;
  logic           dispatch;
  logic           ts_insert_now;
  logic           stored_follow;
  logic           stored_dresp;

  assign ntag_cur = first ? '0 : ntag_r;
  assign dispatch      = live && ((seg_cur == SEG_L2 && rel_cur == 5'd6) ||
                                  (seg_cur == SEG_TAG && rel_cur == 5'd1));
  assign ptp_ok = byte_hi[3:0] == PTP_VERSION && ntag_r <= 2'd1 && (enc_r != ENC_IPV4 || ihl5_r);
  assign stored_follow = msg_type_r == PTP_FOLLOW_UP;
  assign stored_dresp = msg_type_r == PTP_DELAY_RESP;

  // A two-step insert needs the whole key in the record, so the decision of
  // such an event waits for sequenceId.
  assign ts_insert_now = i_mode.two_step &&
                         ((msg_type_r == PTP_SYNC && byte_lo[1]) ||
                          (msg_type_r == PTP_DELAY_REQ && !i_mode.p2p));

  assign count_nxt = !live ? count_r : (idx == BEAT_MAX) ? idx : idx + 7'd1;

  always_comb begin
    seg_nxt       = first ? SEG_L2 : seg_r;
    rel_nxt       = rel_r;
    ntag_nxt      = ntag_cur;
    enc_nxt       = first ? ENC_NONE : enc_r;
    is_ptp_nxt    = first ? 1'b0 : is_ptp_r;
    supported_nxt = first ? 1'b0 : supported_r;
    ptp_off_nxt   = first ? '0 : ptp_off_r;
    ts_wait_nxt   = first ? 1'b0 : ts_wait_r;
    mode_lock_nxt = first ? 1'b0 : mode_lock_r;
    need_set      = 1'b0;

    if (live) begin
      rel_nxt = rel_cur + 5'd1;

      // EtherType after the addresses or a tag
      if (dispatch) begin
        rel_nxt = '0;
        if (word == ET_VLAN && ntag_cur != 2'd2) begin
          seg_nxt  = SEG_TAG;
          ntag_nxt = ntag_cur + 2'd1;
        end else if (word == ET_IPV4) begin
          seg_nxt = SEG_IPV4;
          enc_nxt = ENC_IPV4;
        end else if (word == ET_IPV6) begin
          seg_nxt = SEG_IPV6;
          enc_nxt = ENC_IPV6;
        end else if (word == ET_PTP) begin
          seg_nxt     = SEG_PTP;
          enc_nxt     = ENC_L2;
          is_ptp_nxt  = 1'b1;
          ptp_off_nxt = {idx[5:0] + 6'd1, 1'b0};
        end else begin
          seg_nxt  = SEG_END;
          need_set = 1'b1;
        end
      end

      unique case (seg_cur)
        SEG_IPV4: begin
          if (rel_cur == '0) begin
            if (byte_lo[7:4] != 4'd4 || byte_lo[3:0] < 4'd5) begin
              seg_nxt  = SEG_END;
              need_set = 1'b1;
            end
          end else if (rel_cur == 5'd4 && byte_hi != IP_UDP) begin
            seg_nxt  = SEG_END;
            need_set = 1'b1;
          end else if (rel_cur == ip4_last_r) begin
            rel_nxt = '0;
            seg_nxt = SEG_UDP;
          end
        end

        SEG_IPV6: begin
          if (rel_cur == '0 && byte_lo[7:4] != 4'd6) begin
            seg_nxt  = SEG_END;
            need_set = 1'b1;
          end else if (rel_cur == 5'd3 && byte_lo != IP_UDP) begin
            seg_nxt  = SEG_END;
            need_set = 1'b1;
          end else if (rel_cur == 5'd19) begin
            rel_nxt = '0;
            seg_nxt = SEG_UDP;
          end
        end

        SEG_UDP: begin
          if (rel_cur == 5'd1 && word != UDP_EVENT && word != UDP_GENERAL) begin
            seg_nxt  = SEG_END;
            need_set = 1'b1;
          end else if (rel_cur == 5'd3) begin
            rel_nxt     = '0;
            seg_nxt     = SEG_PTP;
            is_ptp_nxt  = 1'b1;
            ptp_off_nxt = {idx[5:0] + 6'd1, 1'b0};
          end
        end

        SEG_PTP: begin
          if (rel_cur == PB_TYPE) begin
            supported_nxt = ptp_ok;
            if (!ptp_ok) begin
              seg_nxt  = SEG_END;
              need_set = 1'b1;
            end
          end

          // Every supported message waits for the common header up to flags
          if (rel_cur == PB_FLAGS) begin
            if (msg_type_r[3:2] == 2'b00) begin
              mode_lock_nxt = 1'b1;
              ts_wait_nxt   = ts_insert_now;
              need_set      = !ts_insert_now;
            end else begin
              need_set = !stored_follow && !stored_dresp;
            end
          end

          if (rel_cur == PB_SEQ && (stored_follow || ts_wait_r)) begin
            need_set = 1'b1;
          end

          if (rel_cur == PB_REQ_HI) begin
            seg_nxt  = SEG_END;
            need_set = stored_dresp;
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign need_nxt = (first ? 1'b0 : need_r) || need_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r       <= SEG_END;
      rel_r       <= '0;
      count_r     <= '0;
      ntag_r      <= '0;
      enc_r       <= ENC_NONE;
      is_ptp_r    <= 1'b0;
      supported_r <= 1'b0;
      ptp_off_r   <= '0;
      need_r      <= 1'b0;
      ts_wait_r   <= 1'b0;
      mode_lock_r <= 1'b0;
    end else begin
      seg_r       <= seg_nxt;
      rel_r       <= rel_nxt;
      count_r     <= count_nxt;
      ntag_r      <= ntag_nxt;
      enc_r       <= enc_nxt;
      is_ptp_r    <= is_ptp_nxt;
      supported_r <= supported_nxt;
      ptp_off_r   <= ptp_off_nxt;
      need_r      <= need_nxt;
      ts_wait_r   <= ts_wait_nxt;
      mode_lock_r <= mode_lock_nxt;
    end
  end

  // ===========================================================================
  // Field capture
  // ===========================================================================

  logic [MAC_W-1:0] da_r;
  logic [MAC_W-1:0] sa_r;
  logic [VID_W-1:0] vid_r;
  logic [ TC_W-1:0] pcp_r;
  logic [     15:0] udp_len_r;
  logic [     16:0] udp_room_r;
  logic [     15:0] msg_len_r;
  logic             comp_ok_r;
  logic [      7:0] domain_r;
  logic [     15:0] flags_r;
  logic [     63:0] corr_r;
  logic [     79:0] src_port_r;
  logic [     15:0] seq_r;
  logic [     79:0] body_ts_r;
  logic [     79:0] req_port_r;

  logic             in_l2;
  logic             in_tag;
  logic             in_ipv4;
  logic             in_udp;
  logic             in_ptp;

  assign in_l2   = live && seg_cur == SEG_L2;
  assign in_tag  = live && seg_cur == SEG_TAG;
  assign in_ipv4 = live && seg_cur == SEG_IPV4;
  assign in_udp  = live && seg_cur == SEG_UDP;
  assign in_ptp  = live && seg_cur == SEG_PTP;

  always_ff @(posedge i_clk) begin
    if (first) begin
      sa_r       <= '0;
      vid_r      <= '0;
      pcp_r      <= '0;
      ihl5_r     <= 1'b0;
      ip4_last_r <= '0;
      udp_len_r  <= '0;
      udp_room_r <= '0;
      msg_type_r <= '0;
      msg_len_r  <= '0;
      comp_ok_r  <= 1'b0;
      domain_r   <= '0;
      flags_r    <= '0;
      corr_r     <= '0;
      src_port_r <= '0;
      seq_r      <= '0;
      body_ts_r  <= '0;
      req_port_r <= '0;
    end

    // Addresses
    if (in_l2 && rel_cur <= 5'd2) begin
      da_r <= {da_r[MAC_W-17:0], word};
    end
    if (in_l2 && rel_cur >= 5'd3 && rel_cur <= 5'd5) begin
      sa_r <= {sa_r[MAC_W-17:0], word};
    end

    // First VLAN tag
    if (in_tag && rel_cur == '0 && ntag_cur == 2'd1) begin
      pcp_r <= byte_lo[7:5];
      vid_r <= {byte_lo[3:0], byte_hi};
    end

    // IP headers
    if (in_ipv4 && rel_cur == '0) begin
      ihl5_r     <= byte_lo[3:0] == 4'd5;
      ip4_last_r <= {byte_lo[3:0], 1'b0} - 5'd1;
    end
    // UDP
    if (in_udp && rel_cur == 5'd2) begin
      udp_len_r <= word;
    end
    if (in_udp && rel_cur == 5'd3) begin
      udp_room_r <= {1'b0, udp_len_r} - UDP_ROOM;
    end

    // PTP header
    if (in_ptp && rel_cur == PB_TYPE) begin
      msg_type_r <= byte_lo[3:0];
    end
    if (in_ptp && rel_cur == PB_LENGTH) begin
      msg_len_r <= word;
    end
    if (in_ptp && rel_cur == PB_DOMAIN) begin
      domain_r  <= byte_lo;
      comp_ok_r <= !udp_room_r[16] && udp_room_r[15:0] >= msg_len_r;
    end
    if (in_ptp && rel_cur == PB_FLAGS) begin
      flags_r <= word;
    end
    if (in_ptp && rel_cur >= PB_CORR_LO && rel_cur <= PB_CORR_HI) begin
      corr_r <= {corr_r[47:0], word};
    end
    if (in_ptp && rel_cur >= PB_SRC_LO && rel_cur <= PB_SRC_HI) begin
      src_port_r <= {src_port_r[63:0], word};
    end
    if (in_ptp && rel_cur == PB_SEQ) begin
      seq_r <= word;
    end
    if (in_ptp && rel_cur >= PB_BODY_LO && rel_cur <= PB_BODY_HI) begin
      body_ts_r <= {body_ts_r[63:0], word};
    end
    if (in_ptp && rel_cur >= PB_REQ_LO && rel_cur <= PB_REQ_HI) begin
      req_port_r <= {req_port_r[63:0], word};
    end
  end

  // Transparent clock mode, held from the flags of an event message
  always_ff @(posedge i_clk) begin
    if (in_ptp && rel_cur == PB_FLAGS && !mode_lock_r) begin
      mode_r <= i_mode;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_seg_cur       = seg_cur;
  assign o_rel_cur       = rel_cur;
  assign o_idx           = idx;
  assign o_count_nxt     = count_nxt;
  assign o_need_nxt      = need_nxt;
  assign o_ntag          = ntag_r;
  assign o_enc           = enc_r;
  assign o_is_ptp        = is_ptp_r;
  assign o_is_ptp_nxt    = is_ptp_nxt;
  assign o_supported     = supported_r;
  assign o_supported_nxt = supported_nxt;
  assign o_ptp_off       = ptp_off_r;
  assign o_mode_lock     = mode_lock_r;
  assign o_mode          = mode_r;
  assign o_in_ptp        = in_ptp;
  assign o_stored_dresp  = stored_dresp;
  assign o_msg_type      = msg_type_r;
  assign o_da            = da_r;
  assign o_sa            = sa_r;
  assign o_vid           = vid_r;
  assign o_pcp           = pcp_r;
  assign o_msg_len       = msg_len_r;
  assign o_comp_ok       = comp_ok_r;
  assign o_domain        = domain_r;
  assign o_flags         = flags_r;
  assign o_corr          = corr_r;
  assign o_src_port      = src_port_r;
  assign o_seq           = seq_r;
  assign o_body_ts       = body_ts_r;
  assign o_req_port      = req_port_r;

endmodule
