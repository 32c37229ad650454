// =============================================================================
// zt_servo_delay.sv : end-to-end mean path delay and its filter
// =============================================================================

module zt_servo_delay
  import zt_pkg::*;
  import zt_servo_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_kill,
  input  logic                            i_clear,
  input  logic [2:0]                      i_filt,

  // Last paired Sync
  input  logic                            i_ms_valid,
  input  logic                            i_ms_far,
  input  logic signed [DIFF_W-1:0]        i_ms,
  input  logic signed [PHASE_W-1:0]       i_ms_phase,

  // Completed Delay_Req exchange
  input  logic                            i_q_valid,
  input  logic                            i_q_far,
  input  logic signed [DIFF_W-1:0]        i_q,
  input  logic signed [PHASE_W-1:0]       i_q_phase,

  output logic                            o_valid,
  output logic signed [DIFF_W-1:0]        o_delay
);

  // ===========================================================================
  // Last Sync
  // ===========================================================================

  logic                         ms_valid_r;
  logic signed [DIFF_W-1:0]     ms_r;
  logic signed [PHASE_W-1:0]    ms_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_clear) begin
      ms_valid_r <= 1'b0;
      ms_r       <= '0;
      ms_phase_r <= '0;
    end else if (i_ms_valid) begin
      ms_valid_r <= !i_ms_far;
      ms_r       <= i_ms;
      ms_phase_r <= i_ms_phase;
    end
  end

  // ===========================================================================
  // Stage 1: sum of the two legs and the slewed phase
  // ===========================================================================

  logic                         d1_valid_r;
  logic signed [DIFF_W-1:0]     d1_sum_r;
  logic signed [PHASE_W:0]      d1_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_clear) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= i_q_valid && !i_q_far && ms_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_sum_r   <= '0;
      d1_phase_r <= '0;
    end else if (i_q_valid) begin
      d1_sum_r   <= ms_r - i_q;
      d1_phase_r <= (PHASE_W + 1)'(i_q_phase) - (PHASE_W + 1)'(ms_phase_r);
    end
  end

  // ===========================================================================
  // Stage 2: phase into half a second either side
  // ===========================================================================

  // Both phases are already reduced to one second, so one turn either way is
  // enough.
  localparam logic signed [PHASE_W:0] MOD = (PHASE_W + 1)'(PHASE_MOD);
  localparam logic signed [PHASE_W:0] HALF_MOD = MOD >>> 1;

  logic                         d2_valid_r;
  logic signed [DIFF_W-1:0]     d2_sum_r;
  logic signed [PHASE_W:0]      d2_phase_r;
  logic signed [PHASE_W:0]      phase_wrapped;

  always_comb begin
    if (d1_phase_r >= HALF_MOD) begin
      phase_wrapped = d1_phase_r - MOD;
    end else if (d1_phase_r < -HALF_MOD) begin
      phase_wrapped = d1_phase_r + MOD;
    end else begin
      phase_wrapped = d1_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_clear) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_sum_r   <= '0;
      d2_phase_r <= '0;
    end else if (d1_valid_r) begin
      d2_sum_r   <= d1_sum_r;
      d2_phase_r <= phase_wrapped;
    end
  end

  // ===========================================================================
  // Stage 3: raw delay
  // ===========================================================================

  logic                         d3_valid_r;
  logic signed [DIFF_W-1:0]     d3_raw_r;
  logic signed [DIFF_W-1:0]     twice_raw;

  assign twice_raw = d2_sum_r + DIFF_W'(d2_phase_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_clear) begin
      d3_valid_r <= 1'b0;
    end else begin
      d3_valid_r <= d2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_raw_r <= '0;
    end else if (d2_valid_r) begin
      d3_raw_r <= twice_raw >>> 1;
    end
  end

  // ===========================================================================
  // Stage 4 and 5: filter
  // ===========================================================================

  logic                         d4_valid_r;
  logic signed [DIFF_W-1:0]     d4_raw_r;
  logic signed [DIFF_W:0]       d4_error_r;
  logic                         delay_valid_r;
  logic signed [DIFF_W-1:0]     delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_clear) begin
      d4_valid_r <= 1'b0;
    end else begin
      d4_valid_r <= d3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d4_raw_r   <= '0;
      d4_error_r <= '0;
    end else if (d3_valid_r) begin
      d4_raw_r   <= d3_raw_r;
      d4_error_r <= (DIFF_W + 1)'(d3_raw_r) - (DIFF_W + 1)'(delay_r);
    end
  end

  // A set or step keeps the delay, because the path did not change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      delay_valid_r <= 1'b0;
      delay_r       <= '0;
    end else begin
      if (d4_valid_r && !i_kill) begin
        delay_valid_r <= 1'b1;
        if (!delay_valid_r) begin
          delay_r <= d4_raw_r;
        end else begin
          delay_r <= delay_r + DIFF_W'(d4_error_r >>> i_filt);
        end
      end
    end
  end

  assign o_valid = delay_valid_r;
  assign o_delay = delay_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_phase_wrapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d2_valid_r |-> (d2_phase_r >= -HALF_MOD) && (d2_phase_r < HALF_MOD))
  else $error("slewed phase not reduced");
`endif

endmodule
