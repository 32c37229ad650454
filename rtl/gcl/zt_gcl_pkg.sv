// =============================================================================
// zt_gcl_pkg.sv : gate engine types, constants and time helpers
// =============================================================================

package zt_gcl_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Sizes and timing
  // ===========================================================================

  localparam int WIN = 8;
  localparam int WIN_W = 4;
  localparam int LIST_W = 9;
  localparam int ENTRY_W = 40;
  localparam int IVL_W = 32;
  localparam int OPEN_W = 16;
  localparam int CREDIT_W = 32;
  localparam int SLOPE_W = 17;

  // Fetch horizon, change lead and guard-band allowances in ns
  localparam int FETCH_AHEAD = 20_480;
  localparam int CHANGE_LEAD = 24_576;
  localparam int GB_START = 1_024;
  localparam int GB_STALE = 32;
  localparam int PREAMBLE_LEN = 8;
  localparam int WIRE_OVERHEAD = 20;

  // Interval of the open list that runs without an oper list
  localparam logic [IVL_W-1:0] OPEN_IVL = 32'h4000_0000;

  localparam logic [NS_W+3:0] NS_SEC = 34'(NS_PER_SEC);

  // ===========================================================================
  // Types
  // ===========================================================================

  // Schedule time, ToD without the fraction. The seconds carry a sign bit,
  // because the cycle before a time near zero starts before zero.
  typedef struct packed {
    logic [SEC_W:0]  sec;
    logic [NS_W-1:0] ns;
  } gtime_t;

  typedef struct packed {
    logic [NUM_TC-1:0] gates;
    logic [IVL_W-1:0]  interval;
  } entry_t;

  typedef struct packed {
    gtime_t            base;
    logic [IVL_W-1:0]  cycle;
    logic [IVL_W-1:0]  ext;
    logic [LIST_W-1:0] len;
  } sched_t;

  // Fetched entry, valid up to its end
  typedef struct packed {
    logic [NUM_TC-1:0] gates;
    gtime_t            finish;
  } slot_t;

  // List RAM access from the register block
  typedef struct packed {
    logic       valid;
    logic       write;
    logic [2:0] port;
    logic       oper;
    logic [7:0] index;
    entry_t     data;
  } list_req_t;

  // Per-port state seen by the register block
  typedef struct packed {
    logic              pending;
    logic              oper_valid;
    logic              busy;
    logic              change_known;
    sched_t            oper;
    gtime_t            change;
    logic [NUM_TC-1:0] gates;
  } sched_status_t;

  // Per-port configuration from the register block
  typedef struct packed {
    logic [NUM_TC-1:0]              cbs_en;
    logic [NUM_TC-1:0][LEN_W-1:0]   max_sdu;
    logic [NUM_TC-1:0][SLOPE_W-1:0] idle_slope;
  } sel_cfg_t;

  // ===========================================================================
  // Time helpers
  // ===========================================================================

  // The fraction is below the schedule's resolution
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gtime_t to_gtime(input tod_t tod);
    gtime_t t;
    t.sec = {1'b0, tod.sec};
    t.ns  = tod.ns;
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic time_ge(input gtime_t a, input gtime_t b);
    return ($signed(a.sec) > $signed(b.sec)) || (a.sec == b.sec && a.ns >= b.ns);
  endfunction

  function automatic gtime_t time_min(input gtime_t a, input gtime_t b);
    return time_ge(a, b) ? b : a;
  endfunction

  // ns plus seconds offset, ns below six seconds
  function automatic gtime_t time_norm(input logic [SEC_W:0] sec, input logic [NS_W+3:0] ns);
    gtime_t            t;
    // The remainder is below one second
    /* verilator lint_off UNUSEDSIGNAL */
    logic   [NS_W+3:0] rest;
    /* verilator lint_on UNUSEDSIGNAL */
    logic   [     2:0] whole;
    rest  = ns;
    whole = '0;
    for (int k = 5; k >= 1; k--) begin
      if (ns >= 34'(k) * NS_SEC && whole == '0) begin
        whole = 3'(k);
        rest  = ns - 34'(k) * NS_SEC;
      end
    end
    t.sec = sec + (SEC_W + 1)'(whole);
    t.ns  = rest[NS_W-1:0];
    return t;
  endfunction

  function automatic gtime_t time_add(input gtime_t t, input logic [IVL_W-1:0] x);
    return time_norm(t.sec, 34'(t.ns) + 34'(x));
  endfunction

  function automatic gtime_t time_sub(input gtime_t t, input logic [IVL_W-1:0] x);
    return time_norm(t.sec - (SEC_W + 1)'(5), 34'(t.ns) + 5 * NS_SEC - 34'(x));
  endfunction

  // a - b in ns, clamped to zero and to the open-time range. The second is
  // taken off a, because b is the present time and its path is the longer.
  function automatic logic [OPEN_W-1:0] time_left(input gtime_t a, input gtime_t b);
    logic [  NS_W+1:0] diff;
    logic [OPEN_W-1:0] left;
    logic              next_sec;
    next_sec = (a.sec - 1'b1 == b.sec);
    diff     = '0;
    if (a.sec == b.sec) begin
      diff = {2'b00, a.ns} - {2'b00, b.ns};
    end else if (next_sec) begin
      diff = {2'b00, a.ns} + NS_SEC[NS_W+1:0] - {2'b00, b.ns};
    end
    if (!time_ge(a, b)) begin
      left = '0;
    end else if (a.sec != b.sec && !next_sec || diff > (NS_W + 2)'({OPEN_W{1'b1}})) begin
      left = '1;
    end else begin
      left = diff[OPEN_W-1:0];
    end
    return left;
  endfunction

endpackage
