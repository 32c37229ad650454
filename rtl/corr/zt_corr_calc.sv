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

  logic [4:1]                  stage_v_r;
  logic [1:0]                  s1_sec_r;
  logic [NF_W-1:0]             s1_nf_r;
  addend_t                     s1_addend_r;
  logic [RR_ACC_W-1:0]         s1_rr_r;
  logic signed [RR_STEP_W-1:0] s1_step_r;
  logic [2:0]                  s1_cycles_r;
  logic                        s1_sfd_hi_r;
  logic [15:0]                 s1_phy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_v_r <= '0;
    end else begin
      stage_v_r <= {stage_v_r[3:1], i_start};
    end
  end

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
    end
  end

  // ===========================================================================
  // Stage 2, offset to the SFD
  // ===========================================================================

  logic [16:0]         phy_ns;
  logic [63:0]         offset;
  logic [RR_ACC_W-1:0] rr_ahead;
  logic [63:0]         s2_offset_r;
  logic [63:0]         s2_offset_wrap_r;
  logic [1:0]          s2_sec_r;
  logic [NF_W-1:0]     s2_nf_r;
  logic [RR_ACC_W-1:0] s2_rr_r;

  always_comb begin
    phy_ns   = {1'b0, s1_phy_r} + (s1_sfd_hi_r ? 17'(LANE_NS) : 17'd0);
    offset   = {15'd0, phy_ns, 32'd0};
    rr_ahead = s1_rr_r;
    for (int b = 0; b < 3; b++) begin
      if (s1_cycles_r[b]) begin
        offset   = offset + ({24'd0, s1_addend_r} << b);
        rr_ahead = rr_ahead + (RR_ACC_W'(s1_step_r) << b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_v_r[1]) begin
      s2_offset_r      <= offset;
      s2_offset_wrap_r <= offset - SEC_NF;
      s2_sec_r         <= s1_sec_r;
      s2_nf_r          <= s1_nf_r;
      s2_rr_r          <= rr_ahead;
    end
  end

  // ===========================================================================
  // Stage 3, egress stamp
  // ===========================================================================

  // Sign bits and low fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0]         egress_plain;
  logic [63:0]         egress_wrap;
  logic                egress_rolls;
  logic [NF_W-1:0]     egress_nf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0]          s3_sec_r;
  logic [NS_W-1:0]     s3_ns_r;
  logic [SUB_W-1:0]    s3_sub_r;
  logic [RR_ACC_W-1:0] s3_rr_r;
  logic                egress_valid_r;

  always_comb begin
    egress_plain = {2'd0, s2_nf_r} + s2_offset_r;
    egress_wrap  = {2'd0, s2_nf_r} + s2_offset_wrap_r;
    egress_rolls = !egress_wrap[63];
    egress_nf    = egress_rolls ? egress_wrap[NF_W-1:0] : egress_plain[NF_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (stage_v_r[2]) begin
      s3_sec_r <= s2_sec_r + {1'b0, egress_rolls};
      s3_ns_r  <= egress_nf[NF_W-1:FRAC_W];
      s3_sub_r <= egress_nf[FRAC_W-1:FRAC_W-SUB_W];
      s3_rr_r  <= s2_rr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_valid_r <= 1'b0;
    end else if (i_start) begin
      egress_valid_r <= 1'b0;
    end else if (stage_v_r[2]) begin
      egress_valid_r <= 1'b1;
    end
  end

  assign o_egress_valid = egress_valid_r;
  assign o_egress_sec   = s3_sec_r;
  assign o_egress_ns    = s3_ns_r;
  assign o_egress_sub   = s3_sub_r;

  // ===========================================================================
  // Stage 4, differences
  // ===========================================================================

  // The seconds difference is taken mod 4 with the borrow of the
  // nanoseconds, which covers residences up to 3 s across rollovers.
  logic [47:0]         ns_diff;
  logic [47:0]         ns_diff_wrap;
  logic                ns_borrow;
  logic [47:0]         s4_ns_r;
  logic [1:0]          s4_sec_r;
  logic [RR_ACC_W-1:0] s4_rr_r;
  logic [31:0]         s4_link_r;

  always_comb begin
    ns_diff      = {2'd0, s3_ns_r, s3_sub_r} - {2'd0, i_rc_ns, i_rc_sub};
    ns_diff_wrap = {2'd0, s3_ns_r, s3_sub_r} + SEC_SUB - {2'd0, i_rc_ns, i_rc_sub};
    ns_borrow    = ns_diff[47];
  end

  always_ff @(posedge i_clk) begin
    if (stage_v_r[3]) begin
      s4_ns_r   <= ns_borrow ? ns_diff_wrap : ns_diff;
      s4_sec_r  <= s3_sec_r - i_rc_sec - {1'b0, ns_borrow};
      s4_rr_r   <= s3_rr_r - i_rr_acc;
      s4_link_r <= i_link_delay;
    end
  end

  // ===========================================================================
  // Stage 5, total
  // ===========================================================================

  logic [CORR_W-1:0] total_r;
  logic              total_valid_r;

  always_ff @(posedge i_clk) begin
    if (stage_v_r[4]) begin
      total_r <= {16'd0, s4_ns_r} + SECONDS[s4_sec_r] +
                 CORR_W'(signed'(s4_rr_r)) + {32'd0, s4_link_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_valid_r <= 1'b0;
    end else if (i_start) begin
      total_valid_r <= 1'b0;
    end else if (stage_v_r[4]) begin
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_v_r[4] |-> s4_ns_r < SEC_SUB)
  else $error("nanosecond difference out of range");

  initial begin
    assert (NS_SUB_W <= 46)
    else $error("stamp does not fit the difference");
  end
`endif

endmodule
