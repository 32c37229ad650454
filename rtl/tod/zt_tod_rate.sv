// =============================================================================
// zt_tod_rate.sv : rate ratio accumulator, addend times epsilon
// =============================================================================

module zt_tod_rate
  import zt_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  addend_t             i_addend,
  input  logic [EPS_W-1:0]    i_eps,
  output logic [RR_ACC_W-1:0] o_rr_acc
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  // The product is in units of 2^-73 ns. The accumulator keeps all of it, so
  // it is exact and has no rounding bias. The low part holds the 57 bits
  // below 2^-16 ns.
  localparam int ADDEND_W = $bits(addend_t);
  localparam int PROD_W = ADDEND_W + EPS_W;
  localparam int LOW_W = 57;
  localparam int HIGH_W = PROD_W - LOW_W;
  localparam int DIGITS = EPS_W / 4;
  localparam int DIGIT_W = $clog2(DIGITS);

  // ===========================================================================
  // Multiplier, one radix-16 digit per cycle
  // ===========================================================================

  logic                       busy_r;
  logic [DIGIT_W-1:0]         digit_r;
  addend_t                    op_addend_r;
  logic [EPS_W-1:0]           op_eps_r;
  logic [EPS_W-1:0]           eps_shift_r;
  logic signed [PROD_W-1:0]   mcand_r;
  logic signed [PROD_W-1:0]   acc_r;
  logic signed [PROD_W-1:0]   prod_r;
  logic signed [PROD_W-1:0]   partial;
  logic signed [PROD_W-1:0]   acc_sum;
  logic                       last_digit;
  logic                       changed;

  assign changed    = (i_addend != op_addend_r) || (i_eps != op_eps_r);
  assign last_digit = (digit_r == DIGIT_W'(DIGITS - 1));

  // Digit weights are 1, 2, 4 and 8, except that bit 3 of the top digit is
  // the sign of epsilon and weighs -8.
  always_comb begin
    partial = '0;
    for (int b = 0; b < 4; b++) begin
      if (eps_shift_r[b]) begin
        if (b == 3 && last_digit) begin
          partial = partial - (mcand_r <<< b);
        end else begin
          partial = partial + (mcand_r <<< b);
        end
      end
    end
    acc_sum = acc_r + partial;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      digit_r     <= '0;
      op_addend_r <= '0;
      op_eps_r    <= '0;
      eps_shift_r <= '0;
      mcand_r     <= '0;
      acc_r       <= '0;
      prod_r      <= '0;
    end else if (!busy_r) begin
      if (changed) begin
        busy_r      <= 1'b1;
        digit_r     <= '0;
        op_addend_r <= i_addend;
        op_eps_r    <= i_eps;
        eps_shift_r <= i_eps;
        mcand_r     <= PROD_W'(i_addend);
        acc_r       <= '0;
      end
    end else begin
      digit_r     <= digit_r + 1'b1;
      eps_shift_r <= eps_shift_r >> 4;
      mcand_r     <= mcand_r <<< 4;
      acc_r       <= acc_sum;
      if (last_digit) begin
        busy_r <= 1'b0;
        prod_r <= acc_sum;
      end
    end
  end

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  // The high part adds the low part's carry one cycle later, together with
  // the matching delayed increment, so the published value is exact and one
  // cycle old.
  logic [LOW_W-1:0]    low_r;
  logic                carry_r;
  logic [RR_ACC_W-1:0] high_inc_r;
  logic [RR_ACC_W-1:0] high_r;
  logic [LOW_W:0]      low_sum;

  assign low_sum = {1'b0, low_r} + {1'b0, prod_r[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r      <= '0;
      carry_r    <= 1'b0;
      high_inc_r <= '0;
      high_r     <= '0;
    end else begin
      low_r      <= low_sum[LOW_W-1:0];
      carry_r    <= low_sum[LOW_W];
      high_inc_r <= RR_ACC_W'(signed'(prod_r[PROD_W-1:LOW_W]));
      high_r     <= high_r + high_inc_r + RR_ACC_W'(carry_r);
    end
  end

  assign o_rr_acc = high_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (HIGH_W <= RR_ACC_W)
    else $error("rate product does not fit the accumulator");
  end

  a_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(busy_r) |-> ##DIGITS !busy_r)
  else $error("multiplier did not finish in %0d cycles", DIGITS);
`endif

endmodule
