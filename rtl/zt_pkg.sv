// =============================================================================
// zt_pkg.sv : shared parameters, types and unit records
// =============================================================================

package zt_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int NUM_PORTS      = 8;
  localparam int HOST_PORT      = 8;
  localparam int NUM_BPORTS     = 9;
  localparam int PORT_W         = 4;
  localparam int NUM_TC         = 8;
  localparam int TC_W           = 3;
  localparam int NUM_QUEUES     = 64;
  localparam int HOST_QUEUE     = 64;
  localparam int QUEUE_W        = 7;

  localparam int MIN_FRAME      = 64;
  localparam int MAX_FRAME      = 2000;
  localparam int LEN_W          = 11;

  localparam int WORD_BYTES     = 16;
  localparam int WORD_W         = 128;
  localparam int NUM_CELLS      = 2048;
  localparam int CELL_W         = 11;
  localparam int NUM_BANKS      = 4;
  localparam int BANK_W         = 2;

  // Cells a frame may fill before its decision. The latest decision is that
  // of an IPv6 Delay_Resp with a tag, whose requestingPortIdentity ends at
  // byte 120 (18 + 40 + 8 + 54). Its decision reaches the writer at most 93
  // cycles later: 5 through the lane, 31 of two-step lookup, 54 behind
  // eighteen decisions admitted one every three cycles and 3 through
  // admission. At 2 bytes a cycle that is byte 306, in the fifth cell. The
  // writer's store covers these cells apart from the shared pool.
  localparam int DRESP_KEY_END   = 120;
  localparam int DEC_LATE_CYCLES = 5 + 31 + 54 + 3;
  localparam int UNDECIDED_CELLS = (DRESP_KEY_END + 2 * DEC_LATE_CYCLES) / 64 + 1;

  localparam int FDB_SETS       = 1024;
  localparam int FDB_SET_W      = 10;
  localparam int FDB_WAYS       = 4;
  localparam int NUM_STREAMS    = 256;
  localparam int SH_W           = 8;
  localparam int NUM_SGATES     = 32;
  localparam int SGCL_DEPTH     = 64;
  localparam int GCL_DEPTH      = 256;
  localparam int TS_ENTRIES     = 256;
  localparam int VID_W          = 12;
  localparam int MAC_W          = 48;

  // ===========================================================================
  // Time
  // ===========================================================================

  localparam int SEC_W          = 48;
  localparam int NS_W           = 30;
  localparam int FRAC_W         = 32;
  localparam int SUB_W          = 16;
  localparam int RR_ACC_W       = 48;
  localparam int CORR_W         = 64;
  localparam int EPS_W          = 32;
  localparam int NS_PER_SEC     = 1_000_000_000;
  localparam int CORE_NS        = 16;
  localparam int LANE_NS        = 8;

  // PHY latency terms: a latency in ns times RR_EPS in units of 2^-41, in
  // RR_ACC units of 2^-16 ns. Dropping the low product bits rounds toward
  // minus infinity, as RR_ACC does.
  localparam int PHY_LAT_W      = 16;
  localparam int EPS_FRAC_W     = 41;
  localparam int PHY_SHIFT      = EPS_FRAC_W - SUB_W;
  localparam int PHY_PROD_W     = PHY_LAT_W + 1 + EPS_W;
  localparam int PHY_TERM_W     = PHY_PROD_W - PHY_SHIFT;

  typedef logic signed [PHY_TERM_W-1:0] phy_term_t;

  function automatic phy_term_t phy_term(input logic [PHY_LAT_W-1:0] lat,
                                         input logic [EPS_W-1:0]     eps);
    logic signed [PHY_PROD_W-1:0] product;
    product = PHY_PROD_W'(signed'({1'b0, lat})) * PHY_PROD_W'(signed'(eps));
    return phy_term_t'(product >>> PHY_SHIFT);
  endfunction

  // Time of day and residence counter, as held in zt_tod
  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } tod_t;

  // Frequency addend, nominal 16.0 ns per core cycle
  typedef struct packed {
    logic [7:0]        ns;
    logic [FRAC_W-1:0] frac;
  } addend_t;

  localparam addend_t ADDEND_NOMINAL = '{ns: 8'd16, frac: '0};

  // Stamp as carried by records, sub-ns in units of 2^-16 ns
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
    logic [SUB_W-1:0] sub;
  } stamp_t;

  // Time bus, broadcast every core cycle
  //   rr_acc accumulates addend x eps in units of 2^-16 ns and wraps
  typedef struct packed {
    tod_t                tod;
    tod_t                rc;
    logic [RR_ACC_W-1:0] rr_acc;
    addend_t             addend;
    logic                tod_set;
  } timebus_t;

  // ===========================================================================
  // Receive path
  // ===========================================================================

  typedef enum logic [2:0] {
    FERR_NONE   = 3'd0,
    FERR_FCS    = 3'd1,
    FERR_RUNT   = 3'd2,
    FERR_JABBER = 3'd3,
    FERR_PHY    = 3'd4,
    FERR_RESET  = 3'd5,
    FERR_TRUNC  = 3'd6,
    FERR_UNDER  = 3'd7
  } ferr_e;

  // Ingress beat, frame byte 2k in data[7:0] of beat k, FCS included
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic        eof;
    logic        hi_valid;
    logic [15:0] data;
    ferr_e       err;
  } rx_beat_t;

  // Ingress stamps referred to the medium at the SFD. rr_acc is RR_ACC when
  // the SFD reached the MAC less RX_PHY_LAT times the RR_EPS then in force,
  // which is RR_ACC at the medium (interface section 5.3).
  typedef struct packed {
    logic                valid;
    stamp_t              rc;
    stamp_t              tod;
    logic [RR_ACC_W-1:0] rr_acc;
  } rx_stamp_t;

  // Frame id (head cell) reported by the writer at start of frame
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] id;
  } frame_id_t;

  // ===========================================================================
  // Parse, lookup and decision
  // ===========================================================================

  typedef enum logic [1:0] {
    ENC_L2   = 2'd0,
    ENC_IPV4 = 2'd1,
    ENC_IPV6 = 2'd2,
    ENC_NONE = 2'd3
  } ptp_enc_e;

  typedef enum logic [3:0] {
    PTP_SYNC          = 4'h0,
    PTP_DELAY_REQ     = 4'h1,
    PTP_PDELAY_REQ    = 4'h2,
    PTP_PDELAY_RESP   = 4'h3,
    PTP_FOLLOW_UP     = 4'h8,
    PTP_DELAY_RESP    = 4'h9,
    PTP_PDELAY_RESP_FU = 4'hA,
    PTP_ANNOUNCE      = 4'hB,
    PTP_SIGNALING     = 4'hC,
    PTP_MANAGEMENT    = 4'hD
  } ptp_msg_e;

  // Transparent clock mode, sampled once per frame at its decision
  typedef struct packed {
    logic p2p;
    logic two_step;
  } tc_mode_t;

  // Two-step table key, without the egress port
  typedef struct packed {
    logic        is_dreq;
    logic [7:0]  domain;
    logic [79:0] port_id;
    logic [15:0] seq_id;
  } ts_key_t;

  // PTP summary of one frame, offsets in frame bytes
  typedef struct packed {
    logic        is_ptp;
    logic        supported;
    ptp_enc_e    enc;
    logic        vlan;
    logic [6:0]  ptp_off;
    ptp_msg_e    msg_type;
    logic [7:0]  domain;
    logic        two_step_flag;
    logic [10:0] msg_len;
    logic        comp_ok;
    logic        corr_en;
    logic        add_link;
    logic        ts_insert;
    logic        ts_lookup;
    tc_mode_t    mode;
  } ptp_info_t;

  // Early forwarding lookup, issued once DA and VID have arrived
  typedef struct packed {
    logic             valid;
    logic             urgent;
    logic [MAC_W-1:0] da;
    logic [VID_W-1:0] vid;
  } lkp_req_t;

  typedef struct packed {
    logic                  valid;
    logic                  hit;
    logic [NUM_BPORTS-1:0] port_mask;
    logic                  sh_valid;
    logic [SH_W-1:0]       sh;
  } lkp_rsp_t;

  // Source address learn, queued in zt_fdb
  typedef struct packed {
    logic              valid;
    logic [MAC_W-1:0]  sa;
    logic [VID_W-1:0]  vid;
    logic [PORT_W-1:0] port;
  } learn_req_t;

  // Host copy and trap reasons
  typedef enum logic [3:0] {
    RSN_NONE     = 4'd0,
    RSN_FLOOD    = 4'd1,
    RSN_FDB      = 4'd2,
    RSN_PTP_TRAP = 4'd3,
    RSN_PTP_COPY = 4'd4,
    RSN_HOST_DA  = 4'd5
  } reason_e;

  // Drop causes decided at or before the decision point
  typedef enum logic [3:0] {
    DROP_NONE     = 4'd0,
    DROP_RX_ERR   = 4'd1,
    DROP_PTP_DISC = 4'd2,
    DROP_NO_DEST  = 4'd3,
    DROP_SGATE    = 4'd4,
    DROP_METER    = 4'd5,
    DROP_SDU      = 4'd6,
    DROP_PORT_OFF = 4'd7
  } drop_e;

  // Decision request, one per frame, at its decision point or at its end if earlier
  typedef struct packed {
    logic                  valid;
    logic [CELL_W-1:0]     id;
    logic [PORT_W-1:0]     in_port;
    logic [NUM_BPORTS-1:0] dest;
    logic [TC_W-1:0]       tc;
    logic                  urgent;
    drop_e                 drop;
    reason_e               reason;
    logic                  sh_valid;
    logic [SH_W-1:0]       sh;
    logic                  ts_req;
    logic [7:0]            tag;
    ptp_info_t             ptp;
    ts_key_t               key;
    logic                  ts_hit;
    logic [CORR_W-1:0]     ts_corr;
  } dec_t;

  // Ingress two-step lookup of a Delay_Resp, issued once its key has arrived
  //   valid is held until the response, which lasts one cycle
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    ts_key_t           key;
  } ts_lkp_req_t;

  typedef struct packed {
    logic              valid;
    logic              hit;
    logic [CORR_W-1:0] corr;
  } ts_lkp_rsp_t;

  // PTP message record for zt_servo and zt_pdly
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    ptp_msg_e          msg_type;
    logic [7:0]        domain;
    logic [15:0]       flags;
    logic [CORR_W-1:0] corr;
    logic [79:0]       src_port_id;
    logic [15:0]       seq_id;
    logic [79:0]       body_ts;
    logic [79:0]       req_port_id;
    rx_stamp_t         stamp;
  } ptp_rec_t;

  // ===========================================================================
  // Buffer, descriptors and egress
  // ===========================================================================

  // Frame descriptor, written at start, decision and end of frame
  typedef struct packed {
    logic [PORT_W-1:0]   in_port;
    logic [TC_W-1:0]     tc;
    reason_e             reason;
    logic                ts_req;
    logic [7:0]          tag;
    logic [1:0]          rc_sec;
    logic [NS_W-1:0]     rc_ns;
    logic [SUB_W-1:0]    rc_sub;
    logic [RR_ACC_W-1:0] rr_acc;
    logic [SEC_W-1:0]    tod_sec;
    logic [NS_W-1:0]     tod_ns;
    ptp_info_t           ptp;
    ts_key_t             key;
    logic                ts_hit;
    logic [CORR_W-1:0]   ts_corr;
  } desc_t;

  // Per-queue head summary for transmission selection and guard band
  typedef struct packed {
    logic             valid;
    logic             len_known;
    logic [LEN_W-1:0] len;
  } qhead_t;

  // Grant of one source to an egress port at a frame boundary
  typedef struct packed {
    logic             valid;
    logic             local_src;
    logic [TC_W-1:0]  tc;
    logic [LEN_W-1:0] max_sdu;
  } eg_grant_t;

  // Egress word from the buffer reader or the local frame formatter
  //   skip marks a granted frame that was dropped, it carries no data
  typedef struct packed {
    logic              valid;
    logic              sof;
    logic              eof;
    logic              skip;
    logic [4:0]        nbytes;
    logic [WORD_W-1:0] data;
    ferr_e             err;
  } eg_word_t;

  // Transmit beat from zt_corr to zt_mac, frame byte 2k in data[7:0]
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic        eof;
    logic        hi_valid;
    logic [15:0] data;
    logic        err;
  } tx_beat_t;

  // Transmit commit, the SFD leaves exactly cycles later in the given lane
  typedef struct packed {
    logic       valid;
    logic [2:0] cycles;
    logic       sfd_hi;
  } tx_commit_t;

  // Egress SFD stamp from the transmit MAC
  typedef struct packed {
    logic   valid;
    stamp_t rc;
    stamp_t tod;
  } tx_stamp_t;

  // Host egress timestamp, returned through the timestamp FIFO
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [7:0]        tag;
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
  } host_ts_t;

  // ===========================================================================
  // Host streams
  // ===========================================================================

  // Host transmit tuser, sampled with the first beat of a frame
  typedef struct packed {
    logic                 lookup;
    logic [NUM_PORTS-1:0] port_mask;
    logic [TC_W-1:0]      tc;
    logic                 ts_req;
    logic [7:0]           tag;
  } htx_user_t;

  // Host receive tuser, valid with the first beat of a frame
  typedef struct packed {
    logic [PORT_W-1:0] in_port;
    reason_e           reason;
    logic [SEC_W-1:0]  sec;
    logic [31:0]       ns;
  } hrx_user_t;

  localparam int HTX_USER_W = $bits(htx_user_t);
  localparam int HRX_USER_W = $bits(hrx_user_t);

  // ===========================================================================
  // Servo and time base control
  // ===========================================================================

  typedef struct packed {
    logic    valid;
    addend_t addend;
    logic signed [31:0] slew;
  } servo_adj_t;

  // Request for one Delay_Req from the formatter of the port toward the
  // grandmaster, one cycle
  typedef struct packed {
    logic        valid;
    logic [15:0] seq_id;
  } dreq_cmd_t;

  // Egress SFD time of that Delay_Req
  typedef struct packed {
    logic        valid;
    logic [15:0] seq_id;
    stamp_t      tod;
  } dreq_sent_t;

  // ===========================================================================
  // Configuration from zt_csr
  // ===========================================================================

  typedef struct packed {
    logic                  rx_en;
    logic                  tx_en;
    logic                  learn_en;
    logic [LEN_W-1:0]      max_len;
    logic [VID_W-1:0]      pvid;
    logic [TC_W-1:0]       def_tc;
    logic [TC_W-1:0]       ptp_tc;
    logic [NUM_BPORTS-1:0] flood_mask;
    logic [15:0]           rx_phy_lat;
    logic [15:0]           tx_phy_lat;
    logic [31:0]           link_delay;
  } port_cfg_t;

  typedef enum logic [1:0] {
    GACT_FORWARD = 2'd0,
    GACT_COPY    = 2'd1,
    GACT_TRAP    = 2'd2,
    GACT_DROP    = 2'd3
  } gen_act_e;

  typedef struct packed {
    tc_mode_t          mode;
    gen_act_e          announce;
    gen_act_e          signaling;
    gen_act_e          management;
    logic [EPS_W-1:0]  eps;
    logic              rr_auto;
    logic [PORT_W-1:0] gm_port;
    logic [63:0]       clock_id;
  } tc_cfg_t;

  typedef struct packed {
    logic [11:0] reserve;
    logic [11:0] limit;
  } qcfg_t;

  typedef struct packed {
    logic        age_en;
    logic [31:0] age_period;
  } fdb_cfg_t;

  typedef struct packed {
    addend_t            addend;
    logic signed [31:0] slew;
    logic [31:0]        pps_width;
    logic               servo_en;
  } tod_cfg_t;

  // Software time commands, one-cycle pulses from zt_csr
  typedef struct packed {
    logic       set;
    logic       step;
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
    logic       neg;
  } tod_cmd_t;

  // ===========================================================================
  // Table access bus from zt_csr
  // ===========================================================================

  typedef enum logic [2:0] {
    TBL_FDB   = 3'd0,
    TBL_QCFG  = 3'd1,
    TBL_GCL   = 3'd2,
    TBL_PSF   = 3'd3,
    TBL_TS    = 3'd4,
    TBL_STATS = 3'd5
  } tbl_sel_e;

  typedef struct packed {
    logic        valid;
    logic        write;
    tbl_sel_e    sel;
    logic [15:0] addr;
    logic [127:0] wdata;
  } tbl_req_t;

  typedef struct packed {
    logic         done;
    logic         err;
    logic [127:0] rdata;
  } tbl_rsp_t;

  // ===========================================================================
  // Unit register windows from zt_csr
  // ===========================================================================

  // One access, valid for one cycle, answered by ready within 32 cycles
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } reg_req_t;

  typedef struct packed {
    logic        ready;
    logic        err;
    logic [31:0] rdata;
  } reg_rsp_t;

  typedef enum logic [2:0] {
    WIN_GCL   = 3'd0,
    WIN_PDLY  = 3'd1,
    WIN_SERVO = 3'd2,
    WIN_TS    = 3'd3,
    WIN_PSF   = 3'd4
  } reg_win_e;

  localparam int NUM_WIN = 5;

  // ===========================================================================
  // Statistics events, one-cycle pulses counted by zt_csr
  // ===========================================================================

  typedef struct packed {
    logic rx_frame;
    logic rx_fcs;
    logic rx_runt;
    logic rx_jabber;
    logic rx_phy;
    logic rx_reset;
    logic drop_no_cell;
    logic drop_dest;
    logic tx_frame;
    logic tx_bad_fcs;
    logic tx_underrun;
    logic tx_trunc;
    logic ptp_corrected;
    logic ptp_uncorrected;
    logic ptp_discarded;
    logic ts_miss;
    logic drop_sgate;
    logic drop_meter;
    logic drop_sdu;
    logic gb_hold;
    logic tx_overrun;
    logic pdly_exchange;
    logic pdly_discard;
  } port_evt_t;

  // Per-class transmit and drop events of one egress port
  typedef struct packed {
    logic [NUM_TC-1:0] tx_frame;
    logic [NUM_TC-1:0] drop;
  } class_evt_t;

  // Frame lengths for the byte counters, valid at the end of a frame
  typedef struct packed {
    logic             rx_valid;
    logic [LEN_W-1:0] rx_len;
    logic             tx_valid;
    logic [LEN_W-1:0] tx_len;
  } len_evt_t;

  // Buffer occupancy for the register block
  localparam int QDEPTH_W = CELL_W + 2;

  typedef struct packed {
    logic [CELL_W:0]                          free;
    logic [NUM_QUEUES:0][QDEPTH_W-1:0]        depth;
  } qm_stat_t;

  typedef struct packed {
    logic learn_refused;
    logic learn_new;
    logic age_removed;
    logic ts_set_full;
    logic ts_aged;
    logic rr_update;
  } glob_evt_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [QUEUE_W-1:0] queue_of(input logic [PORT_W-1:0] port,
                                                  input logic [TC_W-1:0] tc);
    return (port == PORT_W'(HOST_PORT)) ? QUEUE_W'(HOST_QUEUE) : {1'b0, port[2:0], tc};
  endfunction

  // Only the low bits of port and word pick the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(input logic [PORT_W-1:0] in_port,
                                                input logic [LEN_W-5:0] word);
    return word[BANK_W-1:0] + in_port[BANK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
