// =============================================================================
// zt_fdb_pkg.sv : forwarding table entry and pipeline records
// =============================================================================

package zt_fdb_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Table entry
  // ===========================================================================

  localparam int AGE_W     = 2;
  localparam int AGE_MAX   = 2;
  localparam int WAY_W     = $clog2(FDB_WAYS);

  typedef struct packed {
    logic                  valid;
    logic                  is_static;
    logic [MAC_W-1:0]      mac;
    logic [VID_W-1:0]      vid;
    logic [NUM_BPORTS-1:0] port_mask;
    logic                  sh_valid;
    logic [SH_W-1:0]       sh;
    logic [AGE_W-1:0]      age;
  } fdb_entry_t;

  typedef fdb_entry_t [FDB_WAYS-1:0] fdb_line_t;

  localparam int LINE_W    = $bits(fdb_line_t);

  // ===========================================================================
  // Operations
  // ===========================================================================

  typedef enum logic [1:0] {
    OP_LOOKUP = 2'd0,
    OP_LEARN  = 2'd1,
    OP_TABLE  = 2'd2,
    OP_AGE    = 2'd3
  } fdb_op_e;

  // Table bus op codes in addr[2:0]
  typedef enum logic [2:0] {
    TOP_NONE   = 3'd0,
    TOP_INSERT = 3'd1,
    TOP_LOOKUP = 3'd2,
    TOP_DELETE = 3'd3,
    TOP_READ   = 3'd4
  } tbl_op_e;

  // One table operation on its way down the pipeline
  typedef struct packed {
    logic                  valid;
    fdb_op_e               op;
    logic                  rmw;
    logic                  blind;
    logic [PORT_W-1:0]     lane;
    logic [MAC_W-1:0]      mac;
    logic [VID_W-1:0]      vid;
    logic [PORT_W-1:0]     port;
    tbl_op_e               tbl_op;
    logic [NUM_BPORTS-1:0] port_mask;
    logic                  sh_valid;
    logic [SH_W-1:0]       sh;
    logic [FDB_SET_W-1:0]  set;
    logic [WAY_W-1:0]      way;
  } fdb_op_t;

  // Queued learn
  typedef struct packed {
    logic [MAC_W-1:0]  sa;
    logic [VID_W-1:0]  vid;
    logic [PORT_W-1:0] port;
  } fdb_learn_t;

endpackage
