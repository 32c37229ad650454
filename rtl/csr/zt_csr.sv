// =============================================================================
// zt_csr.sv : APB access, global and time base registers
// =============================================================================

module zt_csr
  import zt_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    input  logic       [          15:0] i_paddr,
    input  logic       [          31:0] i_pwdata,
    input  logic       [           3:0] i_pstrb,
    input  logic       [           2:0] i_pprot,
    output logic                        o_pready,
    output logic       [          31:0] o_prdata,
    output logic                        o_pslverr,
    input  logic                        i_core_ready,
    input  timebus_t                    i_timebus,
    input  rx_stamp_t  [           1:0] i_capture,
    output port_cfg_t  [NUM_BPORTS-1:0] o_port_cfg,
    output tc_cfg_t                     o_tc_cfg,
    output fdb_cfg_t                    o_fdb_cfg,
    output qcfg_t      [  NUM_QUEUES:0] o_qcfg,
    output tod_cfg_t                    o_tod_cfg,
    output tod_cmd_t                    o_tod_cmd,
    output tbl_req_t                    o_tbl_req,
    input  tbl_rsp_t                    i_fdb_tbl_rsp,
    output reg_req_t   [   NUM_WIN-1:0] o_reg_req,
    input  reg_rsp_t   [   NUM_WIN-1:0] i_reg_rsp,
    input  logic       [   NUM_WIN-1:0] i_unit_irq,
    input  port_evt_t  [NUM_BPORTS-1:0] i_port_evt,
    input  len_evt_t   [NUM_BPORTS-1:0] i_len_evt,
    input  class_evt_t [ NUM_PORTS-1:0] i_class_evt,
    input  glob_evt_t                   i_glob_evt,
    input  host_ts_t   [ NUM_PORTS-1:0] i_host_ts,
    input  qm_stat_t                    i_qm_stat,
    output logic                        o_irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_CTRL = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] A_AGE_PERIOD = 16'h0014;
  localparam logic [15:0] A_TC_MODE = 16'h0020;
  localparam logic [15:0] A_GEN_ACTION = 16'h0024;
  localparam logic [15:0] A_RR_EPS = 16'h0028;
  localparam logic [15:0] A_CLOCK_ID_LO = 16'h002C;
  localparam logic [15:0] A_CLOCK_ID_HI = 16'h0030;
  localparam logic [15:0] A_CNT_CTRL = 16'h0034;
  localparam logic [15:0] A_VERSION = 16'h0038;
  localparam logic [15:0] A_BUF_FREE = 16'h0040;
  localparam logic [15:0] A_BUF_LOW = 16'h0044;

  localparam logic [15:0] A_TOD_NS = 16'h0100;
  localparam logic [15:0] A_TOD_SEC_LO = 16'h0104;
  localparam logic [15:0] A_TOD_SEC_HI = 16'h0108;
  localparam logic [15:0] A_RC_NS = 16'h010C;
  localparam logic [15:0] A_RC_SEC_LO = 16'h0110;
  localparam logic [15:0] A_RC_SEC_HI = 16'h0114;
  localparam logic [15:0] A_SET_NS = 16'h0118;
  localparam logic [15:0] A_SET_SEC_LO = 16'h011C;
  localparam logic [15:0] A_SET_SEC_HI = 16'h0120;
  localparam logic [15:0] A_TIME_CMD = 16'h0124;
  localparam logic [15:0] A_ADDEND_NS = 16'h0128;
  localparam logic [15:0] A_ADDEND_FRAC = 16'h012C;
  localparam logic [15:0] A_SLEW = 16'h0130;
  localparam logic [15:0] A_PPS_WIDTH = 16'h0134;
  localparam logic [15:0] A_CAP0_NS = 16'h0138;
  localparam logic [15:0] A_CAP0_SEC_LO = 16'h013C;
  localparam logic [15:0] A_CAP0_SEC_HI = 16'h0140;
  localparam logic [15:0] A_CAP1_NS = 16'h0144;
  localparam logic [15:0] A_CAP1_SEC_LO = 16'h0148;
  localparam logic [15:0] A_CAP1_SEC_HI = 16'h014C;

  localparam logic [15:0] A_TSF_STATUS = 16'h0180;
  localparam logic [15:0] A_TSF_INFO = 16'h0184;
  localparam logic [15:0] A_TSF_SEC_LO = 16'h0188;
  localparam logic [15:0] A_TSF_SEC_HI = 16'h018C;
  localparam logic [15:0] A_TSF_NS = 16'h0190;

  localparam logic [15:0] A_FDB_CMD = 16'h0200;

  localparam logic [15:0] A_GCNT_BASE = 16'h0300;
  localparam logic [15:0] A_QCFG_BASE = 16'h0400;
  localparam logic [15:0] A_QDEPTH_BASE = 16'h0600;

  // Reset values
  localparam logic [31:0] ID_VALUE = 32'h5A54_0001;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam logic [31:0] AGE_RESET = 32'h3B9A_CA00;
  localparam logic [31:0] PPS_RESET = 32'h000F_4240;
  localparam logic [11:0] LIMIT_RESET = 12'd2047;
  localparam int FREE_W = $bits(i_qm_stat.free);
  localparam logic [FREE_W-1:0] BUF_RESET = FREE_W'(NUM_CELLS);

  // Global counters and timestamp FIFO
  localparam int NUM_GCNT = $bits(glob_evt_t);
  localparam int GCNT_IDX_W = $clog2(NUM_GCNT);
  localparam int TSF_W = 5;

  // Interrupts
  localparam int IRQ_W = 8 + NUM_WIN;
  localparam logic [IRQ_W-1:0] IRQ_MASK = {{NUM_WIN{1'b1}}, 5'b0, 3'b111};

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                                      age_en_r;
  logic     [           1:0]                 irq_cap_r;
  logic     [     IRQ_W-1:0]                 irq_en_r;
  logic     [          31:0]                 age_period_r;
  tc_mode_t                                  tc_mode_r;
  logic                                      rr_auto_r;
  logic     [    PORT_W-1:0]                 gm_port_r;
  logic     [          63:0]                 clock_id_r;
  logic                                      clear_on_read_r;
  logic     [           5:0]                 gen_action_r;
  logic     [          31:0]                 rr_eps_r;
  logic     [     SEC_W-1:0]                 tod_snap_r;
  logic     [     SEC_W-1:0]                 rc_snap_r;
  logic     [      NS_W-1:0]                 set_ns_r;
  logic     [     SEC_W-1:0]                 set_sec_r;
  logic     [           7:0]                 addend_ns_r;
  logic     [          31:0]                 addend_frac_r;
  logic     [          31:0]                 slew_r;
  logic     [          31:0]                 pps_width_r;
  logic     [           1:0][     SEC_W-1:0] cap_sec_r;
  logic     [           1:0][      NS_W-1:0] cap_ns_r;
  logic                                      tsf_ovf_r;
  qcfg_t    [  NUM_QUEUES:0]                 qcfg_r;
  logic     [  NUM_GCNT-1:0][          31:0] gcnt_r;
  logic     [    FREE_W-1:0]                 buf_low_r;
  tod_cmd_t                                  tod_cmd_r;
  logic                                      cmd_sel_r;
  logic                                      irq_r;
  logic                                      busy_r;
  logic                                      decode_r;
  logic     [          15:0]                 addr_r;
  logic                                      write_r;
  logic     [          31:0]                 wdata_r;
  logic     [           3:0]                 strb_r;
  logic                                      pready_r;
  logic     [          31:0]                 prdata_r;
  logic                                      pslverr_r;

  // ===========================================================================
  // APB phases
  // ===========================================================================

  logic        take;
  logic        access;
  logic        rd_dec;
  logic        wr_done;
  logic        cmd_hit;
  logic        cmd_done;
  logic [31:0] wmask;
  logic [31:0] wbits;
  logic [31:0] wr_image;

  // A transfer is captured once, in its setup cycle, and decoded from the
  // copy in the cycle after. A transfer that was already waiting when reset
  // ended is captured in the first cycle out of reset.
  assign take    = i_psel && !busy_r;
  assign access  = i_psel && i_penable;
  assign rd_dec  = decode_r && !write_r;
  assign wr_done = pready_r && write_r;
  assign wmask   = {{8{strb_r[3]}}, {8{strb_r[2]}}, {8{strb_r[1]}}, {8{strb_r[0]}}};
  assign wbits   = wdata_r & wmask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      decode_r <= 1'b0;
      addr_r   <= '0;
      write_r  <= 1'b0;
      wdata_r  <= '0;
      strb_r   <= '0;
    end else begin
      decode_r <= take;
      if (take) begin
        busy_r  <= 1'b1;
        addr_r  <= i_paddr;
        write_r <= i_pwrite;
        wdata_r <= i_pwdata;
        strb_r  <= i_pstrb;
      end else if (pready_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic                  aligned;
  logic                  is_qcfg;
  logic                  is_qdepth;
  logic [   QUEUE_W-1:0] queue_sel;
  logic                  is_gcnt;
  logic [GCNT_IDX_W-1:0] gcnt_idx;
  logic                  is_win;

  assign aligned = addr_r[1:0] == 2'b00;
  assign queue_sel = addr_r[8:2];
  assign is_qcfg     = aligned && addr_r[15:9] == A_QCFG_BASE[15:9] &&
                       queue_sel <= QUEUE_W'(NUM_QUEUES);
  assign is_qdepth   = aligned && addr_r[15:9] == A_QDEPTH_BASE[15:9] &&
                       queue_sel <= QUEUE_W'(NUM_QUEUES);
  assign gcnt_idx = addr_r[GCNT_IDX_W+1:2];
  assign is_gcnt = aligned && addr_r[15:8] == A_GCNT_BASE[15:8] && addr_r[7:2] < 6'(NUM_GCNT);

  // ===========================================================================
  // Port registers and counters
  // ===========================================================================

  logic        port_hit;
  logic [31:0] port_rdata;

  zt_csr_port u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_setup     (take && !i_pwrite),
      .i_paddr        (i_paddr),
      .i_addr         (addr_r),
      .i_rd_dec       (rd_dec),
      .i_wr_done      (wr_done),
      .i_wmask        (wmask),
      .i_wbits        (wbits),
      .i_clear_on_read(clear_on_read_r),
      .i_port_evt     (i_port_evt),
      .i_len_evt      (i_len_evt),
      .i_class_evt    (i_class_evt),
      .o_hit          (port_hit),
      .o_rdata        (port_rdata),
      .o_port_cfg     (o_port_cfg)
  );

  // ===========================================================================
  // Forwarding table commands
  // ===========================================================================

  logic        fdb_hit;
  logic [31:0] fdb_rdata;

  zt_csr_fdb u_fdb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_core_ready(i_core_ready),
      .i_addr      (addr_r),
      .i_write     (write_r),
      .i_op        (wdata_r[2:0]),
      .i_op_strb   (strb_r[0]),
      .i_decode    (decode_r),
      .i_cmd_sel   (cmd_sel_r),
      .i_done      (pready_r),
      .i_wr_done   (wr_done),
      .i_wmask     (wmask),
      .i_wbits     (wbits),
      .o_hit       (fdb_hit),
      .o_rdata     (fdb_rdata),
      .o_cmd_hit   (cmd_hit),
      .o_cmd_done  (cmd_done),
      .o_tbl_req   (o_tbl_req),
      .i_tbl_rsp   (i_fdb_tbl_rsp)
  );

  // ===========================================================================
  // Timestamp FIFO
  // ===========================================================================

  host_ts_t             tsf_head;
  logic     [TSF_W-1:0] tsf_count;
  logic                 tsf_lost;
  logic                 tsf_pop;

  // Pop in the decode cycle that samples the head, so a stamp pushed into an
  // empty FIFO during the transfer is never popped unread
  assign tsf_pop = rd_dec && addr_r == A_TSF_NS;

  zt_csr_tsf #(
      .DEPTH(16),
      .LANES(NUM_PORTS)
  ) u_tsf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ts   (i_host_ts),
      .i_pop  (tsf_pop),
      .o_head (tsf_head),
      .o_count(tsf_count),
      .o_lost (tsf_lost)
  );

  // ===========================================================================
  // Read image
  // ===========================================================================

  logic                mapped;
  logic [        31:0] reg_image;
  logic [        31:0] rd_image;
  logic [IRQ_W-1:0]    irq_status;
  logic [        31:0] gcnt_value;
  logic [        31:0] qcfg_value;
  logic [        31:0] qdepth_value;

  // Every selection below compares its index with each entry in turn, so
  // that an index wider than its vector never reads past the end
  always_comb begin
    gcnt_value   = '0;
    qcfg_value   = '0;
    qdepth_value = '0;
    for (int i = 0; i < NUM_GCNT; i++) begin
      if (gcnt_idx == GCNT_IDX_W'(i)) begin
        gcnt_value = gcnt_r[i];
      end
    end
    for (int q = 0; q <= NUM_QUEUES; q++) begin
      if (queue_sel == QUEUE_W'(q)) begin
        qcfg_value   = {4'b0, qcfg_r[q].limit, 4'b0, qcfg_r[q].reserve};
        qdepth_value = 32'(i_qm_stat.depth[q]);
      end
    end
  end

  assign irq_status = {i_unit_irq, 5'b0, tsf_count != '0, irq_cap_r};

  always_comb begin
    mapped    = 1'b1;
    reg_image = '0;

    case (addr_r)
      A_ID: reg_image = ID_VALUE;
      A_CTRL: reg_image = 32'(age_en_r);
      A_STATUS: reg_image = 32'(i_core_ready);
      A_IRQ_STATUS: reg_image = 32'(irq_status);
      A_IRQ_ENABLE: reg_image = 32'(irq_en_r);
      A_AGE_PERIOD: reg_image = age_period_r;
      A_TC_MODE: reg_image = {20'b0, gm_port_r, 5'b0, rr_auto_r, tc_mode_r.two_step, tc_mode_r.p2p};
      A_GEN_ACTION: reg_image = 32'(gen_action_r);
      A_RR_EPS: reg_image = rr_eps_r;
      A_CLOCK_ID_LO: reg_image = clock_id_r[31:0];
      A_CLOCK_ID_HI: reg_image = clock_id_r[63:32];
      A_CNT_CTRL: reg_image = 32'(clear_on_read_r);
      A_VERSION: reg_image = VERSION_VALUE;
      A_BUF_FREE: reg_image = 32'(i_qm_stat.free);
      A_BUF_LOW: reg_image = 32'(buf_low_r);

      A_TOD_NS:      reg_image = 32'(i_timebus.tod.ns);
      A_TOD_SEC_LO:  reg_image = tod_snap_r[31:0];
      A_TOD_SEC_HI:  reg_image = 32'(tod_snap_r[SEC_W-1:32]);
      A_RC_NS:       reg_image = 32'(i_timebus.rc.ns);
      A_RC_SEC_LO:   reg_image = rc_snap_r[31:0];
      A_RC_SEC_HI:   reg_image = 32'(rc_snap_r[SEC_W-1:32]);
      A_SET_NS:      reg_image = 32'(set_ns_r);
      A_SET_SEC_LO:  reg_image = set_sec_r[31:0];
      A_SET_SEC_HI:  reg_image = 32'(set_sec_r[SEC_W-1:32]);
      A_TIME_CMD:    reg_image = '0;
      A_ADDEND_NS:   reg_image = 32'(addend_ns_r);
      A_ADDEND_FRAC: reg_image = addend_frac_r;
      A_SLEW:        reg_image = slew_r;
      A_PPS_WIDTH:   reg_image = pps_width_r;
      A_CAP0_NS:     reg_image = 32'(cap_ns_r[0]);
      A_CAP0_SEC_LO: reg_image = cap_sec_r[0][31:0];
      A_CAP0_SEC_HI: reg_image = 32'(cap_sec_r[0][SEC_W-1:32]);
      A_CAP1_NS:     reg_image = 32'(cap_ns_r[1]);
      A_CAP1_SEC_LO: reg_image = cap_sec_r[1][31:0];
      A_CAP1_SEC_HI: reg_image = 32'(cap_sec_r[1][SEC_W-1:32]);

      A_TSF_STATUS: reg_image = {23'b0, tsf_ovf_r, 3'b0, tsf_count};
      A_TSF_INFO:   reg_image = {16'b0, tsf_head.tag, 4'b0, tsf_head.port};
      A_TSF_SEC_LO: reg_image = tsf_head.sec[31:0];
      A_TSF_SEC_HI: reg_image = 32'(tsf_head.sec[SEC_W-1:32]);
      A_TSF_NS:     reg_image = 32'(tsf_head.ns);

      default: begin
        if (fdb_hit) begin
          reg_image = fdb_rdata;
        end else if (is_gcnt) begin
          reg_image = gcnt_value;
        end else if (is_qcfg) begin
          reg_image = qcfg_value;
        end else if (is_qdepth) begin
          reg_image = qdepth_value;
        end else if (!port_hit && !is_win) begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign rd_image = port_hit ? port_rdata : reg_image;
  assign wr_image = (reg_image & ~wmask) | wbits;

  // ===========================================================================
  // Unit windows
  // ===========================================================================

  logic        win_answer;
  logic [31:0] win_rdata;
  logic        win_err;

  zt_csr_win u_win (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_decode (decode_r),
      .i_addr   (addr_r),
      .i_write  (write_r),
      .i_wdata  (wdata_r),
      .i_strb   (strb_r),
      .i_done   (pready_r),
      .o_hit    (is_win),
      .o_answer (win_answer),
      .o_rdata  (win_rdata),
      .o_err    (win_err),
      .o_reg_req(o_reg_req),
      .i_reg_rsp(i_reg_rsp)
  );

  // ===========================================================================
  // Response
  // ===========================================================================

  // PREADY, PRDATA and PSLVERR leave straight from flops. A register access
  // answers from its decode cycle, a table command from its done cycle and
  // a window from the cycle of the unit's answer or time-out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
      cmd_sel_r <= 1'b0;
    end else if (pready_r) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
      cmd_sel_r <= 1'b0;
    end else if (decode_r) begin
      if (cmd_hit) begin
        cmd_sel_r <= 1'b1;
      end else if (!is_win) begin
        pready_r  <= 1'b1;
        prdata_r  <= write_r ? '0 : rd_image;
        pslverr_r <= !mapped;
      end
    end else if (cmd_sel_r && cmd_done) begin
      pready_r <= 1'b1;
    end else if (win_answer) begin
      pready_r  <= 1'b1;
      prdata_r  <= win_rdata;
      pslverr_r <= win_err;
    end
  end

  assign o_pready  = pready_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // ===========================================================================
  // Register updates
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_en_r        <= 1'b0;
      irq_cap_r       <= '0;
      irq_en_r        <= '0;
      age_period_r    <= AGE_RESET;
      tc_mode_r       <= '0;
      rr_auto_r       <= 1'b0;
      gm_port_r       <= '0;
      clock_id_r      <= '0;
      clear_on_read_r <= 1'b0;
      gen_action_r    <= '0;
      rr_eps_r        <= '0;
      tod_snap_r      <= '0;
      rc_snap_r       <= '0;
      set_ns_r        <= '0;
      set_sec_r       <= '0;
      addend_ns_r     <= ADDEND_NOMINAL.ns;
      addend_frac_r   <= ADDEND_NOMINAL.frac;
      slew_r          <= '0;
      pps_width_r     <= PPS_RESET;
      cap_sec_r       <= '0;
      cap_ns_r        <= '0;
      tsf_ovf_r       <= 1'b0;
      for (int q = 0; q <= NUM_QUEUES; q++) begin
        qcfg_r[q].reserve <= '0;
        qcfg_r[q].limit   <= LIMIT_RESET;
      end
      gcnt_r     <= '0;
      tod_cmd_r  <= '0;
      irq_r      <= 1'b0;
    end else begin

      // Global and time base writes
      if (wr_done) begin
        case (addr_r)
          A_CTRL:        age_en_r <= wr_image[0];
          A_IRQ_STATUS:  irq_cap_r <= irq_cap_r & ~wbits[1:0];
          A_IRQ_ENABLE:  irq_en_r <= wr_image[IRQ_W-1:0] & IRQ_MASK;
          A_AGE_PERIOD:  age_period_r <= wr_image;
          A_TC_MODE: begin
            tc_mode_r <= '{two_step: wr_image[1], p2p: wr_image[0]};
            rr_auto_r <= wr_image[2];
            gm_port_r <= wr_image[11:8];
          end
          A_GEN_ACTION:  gen_action_r <= wr_image[5:0];
          A_RR_EPS:      rr_eps_r <= wr_image;
          A_CLOCK_ID_LO: clock_id_r[31:0] <= wr_image;
          A_CLOCK_ID_HI: clock_id_r[63:32] <= wr_image;
          A_CNT_CTRL:    clear_on_read_r <= wr_image[0];
          A_SET_NS:      set_ns_r <= wr_image[NS_W-1:0];
          A_SET_SEC_LO:  set_sec_r[31:0] <= wr_image;
          A_SET_SEC_HI:  set_sec_r[SEC_W-1:32] <= wr_image[SEC_W-33:0];
          A_ADDEND_NS:   addend_ns_r <= wr_image[7:0];
          A_ADDEND_FRAC: addend_frac_r <= wr_image;
          A_SLEW:        slew_r <= wr_image;
          A_PPS_WIDTH:   pps_width_r <= wr_image;
          default: begin
            for (int q = 0; q <= NUM_QUEUES; q++) begin
              if (is_qcfg && queue_sel == QUEUE_W'(q)) begin
                qcfg_r[q].reserve <= wr_image[11:0];
                qcfg_r[q].limit   <= wr_image[27:16];
              end
            end
          end
        endcase
      end

      // Snapshots and read side effects, in the decode cycle with the data
      if (rd_dec && addr_r == A_TOD_NS) begin
        tod_snap_r <= i_timebus.tod.sec;
      end
      if (rd_dec && addr_r == A_RC_NS) begin
        rc_snap_r <= i_timebus.rc.sec;
      end
      if (rd_dec && addr_r == A_TSF_STATUS) begin
        tsf_ovf_r <= 1'b0;
      end
      if (tsf_lost) begin
        tsf_ovf_r <= 1'b1;
      end

      // Captures win over a clear in the same cycle
      for (int c = 0; c < 2; c++) begin
        if (i_capture[c].valid) begin
          cap_sec_r[c] <= i_capture[c].tod.sec;
          cap_ns_r[c]  <= i_capture[c].tod.ns;
          irq_cap_r[c] <= 1'b1;
        end
      end

      // Time commands
      tod_cmd_r.set <= wr_done && addr_r == A_TIME_CMD && wbits[0];
      tod_cmd_r.step <= wr_done && addr_r == A_TIME_CMD && wbits[1];
      tod_cmd_r.neg <= wr_done && addr_r == A_TIME_CMD && wbits[2];
      tod_cmd_r.sec <= set_sec_r;
      tod_cmd_r.ns <= set_ns_r;

      // Global counters, restarted by a clearing read in its decode cycle
      for (int i = 0; i < NUM_GCNT; i++) begin
        if (clear_on_read_r && rd_dec && is_gcnt && gcnt_idx == GCNT_IDX_W'(i)) begin
          gcnt_r[i] <= 32'(i_glob_evt[NUM_GCNT-1-i]);
        end else begin
          gcnt_r[i] <= gcnt_r[i] + 32'(i_glob_evt[NUM_GCNT-1-i]);
        end
      end

      irq_r <= (irq_status & irq_en_r) != '0;
    end
  end

  // ===========================================================================
  // Buffer low mark
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_core_ready) begin
      buf_low_r <= BUF_RESET;
    end else if (rd_dec && addr_r == A_BUF_LOW) begin
      buf_low_r <= i_qm_stat.free;
    end else if (i_qm_stat.free < buf_low_r) begin
      buf_low_r <= i_qm_stat.free;
    end
  end

  // ===========================================================================
  // Configuration outputs
  // ===========================================================================

  always_comb begin
    o_tc_cfg.mode         = tc_mode_r;
    o_tc_cfg.announce     = gen_act_e'(gen_action_r[1:0]);
    o_tc_cfg.signaling    = gen_act_e'(gen_action_r[3:2]);
    o_tc_cfg.management   = gen_act_e'(gen_action_r[5:4]);
    o_tc_cfg.eps          = rr_eps_r;
    o_tc_cfg.rr_auto      = rr_auto_r;
    o_tc_cfg.gm_port      = gm_port_r;
    o_tc_cfg.clock_id     = clock_id_r;

    o_fdb_cfg.age_en      = age_en_r;
    o_fdb_cfg.age_period  = age_period_r;

    o_tod_cfg.addend.ns   = addend_ns_r;
    o_tod_cfg.addend.frac = addend_frac_r;
    o_tod_cfg.slew        = slew_r;
    o_tod_cfg.pps_width   = pps_width_r;
    o_tod_cfg.servo_en    = 1'b0;
  end

  assign o_qcfg    = qcfg_r;
  assign o_tod_cmd = tod_cmd_r;
  assign o_irq     = irq_r;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_timebus.tod.frac, i_timebus.rc.frac, i_timebus.rr_acc,
                           i_timebus.addend, i_timebus.tod_set, i_capture[0].rc,
                           i_capture[1].rc, i_capture[0].tod.sub, i_capture[1].tod.sub,
                           i_capture[0].rr_acc, i_capture[1].rr_acc,
                           tsf_head.valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // APB sequencing
  a_apb_enable_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);
  a_apb_access_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |=> access);
  a_apb_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (access && $past(i_rst_n)) |-> busy_r);
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> ($stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  )));
  a_apb_hold_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (access && !o_pready) |=> access);
  a_apb_ready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access);

  // The copy matches the bus for the whole transfer
  a_apb_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (access && busy_r) |-> (addr_r == i_paddr && write_r == i_pwrite && wdata_r == i_pwdata &&
                            strb_r == i_pstrb));

  // Commands only inside their own transfer
  a_cmd_sel_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_sel_r |-> (access && write_r && addr_r == A_FDB_CMD));
  a_cmd_done_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_done |-> cmd_sel_r);

  // Read data only in the access phase of a read
  a_read_data_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(access && !i_pwrite) |-> (o_prdata == '0));

  // Timestamp FIFO bound
  a_tsf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tsf_count <= TSF_W'(16));

`endif

endmodule
