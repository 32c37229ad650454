// =============================================================================
// zt_pdly_rr.sv : cumulative rate ratio from grandmaster Syncs
// =============================================================================

module zt_pdly_rr
  import zt_pkg::*;
  import zt_pdly_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // RC and addend of the bus, mode and identity of the settings, are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  timebus_t                    i_timebus,
  input  tc_cfg_t                     i_tc_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ptp_rec_t [NUM_PORTS-1:0]    i_ptp_rec,
  input  logic [15:0]                 i_window,
  input  logic [7:0]                  i_domain,

  // Shared arithmetic
  output arith_req_t                  o_arith,
  input  logic                        i_arith_done,
  input  arith_rsp_t                  i_arith_rsp,

  output logic [EPS_W-1:0]            o_eps,
  output logic signed [RATIO_W-1:0]   o_eps_meas,
  output logic                        o_valid,
  output logic                        o_update,
  output logic                        o_reject
);

  typedef enum logic [2:0] {
    R_IDLE    = 3'd0,
    R_ELAPSED = 3'd1,
    R_WINDOW  = 3'd2,
    R_DIV     = 3'd3,
    R_SECOND  = 3'd4
  } state_e;

  localparam logic [LIN_W-1:0] FOUR_SEC = SEC_SUB_64 << 2;
  localparam logic [LIN_W-1:0] CYCLE_SUB = LIN_W'(CORE_NS) << SUB_W;
  localparam int ADDEND_W = 8 + FRAC_W;
  localparam logic [ADDEND_W-1:0] ADDEND_16 = ADDEND_W'(CORE_NS) << FRAC_W;

  // ===========================================================================
  // Nominal core time and the RC offset
  // ===========================================================================

  logic [LIN_W-1:0]          core_r;
  logic signed [ADDEND_W:0]  addend_gap;
  logic signed [ADDEND_W+5:0] offset_wide;
  logic signed [RATIO_W-1:0] offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_r <= '0;
    end else begin
      core_r <= core_r + CYCLE_SUB;
    end
  end

  // a = (addend - 16 ns) / 16 ns in units of 2^-41, limited to 32 bits
  assign addend_gap  = signed'({1'b0, i_timebus.addend}) - signed'({1'b0, ADDEND_16});
  assign offset_wide = (ADDEND_W + 6)'(addend_gap) <<< 5;

  always_comb begin
    if (offset_wide > (ADDEND_W + 6)'(32'sh7FFF_FFFF)) begin
      offset = 32'sh7FFF_FFFF;
    end else if (offset_wide < -(ADDEND_W + 6)'(32'sh7FFF_FFFF)) begin
      offset = -32'sh7FFF_FFFF;
    end else begin
      offset = RATIO_W'(offset_wide);
    end
  end

  // ===========================================================================
  // Sync and Follow_Up pairing
  // ===========================================================================

  // Port and requesting identity are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  ptp_rec_t            rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                rec_ok;
  logic [PORT_W-1:0]   gm_port_r;
  stamp_t              rc_now;

  always_comb begin
    rec = '0;
    if (i_tc_cfg.gm_port < PORT_W'(NUM_PORTS)) begin
      rec = i_ptp_rec[i_tc_cfg.gm_port[2:0]];
    end
  end

  assign rec_ok = rec.valid && (rec.domain == i_domain) && (gm_port_r == i_tc_cfg.gm_port);
  assign rc_now = '{sec: i_timebus.rc.sec, ns: i_timebus.rc.ns, sub: i_timebus.rc.frac[FRAC_W-1-:SUB_W]};

  // Sync waiting for its Follow_Up
  logic                pend_r;
  logic [15:0]         pend_seq_r;
  logic [79:0]         pend_src_r;
  logic [CORR_W-1:0]   pend_corr_r;
  logic [LIN_W-1:0]    pend_core_r;
  logic [RC_LIN_W-1:0] pend_elapsed_r;

  // Complete sample
  logic                sample_r;
  logic [79:0]         sample_origin_r;
  logic [CORR_W-1:0]   sample_corr_r;
  logic [LIN_W-1:0]    sample_core_r;
  logic [RC_LIN_W-1:0] sample_elapsed_r;

  logic                is_sync;
  logic                is_fu;
  logic [RC_LIN_W-1:0] elapsed;
  logic                take_sample;

  assign is_sync = rec_ok && (rec.msg_type == PTP_SYNC);
  assign is_fu   = rec_ok && (rec.msg_type == PTP_FOLLOW_UP) && pend_r &&
                   (rec.seq_id == pend_seq_r) && (rec.src_port_id == pend_src_r);
  assign elapsed = rc_gap(rc_lin(rc_now), rc_lin(rec.stamp.rc));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gm_port_r        <= '0;
      pend_r           <= 1'b0;
      pend_seq_r       <= '0;
      pend_src_r       <= '0;
      pend_corr_r      <= '0;
      pend_core_r      <= '0;
      pend_elapsed_r   <= '0;
      sample_r         <= 1'b0;
      sample_origin_r  <= '0;
      sample_corr_r    <= '0;
      sample_core_r    <= '0;
      sample_elapsed_r <= '0;
    end else begin
      gm_port_r <= i_tc_cfg.gm_port;
      if (take_sample) begin
        sample_r <= 1'b0;
      end
      if (is_sync) begin
        pend_r         <= rec.flags[9];
        pend_seq_r     <= rec.seq_id;
        pend_src_r     <= rec.src_port_id;
        pend_corr_r    <= rec.corr;
        pend_core_r    <= core_r;
        pend_elapsed_r <= elapsed;
        if (!rec.flags[9]) begin
          sample_r         <= 1'b1;
          sample_origin_r  <= rec.body_ts;
          sample_corr_r    <= rec.corr;
          sample_core_r    <= core_r;
          sample_elapsed_r <= elapsed;
        end
      end else if (is_fu) begin
        pend_r           <= 1'b0;
        sample_r         <= 1'b1;
        sample_origin_r  <= rec.body_ts;
        sample_corr_r    <= pend_corr_r + rec.corr;
        sample_core_r    <= pend_core_r;
        sample_elapsed_r <= pend_elapsed_r;
      end
      if (gm_port_r != i_tc_cfg.gm_port) begin
        pend_r   <= 1'b0;
        sample_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  state_e                    state_r;
  logic [LIN_W-1:0]          gm_r;
  logic [LIN_W-1:0]          core_at_r;
  logic [RC_LIN_W-1:0]       elapsed_r;
  logic [LIN_W-1:0]          base_gm_r;
  logic [LIN_W-1:0]          base_core_r;
  logic                      win_valid_r;
  logic [15:0]               win_count_r;
  logic [WINDOW_W:0]         win_cycles_r;
  logic signed [ARG_A_W-1:0] op_a_r;
  logic [ARG_B_W-1:0]        op_b_r;
  logic                      op_neg_r;
  logic signed [RATIO_W-1:0] rate_r;
  logic                      valid_r;
  logic signed [RATIO_W:0]   gap_used_r;
  logic signed [RATIO_W-1:0] offset_used_r;
  logic signed [VALUE_W-1:0] second_r;
  logic                      update_r;
  logic                      reject_r;

  logic [LIN_W-1:0]          gm_gap_raw;
  logic [LIN_W-1:0]          gm_gap;
  logic [LIN_W-1:0]          core_gap;
  logic [15:0]               window_n;
  logic signed [RATIO_W:0]   gap;
  logic [RATIO_W:0]          gap_mag;
  logic                      second_stale;

  assign take_sample  = (state_r == R_IDLE) && sample_r;
  assign gm_gap_raw   = gm_r - base_gm_r;
  assign gm_gap       = gm_gap_raw[LIN_W-1] ? gm_gap_raw + FOUR_SEC : gm_gap_raw;
  assign core_gap     = core_at_r - base_core_r;
  assign window_n     = (i_window == '0) ? 16'd1 : i_window;
  assign gap          = (RATIO_W + 1)'(rate_r) - (RATIO_W + 1)'(offset);
  assign gap_mag      = gap[RATIO_W] ? (RATIO_W + 1)'(-gap) : (RATIO_W + 1)'(gap);
  assign second_stale = (gap != gap_used_r) || (offset != offset_used_r);

  always_comb begin
    o_arith       = '0;
    o_arith.valid = (state_r == R_ELAPSED) || (state_r == R_DIV) || (state_r == R_SECOND);
    o_arith.op    = (state_r == R_DIV) ? OP_DIV : OP_MUL;
    o_arith.a     = op_a_r;
    o_arith.b     = op_b_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= R_IDLE;
      gm_r          <= '0;
      core_at_r     <= '0;
      elapsed_r     <= '0;
      base_gm_r     <= '0;
      base_core_r   <= '0;
      win_valid_r   <= 1'b0;
      win_count_r   <= '0;
      win_cycles_r  <= '0;
      op_a_r        <= '0;
      op_b_r        <= '0;
      op_neg_r      <= 1'b0;
      rate_r        <= '0;
      valid_r       <= 1'b0;
      gap_used_r    <= '0;
      offset_used_r <= '0;
      second_r      <= '0;
      update_r      <= 1'b0;
      reject_r      <= 1'b0;
    end else begin
      update_r <= 1'b0;
      reject_r <= 1'b0;
      if (!win_cycles_r[WINDOW_W]) begin
        win_cycles_r <= win_cycles_r + 1'b1;
      end

      case (state_r)
        R_IDLE: begin
          if (sample_r) begin
            gm_r      <= (ts_ns(sample_origin_r) << SUB_W) + sample_corr_r;
            core_at_r <= sample_core_r;
            elapsed_r <= sample_elapsed_r;
            op_a_r    <= ARG_A_W'(offset);
            op_b_r    <= ARG_B_W'(sample_elapsed_r);
            state_r   <= R_ELAPSED;
          end else if (second_stale) begin
            op_a_r        <= ARG_A_W'(offset);
            op_b_r        <= ARG_B_W'(gap_mag);
            op_neg_r      <= gap[RATIO_W];
            gap_used_r    <= gap;
            offset_used_r <= offset;
            state_r       <= R_SECOND;
          end
        end

        // Core time at the stamp: the RC elapsed since the stamp, less its
        // offset from the nominal 16 ns per cycle
        R_ELAPSED: begin
          if (i_arith_done) begin
            core_at_r <= core_at_r - LIN_W'(elapsed_r) + LIN_W'(i_arith_rsp.value);
            state_r   <= R_WINDOW;
          end
        end

        R_WINDOW: begin
          state_r <= R_IDLE;
          if (!win_valid_r || win_cycles_r[WINDOW_W]) begin
            win_valid_r  <= 1'b1;
            win_count_r  <= '0;
            win_cycles_r <= '0;
            base_gm_r    <= gm_r;
            base_core_r  <= core_at_r;
            reject_r     <= win_valid_r;
          end else if (win_count_r + 1'b1 >= window_n) begin
            op_a_r  <= clip_a(signed'({1'b0, gm_gap}) - signed'({1'b0, core_gap}));
            op_b_r  <= ARG_B_W'(core_gap);
            state_r <= R_DIV;
          end else begin
            win_count_r <= win_count_r + 1'b1;
          end
        end

        R_DIV: begin
          if (i_arith_done) begin
            state_r      <= R_IDLE;
            win_count_r  <= '0;
            win_cycles_r <= '0;
            base_gm_r    <= gm_r;
            base_core_r  <= core_at_r;
            if (i_arith_rsp.ovf) begin
              reject_r <= 1'b1;
            end else begin
              rate_r   <= RATIO_W'(i_arith_rsp.value);
              valid_r  <= 1'b1;
              update_r <= 1'b1;
            end
          end
        end

        default: begin
          if (i_arith_done) begin
            second_r <= op_neg_r ? -i_arith_rsp.value : i_arith_rsp.value;
            state_r  <= R_IDLE;
          end
        end
      endcase

      if (gm_port_r != i_tc_cfg.gm_port) begin
        win_valid_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  // The first-order part follows the addend at once, the product once the
  // shared unit has recomputed it
  logic signed [VALUE_W:0]   eps_wide;
  logic signed [RATIO_W-1:0] eps;

  assign eps_wide = (VALUE_W + 1)'(gap) - (VALUE_W + 1)'(second_r);

  always_comb begin
    if (eps_wide > (VALUE_W + 1)'(32'sh7FFF_FFFF)) begin
      eps = 32'sh7FFF_FFFF;
    end else if (eps_wide < -(VALUE_W + 1)'(32'sh7FFF_FFFF)) begin
      eps = -32'sh7FFF_FFFF;
    end else begin
      eps = RATIO_W'(eps_wide);
    end
  end

  logic [EPS_W-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      out_r <= (i_tc_cfg.rr_auto && valid_r) ? EPS_W'(eps) : i_tc_cfg.eps;
    end
  end

  assign o_eps      = out_r;
  assign o_eps_meas = valid_r ? eps : '0;
  assign o_valid    = valid_r;
  assign o_update   = update_r;
  assign o_reject   = reject_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arith_done |-> state_r == R_ELAPSED || state_r == R_DIV || state_r == R_SECOND)
  else $error("arithmetic answer without a request");

  a_window_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == R_DIV |-> core_gap < (LIN_W'(1) << (WINDOW_W + 4 + SUB_W + 1)))
  else $error("rate window longer than its limit");
`endif

endmodule
