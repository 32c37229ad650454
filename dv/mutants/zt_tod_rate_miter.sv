// =============================================================================
// zt_tod_rate_miter.sv : rate unit against its M38 copy
// =============================================================================

module zt_tod_rate_miter
  import zt_pkg::*;
(
  input logic             i_clk,
  input logic             i_rst_n,
  input addend_t          i_addend,
  input logic [EPS_W-1:0] i_eps
);

  localparam int SETTLE = 40;

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================

  logic [RR_ACC_W-1:0] acc_gold;
  logic [RR_ACC_W-1:0] acc_gate;

  zt_tod_rate u_gold (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_addend (i_addend),
    .i_eps    (i_eps),
    .o_rr_acc (acc_gold)
  );

  zt_tod_rate_mutant u_gate (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_addend (i_addend),
    .i_eps    (i_eps),
    .o_rr_acc (acc_gate)
  );

  // ===========================================================================
  // One reset cycle, then free inputs
  // ===========================================================================

  logic [7:0]          cycle_r = '0;
  logic [RR_ACC_W-1:0] diff;
  logic [RR_ACC_W-1:0] diff_r;

  always_ff @(posedge i_clk) begin
    if (cycle_r != 8'hFF) cycle_r <= cycle_r + 1'b1;
    diff_r <= diff;
  end

  assign diff = acc_gate - acc_gold;

  always_comb begin
    if (cycle_r == 8'd0) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // ===========================================================================
  // Witnesses, each expected to fail
  // ===========================================================================

`ifndef DRIFT
  // The copies differ on RR_ACC
  always_ff @(posedge i_clk) begin
    if (cycle_r != 8'd0) w_equal : assert (acc_gold == acc_gate);
  end
`else
  // Well after reset the difference still moves by more than one unit, so it
  // is no constant offset
  always_ff @(posedge i_clk) begin
    if (cycle_r > 8'(SETTLE)) w_constant : assert (diff - diff_r + 1'b1 <= 2);
  end
`endif

endmodule
