// =============================================================================
// zt_servo_diff.sv : pipelined stamp minus timestamp minus corrections
// =============================================================================

module zt_servo_diff
  import zt_pkg::*;
  import zt_servo_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_kill,

  input  logic                            i_valid,
  input  logic                            i_tag,
  input  stamp_t                          i_stamp,
  input  logic [79:0]                     i_ts,
  input  logic signed [CORR_W:0]          i_corr_a,
  input  logic signed [CORR_W:0]          i_corr_b,
  input  logic signed [PHASE_W-1:0]       i_phase,

  output logic                            o_valid,
  output logic                            o_tag,
  output logic                            o_far,
  output logic signed [DIFF_W-1:0]        o_diff,
  output logic signed [PHASE_W-1:0]       o_phase
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int DSEC_W = SEC_W + 1;
  localparam int DNS_W = 33;
  localparam int TNS_W = 36;

  // ===========================================================================
  // Stage 1: field differences and correction sum
  // ===========================================================================

  logic                         s1_valid_r;
  logic                         s1_tag_r;
  logic signed [DSEC_W-1:0]     s1_dsec_r;
  logic signed [DNS_W-1:0]      s1_dns_r;
  logic [SUB_W-1:0]             s1_sub_r;
  logic signed [CORR_W+1:0]     s1_corr_r;
  logic signed [PHASE_W-1:0]    s1_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_tag_r   <= 1'b0;
      s1_dsec_r  <= '0;
      s1_dns_r   <= '0;
      s1_sub_r   <= '0;
      s1_corr_r  <= '0;
      s1_phase_r <= '0;
    end else if (i_valid) begin
      s1_tag_r   <= i_tag;
      s1_dsec_r  <= signed'({1'b0, i_stamp.sec}) - signed'({1'b0, i_ts[79:32]});
      s1_dns_r   <= signed'(DNS_W'(i_stamp.ns)) - signed'({1'b0, i_ts[31:0]});
      s1_sub_r   <= i_stamp.sub;
      s1_corr_r  <= (CORR_W + 2)'(i_corr_a) + (CORR_W + 2)'(i_corr_b);
      s1_phase_r <= (i_phase < 0) ? i_phase + PHASE_W'(PHASE_MOD) : i_phase;
    end
  end

  // ===========================================================================
  // Stage 2: seconds to nanoseconds
  // ===========================================================================

  // Only -4 to 3 seconds are converted, from a table, and anything else is
  // flagged far instead.
  logic                         s2_valid_r;
  logic                         s2_tag_r;
  logic                         s2_far_r;
  logic signed [TNS_W-1:0]      s2_ns_r;
  logic [SUB_W-1:0]             s2_sub_r;
  logic signed [CORR_W+1:0]     s2_corr_r;
  logic signed [PHASE_W-1:0]    s2_phase_r;
  logic signed [TNS_W-1:0]      sec_ns;
  logic                         near;

  always_comb begin
    near = (s1_dsec_r[DSEC_W-1:2] == '0) || (s1_dsec_r[DSEC_W-1:2] == '1);
    case (s1_dsec_r[2:0])
      3'd1:    sec_ns = TNS_W'(64'sd1_000_000_000);
      3'd2:    sec_ns = TNS_W'(64'sd2_000_000_000);
      3'd3:    sec_ns = TNS_W'(64'sd3_000_000_000);
      3'd4:    sec_ns = TNS_W'(-64'sd4_000_000_000);
      3'd5:    sec_ns = TNS_W'(-64'sd3_000_000_000);
      3'd6:    sec_ns = TNS_W'(-64'sd2_000_000_000);
      3'd7:    sec_ns = TNS_W'(-64'sd1_000_000_000);
      default: sec_ns = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_tag_r   <= 1'b0;
      s2_far_r   <= 1'b0;
      s2_ns_r    <= '0;
      s2_sub_r   <= '0;
      s2_corr_r  <= '0;
      s2_phase_r <= '0;
    end else if (s1_valid_r) begin
      s2_tag_r   <= s1_tag_r;
      s2_far_r   <= !near;
      s2_ns_r    <= sec_ns + TNS_W'(s1_dns_r);
      s2_sub_r   <= s1_sub_r;
      s2_corr_r  <= s1_corr_r;
      s2_phase_r <= s1_phase_r;
    end
  end

  // ===========================================================================
  // Stage 3: less the corrections
  // ===========================================================================

  logic                         s3_valid_r;
  logic                         s3_tag_r;
  logic                         s3_far_r;
  logic signed [DIFF_W-1:0]     s3_diff_r;
  logic signed [PHASE_W-1:0]    s3_phase_r;
  logic signed [DIFF_W-1:0]     scaled;

  assign scaled = DIFF_W'(signed'({s2_ns_r, s2_sub_r}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_tag_r   <= 1'b0;
      s3_far_r   <= 1'b0;
      s3_diff_r  <= '0;
      s3_phase_r <= '0;
    end else if (s2_valid_r) begin
      s3_tag_r   <= s2_tag_r;
      s3_far_r   <= s2_far_r;
      s3_diff_r  <= scaled - DIFF_W'(s2_corr_r);
      s3_phase_r <= s2_phase_r;
    end
  end

  assign o_valid = s3_valid_r;
  assign o_tag   = s3_tag_r;
  assign o_far   = s3_far_r;
  assign o_diff  = s3_diff_r;
  assign o_phase = s3_phase_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_stamp_ns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_stamp.ns < NS_W'(NS_PER_SEC))
  else $error("stamp nanoseconds out of range");
`endif

endmodule
