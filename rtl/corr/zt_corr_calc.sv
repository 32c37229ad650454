// =============================================================================
// zt_corr_calc.sv : egress stamp and residence correction pipeline
// =============================================================================

module zt_corr_calc
  import zt_pkg::*;
  import zt_corr_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Commit
  input  logic                        i_start,
  input  logic [2:0]                  i_cycles,
  input  logic                        i_sfd_hi,
  // ToD is not used
  /* verilator lint_off UNUSEDSIGNAL */
  input  timebus_t                    i_timebus,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic signed [RR_STEP_W-1:0] i_rr_step,
  input  logic [15:0]                 i_tx_phy_lat,
  input  logic [EPS_W-1:0]            i_rr_eps,

  // Ingress side of the frame, stable from the third cycle after start
  input  logic [1:0]                  i_rc_sec,
  input  logic [NS_W-1:0]             i_rc_ns,
  input  logic [SUB_W-1:0]            i_rc_sub,
  input  logic [RR_ACC_W-1:0]         i_rr_acc,
  input  logic [31:0]                 i_link_delay,

  output logic                        o_egress_valid,
  output logic [1:0]                  o_egress_sec,
  output logic [NS_W-1:0]             o_egress_ns,
  output logic [SUB_W-1:0]            o_egress_sub,
  output logic                        o_total_valid,
  output logic [CORR_W-1:0]           o_total
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int NF_W = NS_W + FRAC_W;
  localparam int NS_SUB_W = NS_W + SUB_W;
  localparam logic [63:0] SEC_NF = 64'd4_294_967_296_000_000_000;
  localparam logic [47:0] SEC_SUB = 48'd65_536_000_000_000;

  localparam logic [3:0][CORR_W-1:0] SECONDS = '{
    64'd196_608_000_000_000,
    64'd131_072_000_000_000,
    64'd65_536_000_000_000,
    64'd0
  };

  // ===========================================================================
  // Stage 1, sample at commit
  // ===========================================================================

  // Every stage below is one add, or two adds side by side, with any select
  // on registered inputs. The exceptions are the transmit term's product in
  // stage 2 and the three-input RR_ACC sum in stage 3, both from registers.
  // The total is valid 7 cycles after the commit and the new correctionField
  // 8 cycles after it. The MAC pulls the start beat 3
  // cycles after the commit and one beat per cycle after that, so frame byte
  // 22 (the first correctionField byte of an untagged L2 frame) is pulled 14
  // cycles after the commit and must be formed some cycles earlier. The lane
  // asserts that the total is ready when that beat can be formed. In the lane
  // testbench that assertion still holds with the total 2 cycles later and
  // fails with it 3 cycles later, so 2 cycles are in hand.
  logic [6:1]                  stage_v_r;
  logic [1:0]                  s1_sec_r;
  logic [NF_W-1:0]             s1_nf_r;
  addend_t                     s1_addend_r;
  logic [RR_ACC_W-1:0]         s1_rr_r;
  logic signed [RR_STEP_W-1:0] s1_step_r;
  logic [2:0]                  s1_cycles_r;
  logic                        s1_sfd_hi_r;
  logic [15:0]                 s1_phy_r;
  logic [EPS_W-1:0]            s1_eps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_v_r <= '0;
    end else begin
      stage_v_r <= {stage_v_r[5:1], i_start};
    end
  end

  // The ingress RR_ACC already holds the receive PHY term. The transmit term
  // takes the RR_EPS in force at the commit, and joins RR_ACC in stage 3.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      s1_sec_r    <= i_timebus.rc.sec[1:0];
      s1_nf_r     <= {i_timebus.rc.ns, i_timebus.rc.frac};
      s1_addend_r <= i_timebus.addend;
      s1_rr_r     <= i_timebus.rr_acc;
      s1_step_r   <= i_rr_step;
      s1_cycles_r <= i_cycles;
      s1_sfd_hi_r <= i_sfd_hi;
      s1_phy_r    <= i_tx_phy_lat;
      s1_eps_r    <= i_rr_eps;
    end
  end

  // ===========================================================================
  // Stage 2, partial sums of the offset to the SFD
  // ===========================================================================

  logic [2:0][63:0]          step_ns;
  logic [2:0][RR_ACC_W-1:0]  step_rr;
  logic [63:0]               s2_part_a_r;
  logic [63:0]               s2_part_b_r;
  logic [63:0]               s2_base_r;
  logic [RR_ACC_W-1:0]       s2_rr_a_r;
  logic [RR_ACC_W-1:0]       s2_rr_b_r;
  phy_term_t                 s2_tx_term_r;
  logic [1:0]                s2_sec_r;

  always_comb begin
    for (int b = 0; b < 3; b++) begin
      step_ns[b] = s1_cycles_r[b] ? ({24'd0, s1_addend_r} << b) : '0;
      step_rr[b] = s1_cycles_r[b] ? (RR_ACC_W'(s1_step_r) << b) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_v_r[1]) begin
      s2_part_a_r  <= step_ns[0] + step_ns[1];
      s2_part_b_r  <= step_ns[2] + {16'd0, s1_phy_r, 32'd0};
      s2_base_r    <= {2'd0, s1_nf_r} + (s1_sfd_hi_r ? 64'(LANE_NS) << FRAC_W : 64'd0);
      s2_rr_a_r    <= s1_rr_r + step_rr[0];
      s2_rr_b_r    <= step_rr[1] + step_rr[2];
      s2_tx_term_r <= phy_term(s1_phy_r, s1_eps_r);
      s2_sec_r     <= s1_sec_r;
    end
  end

  // ===========================================================================
  // Stage 3, offset and the base less one second
  // ===========================================================================

  logic [63:0]         s3_offset_r;
  logic [63:0]         s3_base_r;
  logic [63:0]         s3_base_wrap_r;
  logic [RR_ACC_W-1:0] s3_rr_r;
  logic [1:0]          s3_sec_r;

  always_ff @(posedge i_clk) begin
    if (stage_v_r[2]) begin
      s3_offset_r    <= s2_part_a_r + s2_part_b_r;
      s3_base_r      <= s2_base_r;
      s3_base_wrap_r <= s2_base_r - SEC_NF;
      s3_rr_r        <= s2_rr_a_r + s2_rr_b_r + RR_ACC_W'(s2_tx_term_r);
      s3_sec_r       <= s2_sec_r;
    end
  end

  // ===========================================================================
  // Stage 4, egress stamp both ways, ingress side sampled
  // ===========================================================================

  logic [63:0]         s4_plain_r;
  logic [63:0]         s4_wrap_r;
  logic [1:0]          s4_sec_r;
  logic [47:0]         s4_rc_r;
  logic [47:0]         s4_rc_wrap_r;
  logic [1:0]          s4_rc_sec_r;
  logic [RR_ACC_W-1:0] s4_rr_r;
  logic [31:0]         s4_link_r;

  always_ff @(posedge i_clk) begin
    if (stage_v_r[3]) begin
      s4_plain_r   <= s3_base_r + s3_offset_r;
      s4_wrap_r    <= s3_base_wrap_r + s3_offset_r;
      s4_sec_r     <= s3_sec_r;
      s4_rc_r      <= {2'd0, i_rc_ns, i_rc_sub};
      s4_rc_wrap_r <= SEC_SUB - {2'd0, i_rc_ns, i_rc_sub};
      s4_rc_sec_r  <= i_rc_sec;
      s4_rr_r      <= s3_rr_r - i_rr_acc;
      s4_link_r    <= i_link_delay;
    end
  end

  // ===========================================================================
  // Stage 5, egress stamp and nanosecond differences
  // ===========================================================================

  // Sign bits and low fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic                egress_rolls;
  logic [63:0]         egress_nf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [47:0]         egress_ns_sub;
  logic [1:0]          s5_sec_r;
  logic [NS_W-1:0]     s5_ns_r;
  logic [SUB_W-1:0]    s5_sub_r;
  logic [47:0]         s5_diff_r;
  logic [47:0]         s5_diff_wrap_r;
  logic [1:0]          s5_sec_diff_r;
  logic [CORR_W-1:0]   s5_extra_r;
  logic                egress_valid_r;

  assign egress_rolls  = !s4_wrap_r[63];
  assign egress_nf     = egress_rolls ? s4_wrap_r : s4_plain_r;
  assign egress_ns_sub = {2'd0, egress_nf[NF_W-1:FRAC_W-SUB_W]};

  // The seconds difference is taken mod 4 with the borrow of the
  // nanoseconds, which covers residences up to 3 s across rollovers.
  always_ff @(posedge i_clk) begin
    if (stage_v_r[4]) begin
      s5_sec_r       <= s4_sec_r + {1'b0, egress_rolls};
      s5_ns_r        <= egress_nf[NF_W-1:FRAC_W];
      s5_sub_r       <= egress_nf[FRAC_W-1:FRAC_W-SUB_W];
      s5_diff_r      <= egress_ns_sub - s4_rc_r;
      s5_diff_wrap_r <= egress_ns_sub + s4_rc_wrap_r;
      s5_sec_diff_r  <= s4_sec_r + {1'b0, egress_rolls} - s4_rc_sec_r;
      s5_extra_r     <= CORR_W'(signed'(s4_rr_r)) + {32'd0, s4_link_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_valid_r <= 1'b0;
    end else if (i_start) begin
      egress_valid_r <= 1'b0;
    end else if (stage_v_r[4]) begin
      egress_valid_r <= 1'b1;
    end
  end

  assign o_egress_valid = egress_valid_r;
  assign o_egress_sec   = s5_sec_r;
  assign o_egress_ns    = s5_ns_r;
  assign o_egress_sub   = s5_sub_r;

  // ===========================================================================
  // Stage 6, residence without the seconds
  // ===========================================================================

  logic              ns_borrow;
  logic [47:0]       ns_residence;
  logic [1:0]        sec_index;
  logic [CORR_W-1:0] s6_part_r;
  logic [CORR_W-1:0] s6_seconds_r;

  assign ns_borrow    = s5_diff_r[47];
  assign ns_residence = ns_borrow ? s5_diff_wrap_r : s5_diff_r;
  assign sec_index    = s5_sec_diff_r - {1'b0, ns_borrow};

  always_ff @(posedge i_clk) begin
    if (stage_v_r[5]) begin
      s6_part_r    <= {16'd0, ns_residence} + s5_extra_r;
      s6_seconds_r <= SECONDS[sec_index];
    end
  end

  // ===========================================================================
  // Stage 7, total
  // ===========================================================================

  logic [CORR_W-1:0] total_r;
  logic              total_valid_r;

  always_ff @(posedge i_clk) begin
    if (stage_v_r[6]) begin
      total_r <= s6_part_r + s6_seconds_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_valid_r <= 1'b0;
    end else if (i_start) begin
      total_valid_r <= 1'b0;
    end else if (stage_v_r[6]) begin
      total_valid_r <= 1'b1;
    end
  end

  assign o_total_valid = total_valid_r;
  assign o_total       = total_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> stage_v_r == '0)
  else $error("correction restarted while busy");

  a_ns_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_v_r[5] |-> ns_residence < SEC_SUB)
  else $error("nanosecond difference out of range");

  initial begin
    assert (NS_SUB_W <= 46)
    else $error("stamp does not fit the difference");
  end
`endif

endmodule
