// =============================================================================
// zt_pdly_port.sv : Pdelay responder and initiator of one port
// =============================================================================

module zt_pdly_port
  import zt_pkg::*;
  import zt_pdly_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic          i_clk,
  input  logic          i_rst_n,

  // The formatter reads the log interval, and the record's port is known
  /* verilator lint_off UNUSEDSIGNAL */
  input  pdly_cfg_t     i_cfg,
  input  tc_mode_t      i_mode,
  input  logic [63:0]   i_clock_id,
  input  logic [31:0]   i_link_delay_sw,
  input  ptp_rec_t      i_rec,
  /* verilator lint_on UNUSEDSIGNAL */

  // Formatter
  output resp_cmd_t     o_resp,
  output logic          o_preq,
  output logic [15:0]   o_preq_seq,
  input  preq_sent_t    i_preq_sent,
  input  logic          i_preq_lost,

  // Shared arithmetic
  output arith_req_t    o_arith,
  input  logic          i_arith_done,
  input  arith_rsp_t    i_arith_rsp,

  output pdly_status_t  o_status,
  output logic [31:0]   o_link_delay,
  output port_evt_t     o_evt
);

  typedef enum logic [1:0] {
    I_IDLE = 2'd0,
    I_REQ  = 2'd1,
    I_RESP = 2'd2,
    I_FU   = 2'd3
  } init_e;

  typedef enum logic [2:0] {
    C_IDLE = 3'd0,
    C_DIFF = 3'd1,
    C_MUL  = 3'd2,
    C_FILT = 3'd3,
    C_NRR  = 3'd4,
    C_DIV  = 3'd5
  } calc_e;

  localparam logic [79:0] PORT_NUMBER = 80'(PORT + 1);
  localparam logic [LIN_W-1:0] FOUR_SEC = SEC_SUB_64 << 2;

  logic [79:0] own_id;
  logic        rec_here;
  logic        rec_ours;
  logic        active;

  assign own_id   = {i_clock_id, PORT_NUMBER[15:0]};
  assign rec_here = i_rec.valid && i_mode.p2p;
  assign rec_ours = rec_here && (i_rec.req_port_id == own_id);
  assign active   = i_cfg.init_en && i_mode.p2p;

  // ===========================================================================
  // Responder
  // ===========================================================================

  resp_cmd_t resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_r <= '0;
    end else begin
      resp_r.valid    <= rec_here && i_cfg.resp_en && (i_rec.msg_type == PTP_PDELAY_REQ);
      resp_r.two_step <= i_mode.two_step;
      resp_r.domain   <= i_rec.domain;
      resp_r.seq      <= i_rec.seq_id;
      resp_r.req_id   <= i_rec.src_port_id;
      resp_r.corr     <= i_rec.corr;
      resp_r.t2       <= i_rec.stamp.rc;
      resp_r.rr_acc   <= i_rec.stamp.rr_acc;
    end
  end

  assign o_resp = resp_r;

  // ===========================================================================
  // Initiator
  // ===========================================================================

  init_e              init_r;
  calc_e              calc_r;
  logic [31:0]        since_r;
  logic [31:0]        open_r;
  logic [15:0]        seq_r;
  logic               started_r;

  // Exchange
  stamp_t             t1_r;
  stamp_t             t4_r;
  logic [79:0]        t2_r;
  logic [79:0]        t3_r;
  logic [CORR_W-1:0]  c1_r;
  logic [CORR_W-1:0]  c2_r;
  logic [79:0]        resp_src_r;
  logic               two_step_r;

  logic               is_resp;
  logic               is_fu;
  logic               seq_match;
  logic               complete;
  logic               discard;
  logic               timed_out;
  logic               due;
  logic               resp_two_step;

  assign is_resp       = rec_ours && (i_rec.msg_type == PTP_PDELAY_RESP);
  assign is_fu         = rec_ours && (i_rec.msg_type == PTP_PDELAY_RESP_FU);
  assign seq_match     = (i_rec.seq_id == seq_r);
  assign resp_two_step = i_rec.flags[9];
  assign timed_out     = (init_r != I_IDLE) && (open_r >= i_cfg.timeout);
  assign due           = active && (since_r >= i_cfg.interval || !started_r) &&
                         (calc_r == C_IDLE) && !complete;

  always_comb begin
    complete = 1'b0;
    discard  = 1'b0;
    if (active) begin
      case (init_r)
        I_REQ: begin
          discard = is_resp || is_fu || i_preq_lost || timed_out;
        end
        I_RESP: begin
          complete = is_resp && seq_match && !resp_two_step && !timed_out;
          discard  = (is_resp && !seq_match) || is_fu || timed_out;
        end
        I_FU: begin
          complete = is_fu && seq_match && (i_rec.src_port_id == resp_src_r) && !timed_out;
          discard  = is_resp || (is_fu && !complete) || timed_out;
        end
        default: ;
      endcase
      // A request due while the exchange is open ends it
      if (due && init_r != I_IDLE) begin
        discard = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r     <= I_IDLE;
      since_r    <= '0;
      open_r     <= '0;
      seq_r      <= '1;
      started_r  <= 1'b0;
      t1_r       <= '0;
      t4_r       <= '0;
      t2_r       <= '0;
      t3_r       <= '0;
      c1_r       <= '0;
      c2_r       <= '0;
      resp_src_r <= '0;
      two_step_r <= 1'b0;
    end else begin
      if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end
      if (open_r != '1) begin
        open_r <= open_r + 1'b1;
      end

      if (!active) begin
        init_r    <= I_IDLE;
        started_r <= 1'b0;
      end else begin
        case (init_r)
          I_REQ: begin
            if (i_preq_sent.valid && i_preq_sent.seq == seq_r) begin
              t1_r   <= i_preq_sent.rc;
              init_r <= I_RESP;
            end
          end
          I_RESP: begin
            if (is_resp && seq_match) begin
              t2_r       <= i_rec.body_ts;
              t4_r       <= i_rec.stamp.rc;
              c1_r       <= i_rec.corr;
              c2_r       <= '0;
              t3_r       <= '0;
              resp_src_r <= i_rec.src_port_id;
              two_step_r <= resp_two_step;
              init_r     <= I_FU;
            end
          end
          I_FU: begin
            if (is_fu) begin
              t3_r <= i_rec.body_ts;
              c2_r <= i_rec.corr;
            end
          end
          default: ;
        endcase
        if (complete || discard) begin
          init_r <= I_IDLE;
        end
        if (due) begin
          init_r    <= I_REQ;
          seq_r     <= seq_r + 1'b1;
          since_r   <= '0;
          open_r    <= '0;
          started_r <= 1'b1;
        end
      end
    end
  end

  logic preq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preq_r <= 1'b0;
    end else begin
      preq_r <= due;
    end
  end

  assign o_preq     = preq_r;
  assign o_preq_seq = seq_r;

  // ===========================================================================
  // Delay and neighbor rate ratio
  // ===========================================================================

  logic [RC_LIN_W-1:0]       rtt_r;
  logic signed [CORR_W-1:0]  turn_r;
  logic [LIN_W-1:0]          resp_time_r;
  logic [RC_LIN_W-1:0]       t4_lin_r;
  logic signed [31:0]        delay_r;
  logic signed [31:0]        mld_r;
  logic                      mld_valid_r;
  logic signed [31:0]        nrr_r;
  logic signed [31:0]        nrr_used_r;
  logic                      nrr_valid_r;

  logic                      win_valid_r;
  logic [7:0]                win_count_r;
  logic [WINDOW_W:0]         win_cycles_r;
  logic [LIN_W-1:0]          base_resp_r;
  logic [RC_LIN_W-1:0]       base_t4_r;
  logic signed [ARG_A_W-1:0] div_a_r;
  logic [ARG_B_W-1:0]        div_b_r;

  // Turnaround in ns from the two timestamps, seconds mod 4
  logic [LIN_W-1:0]          t2_ns;
  logic [LIN_W-1:0]          t3_ns;
  logic [LIN_W-1:0]          ts_diff;
  logic [LIN_W-1:0]          turn_ns;

  assign t2_ns   = ts_ns(t2_r);
  assign t3_ns   = ts_ns(t3_r);
  assign ts_diff = t3_ns - t2_ns;
  assign turn_ns = ts_diff[LIN_W-1] ? ts_diff + (SEC_NS_64 << 2) : ts_diff;

  // Raw delay from the product with the neighbor rate ratio
  logic signed [CORR_W+1:0]  sum;
  logic signed [CORR_W+1:0]  half;
  logic signed [31:0]        delay_sat;
  logic signed [32:0]        mld_step;
  logic signed [32:0]        mld_gap;
  logic [LIN_W-1:0]          resp_gap_raw;
  logic [LIN_W-1:0]          resp_gap;
  logic [RC_LIN_W-1:0]       t4_gap;
  logic [7:0]                window_n;

  assign sum  = (CORR_W + 2)'(signed'({1'b0, rtt_r})) +
                (CORR_W + 2)'(i_arith_rsp.value) - (CORR_W + 2)'(turn_r);
  assign half = sum >>> 1;

  always_comb begin
    if (half > (CORR_W + 2)'(32'sh7FFF_FFFF)) begin
      delay_sat = 32'sh7FFF_FFFF;
    end else if (half < -(CORR_W + 2)'(33'sh0_8000_0000)) begin
      delay_sat = 32'sh8000_0000;
    end else begin
      delay_sat = 32'(half);
    end
  end

  assign mld_gap      = 33'(delay_r) - 33'(mld_r);
  assign mld_step     = mld_gap >>> i_cfg.shift;
  assign resp_gap_raw = resp_time_r - base_resp_r;
  assign resp_gap     = resp_gap_raw[LIN_W-1] ? resp_gap_raw + FOUR_SEC : resp_gap_raw;
  assign t4_gap       = rc_gap(t4_lin_r, base_t4_r);
  assign window_n     = (i_cfg.nrr_n == '0) ? 8'd1 : i_cfg.nrr_n;

  always_comb begin
    o_arith       = '0;
    o_arith.valid = (calc_r == C_MUL) || (calc_r == C_DIV);
    if (calc_r == C_DIV) begin
      o_arith.op = OP_DIV;
      o_arith.a  = div_a_r;
      o_arith.b  = div_b_r;
    end else begin
      o_arith.op = OP_MUL;
      o_arith.a  = ARG_A_W'(nrr_used_r);
      o_arith.b  = ARG_B_W'(rtt_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_r       <= C_IDLE;
      rtt_r        <= '0;
      turn_r       <= '0;
      resp_time_r  <= '0;
      t4_lin_r     <= '0;
      delay_r      <= '0;
      mld_r        <= '0;
      mld_valid_r  <= 1'b0;
      nrr_r        <= '0;
      nrr_used_r   <= '0;
      nrr_valid_r  <= 1'b0;
      win_valid_r  <= 1'b0;
      win_count_r  <= '0;
      win_cycles_r <= '0;
      base_resp_r  <= '0;
      base_t4_r    <= '0;
      div_a_r      <= '0;
      div_b_r      <= '0;
    end else begin
      if (!win_cycles_r[WINDOW_W]) begin
        win_cycles_r <= win_cycles_r + 1'b1;
      end

      case (calc_r)
        C_IDLE: begin
          if (complete) begin
            calc_r <= C_DIFF;
          end
        end

        C_DIFF: begin
          rtt_r       <= rc_gap(rc_lin(t4_r), rc_lin(t1_r));
          turn_r      <= two_step_r ? signed'((turn_ns << SUB_W) + c1_r + c2_r) : signed'(c1_r);
          resp_time_r <= (t3_ns << SUB_W) + c2_r;
          t4_lin_r    <= rc_lin(t4_r);
          nrr_used_r  <= nrr_r;
          calc_r      <= C_MUL;
        end

        C_MUL: begin
          if (i_arith_done) begin
            delay_r <= delay_sat;
            calc_r  <= C_FILT;
          end
        end

        C_FILT: begin
          mld_valid_r <= 1'b1;
          mld_r       <= mld_valid_r ? 32'(33'(mld_r) + mld_step) : delay_r;
          calc_r      <= two_step_r ? C_NRR : C_IDLE;
        end

        C_NRR: begin
          calc_r <= C_IDLE;
          if (!win_valid_r || win_cycles_r[WINDOW_W]) begin
            win_valid_r  <= 1'b1;
            win_count_r  <= '0;
            win_cycles_r <= '0;
            base_resp_r  <= resp_time_r;
            base_t4_r    <= t4_lin_r;
          end else if (win_count_r + 1'b1 >= window_n) begin
            div_a_r <= clip_a(signed'({1'b0, resp_gap}) - signed'((LIN_W + 1)'(t4_gap)));
            div_b_r <= ARG_B_W'(t4_gap);
            calc_r  <= C_DIV;
          end else begin
            win_count_r <= win_count_r + 1'b1;
          end
        end

        default: begin
          if (i_arith_done) begin
            calc_r       <= C_IDLE;
            win_count_r  <= '0;
            win_cycles_r <= '0;
            base_resp_r  <= resp_time_r;
            base_t4_r    <= t4_lin_r;
            if (!i_arith_rsp.ovf) begin
              nrr_r       <= 32'(i_arith_rsp.value);
              nrr_valid_r <= 1'b1;
            end
          end
        end
      endcase

      if (!i_cfg.init_en) begin
        mld_valid_r <= 1'b0;
        nrr_valid_r <= 1'b0;
        nrr_r       <= '0;
        win_valid_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  port_evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r               <= '0;
      evt_r.pdly_exchange <= complete;
      evt_r.pdly_discard  <= discard;
    end
  end

  assign o_evt = evt_r;

  always_comb begin
    o_status           = '0;
    o_status.mld_valid = mld_valid_r;
    o_status.nrr_valid = nrr_valid_r;
    o_status.open      = (init_r != I_IDLE);
    o_status.seq       = seq_r;
    o_status.mld       = mld_r;
    o_status.nrr       = nrr_r;
    o_status.delay     = delay_r;
  end

  assign o_link_delay = !mld_valid_r ? i_link_delay_sw : mld_r[31] ? '0 : mld_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(complete && discard))
  else $error("exchange completed and discarded at once");

  a_calc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> calc_r == C_IDLE)
  else $error("exchange completed while the previous one is computed");

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arith_done |-> calc_r == C_MUL || calc_r == C_DIV)
  else $error("arithmetic answer without a request");
`endif

endmodule
