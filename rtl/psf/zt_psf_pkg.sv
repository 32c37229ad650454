// =============================================================================
// zt_psf_pkg.sv : stream filter, gate and meter types
// =============================================================================

package zt_psf_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int NUM_METERS = 256;
  localparam int METER_W = 8;
  localparam int SGATE_W = 5;
  localparam int SGCL_IDX_W = 6;
  localparam int LANE_W = $clog2(NUM_BPORTS);
  localparam int GEN_W = 2;

  // Frames of one lane that have ended before their decision. A decision
  // reaches the filters at most 92 cycles after its frame's last beat, and
  // the frames of a lane end at least 32 cycles apart (interface
  // specification, section 4.9). Frames short of MIN_FRAME take no decision
  // and no slot.
  localparam int ENDED_SLOTS = 4;

  // Filter and meter slots of each lane. A decision reaches the filters at
  // most 86 cycles after its frame's decision point, and frames of 64 bytes
  // or more start 32 cycles apart, so the frames of one lane that are looked
  // up and not yet decided span at most four stream handles. The lookup of a
  // new handle loads the unpinned slot looked up least recently.
  localparam int LANE_SLOTS = 4;
  localparam int AGE_W = $clog2(LANE_SLOTS);

  // Cycles from the lookup answer of a new stream handle until its slot
  // holds the filter and the meter copy: the filter read, at most one cycle
  // of wait for the meter port and the four cycles of the fetch
  localparam int LOAD_CYCLES = 6;
  localparam int NUM_SLOTS = NUM_BPORTS * LANE_SLOTS;

  localparam int SLOT_W = $clog2(NUM_SLOTS);

  // Meter copies: one behind each slot and one that stages a filter write
  localparam int COPIES = NUM_SLOTS + 1;
  localparam int STAGE = NUM_SLOTS;
  localparam int COPY_W = $clog2(COPIES);

  // Token arithmetic, buckets in 2^-12 bytes
  localparam int FRAC_BITS = 12;
  localparam int RATE_W = 16;
  localparam int BURST_W = 20;
  localparam int BUCKET_W = 34;
  localparam int STAMP_W = 48;
  localparam int ELAPSED_W = 35;
  localparam int AGE_TICK_W = 46;
  localparam int REFILL_W = ELAPSED_W + RATE_W;

  // Stream gate schedule
  localparam int INTERVAL_W = 30;
  localparam int HORIZON_NS = 16_400;

  // Counters
  localparam int CNT_W = 32;

  // ===========================================================================
  // Tables
  // ===========================================================================

  typedef enum logic [2:0] {
    TBL_FILTER     = 3'd0,
    TBL_METER      = 3'd1,
    TBL_SGCL_ADMIN = 3'd2,
    TBL_SGCL_OPER  = 3'd3,
    TBL_COUNTERS   = 3'd4
  } psf_tbl_e;

  typedef struct packed {
    logic               block_oversize;
    logic [METER_W-1:0] meter;
    logic               meter_en;
    logic [SGATE_W-1:0] gate;
    logic [TC_W-1:0]    prio;
    logic               prio_any;
    logic               enable;
  } filter_ctl_t;

  typedef struct packed {
    logic [LEN_W-1:0] max_sdu;
    filter_ctl_t      ctl;
  } filter_t;

  localparam int FILTER_W = $bits(filter_t);

  typedef struct packed {
    logic               mark_red_en;
    logic               drop_yellow;
    logic               cf;
    logic [BURST_W-1:0] ebs;
    logic [BURST_W-1:0] cbs;
    logic [RATE_W-1:0]  eir;
    logic [RATE_W-1:0]  cir;
  } meter_cfg_t;

  typedef struct packed {
    logic signed [BUCKET_W-1:0] c;
    logic signed [BUCKET_W-1:0] e;
  } bucket_t;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    bucket_t            bucket;
    meter_cfg_t         cfg;
  } meter_row_t;

  localparam int METER_ROW_W = $bits(meter_row_t);

  typedef struct packed {
    logic [31:0]           gates;
    logic [INTERVAL_W-1:0] interval;
  } sgcl_entry_t;

  localparam int SGCL_ENTRY_W = $bits(sgcl_entry_t);

  // ===========================================================================
  // Meter interface per lane
  // ===========================================================================

  // Charge of one passed frame, green to C, yellow to E
  typedef struct packed {
    logic               valid;
    logic [METER_W-1:0] meter;
    logic               yellow;
    logic [LEN_W-1:0]   len;
  } charge_t;

  // Meter view of one lane slot
  typedef struct packed {
    logic loaded;
    logic green;
    logic yellow;
    logic drop_yellow;
    logic mark_red_en;
  } meter_view_t;

  // Software access to a table row, one at a time
  typedef struct packed {
    logic             valid;
    logic             write;
    logic             clear;
    logic [7:0]       index;
    logic [5:0][31:0] data;
  } tbl_cmd_t;

  typedef struct packed {
    logic             done;
    logic [5:0][31:0] data;
  } tbl_done_t;

  // Counter increments of one filter
  typedef struct packed {
    logic            valid;
    logic [SH_W-1:0] sh;
    logic            matching;
    logic            passing;
    logic            not_passing;
    logic            passing_sdu;
    logic            not_passing_sdu;
    logic            red;
  } cnt_evt_t;

endpackage
