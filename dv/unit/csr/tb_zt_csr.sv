// =============================================================================
// tb_zt_csr.sv : unit testbench of the register block
// =============================================================================

`timescale 1ns / 1ps

module tb_zt_csr;
  import zt_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  localparam int CLK_HALF = 8;
  localparam int WATCHDOG = 400_000;

  // Counter numbers of the port and global counter tables
  localparam int NUM_PEVT = 23;
  localparam int CNT_TX_FRAME = 8;
  localparam int CNT_TX_BAD_FCS = 9;
  localparam int CNT_TX_TRUNC = 11;
  localparam int CNT_TX_CLASS = 23;
  localparam int CNT_DROP_CLASS = 31;
  localparam int CNT_RX_BYTES = 39;
  localparam int CNT_TX_BYTES = 40;
  localparam int NUM_CNT = 41;
  localparam int NUM_GCNT = 6;
  localparam logic [15:0] A_RX_BYTES_HI = 16'h00E4;
  localparam logic [15:0] A_BUF_FREE = 16'h0040;
  localparam logic [15:0] A_BUF_LOW = 16'h0044;
  localparam logic [31:0] BUF_RESET = 32'h0000_0800;
  localparam int WIN_ANSWER = 32;
  localparam int REG_WAITS = 1;
  localparam int WIN_WAITS = 2;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        psel = 1'b0;
  logic                        penable = 1'b0;
  logic                        pwrite = 1'b0;
  logic       [          15:0] paddr = '0;
  logic       [          31:0] pwdata = '0;
  logic       [           3:0] pstrb = '0;
  logic                        pready;
  logic       [          31:0] prdata;
  logic                        pslverr;
  logic                        core_ready = 1'b0;
  timebus_t                    timebus = '0;
  rx_stamp_t  [           1:0] capture = '0;
  port_cfg_t  [NUM_BPORTS-1:0] port_cfg;
  tc_cfg_t                     tc_cfg;
  fdb_cfg_t                    fdb_cfg;
  qcfg_t      [  NUM_QUEUES:0] qcfg;
  tod_cfg_t                    tod_cfg;
  tod_cmd_t                    tod_cmd;
  tbl_req_t                    tbl_req;
  tbl_rsp_t                    fdb_rsp = '0;
  port_evt_t  [NUM_BPORTS-1:0] port_evt = '0;
  len_evt_t   [NUM_BPORTS-1:0] len_evt = '0;
  class_evt_t [ NUM_PORTS-1:0] class_evt = '0;
  glob_evt_t                   glob_evt = '0;
  host_ts_t   [ NUM_PORTS-1:0] host_ts = '0;
  reg_req_t   [   NUM_WIN-1:0] reg_req;
  reg_rsp_t   [   NUM_WIN-1:0] reg_rsp = '0;
  logic       [   NUM_WIN-1:0] unit_irq = '0;
  logic                        irq;
  qm_stat_t                    qm_stat;

  always #(CLK_HALF) clk = ~clk;

  zt_csr u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .i_core_ready (core_ready),
      .i_timebus    (timebus),
      .i_capture    (capture),
      .o_port_cfg   (port_cfg),
      .o_tc_cfg     (tc_cfg),
      .o_fdb_cfg    (fdb_cfg),
      .o_qcfg       (qcfg),
      .o_tod_cfg    (tod_cfg),
      .o_tod_cmd    (tod_cmd),
      .o_tbl_req    (tbl_req),
      .i_fdb_tbl_rsp(fdb_rsp),
      .o_reg_req    (reg_req),
      .i_reg_rsp    (reg_rsp),
      .i_unit_irq   (unit_irq),
      .i_port_evt   (port_evt),
      .i_len_evt    (len_evt),
      .i_class_evt  (class_evt),
      .i_glob_evt   (glob_evt),
      .i_host_ts    (host_ts),
      .i_qm_stat    (qm_stat),
      .o_irq        (irq)
  );

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 30) begin
        $display("[%0d] ERROR %s", cycle, what);
      end
    end
  endfunction

  // ===========================================================================
  // Register table, typed from the register map
  // ===========================================================================

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] rw_mask;
  } reg_t;

  reg_t regs  [$];
  bit   mapped[logic [15:0]];

  function automatic void add_reg(logic [15:0] addr, logic [31:0] reset, logic [31:0] rw_mask);
    reg_t r;
    r.addr    = addr;
    r.reset   = reset;
    r.rw_mask = rw_mask;
    regs.push_back(r);
    mapped[addr] = 1'b1;
  endfunction

  // Registers with side effects are mapped but kept out of the plain table
  function automatic void add_special(logic [15:0] addr);
    mapped[addr] = 1'b1;
  endfunction

  function automatic void build_table();
    add_reg(16'h0000, 32'h5A54_0001, 32'h0000_0000);
    add_reg(16'h0004, 32'h0000_0000, 32'h0000_0001);
    add_special(16'h0008);
    add_special(16'h000C);
    add_reg(16'h0010, 32'h0000_0000, 32'h0000_1F07);
    add_reg(16'h0014, 32'h3B9A_CA00, 32'hFFFF_FFFF);
    add_reg(16'h0020, 32'h0000_0000, 32'h0000_0F07);
    add_reg(16'h0024, 32'h0000_0000, 32'h0000_003F);
    add_reg(16'h0028, 32'h0000_0000, 32'hFFFF_FFFF);
    add_reg(16'h002C, 32'h0000_0000, 32'hFFFF_FFFF);
    add_reg(16'h0030, 32'h0000_0000, 32'hFFFF_FFFF);
    add_reg(16'h0034, 32'h0000_0000, 32'h0000_0001);
    add_reg(16'h0038, 32'h0000_0100, 32'h0000_0000);
    add_special(A_BUF_FREE);
    add_special(A_BUF_LOW);
    for (int a = 16'h0100; a <= 16'h0114; a += 4) add_special(16'(a));
    add_reg(16'h0118, 32'h0000_0000, 32'h3FFF_FFFF);
    add_reg(16'h011C, 32'h0000_0000, 32'hFFFF_FFFF);
    add_reg(16'h0120, 32'h0000_0000, 32'h0000_FFFF);
    add_special(16'h0124);
    add_reg(16'h0128, 32'h0000_0010, 32'h0000_00FF);
    add_reg(16'h012C, 32'h0000_0000, 32'hFFFF_FFFF);
    add_reg(16'h0130, 32'h0000_0000, 32'hFFFF_FFFF);
    add_reg(16'h0134, 32'h000F_4240, 32'hFFFF_FFFF);
    for (int a = 16'h0138; a <= 16'h014C; a += 4) add_reg(16'(a), 32'h0, 32'h0);
    for (int a = 16'h0180; a <= 16'h0190; a += 4) add_special(16'(a));
    add_special(16'h0200);
    add_reg(16'h0204, 32'h0000_0000, 32'hFFFF_FFFF);
    add_reg(16'h0208, 32'h0000_0000, 32'h0FFF_FFFF);
    add_reg(16'h020C, 32'h0000_0000, 32'hFF07_01FF);
    add_reg(16'h0210, 32'h0000_0000, 32'h0000_0FFF);
    for (int i = 0; i < NUM_GCNT; i++) add_special(16'(16'h0300 + 4 * i));
    for (int q = 0; q <= 64; q++) add_reg(16'(16'h0400 + 4 * q), 32'h07FF_0000, 32'h0FFF_0FFF);
    for (int q = 0; q <= 64; q++) add_special(16'(16'h0600 + 4 * q));
    for (int p = 0; p <= 8; p++) begin
      logic [15:0] base;
      base = 16'(16'h1000 + 16'h100 * p);
      add_reg(base + 16'h00, 32'h0000_0007, 32'h0000_0007);
      add_reg(base + 16'h04, 32'd2000, 32'h0000_07FF);
      add_reg(base + 16'h08, 32'h0000_0001, 32'h0007_0FFF);
      add_reg(base + 16'h0C, 32'h0000_0007, 32'h0000_0007);
      add_reg(base + 16'h10, 32'h0000_00FF, 32'h0000_01FF);
      add_reg(base + 16'h14, 32'h0000_0000, 32'h0000_FFFF);
      add_reg(base + 16'h18, 32'h0000_0000, 32'h0000_FFFF);
      add_reg(base + 16'h1C, 32'h0000_0000, 32'hFFFF_FFFF);
      for (int i = 0; i < NUM_CNT; i++) add_special(base + 16'(16'h40 + 4 * i));
      add_special(base + A_RX_BYTES_HI);
      add_special(base + A_RX_BYTES_HI + 16'h4);
    end
  endfunction

  // ===========================================================================
  // APB master, driven and sampled at the falling edge
  // ===========================================================================

  int last_wait;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    penable   = 1'b1;
    last_wait = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      last_wait++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    check(err == !mapped.exists(addr), $sformatf("write %h pslverr %0d", addr, err));
    if (!(addr == 16'h0200 && strb[0] && data[2:0] inside {[3'd1 : 3'd4]})) begin
      check(last_wait == REG_WAITS, $sformatf("write %h took %0d wait states", addr, last_wait));
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    check(err == !mapped.exists(addr), $sformatf("read %h pslverr %0d", addr, err));
    check(last_wait == REG_WAITS, $sformatf("read %h took %0d wait states", addr, last_wait));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expect_value, string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === expect_value, $sformatf(
          "%s: read %h = %h, expected %h", what, addr, data, expect_value));
  endtask

  // ===========================================================================
  // Time bus and captures
  // ===========================================================================

  always @(negedge clk) begin
    timebus.tod.ns  <= 30'((cycle * 16) % 1_000_000_000);
    timebus.tod.sec <= 48'h1234_0000_0000 + 48'(cycle / 5);
    timebus.rc.ns   <= 30'((cycle * 16 + 7) % 1_000_000_000);
    timebus.rc.sec  <= 48'h0000_8765_0000 + 48'(cycle / 3);
  end

  // ===========================================================================
  // Event models
  // ===========================================================================

  longint unsigned model_port_cnt [NUM_BPORTS] [NUM_CNT];
  int unsigned model_glob_cnt [  NUM_GCNT];
  int          evt_pct = 0;
  bit          evt_all = 1'b0;
  int          rx_idle        [NUM_BPORTS];
  int          tx_idle        [NUM_BPORTS];
  bit          clear_port     [NUM_BPORTS] [NUM_CNT];
  bit          clear_glob     [  NUM_GCNT];
  port_evt_t   inj_port_evt   [NUM_BPORTS] = '{default: '0};
  class_evt_t  inj_class_evt  [ NUM_PORTS] = '{default: '0};
  len_evt_t    inj_len_evt    [NUM_BPORTS] = '{default: '0};

  // Frame lengths come no faster than line rate, two bytes per cycle
  always @(negedge clk) begin
    port_evt_t  [NUM_BPORTS-1:0] pe;
    glob_evt_t                   ge;
    len_evt_t   [NUM_BPORTS-1:0] le;
    class_evt_t [ NUM_PORTS-1:0] ce;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      pe[p] = evt_all ? '1 : ($urandom_range(99) < evt_pct) ? port_evt_t'($urandom) : '0;
      le[p] = '0;
      if (rx_idle[p] > 0) begin
        rx_idle[p]--;
      end else if (evt_all || $urandom_range(99) < evt_pct) begin
        le[p].rx_valid = 1'b1;
        le[p].rx_len   = LEN_W'(evt_all ? 2000 : $urandom_range(64, 2000));
        rx_idle[p]     = int'(le[p].rx_len) / 2;
      end
      if (tx_idle[p] > 0) begin
        tx_idle[p]--;
      end else if (evt_all || $urandom_range(99) < evt_pct) begin
        le[p].tx_valid = 1'b1;
        le[p].tx_len   = LEN_W'(evt_all ? 2000 : $urandom_range(64, 2000));
        tx_idle[p]     = int'(le[p].tx_len) / 2;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      ce[p] = evt_all ? '1 : ($urandom_range(99) < evt_pct) ? class_evt_t'($urandom) : '0;
    end

    // Single events of a test, applied once
    for (int p = 0; p < NUM_BPORTS; p++) begin
      pe[p] = pe[p] | inj_port_evt[p];
      if (inj_len_evt[p].rx_valid) le[p].rx_valid = 1'b1;
      if (inj_len_evt[p].rx_valid) le[p].rx_len = inj_len_evt[p].rx_len;
      if (inj_len_evt[p].tx_valid) le[p].tx_valid = 1'b1;
      if (inj_len_evt[p].tx_valid) le[p].tx_len = inj_len_evt[p].tx_len;
      inj_port_evt[p] = '0;
      inj_len_evt[p]  = '0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      ce[p]            = ce[p] | inj_class_evt[p];
      inj_class_evt[p] = '0;
    end
    ge = evt_all ? '1 : ($urandom_range(99) < evt_pct) ? glob_evt_t'($urandom) : '0;
    port_evt  <= pe;
    len_evt   <= le;
    class_evt <= ce;
    glob_evt  <= ge;
  end

  // Counter i is field i of the record in declaration order
  function automatic logic [NUM_PEVT-1:0] port_fields(port_evt_t e);
    return {
      e.pdly_discard,
      e.pdly_exchange,
      e.tx_overrun,
      e.gb_hold,
      e.drop_sdu,
      e.drop_meter,
      e.drop_sgate,
      e.ts_miss,
      e.ptp_discarded,
      e.ptp_uncorrected,
      e.ptp_corrected,
      e.tx_trunc,
      e.tx_underrun,
      e.tx_bad_fcs,
      e.tx_frame,
      e.drop_dest,
      e.drop_no_cell,
      e.rx_reset,
      e.rx_phy,
      e.rx_jabber,
      e.rx_runt,
      e.rx_fcs,
      e.rx_frame
    };
  endfunction

  function automatic logic [NUM_GCNT-1:0] glob_fields(glob_evt_t e);
    return {e.rr_update, e.ts_aged, e.ts_set_full, e.age_removed, e.learn_new, e.learn_refused};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_port_cnt[p, i]) model_port_cnt[p][i] = 0;
      foreach (model_glob_cnt[i]) model_glob_cnt[i] = 0;
    end else begin
      logic [NUM_GCNT-1:0] g;

      // A clearing read restarts its counter before the events of its
      // access cycle
      foreach (clear_port[p, i]) begin
        if (clear_port[p][i]) model_port_cnt[p][i] = 0;
        clear_port[p][i] = 1'b0;
      end
      foreach (clear_glob[i]) begin
        if (clear_glob[i]) model_glob_cnt[i] = 0;
        clear_glob[i] = 1'b0;
      end

      for (int p = 0; p < NUM_BPORTS; p++) begin
        logic [NUM_PEVT-1:0] f;
        f = port_fields(port_evt[p]);
        for (int i = 0; i < NUM_PEVT; i++) model_port_cnt[p][i] += f[i];
        if (p < NUM_PORTS) begin
          for (int c = 0; c < NUM_TC; c++) begin
            model_port_cnt[p][CNT_TX_CLASS+c] += class_evt[p].tx_frame[c];
            model_port_cnt[p][CNT_DROP_CLASS+c] += class_evt[p].drop[c];
          end
        end
        if (len_evt[p].rx_valid) model_port_cnt[p][CNT_RX_BYTES] += len_evt[p].rx_len;
        if (len_evt[p].tx_valid) model_port_cnt[p][CNT_TX_BYTES] += len_evt[p].tx_len;
      end
      g = glob_fields(glob_evt);
      for (int i = 0; i < NUM_GCNT; i++) model_glob_cnt[i] += g[i];
    end
  end

  // ===========================================================================
  // Timestamp FIFO model
  // ===========================================================================

  host_ts_t model_tsf   [$];
  bit       model_ovf;
  int       ts_pct = 0;
  int       ts_lost = 0;

  always @(negedge clk) begin
    host_ts_t [NUM_PORTS-1:0] ts;
    for (int k = 0; k < NUM_PORTS; k++) begin
      ts[k]       = '0;
      ts[k].valid = $urandom_range(99) < ts_pct;
      if (ts[k].valid) begin
        ts[k].port = 4'(k);
        ts[k].tag  = 8'($urandom);
        ts[k].sec  = {16'($urandom), 32'($urandom)};
        ts[k].ns   = 30'($urandom_range(0, 999_999_999));
      end
    end
    host_ts <= ts;
  end

  bit penable_q = 1'b0;

  always @(posedge clk) begin
    bit lost;
    bit first_access;
    first_access = psel && penable && !penable_q;
    penable_q    = penable;
    if (!rst_n) begin
      model_tsf.delete();
      model_ovf = 1'b0;
    end else begin
      // Read side effects act in the first access cycle, with the read data
      if (first_access && !pwrite && paddr == 16'h0190 && model_tsf.size() != 0) begin
        void'(model_tsf.pop_front());
      end
      if (first_access && !pwrite && paddr == 16'h0180) begin
        model_ovf = 1'b0;
      end
      lost = 1'b0;
      for (int k = 0; k < NUM_PORTS; k++) begin
        if (host_ts[k].valid) begin
          if (model_tsf.size() < 16) model_tsf.push_back(host_ts[k]);
          else lost = 1'b1;
        end
      end
      if (lost) begin
        model_ovf = 1'b1;
        ts_lost++;
      end
    end
  end

  // ===========================================================================
  // Forwarding table stand-in
  // ===========================================================================

  typedef struct {
    logic [8:0] mask;
    logic       is_static;
    logic       sh_valid;
    logic [7:0] sh;
  } fdb_entry_t;

  fdb_entry_t fdb_model          [logic [59:0]];
  int         fdb_delay_max = 20;
  tbl_req_t   seen_req;
  int         seen_reqs = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && tbl_req.valid) begin
        int       delay;
        tbl_rsp_t rsp;
        seen_req = tbl_req;
        seen_reqs++;
        check(tbl_req.sel == TBL_FDB, "table request sel");
        delay = $urandom_range(0, fdb_delay_max);
        repeat (delay) @(negedge clk);
        rsp = fdb_answer(tbl_req);
        @(negedge clk);
        fdb_rsp = rsp;
        @(negedge clk);
        fdb_rsp = '0;
        @(posedge clk);
      end
    end
  end

  function automatic tbl_rsp_t fdb_answer(tbl_req_t req);
    tbl_rsp_t rsp;
    logic [59:0] key;
    fdb_entry_t e;
    rsp      = '0;
    rsp.done = 1'b1;
    key      = req.wdata[59:0];
    case (req.addr[2:0])
      3'd1: begin
        // An all-ones address stands for a full set
        if (req.wdata[47:0] == '1) begin
          rsp.err = 1'b1;
        end else begin
          e.mask         = req.wdata[68:60];
          e.is_static    = 1'b1;
          e.sh_valid     = req.wdata[71];
          e.sh           = req.wdata[79:72];
          fdb_model[key] = e;
        end
      end
      3'd2, 3'd3: begin
        if (fdb_model.exists(key)) begin
          e = fdb_model[key];
          rsp.rdata[59:0]  = key;
          rsp.rdata[68:60] = e.mask;
          rsp.rdata[69]    = e.is_static;
          rsp.rdata[70]    = 1'b1;
          rsp.rdata[71]    = e.sh_valid;
          rsp.rdata[79:72] = e.sh;
          rsp.rdata[81:80] = 2'd2;
          rsp.rdata[127]   = 1'b1;
          if (req.addr[2:0] == 3'd3) fdb_model.delete(key);
        end
      end
      default: begin
        rsp.rdata[47:0]  = {36'hABC_DEF0_12, req.addr[15:4]};
        rsp.rdata[59:48] = 12'h5A5;
        rsp.rdata[68:60] = 9'h101;
        rsp.rdata[70]    = 1'b1;
        rsp.rdata[81:80] = 2'd1;
        rsp.rdata[127]   = 1'b1;
      end
    endcase
    return rsp;
  endfunction

  // ===========================================================================
  // Unit window responders
  // ===========================================================================

  // Each window holds a small register file. Offsets from 0x800 up answer
  // with an error, and a silent window never answers.
  logic     [31:0] win_mem            [NUM_WIN][logic [11:0]];
  int              win_delay_max = 4;
  int              win_delay_fix = -1;
  bit              win_silent = 1'b0;
  int              win_pend = -1;
  int              win_left;
  reg_req_t        win_last;
  int              win_last_idx;
  int              win_reqs = 0;
  int              win_late = 0;

  function automatic bit in_window(logic [15:0] a);
    return a >= 16'h2000 && a < 16'(16'h2000 + 16'h1000 * NUM_WIN);
  endfunction

  function automatic logic [31:0] win_value(int w, logic [11:0] offset);
    return win_mem[w].exists(offset) ? win_mem[w][offset] : {4'(w), 16'hC0DE, offset};
  endfunction

  always @(negedge clk) begin
    reg_rsp = '0;
    if (!rst_n) begin
      win_pend = -1;
    end else begin
      for (int w = 0; w < NUM_WIN; w++) begin
        if (reg_req[w].valid) begin
          check(win_pend < 0, "window request while another is outstanding");
          win_pend     = win_silent ? -1 : w;
          win_left     = (win_delay_fix >= 0) ? win_delay_fix : $urandom_range(0, win_delay_max);
          win_last     = reg_req[w];
          win_last_idx = w;
          win_reqs++;
        end
      end
      if (win_pend >= 0 && win_left == 0) begin
        reg_req_t q;
        q = win_last;
        reg_rsp[win_pend].ready = 1'b1;
        reg_rsp[win_pend].err = q.addr >= 12'h800;
        if (!q.write) begin
          reg_rsp[win_pend].rdata = win_value(win_pend, q.addr);
        end else if (q.addr < 12'h800) begin
          logic [31:0] v;
          v = win_value(win_pend, q.addr);
          for (int b = 0; b < 4; b++) if (q.strb[b]) v[8*b+:8] = q.wdata[8*b+:8];
          win_mem[win_pend][q.addr] = v;
        end
        win_pend = -1;
      end else if (win_pend >= 0) begin
        win_left--;
      end
    end
  end

  // Requests are valid for exactly one cycle
  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        if (reg_req[w].valid) begin
          @(negedge clk);
          check(!reg_req[w].valid, "window request longer than one cycle");
        end
      end
    end
  end

  // ===========================================================================
  // Time command monitor
  // ===========================================================================

  tod_cmd_t cmd_seen[$];

  always @(posedge clk) begin
    if (rst_n && (tod_cmd.set || tod_cmd.step || tod_cmd.neg)) begin
      cmd_seen.push_back(tod_cmd);
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    foreach (regs[i]) begin
      rd_check(regs[i].addr, regs[i].reset, "reset value");
    end
    rd_check(16'h0008, 32'h0, "STATUS before init");
    rd_check(16'h000C, 32'h0, "IRQ_STATUS reset");
    rd_check(16'h0180, 32'h0, "TSF_STATUS reset");
    rd_check(A_BUF_FREE, BUF_RESET, "BUF_FREE at rest");
    rd_check(A_BUF_LOW, BUF_RESET, "BUF_LOW reset");
    rd_check(16'h0600, 32'h0, "QDEPTH reset");
    for (int p = 0; p <= 8; p++) begin
      rd_check(16'(16'h10E4 + 16'h100 * p), 32'h0, "RX_BYTES_HI reset");
      rd_check(16'(16'h10E8 + 16'h100 * p), 32'h0, "TX_BYTES_HI reset");
    end
    rd_check(16'h0200, 32'h0, "FDB_CMD reset");
    rd_check(16'h0124, 32'h0, "TIME_CMD reads zero");
    for (int p = 0; p <= 8; p++) begin
      for (int i = 0; i < NUM_CNT; i += 5)
      rd_check(16'(16'h1040 + 16'h100 * p + 4 * i), 0, "counter reset");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] shadow[logic [15:0]];
    foreach (regs[i]) shadow[regs[i].addr] = regs[i].reset;

    // Every register once, then full and partial writes in random order
    foreach (regs[k]) begin
      logic [31:0] data;
      data = $urandom;
      wr(regs[k].addr, data);
      shadow[regs[k].addr] = (shadow[regs[k].addr] & ~regs[k].rw_mask) | (data & regs[k].rw_mask);
    end
    for (int n = 0; n < 3 * regs.size(); n++) begin
      int          k;
      logic [31:0] data;
      logic [ 3:0] strb;
      logic [31:0] bytes;
      k     = $urandom_range(0, regs.size() - 1);
      data  = $urandom;
      strb  = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      wr(regs[k].addr, data, strb);
      shadow[regs[k].addr] = (shadow[regs[k].addr] & ~(regs[k].rw_mask & bytes)) |
                             (data & regs[k].rw_mask & bytes);
      if ($urandom_range(3) == 0) begin
        rd_check(regs[k].addr, shadow[regs[k].addr], "read back");
      end
    end
    foreach (regs[i]) rd_check(regs[i].addr, shadow[regs[i].addr], "final read back");

    // Configuration outputs follow the registers
    for (int p = 0; p <= 8; p++) begin
      logic [15:0] b;
      b = 16'(16'h1000 + 16'h100 * p);
      check(
          port_cfg[p].rx_en == shadow[b][0] && port_cfg[p].tx_en == shadow[b][1] &&
            port_cfg[p].learn_en == shadow[b][2],
          $sformatf("port %0d ctrl out", p));
      check(port_cfg[p].max_len == shadow[b+4][10:0], $sformatf("port %0d max_len", p));
      check(port_cfg[p].pvid == shadow[b+8][11:0] && port_cfg[p].def_tc == shadow[b+8][18:16],
            $sformatf("port %0d vlan", p));
      check(port_cfg[p].ptp_tc == shadow[b+12][2:0], $sformatf("port %0d ptp_tc", p));
      check(port_cfg[p].flood_mask == shadow[b+16][8:0], $sformatf("port %0d flood", p));
      check(
          port_cfg[p].rx_phy_lat == shadow[b+20][15:0] &&
            port_cfg[p].tx_phy_lat == shadow[b+24][15:0],
          $sformatf("port %0d phy lat", p));
      check(port_cfg[p].link_delay == shadow[b+28], $sformatf("port %0d link delay", p));
    end
    for (int q = 0; q <= 64; q++) begin
      logic [31:0] v;
      v = shadow[16'(16'h0400+4*q)];
      check(qcfg[q].reserve == v[11:0] && qcfg[q].limit == v[27:16], $sformatf("qcfg %0d", q));
    end
    check(fdb_cfg.age_en == shadow[16'h0004][0], "age_en out");
    check(fdb_cfg.age_period == shadow[16'h0014], "age_period out");
    check(tc_cfg.mode.p2p == shadow[16'h0020][0] && tc_cfg.mode.two_step == shadow[16'h0020][1],
          "tc mode out");
    check(
        tc_cfg.announce == gen_act_e'(shadow[16'h0024][1:0]) &&
          tc_cfg.signaling == gen_act_e'(shadow[16'h0024][3:2]) &&
          tc_cfg.management == gen_act_e'(shadow[16'h0024][5:4]),
        "gen action out");
    check(tc_cfg.eps == shadow[16'h0028], "eps out");
    check(tc_cfg.rr_auto == shadow[16'h0020][2] && tc_cfg.gm_port == shadow[16'h0020][11:8],
          "rr_auto, gm_port out");
    check(tc_cfg.clock_id == {shadow[16'h0030], shadow[16'h002C]}, "clock_id out");
    check(tod_cfg.addend.ns == shadow[16'h0128][7:0] && tod_cfg.addend.frac == shadow[16'h012C],
          "addend out");
    check(tod_cfg.slew == shadow[16'h0130] && tod_cfg.pps_width == shadow[16'h0134], "slew, pps");
    check(tod_cfg.servo_en == 1'b0, "servo_en");
  endtask

  task automatic test_unmapped();
    logic [31:0] saved[$];
    foreach (regs[i]) begin
      logic [31:0] v;
      rd(regs[i].addr, v);
      saved.push_back(v);
    end
    for (int n = 0; n < 400; n++) begin
      logic [15:0] a;
      logic [31:0] d;
      bit          err;
      a = 16'($urandom);
      if (n < 40) a[1:0] = 2'(1 + n % 3);
      if (n >= 40 && n < 120) a = 16'($urandom_range(0, 16'h1900));
      if (mapped.exists(a) || in_window(a)) continue;
      apb(1'b1, a, $urandom, 4'hF, d, err);
      check(err == 1'b1 && last_wait == REG_WAITS, $sformatf(
            "unmapped write %h: pslverr %0d after %0d wait states", a, err, last_wait));
      apb(1'b0, a, '0, '0, d, err);
      check(err == 1'b1 && last_wait == REG_WAITS, $sformatf(
            "unmapped read %h: pslverr %0d after %0d wait states", a, err, last_wait));
    end
    foreach (regs[i]) rd_check(regs[i].addr, saved[i], "unchanged after unmapped writes");
  endtask

  task automatic test_counters();
    // The random writes before may leave CLEAR_ON_READ set
    wr(16'h0034, 32'h0);
    evt_pct = 60;
    for (int n = 0; n < 3000; n++) begin
      logic        [31:0] data;
      int                 p;
      int                 i;
      int unsigned        expect_value;
      p = $urandom_range(0, 8);
      i = $urandom_range(0, NUM_CNT - 1);
      @(negedge clk);
      // Burst of back-to-back reads under events on every counter
      if (n % 500 == 0) begin
        evt_all = 1'b1;
        for (int b = 0; b < 200; b++) begin
          apb_read_at(16'(16'h1040 + 16'h100 * p + 4 * ((i + b) % NUM_CNT)), data, expect_value, p,
                      (i + b) % NUM_CNT);
          check(data == expect_value, $sformatf(
                "burst counter p%0d = %0d, expected %0d", p, data, expect_value));
        end
        evt_all = 1'b0;
      end
      apb_read_at(16'(16'h1040 + 16'h100 * p + 4 * i), data, expect_value, p, i);
      check(data == expect_value, $sformatf(
            "counter p%0d i%0d = %0d, expected %0d", p, i, data, expect_value));
      check_bytes_hi(p, i);
      if (n % 7 == 0) begin
        int g;
        g = $urandom_range(0, NUM_GCNT - 1);
        apb_read_at(16'(16'h0300 + 4 * g), data, expect_value, -1, g);
        check(data == expect_value, $sformatf(
              "global counter %0d = %0d, expected %0d", g, data, expect_value));
      end
    end
    evt_pct = 100;
    repeat (3000) @(negedge clk);
    for (int p = 0; p <= 8; p++) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        logic [31:0] data;
        int unsigned expect_value;
        apb_read_at(16'(16'h1040 + 16'h100 * p + 4 * i), data, expect_value, p, i);
        check(data == expect_value, $sformatf(
              "saturated counter p%0d i%0d = %0d, expected %0d", p, i, data, expect_value));
      end
    end
    evt_pct = 0;
  endtask

  // Byte counters read while they pass a multiple of 65,536, with the bytes
  // of the crossing still in the pre-counter. The split read sum only
  // carries into its upper half in that window, which the monitor counts.
  int carry_reads = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.rd_dec && u_dut.u_port.is_port_cnt && u_dut.u_port.port_sel == 0 &&
        u_dut.u_port.g_cnt[0].u_cnt.read_low[16]) begin
      carry_reads++;
    end
  end

  task automatic test_counter_carry();
    evt_all = 1'b1;
    for (int n = 0; n < 3; n++) begin
      int unsigned left;
      left = 32'h1_0000 - (model_port_cnt[0][CNT_RX_BYTES] & 32'hFFFF);
      while (left > 2000) begin
        repeat (100) @(negedge clk);
        left = 32'h1_0000 - (model_port_cnt[0][CNT_RX_BYTES] & 32'hFFFF);
      end
      repeat (800) begin
        logic [31:0] data;
        int unsigned expect_value;
        apb_read_at(16'(16'h1040 + 4 * CNT_RX_BYTES), data, expect_value, 0, CNT_RX_BYTES);
        check(data == expect_value, $sformatf(
              "RX_BYTES near a carry = %0d, expected %0d", data, expect_value));
      end
    end
    evt_all = 1'b0;
    $display("counter carry: %0d reads carried into the upper half", carry_reads);
    check(carry_reads > 0, "no counter read carried into the upper half");
  endtask

  bit              clear_on_read = 1'b0;
  longint unsigned last_full;

  // Read with the model value taken in the first access cycle
  task automatic apb_read_at(input logic [15:0] addr, output logic [31:0] data,
                             output int unsigned expect_value, input int p, input int i);
    bit err;
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pstrb   = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    last_full    = (p < 0) ? 64'(model_glob_cnt[i]) : model_port_cnt[p][i];
    expect_value = 32'(last_full);
    if (clear_on_read && p < 0) clear_glob[i] = 1'b1;
    if (clear_on_read && p >= 0) clear_port[p][i] = 1'b1;
    waits = 0;
    while (!pready && waits <= REG_WAITS) begin
      @(negedge clk);
      #1;
      waits++;
    end
    check(pready && waits == REG_WAITS, $sformatf("counter read took %0d wait states", waits));
    data = prdata;
    err  = pslverr;
    check(!err, "counter read pslverr");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Clearing reads whose decode cycle meets the flush capture of their own
  // counter, where the captured sum must be dropped
  int clear_capture_reads = 0;

  for (genvar p = 0; p <= 8; p++) begin : g_clear_capture
    always @(posedge clk) begin
      if (rst_n && u_dut.u_port.g_cnt[p].u_cnt.i_clear &&
          u_dut.u_port.g_cnt[p].u_cnt.state_r == 2'd1 &&
          u_dut.u_port.g_cnt[p].u_cnt.flush_idx_r == u_dut.u_port.g_cnt[p].u_cnt.i_rd_idx) begin
        clear_capture_reads++;
      end
    end
  end

  // Every counter read twice with clear-on-read, under traffic
  task automatic test_clear_on_read();
    int nonzero = 0;
    wr(16'h0034, 32'h1);
    clear_on_read = 1'b1;
    evt_pct = 40;
    for (int n = 0; n < 4; n++) begin
      for (int p = 0; p <= 8; p++) begin
        for (int i = 0; i < NUM_CNT; i++) begin
          logic [31:0] data;
          int unsigned expect_value;
          // Random gaps keep the reads from locking to the flush sweep
          repeat ($urandom_range(0, 3)) @(negedge clk);
          apb_read_at(16'(16'h1040 + 16'h100 * p + 4 * i), data, expect_value, p, i);
          check(data == expect_value, $sformatf(
                "clearing read p%0d i%0d = %0d, expected %0d", p, i, data, expect_value));
          check_bytes_hi(p, i);
          if (n > 0 && data != 0) nonzero++;
        end
      end
      for (int g = 0; g < NUM_GCNT; g++) begin
        logic [31:0] data;
        int unsigned expect_value;
        apb_read_at(16'(16'h0300 + 4 * g), data, expect_value, -1, g);
        check(data == expect_value, $sformatf(
              "clearing read of global %0d = %0d, expected %0d", g, data, expect_value));
      end
    end
    evt_pct = 0;
    repeat (300) @(negedge clk);
    for (int i = 0; i < NUM_CNT; i++) begin
      logic [31:0] data;
      int unsigned expect_value;
      apb_read_at(16'(16'h1340 + 4 * i), data, expect_value, 3, i);
      apb_read_at(16'(16'h1340 + 4 * i), data, expect_value, 3, i);
      check(data == 0 && expect_value == 0, $sformatf("counter %0d not cleared: %0d", i, data));
    end
    check(nonzero > 0, "clearing reads never saw a count");
    $display("clear on read: %0d reads met the capture of their counter", clear_capture_reads);
    check(clear_capture_reads > 0, "no clearing read met the capture of its counter");
    clear_on_read = 1'b0;
    wr(16'h0034, 32'h0);
  endtask

  task automatic test_irq_capture();
    logic [31:0] data;
    wr(16'h0010, 32'h3);
    for (int c = 0; c < 2; c++) begin
      rx_stamp_t s;
      s         = '0;
      s.valid   = 1'b1;
      s.tod.sec = {16'($urandom), 32'($urandom)};
      s.tod.ns  = 30'($urandom_range(0, 999_999_999));
      @(negedge clk);
      capture[c] = s;
      @(negedge clk);
      capture[c] = '0;
      repeat (2) @(negedge clk);
      check(irq == 1'b1, $sformatf("irq after capture %0d", c));
      rd_check(16'(16'h0138 + 12 * c), 32'(s.tod.ns), "capture ns");
      rd_check(16'(16'h013C + 12 * c), s.tod.sec[31:0], "capture sec lo");
      rd_check(16'(16'h0140 + 12 * c), 32'(s.tod.sec[47:32]), "capture sec hi");
    end
    rd_check(16'h000C, 32'h3, "irq status both captures");

    // Clear one bit, then the other with a strobe that misses it
    wr(16'h000C, 32'h1);
    rd_check(16'h000C, 32'h2, "irq status after clearing cap0");
    wr(16'h000C, 32'h2, 4'b1110);
    rd_check(16'h000C, 32'h2, "W1C ignores a missing strobe");
    wr(16'h0010, 32'h1);
    repeat (2) @(negedge clk);
    check(irq == 1'b0, "irq masked");
    wr(16'h0010, 32'h2);
    repeat (2) @(negedge clk);
    check(irq == 1'b1, "irq enabled");
    wr(16'h000C, 32'hFFFF_FFFF);
    rd_check(16'h000C, 32'h0, "irq status cleared");
    repeat (2) @(negedge clk);
    check(irq == 1'b0, "irq cleared");
    rd(16'h000C, data);
    wr(16'h0010, 32'h0);
  endtask

  task automatic test_snapshots();
    for (int n = 0; n < 10; n++) begin
      logic [31:0] ns;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [47:0] sec_at_read;
      logic [29:0] ns_at_read;
      logic [15:0] base;
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      base    = (n % 2 == 0) ? 16'h0100 : 16'h010C;
      paddr   = base;
      @(negedge clk);
      penable = 1'b1;
      #1;
      sec_at_read = (n % 2 == 0) ? timebus.tod.sec : timebus.rc.sec;
      ns_at_read  = (n % 2 == 0) ? timebus.tod.ns : timebus.rc.ns;
      repeat (REG_WAITS) @(negedge clk);
      #1;
      check(pready, "snapshot read wait states");
      ns = prdata;
      check(ns == 32'(ns_at_read), "snapshot ns");
      @(posedge clk);
      #1;
      psel    = 1'b0;
      penable = 1'b0;
      repeat ($urandom_range(0, 20)) @(negedge clk);
      rd(base + 16'h4, lo);
      rd(base + 16'h8, hi);
      check({hi[15:0], lo} == sec_at_read && hi[31:16] == 0, $sformatf(
            "snapshot sec %h%h expected %h", hi, lo, sec_at_read));
    end
  endtask

  task automatic test_time_cmd();
    logic [47:0] sec;
    logic [29:0] ns;
    sec = {16'($urandom), 32'($urandom)};
    ns  = 30'($urandom_range(0, 999_999_999));
    wr(16'h0118, 32'(ns));
    wr(16'h011C, sec[31:0]);
    wr(16'h0120, 32'(sec[47:32]));
    cmd_seen.delete();
    wr(16'h0124, 32'h1);
    wr(16'h0124, 32'h6);
    wr(16'h0124, 32'h2);
    wr(16'h0124, 32'h7, 4'b1110);
    repeat (3) @(negedge clk);
    check(cmd_seen.size() == 3, $sformatf("time command pulses %0d", cmd_seen.size()));
    if (cmd_seen.size() == 3) begin
      check(cmd_seen[0].set && !cmd_seen[0].step && !cmd_seen[0].neg, "SET pulse");
      check(!cmd_seen[1].set && cmd_seen[1].step && cmd_seen[1].neg, "STEP NEG pulse");
      check(!cmd_seen[2].set && cmd_seen[2].step && !cmd_seen[2].neg, "STEP pulse");
      foreach (cmd_seen[k]) check(cmd_seen[k].sec == sec && cmd_seen[k].ns == ns, "command value");
    end
  endtask

  task automatic test_tsf();
    int popped = 0;
    ts_pct = 3;
    for (int n = 0; n < 1500; n++) begin
      logic [31:0] st;
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] ns;
      host_ts_t    head;
      if (n == 700) ts_pct = 30;
      if (n == 900) ts_pct = 3;
      apb_tsf_status(st);
      if (st[4:0] != 0 && model_tsf.size() != 0) begin
        head = model_tsf[0];
        rd(16'h0184, info);
        rd(16'h0188, lo);
        rd(16'h018C, hi);
        // Entries only leave on a pop, so the head is still the one read
        check(info == {16'b0, head.tag, 4'b0, head.port}, $sformatf("tsf info %h", info));
        check(lo == head.sec[31:0] && hi == 32'(head.sec[47:32]), "tsf sec");
        rd(16'h0190, ns);
        check(ns == 32'(head.ns), "tsf ns");
        popped++;
      end
    end
    ts_pct = 0;
    $display("tsf: popped %0d, lost %0d", popped, ts_lost);
    check(ts_lost > 0, "overflow never reached");
  endtask

  // Status as the model holds it in the first access cycle
  task automatic apb_tsf_status(output logic [31:0] st);
    int entries;
    bit ovf;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'h0180;
    @(negedge clk);
    penable = 1'b1;
    #1;
    entries = model_tsf.size();
    ovf     = model_ovf;
    repeat (REG_WAITS) @(negedge clk);
    #1;
    check(pready, "tsf status wait states");
    st = prdata;
    check(st[4:0] == 5'(entries) && st[8] == ovf && st[31:9] == 0 && st[7:5] == 0, $sformatf(
          "tsf status %h, model %0d entries ovf %0d", st, entries, ovf));
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_fdb();
    logic [31:0] data;
    logic [47:0] mac;
    logic [11:0] vid;

    // Insert, look up, delete, look up again
    for (int n = 0; n < 40; n++) begin
      logic [8:0] mask;
      logic [7:0] sh;
      mac  = {16'($urandom), 32'($urandom)};
      vid  = 12'($urandom);
      mask = 9'($urandom);
      sh   = 8'($urandom);
      if (n % 10 == 9) mac = '1;
      wr(16'h0204, mac[31:0]);
      wr(16'h0208, {4'b0, vid, mac[47:32]});
      wr(16'h020C, {sh, 4'b0, 1'b0, 1'b1, 1'b1, 1'b1, 7'b0, mask});
      wr(16'h0200, 32'h1);
      check(seen_req.write && seen_req.addr[2:0] == 3'd1, "insert request");
      check(
          seen_req.wdata[47:0] == mac && seen_req.wdata[59:48] == vid &&
            seen_req.wdata[68:60] == mask && seen_req.wdata[69] && seen_req.wdata[71] &&
            seen_req.wdata[79:72] == sh,
          "insert request data");
      rd_check(16'h0200, {(n % 10 == 9), 1'b0, 27'b0, 3'd1}, "insert status");

      wr(16'h020C, 32'h0);
      wr(16'h0200, 32'h2);
      check(!seen_req.write && seen_req.addr[2:0] == 3'd2, "lookup request");
      if (n % 10 == 9) begin
        rd_check(16'h0200, {2'b00, 27'b0, 3'd2}, "lookup miss status");
        // AGE is read-only and keeps the last value returned
        rd_check(16'h020C, 32'h0020_0000, "lookup miss leaves data");
      end else begin
        rd_check(16'h0200, {2'b01, 27'b0, 3'd2}, "lookup found status");
        rd_check(16'h020C, {sh, 2'b00, 2'b10, 1'b0, 1'b1, 1'b1, 1'b1, 7'b0, mask}, "lookup data");
        rd_check(16'h0204, mac[31:0], "lookup mac lo");
        rd_check(16'h0208, {4'b0, vid, mac[47:32]}, "lookup mac hi");
        wr(16'h0200, 32'h3);
        check(seen_req.write && seen_req.addr[2:0] == 3'd3, "delete request");
        rd_check(16'h0200, {2'b01, 27'b0, 3'd3}, "delete status");
        wr(16'h0200, 32'h2);
        rd_check(16'h0200, {2'b00, 27'b0, 3'd2}, "lookup after delete");
      end
    end

    // Read by index
    wr(16'h0210, 32'hABC);
    wr(16'h0200, 32'h4);
    check(seen_req.addr == 16'hABC4, "read by index address");
    rd_check(16'h0204, 32'hEF01_2ABC, "index read mac lo");
    rd_check(16'h0208, {4'b0, 12'h5A5, 16'hABCD}, "index read mac hi");
    rd_check(16'h020C, {8'h00, 2'b00, 2'b01, 1'b0, 1'b0, 1'b1, 1'b0, 7'b0, 9'h101},
             "index read data");

    // Invalid OP and a missing strobe complete like a register
    wr(16'h0200, 32'h5);
    check(last_wait == REG_WAITS, "invalid op waits");
    rd_check(16'h0200, {2'b10, 27'b0, 3'd5}, "invalid op fails");
    wr(16'h0200, 32'h1, 4'b1110);
    check(last_wait == REG_WAITS, "op without strobe waits");

    // Wait states follow the table, the request leaving after the decode
    fdb_delay_max = 60;
    for (int n = 0; n < 10; n++) begin
      wr(16'h0200, 32'h2);
      check(last_wait >= REG_WAITS + 1, $sformatf("command took %0d wait states", last_wait));
    end
    fdb_delay_max = 20;
  endtask

  task automatic test_cmd_before_init();
    int t0;
    t0 = cycle;
    fork
      begin
        repeat (30) @(negedge clk);
        core_ready = 1'b1;
      end
    join_none
    wr(16'h0200, 32'h2);
    check(cycle - t0 >= 30, "table command before INIT_DONE completed early");
    rd_check(16'h0008, 32'h1, "STATUS.INIT_DONE");
  endtask

  task automatic test_windows();
    logic [31:0] shadow[NUM_WIN][logic [11:0]];
    for (int n = 0; n < 600; n++) begin
      int          w;
      logic [11:0] offset;
      logic [31:0] data;
      logic [31:0] rdata;
      logic [ 3:0] strb;
      bit          write;
      bit          err;
      int          delay;
      w = $urandom_range(0, NUM_WIN - 1);
      offset = (n % 9 == 8) ? 12'(12'h800 + 4 * $urandom_range(0, 511)) :
          12'(4 * $urandom_range(0, 15));
      write = $urandom_range(1);
      data = $urandom;
      strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      delay = (n % 13 == 0) ? WIN_ANSWER - 1 : $urandom_range(0, 6);
      win_delay_fix = delay;
      apb(write, 16'(16'h2000 + 16'h1000 * w + 16'(offset)), data, strb, rdata, err);
      check(win_last_idx == w && win_last.addr == offset && win_last.write == write, $sformatf(
            "window %0d request %h", w, offset));
      if (write) begin
        check(win_last.wdata == data && win_last.strb == strb, "window write data");
      end else begin
        check(win_last.strb == 4'b0, "window read strobe");
      end
      check(last_wait == delay + WIN_WAITS, $sformatf(
            "window answer after %0d cycles took %0d wait states", delay, last_wait));
      check(err == (offset >= 12'h800), $sformatf("window %0d error %0d at %h", w, err, offset));
      if (!write) begin
        logic [31:0] expect_value;
        expect_value = (offset >= 12'h800) ? 32'h0 :
            shadow[w].exists(offset) ? shadow[w][offset] : {4'(w), 16'hC0DE, offset};
        check(rdata === expect_value, $sformatf(
              "window %0d read %h = %h, expected %h", w, offset, rdata, expect_value));
      end else if (offset < 12'h800) begin
        logic [31:0] v;
        v = shadow[w].exists(offset) ? shadow[w][offset] : {4'(w), 16'hC0DE, offset};
        for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
        shadow[w][offset] = v;
      end
    end

    // A silent unit times out with PSLVERR, and the next access is normal
    win_silent = 1'b1;
    for (int w = 0; w < NUM_WIN; w++) begin
      logic [31:0] data;
      bit          err;
      apb(w % 2 == 0, 16'(16'h2000 + 16'h1000 * w + 16'h10), 32'hFFFF_FFFF, 4'hF, data, err);
      check(err && last_wait == WIN_ANSWER + WIN_WAITS - 1, $sformatf(
            "silent window %0d: err %0d after %0d wait states", w, err, last_wait));
      check(data == 32'h0, "silent window read data");
    end
    win_silent    = 1'b0;
    win_delay_fix = -1;
    rd_check(16'h0000, 32'h5A54_0001, "register after a window time-out");
  endtask

  task automatic test_unit_irq();
    for (int w = 0; w < NUM_WIN; w++) begin
      unit_irq = NUM_WIN'(1 << w);
      rd_check(16'h000C, 32'(1 << (8 + w)), "unit irq status");
      wr(16'h000C, 32'hFFFF_FFFF);
      rd_check(16'h000C, 32'(1 << (8 + w)), "unit irq is a level");
      repeat (2) @(negedge clk);
      check(irq == 1'b0, "unit irq masked");
      wr(16'h0010, 32'(1 << (8 + w)));
      repeat (2) @(negedge clk);
      check(irq == 1'b1, $sformatf("unit irq %0d enabled", w));
      unit_irq = '0;
      repeat (2) @(negedge clk);
      check(irq == 1'b0, $sformatf("unit irq %0d released", w));
    end
    wr(16'h0010, 32'h0);
  endtask

  // An access held in its access phase through reset completes once the
  // reset ends, and never while it lasts
  task automatic test_apb_in_reset();
    logic [31:0] data;
    int          waited;
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h0000;
    pstrb = '0;
    @(negedge clk);
    penable = 1'b1;
    repeat (6) begin
      @(negedge clk);
      check(!pready, "PREADY high during reset");
    end
    rst_n  = 1'b1;
    waited = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(waited == REG_WAITS + 1 && prdata == 32'h5A54_0001 && !pslverr, $sformatf(
          "held read after reset: %0d cycles, data %h", waited, prdata));
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    core_ready = 1'b1;

    // Setup phase in cycle 0, the first edge that samples the reset high
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 16'h0014;
    pwdata = 32'h0000_1234;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    #1;
    while (!pready && waited <= REG_WAITS) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(pready && !pslverr && waited == REG_WAITS, $sformatf(
          "write in cycle 0 after reset: %0d wait states, pslverr %0d", waited, pslverr));
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(16'h0014, 32'h0000_1234, "write in cycle 0 after reset");
    wr(16'h0014, 32'h3B9A_CA00);
  endtask


  // ===========================================================================
  // 64-bit byte counters
  // ===========================================================================

  // The upper word latched by the read just done, against the model value
  // of that read
  task automatic check_bytes_hi(input int p, input int i);
    logic [31:0] expect_hi;
    if (i != CNT_RX_BYTES && i != CNT_TX_BYTES) return;
    expect_hi = last_full[63:32];
    rd_check(16'(16'h1000 + 16'h100 * p + A_RX_BYTES_HI + 4 * (i - CNT_RX_BYTES)), expect_hi,
             $sformatf("byte counter %0d upper word, port %0d", i, p));
  endtask

  // Puts a byte counter of port 2 at a chosen value with the traffic
  // stopped. The bank is written through the hierarchy, once the sweeps have
  // flushed the pre-counters.
  task automatic preset_bytes(input int i, input longint unsigned value);
    repeat (400) @(negedge clk);
    while (u_dut.u_port.g_cnt[2].u_cnt.flush_idx_r == 6'(i)) @(negedge clk);
    check(u_dut.u_port.g_cnt[2].u_cnt.pre_r[i] == '0, "pre-counter flushed before a preset");
    u_dut.u_port.g_cnt[2].u_cnt.bank_r[i] = value[31:0];
    u_dut.u_port.g_cnt[2].u_cnt.top_r[i-CNT_RX_BYTES] = value[63:32];
    u_dut.u_port.g_cnt[2].u_cnt.written_r[i] = 1'b1;
    model_port_cnt[2][i] = value;
  endtask

  // Reads whose split sum carries from bit 31 into the upper word
  int top_carry_reads = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.rd_dec && u_dut.u_port.is_port_cnt && u_dut.u_port.port_sel == 2 &&
        u_dut.u_port.g_cnt[2].u_cnt.read_low[16] &&
        u_dut.u_port.g_cnt[2].u_cnt.read_base[31:16] == 16'hFFFF) begin
      top_carry_reads++;
    end
  end

  // Both byte counters of port 2 taken across a carry into bit 32, three
  // times, with reads back to back around it
  task automatic test_bytes_carry();
    logic [31:0] data;
    int unsigned expect_value;
    wr(16'h0034, 32'h0);
    for (int n = 0; n < 3; n++) begin
      preset_bytes(CNT_RX_BYTES, {32'(7 + 3 * n), 32'hFFFF_F800});
      preset_bytes(CNT_TX_BYTES, {32'(n), 32'hFFFF_FC00});
      evt_all = 1'b1;
      repeat (800) begin
        for (int i = CNT_RX_BYTES; i <= CNT_TX_BYTES; i++) begin
          apb_read_at(16'(16'h1240 + 4 * i), data, expect_value, 2, i);
          check(data == expect_value, $sformatf(
                "byte counter %0d near bit 32 = %h, expected %h", i, data, expect_value));
          check_bytes_hi(2, i);
        end
      end
      evt_all = 1'b0;
      check(model_port_cnt[2][CNT_RX_BYTES] > {32'(8 + 3 * n), 32'h0000_1000},
            "RX_BYTES did not pass bit 32");
      check(model_port_cnt[2][CNT_TX_BYTES] > {32'(n + 1), 32'h0000_1000},
            "TX_BYTES did not pass bit 32");
    end
    $display("byte counters: %0d reads carried into the upper word", top_carry_reads);
    check(top_carry_reads > 0, "no byte counter read carried into bit 32");

    // A clearing read returns the whole value and restarts all 64 bits
    repeat (400) @(negedge clk);
    wr(16'h0034, 32'h1);
    clear_on_read = 1'b1;
    apb_read_at(16'(16'h1240 + 4 * CNT_RX_BYTES), data, expect_value, 2, CNT_RX_BYTES);
    check(data == expect_value && last_full[63:32] == 32'd14, $sformatf(
          "clearing read of RX_BYTES = %h, expected %h", data, expect_value));
    check_bytes_hi(2, CNT_RX_BYTES);
    @(posedge clk);
    #1;
    inj_len_evt[2].rx_valid = 1'b1;
    inj_len_evt[2].rx_len   = LEN_W'(1500);
    repeat (400) @(negedge clk);
    apb_read_at(16'(16'h1240 + 4 * CNT_RX_BYTES), data, expect_value, 2, CNT_RX_BYTES);
    check(data == 32'd1500 && last_full == 64'd1500, $sformatf(
          "RX_BYTES after a clearing read = %0d, expected 1500", data));
    check_bytes_hi(2, CNT_RX_BYTES);
    rd_check(16'h12E4, 32'h0, "RX_BYTES upper word after a clearing read");
    clear_on_read = 1'b0;
    wr(16'h0034, 32'h0);
  endtask

  // ===========================================================================
  // Transmit counters of a truncated frame
  // ===========================================================================

  // A frame cut at queueMaxSDU is counted by TX_FRAME, TX_TRUNC, TX_BAD_FCS,
  // its TX_CLASS and TX_BYTES with the bytes sent, as the egress units
  // report it. The deltas are the counting rule of the port counter table.
  task automatic test_tx_truncated();
    localparam int PORT = 5;
    localparam int TC = 6;
    localparam int SENT = 300;
    int          idx[5];
    logic [31:0] start[5];
    int unsigned delta[5];
    idx   = '{CNT_TX_FRAME, CNT_TX_BAD_FCS, CNT_TX_TRUNC, CNT_TX_CLASS + TC, CNT_TX_BYTES};
    delta = '{1, 1, 1, 1, SENT};
    wr(16'h0034, 32'h0);
    repeat (400) @(negedge clk);
    for (int k = 0; k < 5; k++) begin
      logic [31:0] data;
      int unsigned expect_value;
      apb_read_at(16'(16'h1040 + 16'h100 * PORT + 4 * idx[k]), data, expect_value, PORT, idx[k]);
      start[k] = data;
    end
    @(posedge clk);
    #1;
    inj_port_evt[PORT].tx_frame   = 1'b1;
    inj_port_evt[PORT].tx_bad_fcs = 1'b1;
    inj_port_evt[PORT].tx_trunc   = 1'b1;
    inj_class_evt[PORT].tx_frame[TC] = 1'b1;
    inj_len_evt[PORT].tx_valid    = 1'b1;
    inj_len_evt[PORT].tx_len      = LEN_W'(SENT);
    repeat (400) @(negedge clk);
    for (int k = 0; k < 5; k++) begin
      logic [31:0] data;
      int unsigned expect_value;
      apb_read_at(16'(16'h1040 + 16'h100 * PORT + 4 * idx[k]), data, expect_value, PORT, idx[k]);
      check(data == start[k] + delta[k], $sformatf(
            "truncated frame: counter %0d went from %0d to %0d, expected +%0d", idx[k], start[k],
            data, delta[k]));
    end
  endtask

  // ===========================================================================
  // Buffer occupancy
  // ===========================================================================

  bit          buf_random = 1'b0;
  logic [11:0] buf_low_model = 12'h800;
  logic [11:0] buf_free_seen;
  logic [11:0] buf_low_seen;
  bit          buf_first_q = 1'b0;

  always @(negedge clk) begin
    if (buf_random) begin
      qm_stat.free <= 12'($urandom_range(0, 2048));
    end
  end

  // The low mark of the specification: the lowest free count of the cycles
  // before the decode cycle, restarted from the free count of the decode
  // cycle of every BUF_LOW read
  always @(posedge clk) begin
    bit first_access;
    first_access = psel && penable && !buf_first_q;
    buf_first_q  = penable;
    if (!rst_n) begin
      buf_low_model = 12'h800;
    end else if (first_access && !pwrite && paddr == A_BUF_LOW) begin
      buf_low_seen  = buf_low_model;
      buf_low_model = qm_stat.free;
    end else begin
      if (first_access && !pwrite && paddr == A_BUF_FREE) buf_free_seen = qm_stat.free;
      if (qm_stat.free < buf_low_model) buf_low_model = qm_stat.free;
    end
  end

  task automatic test_buffer();
    logic [31:0] data;

    // Queue depths, each a value of its own
    for (int q = 0; q <= 64; q++) qm_stat.depth[q] = 13'($urandom);
    for (int q = 0; q <= 64; q++) begin
      rd_check(16'(16'h0600 + 4 * q), 32'(qm_stat.depth[q]), $sformatf("QDEPTH[%0d]", q));
    end
    qm_stat.depth[64] = 13'h1FFF;
    rd_check(16'h0700, 32'h0000_1FFF, "QDEPTH[64] all ones");
    rd_check(16'h0704, 32'h0, "address past QDEPTH[64]");

    // Free count and low mark under a changing count
    buf_random = 1'b1;
    for (int n = 0; n < 200; n++) begin
      rd(A_BUF_FREE, data);
      check(data == 32'(buf_free_seen), $sformatf(
            "BUF_FREE = %h, expected %h", data, buf_free_seen));
      repeat ($urandom_range(0, 6)) @(negedge clk);
      rd(A_BUF_LOW, data);
      check(data == 32'(buf_low_seen), $sformatf("BUF_LOW = %h, expected %h", data, buf_low_seen));
    end
    buf_random = 1'b0;

    // A dip of one cycle is held until the next read
    @(negedge clk);
    qm_stat.free = 12'd1500;
    rd(A_BUF_LOW, data);
    @(negedge clk);
    qm_stat.free = 12'd37;
    @(negedge clk);
    qm_stat.free = 12'd1500;
    repeat (5) @(negedge clk);
    rd_check(A_BUF_LOW, 32'd37, "BUF_LOW after a dip of one cycle");
    rd_check(A_BUF_LOW, 32'd1500, "BUF_LOW restarted by the read");
    rd_check(A_BUF_FREE, 32'd1500, "BUF_FREE");
    qm_stat.free = 12'h800;
    for (int q = 0; q <= 64; q++) qm_stat.depth[q] = '0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    logic [31:0] data;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_table();
    qm_stat      = '0;
    qm_stat.free = 12'h800;
    check($bits(port_evt_t) == NUM_PEVT, "port event record against the counter table");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Register read in the first cycle after reset
    rd_check(16'h0000, 32'h5A54_0001, "first access after reset");
    test_reset_values();
    test_cmd_before_init();
    test_read_write();
    test_unmapped();
    test_irq_capture();
    test_snapshots();
    test_time_cmd();
    test_fdb();
    test_windows();
    test_unit_irq();
    test_tsf();
    test_counters();
    test_counter_carry();
    test_clear_on_read();
    test_bytes_carry();
    test_tx_truncated();
    test_buffer();
    test_apb_in_reset();

    // Reset in mid-traffic clears everything
    evt_pct = 50;
    ts_pct  = 10;
    repeat (50) @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    evt_pct = 0;
    ts_pct  = 0;
    rst_n   = 1'b1;
    rd_check(16'h1040, 32'h0, "counter after reset");
    rd_check(16'h0004, 32'h0, "CTRL after reset");
    rd_check(16'h0180, 32'h0, "TSF after reset");
    rd(16'h0000, data);

    $display("tb_zt_csr: %0d registers, %0d table commands, %0d window requests, errors %0d",
             regs.size(), seen_reqs, win_reqs, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
