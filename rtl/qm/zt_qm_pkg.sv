// =============================================================================
// zt_qm_pkg.sv : buffer manager internal records
// =============================================================================

package zt_qm_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int NUM_REQ = 2 * NUM_BPORTS;
  localparam int WIDX_W = 8;
  localparam int NCELL_W = 6;
  localparam int CHARGE_W = 13;
  localparam int FREE_WORDS = NUM_CELLS / 4;
  localparam int FREE_PTR_W = $clog2(FREE_WORDS);

  // Decision wait at the writer, from a frame's decision point, or its end
  // if that comes first, to its decision note (decision path bound, 93
  // cycles after byte 120 and 96 after a frame's end)
  localparam int DEC_WAIT_CYCLES = 96;
  // Frames of MIN_FRAME bytes or more end at least this far apart on a lane
  localparam int FRAME_CYCLES = 32;
  // Latest decision point after the start of frame, byte 120
  localparam int DEC_POINT_CYCLES = 60;
  // A writer owed cells by the free list is refilled within this wait
  localparam int REFILL_CYCLES = 32;

  // Each writer's store of spare cells is a partition of its own. It holds
  // the cells of undecided frames, the spares and the cells the free list
  // owes it. Every frame whose cells are still in the partition has its
  // decision point within STORE_WINDOW cycles, and a lane fills at most two
  // cells in any 32 cycles, so those frames hold at most STORE_WINDOW / 16
  // cells. One more covers the frame being started, one the head of a
  // dropped frame waiting for its status and one the cell about to be taken.
  localparam int STORE_WINDOW = DEC_WAIT_CYCLES + REFILL_CYCLES + DEC_POINT_CYCLES;
  localparam int STORE_CELLS = STORE_WINDOW / 16 + 3;
  localparam int STORE_W = $clog2(STORE_CELLS + 1);
  localparam int PRE_CELLS = STORE_CELLS * NUM_BPORTS;
  localparam int QIDX_W = 7;
  localparam int SUM_W = 17;
  localparam int POOL_W = 16;
  localparam int RESERVE_W = 12;
  localparam int DRAW_W = 12;

  // Entries a port number or queue index can select. Arrays read by such an
  // index are padded to these sizes, so no read passes the end.
  localparam int PORT_SLOTS = 1 << PORT_W;
  localparam int QIDX_SLOTS = 1 << QIDX_W;

  // Frames of one writer that have ended before their decision, one for
  // every FRAME_CYCLES of the decision wait after a frame's end. Frames short
  // of MIN_FRAME take no decision and no slot.
  localparam int OLD_SLOTS = DEC_WAIT_CYCLES / FRAME_CYCLES + 1;
  localparam int OLD_W = $clog2(OLD_SLOTS);

  // A start record is refused at most SOF_DENY_LIMIT cycles in a row, and the
  // writers take the writes by round robin
  localparam int SOF_DENY_LIMIT = 2;
  localparam int SOF_WAIT_BOUND = (SOF_DENY_LIMIT + 1) * NUM_BPORTS;

  // Bank arbitration. A first read may pass other requests only while no
  // request at the bank has waited AGE_LIMIT cycles, which bounds every wait
  // to AGE_LIMIT + NUM_REQ - 1 cycles (see zt_qm_bank).
  localparam int AGE_LIMIT = 6;
  localparam int WAIT_BOUND = AGE_LIMIT + NUM_REQ - 1;
  localparam int WAIT_W = 6;

  // Words an ingress writer stages for the banks. Each word asks for its own
  // bank when it is staged, and words of one frame in a row lie in different
  // banks. A word staged in cycle t is written by cycle t + WAIT_BOUND + 1, and
  // a lane stages at most four words in any such window (three a word time
  // apart and the short last word of a frame). A word that finds an earlier
  // word of the writer still waiting at its bank, which happens only across a
  // frame boundary, waits for it first, and two more places cover that wait
  // when the earlier word itself waited only at its bank.
  localparam int STAGE_WORDS = 6;
  localparam int STAGE_CNT_W = $clog2(STAGE_WORDS + 1);

  // ===========================================================================
  // Records
  // ===========================================================================

  // One bank access, data travels separately
  typedef struct packed {
    logic              valid;
    logic              first;
    logic              we;
    logic [BANK_W-1:0] bank;
    logic [CELL_W-1:0] addr;
  } bank_req_t;

  // Writer progress, followed by cut-through readers
  typedef struct packed {
    logic              active;
    logic [CELL_W-1:0] id;
    logic [WIDX_W-1:0] words;
  } wr_prog_t;

  // Final length and status, one pulse when recorded
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] id;
    logic [LEN_W-1:0]  len;
    ferr_e             err;
  } wr_fin_t;

  // Descriptor part written at start of frame
  typedef struct packed {
    logic [PORT_W-1:0]   in_port;
    logic [1:0]          rc_sec;
    logic [NS_W-1:0]     rc_ns;
    logic [SUB_W-1:0]    rc_sub;
    logic [RR_ACC_W-1:0] rr_acc;
    logic [SEC_W-1:0]    tod_sec;
    logic [NS_W-1:0]     tod_ns;
  } desc_sof_t;

  // Descriptor part written at the decision
  typedef struct packed {
    logic              mcast;
    logic [TC_W-1:0]   tc;
    reason_e           reason;
    logic              ts_req;
    logic [7:0]        tag;
    ptp_info_t         ptp;
    ts_key_t           key;
    logic              ts_hit;
    logic [CORR_W-1:0] ts_corr;
  } desc_dec_t;

  localparam int SOF_W = $bits(desc_sof_t);
  localparam int DEC_W = $bits(desc_dec_t);

  // Status part written when the writer is done
  typedef struct packed {
    logic [LEN_W-1:0] len;
    ferr_e            err;
  } desc_stat_t;

  localparam int STAT_W = $bits(desc_stat_t);

  // Next-frame entry of one egress port
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [CELL_W-1:0] id;
  } next_t;

  localparam int NEXT_W = $bits(next_t);

  // Decision outcome returned to the ingress writer
  typedef struct packed {
    logic                  valid;
    logic [CELL_W-1:0]     id;
    logic                  keep;
    logic [NUM_BPORTS-1:0] mask;
    logic [TC_W-1:0]       tc;
    logic [NCELL_W-1:0]    nmax;
  } dec_note_t;

  // Charge reduced to the real length at the end of an admitted frame
  typedef struct packed {
    logic                  valid;
    logic [NUM_BPORTS-1:0] mask;
    logic [TC_W-1:0]       tc;
    logic [NCELL_W-1:0]    excess;
  } rel_t;

  // Chain to be walked back to the free list
  typedef struct packed {
    logic               valid;
    logic [CELL_W-1:0]  head;
    logic [NCELL_W-1:0] cells;
  } job_t;

  // Head of one queue as seen by its reader
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] id;
    logic [PORT_W-1:0] port;
    logic              known;
    logic [LEN_W-1:0]  len;
    ferr_e             err;
  } head_info_t;

  // Charge release from a reader
  typedef struct packed {
    logic [TC_W-1:0]    tc;
    logic [NCELL_W-1:0] amount;
  } rd_rel_t;

  // Chain walked back to the free list, released from its queue's charge
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [TC_W-1:0]    tc;
    logic [NCELL_W-1:0] cells;
  } walk_rel_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [NCELL_W-1:0] cells_of(input logic [LEN_W-1:0] len);
    return NCELL_W'((LEN_W + 1)'(len) + (LEN_W + 1)'(63) >> 6);
  endfunction

  function automatic logic [QIDX_W-1:0] qidx(input int port, input logic [TC_W-1:0] tc);
    return (port == HOST_PORT) ? QIDX_W'(HOST_QUEUE) : QIDX_W'(port * NUM_TC + int'(tc));
  endfunction

  function automatic logic [WIDX_W-1:0] words_of(input logic [LEN_W-1:0] len);
    return WIDX_W'(((LEN_W + 1)'(len) + (LEN_W + 1)'(15)) >> 4);
  endfunction

endpackage
