// =============================================================================
// zt_pdly_fmt.sv : local PTP frame formatter of one port
// =============================================================================

module zt_pdly_fmt
  import zt_pkg::*;
  import zt_pdly_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  // Settings
  input  logic [MAC_W-1:0] i_src_mac,
  input  logic [63:0]      i_clock_id,
  input  logic [7:0]       i_domain,
  input  logic [7:0]       i_log_interval,
  input  logic [TC_W-1:0]  i_ptp_tc,

  // Frame requests
  input  resp_cmd_t        i_resp,
  input  logic             i_preq,
  input  logic [15:0]      i_preq_seq,
  input  dreq_cmd_t        i_dreq,

  // Egress lane
  output qhead_t           o_head,
  output eg_word_t         o_word,
  output desc_t            o_desc,
  input  logic             i_ready,
  input  tx_stamp_t        i_stamp,

  // Stamps returned
  output preq_sent_t       o_preq_sent,
  output logic             o_preq_lost,
  output dreq_sent_t       o_dreq_sent
);

  typedef enum logic [1:0] {
    F_IDLE = 2'd0,
    F_SEND = 2'd1,
    F_WAIT = 2'd2
  } state_e;

  localparam logic [15:0] PORT_NUMBER = 16'(PORT + 1);

  // ===========================================================================
  // Waiting frames
  // ===========================================================================

  resp_cmd_t   resp_pend_r;
  logic        fu_pend_r;
  frame_t      fu_r;
  logic        preq_pend_r;
  logic [15:0] preq_seq_r;
  logic        dreq_pend_r;
  logic [15:0] dreq_seq_r;

  state_e      state_r;
  frame_t      cur_r;
  frame_t      next;
  frame_e      next_kind;
  logic        next_valid;
  logic [2:0]  widx_r;
  logic        stamp_seen_r;
  logic [STAMP_WAIT_W-1:0] wait_r;

  logic        take;
  logic        last_word;
  logic        stamp_take;
  logic        frame_end;
  logic        stamp_lost;

  // Priority: Follow_Up, Pdelay_Resp, Delay_Req, Pdelay_Req
  always_comb begin
    next_valid = 1'b1;
    next_kind  = FRM_PREQ;
    if (fu_pend_r) begin
      next_kind = FRM_FU;
    end else if (resp_pend_r.valid) begin
      next_kind = FRM_RESP;
    end else if (dreq_pend_r) begin
      next_kind = FRM_DREQ;
    end else if (preq_pend_r) begin
      next_kind = FRM_PREQ;
    end else begin
      next_valid = 1'b0;
    end

    next              = '0;
    next.kind         = next_kind;
    next.domain       = i_domain;
    next.log_interval = 8'h7F;
    case (next_kind)
      FRM_FU: begin
        next = fu_r;
      end
      FRM_RESP: begin
        next.two_step = resp_pend_r.two_step;
        next.domain   = resp_pend_r.domain;
        next.seq      = resp_pend_r.seq;
        next.req_id   = resp_pend_r.req_id;
        next.req_corr = resp_pend_r.corr;
        next.t2       = resp_pend_r.t2;
        next.rr_acc   = resp_pend_r.rr_acc;
        if (resp_pend_r.two_step) begin
          next.corr = -CORR_W'(resp_pend_r.t2.sub);
          next.ts   = {resp_pend_r.t2.sec, 2'd0, resp_pend_r.t2.ns};
        end else begin
          next.corr = resp_pend_r.corr;
        end
      end
      FRM_DREQ: begin
        next.seq = dreq_seq_r;
      end
      default: begin
        next.seq          = preq_seq_r;
        next.log_interval = i_log_interval;
      end
    endcase
  end

  // ===========================================================================
  // Frame image
  // ===========================================================================

  // Words for every value of the word index, the ones past the frame zero
  localparam int IMAGE_WORDS = 1 << $bits(widx_r);

  logic [IMAGE_BYTES-1:0][7:0] image;
  logic [IMAGE_WORDS-1:0][15:0][7:0] image_words;
  logic [MAC_W-1:0]            dest;
  logic [3:0]                  msg_type;
  logic [LEN_W-1:0]            frame_len;
  logic [2:0]                  last_idx;

  always_comb begin
    case (cur_r.kind)
      FRM_PREQ: msg_type = PTP_PDELAY_REQ;
      FRM_RESP: msg_type = PTP_PDELAY_RESP;
      FRM_FU:   msg_type = PTP_PDELAY_RESP_FU;
      default:  msg_type = PTP_DELAY_REQ;
    endcase
    dest      = (cur_r.kind == FRM_DREQ) ? DREQ_DA : PDLY_DA;
    frame_len = (cur_r.kind == FRM_DREQ) ? LEN_W'(DREQ_LEN) : LEN_W'(PDLY_LEN);
    last_idx  = (cur_r.kind == FRM_DREQ) ? 3'd3 : 3'd4;

    image = '0;
    for (int k = 0; k < 6; k++) begin
      image[k]   = dest[8*(5-k)+:8];
      image[6+k] = i_src_mac[8*(5-k)+:8];
    end
    image[12] = PTP_ETYPE[15:8];
    image[13] = PTP_ETYPE[7:0];

    // Header
    image[14] = {4'h0, msg_type};
    image[15] = 8'h02;
    image[17] = (cur_r.kind == FRM_DREQ) ? 8'd44 : 8'd54;
    image[18] = cur_r.domain;
    image[20] = {6'd0, cur_r.kind == FRM_RESP && cur_r.two_step, 1'b0};
    for (int k = 0; k < 8; k++) begin
      image[22+k] = cur_r.corr[8*(7-k)+:8];
      image[34+k] = i_clock_id[8*(7-k)+:8];
    end
    image[42] = PORT_NUMBER[15:8];
    image[43] = PORT_NUMBER[7:0];
    image[44] = cur_r.seq[15:8];
    image[45] = cur_r.seq[7:0];
    image[46] = (cur_r.kind == FRM_DREQ) ? 8'd1 : 8'd5;
    image[47] = cur_r.log_interval;

    // Body
    for (int k = 0; k < 10; k++) begin
      image[48+k] = cur_r.ts[8*(9-k)+:8];
      if (cur_r.kind == FRM_RESP || cur_r.kind == FRM_FU) begin
        image[58+k] = cur_r.req_id[8*(9-k)+:8];
      end
    end
  end

  assign image_words = $bits(image_words)'(image);

  // ===========================================================================
  // Lane handshake
  // ===========================================================================

  assign last_word  = (widx_r == last_idx);
  assign take       = (state_r == F_SEND) && i_ready;
  assign stamp_take = i_stamp.valid && !stamp_seen_r &&
                      ((state_r == F_SEND && widx_r != '0) || state_r == F_WAIT);
  assign frame_end  = take && last_word;
  assign stamp_lost = (state_r == F_WAIT) && !stamp_take &&
                      (wait_r == STAMP_WAIT_W'(STAMP_WAIT - 1));

  always_comb begin
    o_head           = '0;
    o_head.valid     = (state_r == F_SEND) && (widx_r == '0);
    o_head.len_known = 1'b1;
    o_head.len       = frame_len;

    o_word        = '0;
    o_word.valid  = (state_r == F_SEND);
    o_word.sof    = (widx_r == '0);
    o_word.eof    = last_word;
    o_word.nbytes = last_word ? 5'(frame_len - LEN_W'({widx_r, 4'd0})) : 5'd16;
    o_word.data   = image_words[widx_r];
    o_word.err    = FERR_NONE;
  end

  // The one-step Pdelay_Resp is the only local frame the lane corrects, with
  // the request's ingress stamps as the ingress side
  logic one_step_resp;

  assign one_step_resp = (cur_r.kind == FRM_RESP) && !cur_r.two_step;

  always_comb begin
    o_desc                   = '0;
    o_desc.in_port           = PORT_W'(PORT);
    o_desc.tc                = i_ptp_tc;
    o_desc.rc_sec            = cur_r.t2.sec[1:0];
    o_desc.rc_ns             = cur_r.t2.ns;
    o_desc.rc_sub            = cur_r.t2.sub;
    o_desc.rr_acc            = cur_r.rr_acc;
    o_desc.ptp.is_ptp        = one_step_resp;
    o_desc.ptp.supported     = one_step_resp;
    o_desc.ptp.corr_en       = one_step_resp;
    o_desc.ptp.enc           = ENC_L2;
    o_desc.ptp.ptp_off       = 7'(PTP_OFF);
    o_desc.ptp.msg_type      = ptp_msg_e'(msg_type);
    o_desc.ptp.msg_len       = (cur_r.kind == FRM_DREQ) ? 11'd44 : 11'd54;
    o_desc.ptp.two_step_flag = (cur_r.kind == FRM_RESP) && cur_r.two_step;
    o_desc.ptp.mode.p2p      = (cur_r.kind != FRM_DREQ);
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= F_IDLE;
      cur_r        <= '0;
      widx_r       <= '0;
      stamp_seen_r <= 1'b0;
      wait_r       <= '0;
    end else begin
      case (state_r)
        F_IDLE: begin
          widx_r       <= '0;
          stamp_seen_r <= 1'b0;
          wait_r       <= '0;
          if (next_valid) begin
            state_r <= F_SEND;
            cur_r   <= next;
          end
        end

        F_SEND: begin
          if (stamp_take) begin
            stamp_seen_r <= 1'b1;
          end
          if (take) begin
            widx_r <= widx_r + 1'b1;
          end
          if (frame_end) begin
            state_r <= (stamp_seen_r || stamp_take) ? F_IDLE : F_WAIT;
          end
        end

        default: begin
          wait_r <= wait_r + 1'b1;
          if (stamp_take || stamp_lost) begin
            state_r <= F_IDLE;
          end
        end
      endcase
    end
  end

  // Pending requests, a new one replaces a waiting one of its kind
  logic pick;

  assign pick = (state_r == F_IDLE) && next_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_pend_r <= '0;
      fu_pend_r   <= 1'b0;
      fu_r        <= '0;
      preq_pend_r <= 1'b0;
      preq_seq_r  <= '0;
      dreq_pend_r <= 1'b0;
      dreq_seq_r  <= '0;
    end else begin
      if (pick) begin
        case (next_kind)
          FRM_FU:   fu_pend_r <= 1'b0;
          FRM_RESP: resp_pend_r.valid <= 1'b0;
          FRM_DREQ: dreq_pend_r <= 1'b0;
          default:  preq_pend_r <= 1'b0;
        endcase
      end
      if (i_resp.valid) begin
        resp_pend_r <= i_resp;
      end
      if (i_preq) begin
        preq_pend_r <= 1'b1;
        preq_seq_r  <= i_preq_seq;
      end
      if (i_dreq.valid) begin
        dreq_pend_r <= 1'b1;
        dreq_seq_r  <= i_dreq.seq_id;
      end
      if (stamp_take && cur_r.kind == FRM_RESP && cur_r.two_step) begin
        fu_pend_r   <= 1'b1;
        fu_r        <= cur_r;
        fu_r.kind   <= FRM_FU;
        fu_r.corr   <= cur_r.req_corr + CORR_W'(i_stamp.rc.sub);
        fu_r.ts     <= {i_stamp.rc.sec, 2'd0, i_stamp.rc.ns};
      end
    end
  end

  // ===========================================================================
  // Returned stamps
  // ===========================================================================

  preq_sent_t preq_sent_r;
  logic       preq_lost_r;
  dreq_sent_t dreq_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preq_sent_r <= '0;
      preq_lost_r <= 1'b0;
      dreq_sent_r <= '0;
    end else begin
      preq_sent_r.valid <= stamp_take && (cur_r.kind == FRM_PREQ);
      preq_sent_r.seq   <= cur_r.seq;
      preq_sent_r.rc    <= i_stamp.rc;
      preq_lost_r       <= stamp_lost && (cur_r.kind == FRM_PREQ);
      dreq_sent_r.valid  <= stamp_take && (cur_r.kind == FRM_DREQ);
      dreq_sent_r.seq_id <= cur_r.seq;
      dreq_sent_r.tod    <= i_stamp.tod;
    end
  end

  assign o_preq_sent = preq_sent_r;
  assign o_preq_lost = preq_lost_r;
  assign o_dreq_sent = dreq_sent_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word.valid && !i_ready |=> o_word.valid && $stable(
      o_word.data
  ) && $stable(
      o_word.sof
  ))
  else $error("local word changed while waiting");

  a_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head.valid && !take |=> o_head.valid && $stable(
      o_head.len
  ))
  else $error("local head withdrawn before its frame started");

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == F_SEND && $past(
      state_r == F_SEND
  ) |-> $stable(
      o_desc
  ))
  else $error("local descriptor changed while the frame leaves");

  a_fu_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stamp_take && cur_r.kind == FRM_RESP && cur_r.two_step |-> !fu_pend_r)
  else $error("Follow_Up overwritten before it left");
`endif

endmodule
