// =============================================================================
// zt_parse_pkg.sv : header parser states and records
// =============================================================================

package zt_parse_pkg;

  import zt_pkg::*;

  // ===========================================================================
  // Protocol constants
  // ===========================================================================

  localparam logic [15:0] ET_VLAN = 16'h8100;
  localparam logic [15:0] ET_IPV4 = 16'h0800;
  localparam logic [15:0] ET_IPV6 = 16'h86DD;
  localparam logic [15:0] ET_PTP = 16'h88F7;
  localparam logic [7:0] IP_UDP = 8'd17;
  localparam logic [15:0] UDP_EVENT = 16'd319;
  localparam logic [15:0] UDP_GENERAL = 16'd320;
  localparam logic [3:0] PTP_VERSION = 4'd2;

  // UDP length needed beyond messageLength, header plus compensation bytes
  localparam logic [16:0] UDP_ROOM = 17'd10;

  // Beats seen before the decision may be taken, 64 bytes
  localparam int MIN_BEATS = MIN_FRAME / 2;

  // Beat that completes DA and the first VLAN tag, byte 18
  localparam int LKP_BEAT = 8;

  // Decisions held in order per lane. Only frames of MIN_FRAME or more take
  // one, at least 35 cycles apart, so three cover a wait of 100 cycles.
  localparam int PEND_SLOTS = 3;
  localparam int PEND_W = $clog2(PEND_SLOTS + 1);

  // ===========================================================================
  // Header segments
  // ===========================================================================

  typedef enum logic [2:0] {
    SEG_L2   = 3'd0,
    SEG_TAG  = 3'd1,
    SEG_IPV4 = 3'd2,
    SEG_IPV6 = 3'd3,
    SEG_UDP  = 3'd4,
    SEG_PTP  = 3'd5,
    SEG_END  = 3'd6
  } seg_e;

  // PTP beats, two octets each, counted from the start of the header
  localparam logic [4:0] PB_TYPE = 5'd0;
  localparam logic [4:0] PB_LENGTH = 5'd1;
  localparam logic [4:0] PB_DOMAIN = 5'd2;
  localparam logic [4:0] PB_FLAGS = 5'd3;
  localparam logic [4:0] PB_CORR_LO = 5'd4;
  localparam logic [4:0] PB_CORR_HI = 5'd7;
  localparam logic [4:0] PB_SRC_LO = 5'd10;
  localparam logic [4:0] PB_SRC_HI = 5'd14;
  localparam logic [4:0] PB_SEQ = 5'd15;
  localparam logic [4:0] PB_BODY_LO = 5'd17;
  localparam logic [4:0] PB_BODY_HI = 5'd21;
  localparam logic [4:0] PB_REQ_LO = 5'd22;
  localparam logic [4:0] PB_REQ_HI = 5'd26;

  // ===========================================================================
  // Decision before the lookup result is applied
  // ===========================================================================

  typedef struct packed {
    logic                 direct;
    logic [NUM_PORTS-1:0] host_mask;
    logic [CELL_W-1:0]    id;
    logic [TC_W-1:0]      tc;
    logic                 urgent;
    logic                 rx_err;
    logic                 trap;
    logic                 copy;
    logic                 discard;
    logic                 discard_count;
    logic                 ts_req;
    logic [7:0]           tag;
    logic                 lk_need;
    logic                 lk_wait;
    lkp_rsp_t             lk;
    ptp_info_t            ptp;
    ts_key_t              key;
    logic                 ts_wait;
    logic                 ts_hit;
    logic [CORR_W-1:0]    ts_corr;
  } pre_dec_t;

endpackage
