// =============================================================================
// zt_pdly_pkg.sv : peer-delay engine sizes, records and time helpers
// =============================================================================

package zt_pdly_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int NUM_CLIENTS = NUM_PORTS + 1;
  localparam int RR_CLIENT = NUM_PORTS;
  localparam int ARG_A_W = 50;
  localparam int ARG_B_W = 49;
  localparam int ACC_W = 81;
  localparam int VALUE_W = 40;
  localparam int RATIO_W = 32;
  localparam int LIN_W = 64;
  localparam int RC_LIN_W = 48;
  localparam int STEPS = 32;
  localparam int STEP_W = 6;
  localparam int WINDOW_W = 27;
  localparam int STAMP_WAIT = 2048;
  localparam int STAMP_WAIT_W = 12;
  localparam int IMAGE_BYTES = 80;
  localparam int PDLY_LEN = 72;
  localparam int DREQ_LEN = 64;
  localparam int PTP_OFF = 14;

  // Shift that puts a ratio in units of 2^-41
  localparam int RATIO_SHIFT = 41;
  // Dividend headroom, ratios of 2^-10 or more are refused
  localparam int DIV_HEAD = 10;

  localparam logic [47:0] PDLY_DA = 48'h0180_C200_000E;
  localparam logic [47:0] DREQ_DA = 48'h011B_1900_0000;
  localparam logic [15:0] PTP_ETYPE = 16'h88F7;

  // Seconds in units of 2^-16 ns and in ns
  localparam logic [RC_LIN_W-1:0] SEC_SUB = 48'd65_536_000_000_000;
  localparam logic [LIN_W-1:0] SEC_SUB_64 = 64'd65_536_000_000_000;
  localparam logic [LIN_W-1:0] SEC_NS_64 = 64'd1_000_000_000;

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef enum logic {
    OP_MUL = 1'b0,
    OP_DIV = 1'b1
  } arith_op_e;

  // Shared arithmetic request, held until done
  //   OP_MUL: value = round(b x a x 2^-41), a signed 32 bits, b unsigned
  //   OP_DIV: value = round(a x 2^41 / b), a signed, ovf when |a/b| >= 2^-10
  typedef struct packed {
    logic                        valid;
    arith_op_e                   op;
    logic signed [ARG_A_W-1:0]   a;
    logic [ARG_B_W-1:0]          b;
  } arith_req_t;

  typedef struct packed {
    logic                        ovf;
    logic signed [VALUE_W-1:0]   value;
  } arith_rsp_t;

  typedef enum logic [1:0] {
    FRM_PREQ = 2'd0,
    FRM_RESP = 2'd1,
    FRM_FU   = 2'd2,
    FRM_DREQ = 2'd3
  } frame_e;

  // Answer to one Pdelay_Req, from the engine to the formatter
  typedef struct packed {
    logic                valid;
    logic                two_step;
    logic [7:0]          domain;
    logic [15:0]         seq;
    logic [79:0]         req_id;
    logic [CORR_W-1:0]   corr;
    stamp_t              t2;
    logic [RR_ACC_W-1:0] rr_acc;
  } resp_cmd_t;

  // Frame held by the formatter while it leaves
  typedef struct packed {
    frame_e              kind;
    logic                two_step;
    logic [7:0]          domain;
    logic [15:0]         seq;
    logic [79:0]         req_id;
    logic [CORR_W-1:0]   corr;
    logic [CORR_W-1:0]   req_corr;
    logic [79:0]         ts;
    stamp_t              t2;
    logic [RR_ACC_W-1:0] rr_acc;
    logic [7:0]          log_interval;
  } frame_t;

  // Egress stamp of a Pdelay_Req
  typedef struct packed {
    logic        valid;
    logic [15:0] seq;
    stamp_t      rc;
  } preq_sent_t;

  // Port engine settings from the window
  typedef struct packed {
    logic        resp_en;
    logic        init_en;
    logic [3:0]  shift;
    logic [7:0]  nrr_n;
    logic [7:0]  log_interval;
    logic [31:0] interval;
    logic [31:0] timeout;
  } pdly_cfg_t;

  typedef struct packed {
    logic               mld_valid;
    logic               nrr_valid;
    logic               open;
    logic [15:0]        seq;
    logic signed [31:0] mld;
    logic signed [31:0] nrr;
    logic signed [31:0] delay;
  } pdly_status_t;

  // ===========================================================================
  // Time helpers
  // ===========================================================================

  // RC stamp as one count of 2^-16 ns, seconds taken mod 4
  function automatic logic [RC_LIN_W-1:0] rc_lin(input stamp_t s);
    logic [RC_LIN_W-1:0] sec_part;
    case (s.sec[1:0])
      2'd0:    sec_part = '0;
      2'd1:    sec_part = SEC_SUB;
      2'd2:    sec_part = SEC_SUB << 1;
      default: sec_part = (SEC_SUB << 1) + SEC_SUB;
    endcase
    return sec_part + {2'd0, s.ns, s.sub};
  endfunction

  // Forward difference of two RC counts, across the mod 4 wrap
  function automatic logic [RC_LIN_W-1:0] rc_gap(input logic [RC_LIN_W-1:0] later,
                                                 input logic [RC_LIN_W-1:0] earlier);
    logic [RC_LIN_W:0] diff;
    diff = {1'b0, later} - {1'b0, earlier};
    return diff[RC_LIN_W] ? diff[RC_LIN_W-1:0] + (SEC_SUB << 2) : diff[RC_LIN_W-1:0];
  endfunction

  // PTP timestamp (48-bit seconds, 32-bit ns) in ns, seconds taken mod 4
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LIN_W-1:0] ts_ns(input logic [79:0] ts);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LIN_W-1:0] sec_part;
    case (ts[33:32])
      2'd0:    sec_part = '0;
      2'd1:    sec_part = SEC_NS_64;
      2'd2:    sec_part = SEC_NS_64 << 1;
      default: sec_part = (SEC_NS_64 << 1) + SEC_NS_64;
    endcase
    return sec_part + LIN_W'(ts[31:0]);
  endfunction

  // Dividend limited to its width, anything larger is refused by the divider
  function automatic logic signed [ARG_A_W-1:0] clip_a(input logic signed [LIN_W:0] x);
    logic signed [LIN_W:0] top;
    top = (LIN_W + 1)'({1'b0, {(ARG_A_W - 1) {1'b1}}});
    if (x > top) begin
      return signed'({1'b0, {(ARG_A_W - 1) {1'b1}}});
    end else if (x < -top) begin
      return -signed'({1'b0, {(ARG_A_W - 1) {1'b1}}});
    end
    return ARG_A_W'(x);
  endfunction

endpackage
