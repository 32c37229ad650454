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
  } form_beat_t;

endpackage
