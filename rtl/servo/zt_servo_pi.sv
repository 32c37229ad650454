// =============================================================================
// zt_servo_pi.sv : proportional and integral terms with clamps
// =============================================================================

module zt_servo_pi
  import zt_pkg::*;
  import zt_servo_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_kill,

  input  logic                            i_start,
  input  logic signed [THETA_W-1:0]       i_theta,
  input  logic [GAIN_W-1:0]               i_kp,
  input  logic [GAIN_W-1:0]               i_ki,
  input  logic [CLAMP_W-1:0]              i_slew_max,
  input  logic [CLAMP_W-1:0]              i_adj_range,
  input  logic signed [ADJ_W-1:0]         i_adj,

  output logic                            o_busy,
  output logic                            o_done,
  output logic signed [31:0]              o_slew,
  output logic signed [ADJ_W-1:0]         o_adj
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int PROD_W = THETA_W + GAIN_W + 1;
  localparam int TERM_W = PROD_W - GAIN_FRAC;
  localparam int DIGITS = GAIN_W / 2;
  localparam int DIGIT_W = $clog2(DIGITS);
  localparam int SUM_W = TERM_W + 1;

  localparam logic signed [PROD_W-1:0] HALF = PROD_W'(1) <<< (GAIN_FRAC - 1);

  typedef enum logic [1:0] {
    PI_IDLE,
    PI_MULT,
    PI_SUM,
    PI_CLAMP
  } pi_state_e;

  // ===========================================================================
  // Multiply, two gain bits per cycle
  // ===========================================================================

  pi_state_e                 state_r;
  logic [DIGIT_W-1:0]        digit_r;
  logic signed [PROD_W-1:0]  mcand_r;
  logic [GAIN_W-1:0]         kp_shift_r;
  logic [GAIN_W-1:0]         ki_shift_r;
  logic signed [PROD_W-1:0]  acc_p_r;
  logic signed [PROD_W-1:0]  acc_i_r;
  logic signed [PROD_W-1:0]  part_p;
  logic signed [PROD_W-1:0]  part_i;

  function automatic logic signed [PROD_W-1:0] partial(input logic signed [PROD_W-1:0] mcand,
                                                       input logic [1:0] digit);
    logic signed [PROD_W-1:0] sum;
    sum = '0;
    if (digit[0]) sum = sum + mcand;
    if (digit[1]) sum = sum + (mcand <<< 1);
    return sum;
  endfunction

  assign part_p = partial(mcand_r, kp_shift_r[1:0]);
  assign part_i = partial(mcand_r, ki_shift_r[1:0]);

  // ===========================================================================
  // Sum and clamp
  // ===========================================================================

  logic signed [TERM_W-1:0]  term_p;
  logic signed [TERM_W-1:0]  term_i;
  logic signed [SUM_W-1:0]   slew_sum_r;
  logic signed [SUM_W-1:0]   adj_sum_r;
  logic signed [SUM_W-1:0]   slew_limit;
  logic signed [SUM_W-1:0]   adj_limit;
  logic signed [31:0]        slew_r;
  logic signed [ADJ_W-1:0]   adj_r;
  logic                      done_r;

  assign term_p     = TERM_W'(acc_p_r >>> GAIN_FRAC);
  assign term_i     = TERM_W'(acc_i_r >>> GAIN_FRAC);
  assign slew_limit = SUM_W'({1'b0, i_slew_max});
  assign adj_limit  = SUM_W'({1'b0, i_adj_range});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      state_r    <= PI_IDLE;
      digit_r    <= '0;
      mcand_r    <= '0;
      kp_shift_r <= '0;
      ki_shift_r <= '0;
      acc_p_r    <= '0;
      acc_i_r    <= '0;
      slew_sum_r <= '0;
      adj_sum_r  <= '0;
      done_r     <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        PI_IDLE: begin
          if (i_start) begin
            state_r    <= PI_MULT;
            digit_r    <= '0;
            mcand_r    <= PROD_W'(i_theta);
            kp_shift_r <= i_kp;
            ki_shift_r <= i_ki;
            acc_p_r    <= HALF;
            acc_i_r    <= HALF;
          end
        end
        PI_MULT: begin
          digit_r    <= digit_r + 1'b1;
          mcand_r    <= mcand_r <<< 2;
          kp_shift_r <= kp_shift_r >> 2;
          ki_shift_r <= ki_shift_r >> 2;
          acc_p_r    <= acc_p_r + part_p;
          acc_i_r    <= acc_i_r + part_i;
          if (digit_r == DIGIT_W'(DIGITS - 1)) begin
            state_r <= PI_SUM;
          end
        end
        PI_SUM: begin
          state_r    <= PI_CLAMP;
          slew_sum_r <= -SUM_W'(term_p);
          adj_sum_r  <= SUM_W'(i_adj) - SUM_W'(term_i);
        end
        default: begin
          state_r <= PI_IDLE;
          done_r  <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_r <= '0;
      adj_r  <= '0;
    end else if (state_r == PI_CLAMP) begin
      if (slew_sum_r > slew_limit) begin
        slew_r <= 32'(slew_limit);
      end else if (slew_sum_r < -slew_limit) begin
        slew_r <= -32'(slew_limit);
      end else begin
        slew_r <= 32'(slew_sum_r);
      end

      if (adj_sum_r > adj_limit) begin
        adj_r <= ADJ_W'(adj_limit);
      end else if (adj_sum_r < -adj_limit) begin
        adj_r <= -ADJ_W'(adj_limit);
      end else begin
        adj_r <= ADJ_W'(adj_sum_r);
      end
    end
  end

  assign o_busy = state_r != PI_IDLE;
  assign o_done = done_r;
  assign o_slew = slew_r;
  assign o_adj  = adj_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == PI_IDLE)
  else $error("loop update started while the previous one runs");

  a_slew_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> (slew_r <= 32'(slew_limit)) && (slew_r >= -32'(slew_limit)))
  else $error("slew beyond its clamp");

  a_done_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill)
    i_start && !i_kill |-> ##(DIGITS + 3) done_r)
  else $error("loop update took too long");
`endif

endmodule
