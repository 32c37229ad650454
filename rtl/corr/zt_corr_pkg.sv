// =============================================================================
// zt_corr_pkg.sv : egress editor sizes and records
// =============================================================================

package zt_corr_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int LA_DEPTH = 3;
  localparam int LA_PTR_W = 2;
  localparam int SLOTS = 2;
  localparam int WIDX_W = 7;
  localparam int POS_W = 12;
  localparam int RR_STEP_W = 16;

  // Two-step table, 64 sets of four ways
  localparam int TS_WAYS = 4;
  localparam int TS_SETS = TS_ENTRIES / TS_WAYS;
  localparam int TS_SET_W = 6;
  localparam int TS_WAY_W = 2;
  localparam int TS_EPOCH_W = 8;
  localparam int TS_LIMIT_W = 7;
  localparam int TS_SEQ_SET_W = 3;
  localparam int TS_PORT_SET_W = TS_SET_W - TS_SEQ_SET_W;
  localparam int TS_SOURCE_W = 90;
  localparam int TS_REQS = 2 * NUM_PORTS + NUM_BPORTS + 2;
  localparam int TS_REQ_W = 5;
  localparam int TS_PRESCALE_W = 11;

  // ===========================================================================
  // Records
  // ===========================================================================

  // Frame summary kept while the frame is in the lane, positions in bytes
  typedef struct packed {
    logic [PORT_W-1:0]   in_port;
    logic                ts_req;
    logic [7:0]          tag;
    logic [1:0]          rc_sec;
    logic [NS_W-1:0]     rc_ns;
    logic [SUB_W-1:0]    rc_sub;
    logic [RR_ACC_W-1:0] rr_acc;
    logic                add_link;
    logic                event_msg;
    logic                corr;
    logic                cks_zero;
    logic                comp_edit;
    logic                comp_odd;
    logic [POS_W-1:0]    corr_pos;
    logic [POS_W-1:0]    cks_pos;
    logic [POS_W-1:0]    comp_pos;
    logic [TC_W-1:0]     tc;
    logic                local_src;
    logic                edit_ok;
    logic                edit_v4;
    logic                edit_v6;
    logic                two_step;
    logic                ts_insert;
    logic                fu_lookup;
    logic                ts_add;
    logic [CORR_W-1:0]   ts_value;
    ts_key_t             key;
  } slot_desc_t;

  // Look-ahead entry
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              sof;
    logic              eof;
    logic [4:0]        nbytes;
    logic              slot;
    logic [WIDX_W-1:0] widx;
  } la_entry_t;

  // Edited beat waiting for its FCS bytes
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic        eof;
    logic        hi_valid;
    logic [15:0] data;
    logic        slot;
    logic [1:0]  fcs;
    logic [1:0]  fcs_idx0;
    logic [1:0]  fcs_idx1;
    logic        bad;
    logic        corr;
    logic        event_msg;
    logic        trunc;
    logic [TC_W-1:0] tc;
  } form_beat_t;

  // Two-step table entry, one way of a set
  typedef struct packed {
    ts_key_t               key;
    logic [PORT_W-1:0]     port;
    logic [CORR_W-1:0]     value;
    logic [TS_EPOCH_W-1:0] epoch;
  } ts_entry_t;

  localparam int TS_ENTRY_W = $bits(ts_entry_t);

  // Insert from a lane, held until granted
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    ts_key_t           key;
    logic [CORR_W-1:0] value;
  } ts_ins_t;

  typedef enum logic [1:0] {
    TS_OP_INSERT = 2'd0,
    TS_OP_LOOKUP = 2'd1,
    TS_OP_CMD    = 2'd2,
    TS_OP_SWEEP  = 2'd3
  } ts_op_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Set of a key, its low sequenceId and port bits with the source folded in.
  // Port bit 3 does not enter, so callers pass the low port bits only.
  function automatic logic [TS_SET_W-1:0] ts_hash(input ts_key_t key,
                                                  input logic [TS_PORT_SET_W-1:0] port);
    logic [TS_SOURCE_W-1:0] source;
    logic [TS_SET_W-1:0]    index;
    source = TS_SOURCE_W'({key.is_dreq, key.domain, key.port_id});
    index  = {key.seq_id[TS_SEQ_SET_W-1:0], port};
    for (int i = 0; i < TS_SOURCE_W / TS_SET_W; i++) begin
      index = index ^ source[TS_SET_W*i+:TS_SET_W];
    end
    return index;
  endfunction

endpackage
