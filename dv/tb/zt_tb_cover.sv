// =============================================================================
// zt_tb_cover.sv : functional cover points of the top-level testbench
// =============================================================================

package zt_tb_cover_pkg;

  timeunit 1ps;
  timeprecision 1fs;

  // ===========================================================================
  // Point codes
  // ===========================================================================

  typedef enum int {
    ENC_L2, ENC_VLAN, ENC_IPV4, ENC_IPV6
  } encap_e;

  typedef enum int {
    PARSE_EVENT, PARSE_GENERAL, PARSE_OTHER_TYPE, PARSE_OTHER_IP, PARSE_IPV6_EXT, PARSE_IPV4_OPTIONS,
    PARSE_VERSION, PARSE_IPV6_NO_ROOM, PARSE_UNCORRECTED
  } parse_e;

  typedef enum int {
    MAC_FCS, MAC_RUNT, MAC_JABBER, MAC_PHY, MAC_RX_RESET
  } mac_e;

  typedef enum int {
    TS_SET_FULL, TS_AGED, TS_MISS
  } two_step_e;

  typedef enum int {
    GCL_AT_BASE, GCL_AFTER_BASE, GCL_MID_FRAME, GCL_EXTENSION, GCL_TOD_SET_PENDING, GCL_GUARD_BAND,
    GCL_REFUSED
  } gcl_e;

  typedef enum int {
    BUF_POOL_FULL, BUF_QUEUE_FULL, BUF_RESERVE
  } buffer_e;

  typedef enum int {
    PSF_MATCH, PSF_SDU_PASS, PSF_SDU_DROP, PSF_BLOCKED, PSF_GATE_OPEN, PSF_GATE_CLOSED, PSF_GATE_IPV,
    PSF_METER_PASS, PSF_METER_RED, PSF_METER_DROP
  } psf_e;

  typedef enum int {
    RST_CORE_MID_TRAFFIC, RST_RX_MID_FRAME, RST_FIRST_APB, RST_FIRST_HOST, RST_FIRST_RX
  } reset_e;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int NUM_PORTS      = 8;
  localparam int NUM_QUEUES     = 65;
  localparam int LIMIT_MAX      = 2047;

  localparam int REG_TC_MODE    = 'h0020;
  localparam int REG_TOD_NS     = 'h0100;
  localparam int REG_TOD_SEC_LO = 'h0104;
  localparam int REG_TOD_SEC_HI = 'h0108;
  localparam int REG_TIME_CMD   = 'h0124;
  localparam int REG_GCOUNTER   = 'h0300;
  localparam int REG_QCFG       = 'h0400;
  localparam int REG_PORT       = 'h1000;
  localparam int PR_COUNTER     = 'h40;

  localparam int GCL_BASE       = 'h2000;
  localparam int GCL_CTRL       = 'h00;
  localparam int GCL_STATUS     = 'h04;
  localparam int GCL_BASE_NS    = 'h08;
  localparam int GCL_BASE_LO    = 'h0C;
  localparam int GCL_BASE_HI    = 'h10;
  localparam int GCL_CYCLE_EXT  = 'h18;
  localparam int GCL_CHANGE_NS  = 'h38;
  localparam int GCL_CHANGE_LO  = 'h3C;
  localparam int GCL_CHANGE_HI  = 'h40;

  localparam int PSF_BASE       = 'h6000;
  localparam int PSF_TBL_CMD    = 'h010;
  localparam int PSF_TBL_DATA   = 'h020;
  localparam int PSF_REG_BLOCKED = 'h040;
  localparam int PSF_SG_IPV     = 'h080;
  localparam int TBL_FILTER     = 0;
  localparam int TBL_COUNTERS   = 4;

  localparam longint NS_PER_S   = 64'd1_000_000_000;
  localparam realtime CYCLE_PS  = 16000.0;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  class zt_cover extends zt_tb_pkg::zt_cover_hook;

    // Ingress event messages under the TC mode in force
    covergroup cg_event with function sample(int message, int encap, bit p2p, bit two_step);
      cp_message : coverpoint message {
        bins sync        = {0};
        bins delay_req   = {1};
        bins pdelay_req  = {2};
        bins pdelay_resp = {3};
      }
      cp_encap : coverpoint encap {
        bins l2   = {ENC_L2};
        bins vlan = {ENC_VLAN};
        bins ipv4 = {ENC_IPV4};
        bins ipv6 = {ENC_IPV6};
      }
      cp_mode : coverpoint p2p {
        bins e2e = {0};
        bins p2p = {1};
      }
      cp_step : coverpoint two_step {
        bins one_step = {0};
        bins two_step = {1};
      }
      x_event : cross cp_message, cp_encap, cp_mode, cp_step;
    endgroup

    covergroup cg_parse with function sample(int kind);
      cp_kind : coverpoint kind {
        bins ptp_event     = {PARSE_EVENT};
        bins ptp_general   = {PARSE_GENERAL};
        bins other_type    = {PARSE_OTHER_TYPE};
        bins other_ip      = {PARSE_OTHER_IP};
        bins ipv6_ext      = {PARSE_IPV6_EXT};
        bins ipv4_options  = {PARSE_IPV4_OPTIONS};
        bins ptp_version   = {PARSE_VERSION};
        bins ipv6_no_room  = {PARSE_IPV6_NO_ROOM};
        bins uncorrected   = {PARSE_UNCORRECTED};
      }
    endgroup

    covergroup cg_mac with function sample(int kind);
      cp_kind : coverpoint kind {
        bins fcs      = {MAC_FCS};
        bins runt     = {MAC_RUNT};
        bins jabber   = {MAC_JABBER};
        bins phy      = {MAC_PHY};
        bins rx_reset = {MAC_RX_RESET};
      }
    endgroup

    covergroup cg_two_step with function sample(int kind);
      cp_kind : coverpoint kind {
        bins set_full = {TS_SET_FULL};
        bins aged     = {TS_AGED};
        bins miss     = {TS_MISS};
      }
    endgroup

    covergroup cg_gcl with function sample(int kind);
      cp_kind : coverpoint kind {
        bins at_base         = {GCL_AT_BASE};
        bins after_base      = {GCL_AFTER_BASE};
        bins mid_frame       = {GCL_MID_FRAME};
        bins extension      = {GCL_EXTENSION};
        bins tod_set_pending = {GCL_TOD_SET_PENDING};
        bins guard_band      = {GCL_GUARD_BAND};
        bins refused         = {GCL_REFUSED};
      }
    endgroup

    covergroup cg_buffer with function sample(int kind);
      cp_kind : coverpoint kind {
        bins pool_full  = {BUF_POOL_FULL};
        bins queue_full = {BUF_QUEUE_FULL};
        bins reserve    = {BUF_RESERVE};
      }
    endgroup

    covergroup cg_psf with function sample(int kind);
      cp_kind : coverpoint kind {
        bins match       = {PSF_MATCH};
        bins sdu_pass    = {PSF_SDU_PASS};
        bins sdu_drop    = {PSF_SDU_DROP};
        bins blocked     = {PSF_BLOCKED};
        bins gate_open   = {PSF_GATE_OPEN};
        bins gate_closed = {PSF_GATE_CLOSED};
        bins gate_ipv    = {PSF_GATE_IPV};
        bins meter_pass  = {PSF_METER_PASS};
        bins meter_red   = {PSF_METER_RED};
        bins meter_drop  = {PSF_METER_DROP};
      }
    endgroup

    covergroup cg_reset with function sample(int kind);
      cp_kind : coverpoint kind {
        bins core_mid_traffic = {RST_CORE_MID_TRAFFIC};
        bins rx_mid_frame     = {RST_RX_MID_FRAME};
        bins first_apb        = {RST_FIRST_APB};
        bins first_host       = {RST_FIRST_HOST};
        bins first_rx         = {RST_FIRST_RX};
      }
    endgroup

    // =========================================================================
    // Register shadow
    // =========================================================================

    int     tc_mode;
    longint tod_ns;
    longint tod_sec_lo;
    realtime tod_ps;
    bit     tod_valid;
    int     queue_reserve [NUM_QUEUES];
    int     queue_limit   [NUM_QUEUES];
    longint gcl_base_ns   [NUM_PORTS];
    longint gcl_base_lo   [NUM_PORTS];
    longint gcl_base_hi   [NUM_PORTS];
    int     gcl_ext       [NUM_PORTS];
    bit     gcl_pending   [NUM_PORTS];
    longint gcl_change_ns [NUM_PORTS];
    longint gcl_change_lo [NUM_PORTS];
    longint gcl_change    [NUM_PORTS];
    int     psf_table;
    int     psf_index;
    int     psf_data0;
    bit     psf_meter_en  [256];
    bit     psf_ipv_set;

    function new();
      cg_event    = new();
      cg_parse    = new();
      cg_mac      = new();
      cg_two_step = new();
      cg_gcl      = new();
      cg_buffer   = new();
      cg_psf      = new();
      cg_reset    = new();
      core_reset();
    endfunction

    function void core_reset();
      tc_mode     = 0;
      tod_valid   = 1'b0;
      psf_table   = -1;
      psf_ipv_set = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_reserve[q] = 0;
        queue_limit[q]   = LIMIT_MAX;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        gcl_pending[p] = 1'b0;
        gcl_change[p]  = 0;
        gcl_ext[p]     = 0;
      end
      foreach (psf_meter_en[i])
        psf_meter_en[i] = 1'b0;
    endfunction

    // =========================================================================
    // Ingress frames
    // =========================================================================

    virtual function void ingress(const ref byte unsigned data[]);
      int n = data.size();
      int pos = 12;
      int ether_type;
      int encap;
      int ptp = -1;
      bit vlan_tag = 1'b0;

      if (n < 18)
        return;
      ether_type = {data[12], data[13]};
      if (ether_type == 'h8100) begin
        vlan_tag = 1'b1;
        pos = 16;
        ether_type = {data[16], data[17]};
      end
      pos += 2;

      case (ether_type)
        'h88F7: begin
          encap = vlan_tag ? ENC_VLAN : ENC_L2;
          ptp = pos;
        end
        'h0800: begin
          int ihl, udp, port;
          encap = ENC_IPV4;
          if (n < pos + 20)
            return;
          ihl = data[pos] & 'hF;
          udp = pos + 4 * ihl;
          if (data[pos + 9] != 17 || n < udp + 8) begin
            cg_parse.sample(PARSE_OTHER_IP);
            return;
          end
          port = {data[udp + 2], data[udp + 3]};
          if (port != 319 && port != 320) begin
            cg_parse.sample(PARSE_OTHER_IP);
            return;
          end
          if (ihl != 5) begin
            cg_parse.sample(PARSE_IPV4_OPTIONS);
            return;
          end
          ptp = udp + 8;
        end
        'h86DD: begin
          int udp, port, udp_len, message_len;
          encap = ENC_IPV6;
          if (n < pos + 48)
            return;
          if (data[pos + 6] != 17) begin
            cg_parse.sample(data[pos + 6] inside {0, 43, 44, 60} ? PARSE_IPV6_EXT : PARSE_OTHER_IP);
            return;
          end
          udp = pos + 40;
          port = {data[udp + 2], data[udp + 3]};
          if (port != 319 && port != 320) begin
            cg_parse.sample(PARSE_OTHER_IP);
            return;
          end
          ptp = udp + 8;
          if (n >= ptp + 4) begin
            udp_len = {data[udp + 4], data[udp + 5]};
            message_len = {data[ptp + 2], data[ptp + 3]};
            if ((data[ptp] & 'hF) < 4 && udp_len < 8 + message_len + 2) begin
              cg_parse.sample(PARSE_IPV6_NO_ROOM);
              return;
            end
          end
        end
        default: begin
          cg_parse.sample(PARSE_OTHER_TYPE);
          return;
        end
      endcase

      if (n < ptp + 34)
        return;
      if ((data[ptp + 1] & 'hF) != 2) begin
        cg_parse.sample(PARSE_VERSION);
        return;
      end
      if ((data[ptp] & 'hF) < 4) begin
        cg_parse.sample(PARSE_EVENT);
        cg_event.sample(data[ptp] & 'hF, encap, tc_mode[0], tc_mode[1]);
      end else begin
        cg_parse.sample(PARSE_GENERAL);
      end
    endfunction

    // =========================================================================
    // Egress frames
    // =========================================================================

    // ToD from the last TOD_NS and TOD_SEC reads, which snapshot the counter
    // two cycles before the read completes. Servo tests move the rate, but
    // only the gate tests rely on this map.
    function longint tod_at(realtime t_ps);
      return tod_ns + longint'($floor((t_ps - tod_ps) / 1000.0));
    endfunction

    // A change time that falls between the first and the last byte of a frame
    // on its port
    virtual function void egress(int port, realtime first_ps, realtime end_ps);
      if (port >= NUM_PORTS || gcl_change[port] == 0 || !tod_valid)
        return;
      if (tod_at(first_ps) < gcl_change[port] && gcl_change[port] < tod_at(end_ps))
        cg_gcl.sample(GCL_MID_FRAME);
    endfunction

    // A frame that waited on an idle port through an open window of its
    // class, as the window monitor of the gate tests finds it at the pins
    virtual function void gate_hold(int port);
      cg_gcl.sample(GCL_GUARD_BAND);
    endfunction

    // =========================================================================
    // Register accesses
    // =========================================================================

    virtual function void apb(bit write, int addr, int wdata, int rdata, bit slverr, realtime now_ps);
      if (write)
        apb_write(addr, wdata, slverr, now_ps);
      else if (!slverr)
        apb_read(addr, rdata, now_ps);
    endfunction

    function void apb_write(int addr, int wdata, bit slverr, realtime now_ps);
      if (addr == REG_TC_MODE) begin
        tc_mode = wdata;
      end else if (addr >= REG_QCFG && addr < REG_QCFG + 4 * NUM_QUEUES) begin
        queue_reserve[(addr - REG_QCFG) / 4] = wdata & 'hFFF;
        queue_limit[(addr - REG_QCFG) / 4]   = (wdata >> 16) & 'hFFF;
      end else if (addr == REG_TIME_CMD && wdata != 0) begin
        for (int p = 0; p < NUM_PORTS; p++)
          if (gcl_pending[p] && (gcl_change[p] == 0 || !tod_valid || tod_at(now_ps) < gcl_change[p]))
            cg_gcl.sample(GCL_TOD_SET_PENDING);
      end else if (addr >= GCL_BASE && addr < GCL_BASE + 'h100 * NUM_PORTS) begin
        gcl_write((addr - GCL_BASE) / 'h100, addr % 'h100, wdata, slverr);
      end else if (addr == PSF_BASE + PSF_TBL_DATA) begin
        psf_data0 = wdata;
      end else if (addr == PSF_BASE + PSF_TBL_CMD) begin
        psf_table = (wdata >> 8) & 7;
        psf_index = wdata & 'hFF;
        if (psf_table == TBL_FILTER && wdata[12])
          psf_meter_en[psf_index] = psf_data0[10];
      end else if (addr >= PSF_BASE + PSF_SG_IPV && addr < PSF_BASE + PSF_SG_IPV + 16) begin
        if (wdata != 0)
          psf_ipv_set = 1'b1;
      end
    endfunction

    function void gcl_write(int port, int offset, int wdata, bit slverr);
      case (offset)
        GCL_BASE_NS   : gcl_base_ns[port] = wdata & 'h3FFF_FFFF;
        GCL_BASE_LO   : gcl_base_lo[port] = longint'(unsigned'(wdata));
        GCL_BASE_HI   : gcl_base_hi[port] = wdata & 'hFFFF;
        GCL_CYCLE_EXT : gcl_ext[port] = wdata;
        GCL_CTRL      : if (wdata[0]) begin
          if (slverr) begin
            cg_gcl.sample(GCL_REFUSED);
          end else begin
            gcl_pending[port] = 1'b1;
            gcl_change[port]  = 0;
          end
        end
        default       : ;
      endcase
    endfunction

    function void apb_read(int addr, int rdata, realtime now_ps);
      if (addr == REG_TOD_NS) begin
        tod_ns    = rdata & 'h3FFF_FFFF;
        tod_ps    = now_ps - 2 * CYCLE_PS;
        tod_valid = 1'b0;
      end else if (addr == REG_TOD_SEC_LO) begin
        tod_sec_lo = longint'(unsigned'(rdata));
      end else if (addr == REG_TOD_SEC_HI) begin
        tod_ns    = ((longint'(rdata & 'hFFFF) << 32) | tod_sec_lo) * NS_PER_S + tod_ns;
        tod_valid = 1'b1;
      end else if (addr >= REG_PORT && addr < REG_PORT + 'h900 && (addr % 'h100) >= PR_COUNTER &&
          (addr % 'h100) < PR_COUNTER + 4 * 41) begin
        if (rdata != 0)
          counter((addr - REG_PORT) / 'h100, ((addr % 'h100) - PR_COUNTER) / 4);
      end else if (addr == REG_GCOUNTER + 4 * 3) begin
        if (rdata != 0)
          cg_two_step.sample(TS_SET_FULL);
      end else if (addr == REG_GCOUNTER + 4 * 4) begin
        if (rdata != 0)
          cg_two_step.sample(TS_AGED);
      end else if (addr >= GCL_BASE && addr < GCL_BASE + 'h100 * NUM_PORTS) begin
        gcl_read((addr - GCL_BASE) / 'h100, addr % 'h100, rdata);
      end else if (addr >= PSF_BASE + PSF_TBL_DATA && addr < PSF_BASE + PSF_TBL_DATA + 24) begin
        if (psf_table == TBL_COUNTERS && rdata != 0)
          psf_counter((addr - PSF_BASE - PSF_TBL_DATA) / 4);
      end else if (addr >= PSF_BASE + PSF_REG_BLOCKED && addr < PSF_BASE + PSF_REG_BLOCKED + 32) begin
        if (rdata != 0)
          cg_psf.sample(PSF_BLOCKED);
      end
    endfunction

    function void counter(int port, int index);
      case (index)
        1  : cg_mac.sample(MAC_FCS);
        2  : cg_mac.sample(MAC_RUNT);
        3  : cg_mac.sample(MAC_JABBER);
        4  : cg_mac.sample(MAC_PHY);
        5  : cg_mac.sample(MAC_RX_RESET);
        6  : no_cell(port);
        13 : cg_parse.sample(PARSE_UNCORRECTED);
        15 : cg_two_step.sample(TS_MISS);
        16 : cg_psf.sample(PSF_GATE_CLOSED);
        17 : cg_psf.sample(PSF_METER_DROP);
        18 : cg_psf.sample(PSF_SDU_DROP);
        default : ;
      endcase
    endfunction

    // A refusal counts against the queue when a class of the port has a
    // limit below the pool, and against the pool otherwise
    function void no_cell(int port);
      bit limited = 1'b0;
      bit reserved = 1'b0;
      for (int c = 0; c < 8 && 8 * port + c < NUM_QUEUES; c++)
        if (queue_limit[8 * port + c] < LIMIT_MAX)
          limited = 1'b1;
      for (int q = 0; q < NUM_QUEUES; q++)
        if (queue_reserve[q] != 0)
          reserved = 1'b1;
      cg_buffer.sample(limited ? BUF_QUEUE_FULL : BUF_POOL_FULL);
      if (reserved)
        cg_buffer.sample(BUF_RESERVE);
    endfunction

    function void gcl_read(int port, int offset, int rdata);
      case (offset)
        GCL_STATUS    : if (!rdata[0]) gcl_pending[port] = 1'b0;
        GCL_CHANGE_NS : gcl_change_ns[port] = rdata & 'h3FFF_FFFF;
        GCL_CHANGE_LO : gcl_change_lo[port] = longint'(unsigned'(rdata));
        GCL_CHANGE_HI : if (gcl_pending[port]) begin
          longint base;
          base = ((gcl_base_hi[port] << 32) | gcl_base_lo[port]) * NS_PER_S + gcl_base_ns[port];
          gcl_change[port] = ((longint'(rdata & 'hFFFF) << 32) | gcl_change_lo[port]) * NS_PER_S +
                             gcl_change_ns[port];
          if (gcl_change[port] == base)
            cg_gcl.sample(GCL_AT_BASE);
          else if (gcl_change[port] > base)
            cg_gcl.sample(GCL_AFTER_BASE);
          if (gcl_ext[port] != 0)
            cg_gcl.sample(GCL_EXTENSION);
        end
        default       : ;
      endcase
    endfunction

    function void psf_counter(int word);
      case (word)
        0 : cg_psf.sample(PSF_MATCH);
        1 : begin
          cg_psf.sample(PSF_GATE_OPEN);
          if (psf_ipv_set)
            cg_psf.sample(PSF_GATE_IPV);
        end
        2 : cg_psf.sample(PSF_GATE_CLOSED);
        3 : begin
          cg_psf.sample(PSF_SDU_PASS);
          if (psf_meter_en[psf_index])
            cg_psf.sample(PSF_METER_PASS);
        end
        4 : cg_psf.sample(PSF_SDU_DROP);
        5 : cg_psf.sample(PSF_METER_RED);
        default : ;
      endcase
    endfunction

  endclass

  zt_cover cov;

  function automatic zt_cover get();
    if (cov == null)
      cov = new();
    return cov;
  endfunction

endpackage

// =============================================================================
// Reset monitor
// =============================================================================

module zt_tb_cover #(
  parameter int NUM_PORTS = 8,
  parameter int QUIET     = 16
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic [NUM_PORTS-1:0]             i_rx_rst_n,
  input  logic [NUM_PORTS-1:0][1:0]        i_rx_dv,
  input  logic [NUM_PORTS-1:0][1:0]        i_tx_en,
  input  logic                             i_psel,
  input  logic                             i_htx_tvalid,
  input  logic                             i_htx_tready,
  input  logic                             i_hrx_tvalid
);

  import zt_tb_cover_pkg::*;

  initial
    zt_tb_pkg::cover_hook = get();

  logic                 rst_n_r = 1'b0;
  logic [NUM_PORTS-1:0] rx_rst_n_r = '0;
  logic [NUM_PORTS-1:0] rx_busy_r = '0;
  int                   quiet_r = 0;
  bit                   core_busy_r = 1'b0;
  bit                   wait_apb_r = 1'b0;
  bit                   wait_host_r = 1'b0;
  bit [NUM_PORTS-1:0]   wait_rx_r = '0;

  // Traffic on any port
  wire traffic = (|i_rx_dv) || (|i_tx_en) || i_htx_tvalid || i_hrx_tvalid;

  always @(posedge i_clk) begin
    zt_cover c;
    c = get();

    quiet_r <= traffic ? 0 : (quiet_r < QUIET ? quiet_r + 1 : quiet_r);
    rst_n_r <= i_rst_n;
    rx_rst_n_r <= i_rx_rst_n;

    // Core reset, in traffic when a port was busy shortly before it or while
    // it is held
    if (rst_n_r === 1'b1 && i_rst_n === 1'b0) begin
      c.core_reset();
      core_busy_r <= quiet_r < QUIET;
    end else if (i_rst_n === 1'b0 && traffic) begin
      core_busy_r <= 1'b1;
    end
    if (rst_n_r === 1'b0 && i_rst_n === 1'b1 && core_busy_r && (&i_rx_rst_n) === 1'b1) begin
      c.cg_reset.sample(RST_CORE_MID_TRAFFIC);
      core_busy_r <= 1'b0;
      wait_apb_r  <= 1'b1;
      wait_host_r <= 1'b1;
    end

    // First accesses after a reset in traffic
    if (i_rst_n === 1'b1) begin
      if (wait_apb_r && i_psel === 1'b1) begin
        c.cg_reset.sample(RST_FIRST_APB);
        wait_apb_r <= 1'b0;
      end
      if (wait_host_r && i_htx_tvalid === 1'b1 && i_htx_tready === 1'b1) begin
        c.cg_reset.sample(RST_FIRST_HOST);
        wait_host_r <= 1'b0;
      end
    end

    // Receive reset of one port alone
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_busy_r[p] <= |i_rx_dv[p];
      if (rx_rst_n_r[p] === 1'b1 && i_rx_rst_n[p] === 1'b0 && i_rst_n === 1'b1 &&
          $countones(i_rx_rst_n) == NUM_PORTS - 1 && (rx_busy_r[p] || |i_rx_dv[p])) begin
        c.cg_reset.sample(RST_RX_MID_FRAME);
        wait_rx_r[p] <= 1'b1;
      end
      if (wait_rx_r[p] && i_rx_rst_n[p] === 1'b1 && !rx_busy_r[p] && (|i_rx_dv[p]) === 1'b1) begin
        c.cg_reset.sample(RST_FIRST_RX);
        wait_rx_r[p] <= 1'b0;
      end
    end
  end

endmodule
