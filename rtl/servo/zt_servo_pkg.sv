// =============================================================================
// zt_servo_pkg.sv : servo sizes, configuration and register map
// =============================================================================

package zt_servo_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Time differences in units of 2^-16 ns, wide enough for two 64-bit
  // corrections and a few seconds of timestamp difference
  localparam int DIFF_W = 68;
  localparam int PHASE_W = NS_W + SUB_W + 1;
  localparam int THETA_W = 49;
  localparam int GAIN_W = 32;
  localparam int GAIN_FRAC = 24;
  localparam int ADJ_W = 32;
  localparam int CLAMP_W = 31;
  localparam int GUARD_W = 11;

  localparam logic [PHASE_W:0] PHASE_MOD = (PHASE_W + 1)'(64'(NS_PER_SEC) << SUB_W);

  // ===========================================================================
  // Configuration and status
  // ===========================================================================

  typedef struct packed {
    logic               en;
    logic               p2p;
    logic [2:0]         filt;
    logic [7:0]         dreq_n;
    logic [7:0]         domain;
    logic [GAIN_W-1:0]  kp;
    logic [GAIN_W-1:0]  ki;
    logic [CLAMP_W-1:0] slew_max;
    logic [CLAMP_W-1:0] adj_range;
    logic [31:0]        lock_bound;
    logic [15:0]        lock_count;
    logic [31:0]        offset_limit;
    logic [31:0]        sync_timeout;
  } servo_cfg_t;

  typedef struct packed {
    logic delay_valid;
    logic timed_out;
    logic stopped;
    logic locked;
  } servo_status_t;

  typedef struct packed {
    logic timeout;
    logic stop;
    logic unlock;
    logic lock;
  } servo_irq_t;

  // ===========================================================================
  // Register map
  // ===========================================================================

  typedef enum logic [11:0] {
    R_CTRL         = 12'h000,
    R_CMD          = 12'h004,
    R_STATUS       = 12'h008,
    R_IRQ_STATUS   = 12'h00C,
    R_IRQ_ENABLE   = 12'h010,
    R_KP           = 12'h014,
    R_KI           = 12'h018,
    R_SLEW_MAX     = 12'h01C,
    R_ADDEND_RANGE = 12'h020,
    R_LOCK_BOUND   = 12'h024,
    R_LOCK_COUNT   = 12'h028,
    R_OFFSET_LIMIT = 12'h02C,
    R_SYNC_TIMEOUT = 12'h030,
    R_ADJUST       = 12'h034,
    R_OFFSET_LO    = 12'h040,
    R_OFFSET_HI    = 12'h044,
    R_DELAY_LO     = 12'h048,
    R_DELAY_HI     = 12'h04C,
    R_SLEW         = 12'h050,
    R_SYNC_COUNT   = 12'h054
  } servo_reg_e;

  localparam logic [31:0] CTRL_RESET = 32'h0000_0408;
  localparam logic [31:0] KP_RESET = 32'h0018_0D44;
  localparam logic [31:0] KI_RESET = 32'h000A_4ED4;
  localparam logic [31:0] SLEW_MAX_RESET = 32'h1000_0000;
  localparam logic [31:0] ADDEND_RANGE_RESET = 32'h0200_0000;
  localparam logic [31:0] LOCK_BOUND_RESET = 32'd50;
  localparam logic [31:0] LOCK_COUNT_RESET = 32'd8;
  localparam logic [31:0] OFFSET_LIMIT_RESET = 32'd1_000_000;
  localparam logic [31:0] SYNC_TIMEOUT_RESET = 32'd1_953_125;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // ToD less RC within one second, in units of 2^-16 ns, not yet reduced
  function automatic logic signed [PHASE_W-1:0] phase_of(
      input logic [NS_W-1:0] tod_ns, input logic [SUB_W-1:0] tod_sub, input logic [NS_W-1:0] rc_ns,
      input logic [SUB_W-1:0] rc_sub);
    return signed'({1'b0, tod_ns, tod_sub}) - signed'({1'b0, rc_ns, rc_sub});
  endfunction

  function automatic logic [63:0] saturate64(input logic signed [DIFF_W-1:0] value);
    logic signed [DIFF_W-1:0] top;
    logic signed [DIFF_W-1:0] bottom;
    top    = DIFF_W'(64'sh7FFF_FFFF_FFFF_FFFF);
    bottom = -top - 1'b1;
    if (value > top) return top[63:0];
    if (value < bottom) return bottom[63:0];
    return value[63:0];
  endfunction

endpackage
