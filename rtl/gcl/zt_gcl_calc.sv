// =============================================================================
// zt_gcl_calc.sv : first cycle start at or after a bound
// =============================================================================

module zt_gcl_calc
  import zt_pkg::*;
  import zt_gcl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic               i_start,
  input logic               i_abort,
  input gtime_t             i_base,
  input logic   [IVL_W-1:0] i_cycle,
  input gtime_t             i_bound,

  output logic   o_done,
  output gtime_t o_result
);

  // ===========================================================================
  // Sequence
  // ===========================================================================

  localparam int DIST_W = SEC_W + NS_W;
  localparam int MUL_STEPS = NS_W;
  localparam logic [NS_W-1:0] NS_SEC_K = NS_W'(NS_PER_SEC);

  // The constant padded to the five-bit step, so no step reads past its end
  localparam logic [31:0] MUL_K = 32'(NS_PER_SEC);

  typedef enum logic [2:0] {
    CALC_IDLE,
    CALC_DIST,
    CALC_MUL,
    CALC_ADD,
    CALC_REM,
    CALC_DONE
  } calc_state_e;

  calc_state_e              state_r;
  calc_state_e              state_nxt;
  logic                     ahead_r;
  logic                     ahead_nxt;
  logic        [ SEC_W-1:0] dist_sec_r;
  logic        [ SEC_W-1:0] dist_sec_nxt;
  logic        [  NS_W-1:0] dist_ns_r;
  logic        [  NS_W-1:0] dist_ns_nxt;
  logic        [DIST_W-1:0] dist_r;
  logic        [DIST_W-1:0] dist_nxt;
  logic        [   IVL_W:0] rem_r;
  logic        [   IVL_W:0] rem_nxt;
  logic        [       6:0] step_r;
  logic        [       6:0] step_nxt;
  logic        [ IVL_W-1:0] cycle_r;
  logic        [ IVL_W-1:0] cycle_nxt;
  gtime_t                   base_r;
  gtime_t                   base_nxt;
  gtime_t                   bound_r;
  gtime_t                   bound_nxt;
  gtime_t                   result_r;
  gtime_t                   result_nxt;

  // Distance between base and bound as seconds and ns, never negative. It is
  // taken from registered copies, because the bound can come straight from
  // the time of day and the subtraction would not fit in its cycle.
  gtime_t                   hi;
  gtime_t                   lo;
  logic                     base_ahead;
  logic        [ SEC_W-1:0] diff_sec;
  logic        [  NS_W-1:0] diff_ns;
  logic        [   IVL_W:0] rem_shift;
  logic        [ IVL_W-1:0] offset;

  always_comb begin
    base_ahead = time_ge(base_r, bound_r);
    hi         = base_ahead ? base_r : bound_r;
    lo         = base_ahead ? bound_r : base_r;
    if (hi.ns >= lo.ns) begin
      diff_sec = SEC_W'(hi.sec - lo.sec);
      diff_ns  = hi.ns - lo.ns;
    end else begin
      diff_sec = SEC_W'(hi.sec - lo.sec - 1'b1);
      diff_ns  = hi.ns + NS_SEC_K - lo.ns;
    end
  end

  always_comb begin
    state_nxt    = state_r;
    ahead_nxt    = ahead_r;
    dist_sec_nxt = dist_sec_r;
    dist_ns_nxt  = dist_ns_r;
    dist_nxt     = dist_r;
    rem_nxt      = rem_r;
    step_nxt     = step_r;
    cycle_nxt    = cycle_r;
    base_nxt     = base_r;
    bound_nxt    = bound_r;
    result_nxt   = result_r;
    rem_shift    = {rem_r[IVL_W-1:0], dist_r[DIST_W-1]};
    offset       = '0;

    case (state_r)
      CALC_IDLE: begin
        if (i_start) begin
          state_nxt = CALC_DIST;
          cycle_nxt = i_cycle;
          base_nxt  = i_base;
          bound_nxt = i_bound;
        end
      end

      CALC_DIST: begin
        state_nxt    = CALC_MUL;
        ahead_nxt    = base_ahead;
        dist_sec_nxt = diff_sec;
        dist_ns_nxt  = diff_ns;
        dist_nxt     = '0;
        step_nxt     = '0;
      end

      // Seconds times 10^9, one bit of the constant per cycle
      CALC_MUL: begin
        dist_nxt = {dist_r[DIST_W-2:0], 1'b0};
        if (MUL_K[5'(NS_W-1)-step_r[4:0]]) begin
          dist_nxt = dist_nxt + DIST_W'(dist_sec_r);
        end
        step_nxt = step_r + 1'b1;
        if (step_r == 7'(MUL_STEPS - 1)) begin
          state_nxt = CALC_ADD;
        end
      end

      CALC_ADD: begin
        dist_nxt  = dist_r + DIST_W'(dist_ns_r);
        rem_nxt   = '0;
        step_nxt  = '0;
        state_nxt = CALC_REM;
      end

      // Remainder by cycle time, one dividend bit per cycle, from the top of
      // the distance as it shifts out
      CALC_REM: begin
        dist_nxt = {dist_r[DIST_W-2:0], 1'b0};
        rem_nxt  = rem_shift;
        if (rem_shift >= {1'b0, cycle_r}) begin
          rem_nxt = rem_shift - {1'b0, cycle_r};
        end
        step_nxt = step_r + 1'b1;
        if (step_r == 7'(DIST_W - 1)) begin
          state_nxt = CALC_DONE;
        end
      end

      CALC_DONE: begin
        if (ahead_r) begin
          offset = rem_r[IVL_W-1:0];
        end else if (rem_r != '0) begin
          offset = cycle_r - rem_r[IVL_W-1:0];
        end
        result_nxt = time_add(bound_r, offset);
        state_nxt  = CALC_IDLE;
      end

      default: begin
        state_nxt = CALC_IDLE;
      end
    endcase

    if (i_abort) begin
      state_nxt = CALC_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= CALC_IDLE;
      ahead_r    <= 1'b0;
      dist_sec_r <= '0;
      dist_ns_r  <= '0;
      dist_r     <= '0;
      rem_r      <= '0;
      step_r     <= '0;
      cycle_r    <= '0;
      base_r     <= '0;
      bound_r    <= '0;
      result_r   <= '0;
      o_done     <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      ahead_r    <= ahead_nxt;
      dist_sec_r <= dist_sec_nxt;
      dist_ns_r  <= dist_ns_nxt;
      dist_r     <= dist_nxt;
      rem_r      <= rem_nxt;
      step_r     <= step_nxt;
      cycle_r    <= cycle_nxt;
      base_r     <= base_nxt;
      bound_r    <= bound_nxt;
      result_r   <= result_nxt;
      o_done     <= (state_r == CALC_DONE) && !i_abort;
    end
  end

  assign o_result = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A start is taken only when idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == CALC_IDLE);

  // A zero cycle time is never started
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_cycle != '0);

  // Done within the stated bound unless aborted
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##112 (o_done || $past(
      i_abort, 1
  ) || state_r == CALC_IDLE));
`endif

endmodule
