// =============================================================================
// tb_pdly.sv : unit testbench of the peer-delay unit
// =============================================================================

`timescale 1ns / 1ps

module tb_pdly;

  import zt_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real    CYCLE_NS   = 16.0;
  localparam real    SUB        = 65536.0;
  localparam real    EPS_UNIT   = 2.0 ** (-41);
  localparam longint SEC_NF     = 64'd4_294_967_296_000_000_000;
  localparam longint WATCHDOG   = 5_000_000;
  localparam logic [63:0] CLOCK_ID = 64'h0A0B_0CFF_FE0D_0E0F;
  localparam logic [47:0] SRC_MAC  = 48'h02_11_22_33_44_55;
  localparam logic [79:0] PEER_ID  = 80'h0011_22FF_FE33_4455_0001;

  // Register offsets of the window
  localparam logic [11:0] R_CTRL       = 12'h000;
  localparam logic [11:0] R_MAC_LO     = 12'h004;
  localparam logic [11:0] R_MAC_HI     = 12'h008;
  localparam logic [11:0] R_RR_WINDOW  = 12'h00C;
  localparam logic [11:0] R_EPS_MEAS   = 12'h010;
  localparam logic [11:0] R_RR_STATUS  = 12'h014;
  localparam logic [11:0] R_IRQ_STATUS = 12'h018;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h01C;

  function automatic logic [11:0] port_reg(input int p, input int off);
    return 12'(12'h100 + 32 * p + off);
  endfunction

  localparam int P_CTRL = 'h00, P_INTERVAL = 'h04, P_TIMEOUT = 'h08, P_MLD = 'h0C;
  localparam int P_NRR = 'h10, P_STATUS = 'h14, P_DELAY = 'h18;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  // ===========================================================================
  // Clock, reset and time bus
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #8 clk = ~clk;

  // RC as seconds and ns x 2^32, ToD a fixed 100 s ahead
  longint unsigned rc_sec;
  longint unsigned rc_nf;
  longint unsigned addend_nf = 64'd16 << 32;
  longint unsigned rr_acc;
  longint unsigned rc0_sec = 3;
  longint unsigned rc0_nf = 64'd999_800_000 << 32;
  timebus_t        timebus;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rc_sec <= rc0_sec;
      rc_nf  <= rc0_nf;
      rr_acc <= 64'h0000_1234_0000_0000;
      cycle  <= 0;
    end else begin
      if (rc_nf + addend_nf >= SEC_NF) begin
        rc_nf  <= rc_nf + addend_nf - SEC_NF;
        rc_sec <= rc_sec + 1;
      end else begin
        rc_nf <= rc_nf + addend_nf;
      end
      rr_acc <= (rr_acc + 5) & 64'hFFFF_FFFF_FFFF;
    end
  end

  always_comb begin
    timebus             = '0;
    timebus.rc.sec      = rc_sec[SEC_W-1:0];
    timebus.rc.ns       = rc_nf[61:32];
    timebus.rc.frac     = rc_nf[31:0];
    timebus.tod.sec     = rc_sec[SEC_W-1:0] + 100;
    timebus.tod.ns      = rc_nf[61:32];
    timebus.tod.frac    = rc_nf[31:0];
    timebus.rr_acc      = rr_acc[RR_ACC_W-1:0];
    timebus.addend.ns   = addend_nf[39:32];
    timebus.addend.frac = addend_nf[31:0];
  end

  // True time of the bus value in a cycle, with the addend at 16 ns, is 16
  // ns per cycle from the reset start value of the RC
  function automatic stamp_t rc_at(input real t);
    real    total;
    real    sec;
    real    ns;
    stamp_t s;
    total = real'(rc0_sec) * 1.0e9 + real'(rc0_nf >> 32) + t;
    sec   = $floor(total / 1.0e9);
    ns    = total - sec * 1.0e9;
    s.sec = SEC_W'(longint'(sec));
    s.ns  = NS_W'(longint'($floor(ns)));
    s.sub = SUB_W'(longint'($floor((ns - $floor(ns)) * SUB)));
    return s;
  endfunction

  // Stamp as ns from the reset start of the RC, across seconds
  function automatic real stamp_ns(input stamp_t s);
    return (real'(s.sec) - real'(rc0_sec)) * 1.0e9 + real'(s.ns) - real'(rc0_nf >> 32) +
           real'(s.sub) / SUB;
  endfunction

  // ===========================================================================
  // Device
  // ===========================================================================

  port_cfg_t  [NUM_BPORTS-1:0]      port_cfg;
  tc_cfg_t                          tc_cfg;
  ptp_rec_t   [NUM_PORTS-1:0]       ptp_rec;
  qhead_t     [NUM_PORTS-1:0]       local_head;
  eg_word_t   [NUM_PORTS-1:0]       local_word;
  desc_t      [NUM_PORTS-1:0]       local_desc;
  logic       [NUM_PORTS-1:0]       local_ready;
  tx_stamp_t  [NUM_PORTS-1:0]       local_stamp;
  dreq_cmd_t                        dreq;
  dreq_sent_t                       dreq_sent;
  logic       [NUM_PORTS-1:0][31:0] link_delay;
  logic       [EPS_W-1:0]           eps;
  reg_req_t                         reg_req;
  reg_rsp_t                         reg_rsp;
  logic                             irq;
  port_evt_t  [NUM_PORTS-1:0]       evt;
  glob_evt_t                        glob_evt;

  zt_pdly u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_timebus     (timebus),
    .i_port_cfg    (port_cfg),
    .i_tc_cfg      (tc_cfg),
    .i_ptp_rec     (ptp_rec),
    .o_local_head  (local_head),
    .o_local_word  (local_word),
    .o_local_desc  (local_desc),
    .i_local_ready (local_ready),
    .i_local_stamp (local_stamp),
    .i_dreq        (dreq),
    .o_dreq_sent   (dreq_sent),
    .o_link_delay  (link_delay),
    .o_eps         (eps),
    .i_reg_req     (reg_req),
    .o_reg_rsp     (reg_rsp),
    .o_irq         (irq),
    .o_evt         (evt),
    .o_glob_evt    (glob_evt)
  );

  // ===========================================================================
  // Register access
  // ===========================================================================

  semaphore reg_lock = new(1);

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    reg_lock.get(1);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data, strb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.ready) @(negedge clk);
    if (reg_rsp.err) fail($sformatf("write of 0x%03h answered with an error", addr));
    reg_lock.put(1);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    reg_lock.get(1);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0, strb: 4'h0};
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.ready) @(negedge clk);
    data = reg_rsp.rdata;
    if (reg_rsp.err) fail($sformatf("read of 0x%03h answered with an error", addr));
    reg_lock.put(1);
  endtask

  task automatic reg_probe(input logic [11:0] addr, input bit write, output bit err);
    reg_lock.get(1);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: '1, strb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.ready) @(negedge clk);
    err = reg_rsp.err;
    reg_lock.put(1);
  endtask

  // ===========================================================================
  // Records into the unit
  // ===========================================================================

  typedef struct {
    longint   due;
    ptp_rec_t rec;
  } timed_rec_t;

  timed_rec_t rec_q[NUM_PORTS][$];

  task automatic post_rec(input int p, input longint due, input ptp_rec_t rec);
    rec.valid       = 1'b1;
    rec.port        = PORT_W'(p);
    rec.stamp.valid = 1'b1;
    rec_q[p].push_back('{due: due, rec: rec});
  endtask

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ptp_rec[p] = '0;
      if (!rst_n) begin
        rec_q[p].delete();
      end else begin
        foreach (rec_q[p][i]) begin
          if (rec_q[p][i].due <= cycle) begin
            ptp_rec[p] = rec_q[p][i].rec;
            rec_q[p].delete(i);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Egress lane model
  // ===========================================================================

  typedef struct {
    byte unsigned data[$];
    desc_t        desc;
    stamp_t       rc;
    stamp_t       tod;
    real          t;
    int           head_len;
  } frame_t;

  frame_t    sent_q[NUM_PORTS][$];
  int        n_sent[NUM_PORTS];
  int        stall[NUM_PORTS];
  int        drop_stamp[NUM_PORTS];
  int        ready_pct = 70;

  for (genvar gp = 0; gp < NUM_PORTS; gp++) begin : g_lane
    int       state = 0;
    int       wait_n = 0;
    int       stamp_n = -1;
    int       ended = 0;
    int       stamped = 0;
    int       lost = 0;
    frame_t   cur;

    always @(negedge clk) begin
      local_ready[gp] = 1'b0;
      local_stamp[gp] = '0;
      if (!rst_n) begin
        state   = 0;
        stamp_n = -1;
      end else begin
        // Stamp of the SFD some cycles after the first word
        if (stamp_n == 0) begin
          stamp_n = -1;
          if (drop_stamp[gp] > 0) begin
            drop_stamp[gp]--;
            lost = 1;
          end else begin
            // A transmit latency with a fraction of a nanosecond moves the
            // stamp off the cycle grid
            cur.t                 = real'(cycle) * CYCLE_NS +
                                    real'($urandom_range(0, 65535)) / SUB;
            local_stamp[gp].valid = 1'b1;
            local_stamp[gp].rc    = rc_at(cur.t);
            local_stamp[gp].tod   = local_stamp[gp].rc;
            local_stamp[gp].tod.sec = local_stamp[gp].rc.sec + 100;
            cur.rc  = local_stamp[gp].rc;
            cur.tod = local_stamp[gp].tod;
            stamped = 1;
          end
        end else if (stamp_n > 0) begin
          stamp_n--;
        end
        case (state)
          0: begin
            if (local_head[gp].valid && stall[gp] == 0) begin
              if (!local_head[gp].len_known) fail("local head without a known length");
              cur.head_len = int'(local_head[gp].len);
              wait_n       = $urandom_range(1, 6);
              state        = 1;
            end
          end
          1: begin
            if (wait_n > 0) wait_n--;
            else state = 2;
          end
          default: begin
            local_ready[gp] = ($urandom_range(0, 99) < ready_pct);
          end
        endcase
      end
    end

    always @(posedge clk) begin
      if (rst_n && local_ready[gp] && local_word[gp].valid) begin
        if (local_word[gp].sof) begin
          cur.data.delete();
          cur.desc = local_desc[gp];
          stamp_n  = $urandom_range(2, 24);
          ended    = 0;
          stamped  = 0;
          lost     = 0;
        end else if (cur.data.size() == 0) begin
          fail($sformatf("port %0d word without a start of frame", gp));
        end
        if (!local_word[gp].eof && local_word[gp].nbytes != 5'd16) begin
          fail("short word before the end of frame");
        end
        for (int b = 0; b < int'(local_word[gp].nbytes); b++) begin
          cur.data.push_back(local_word[gp].data[8*b+:8]);
        end
        if (local_word[gp].eof) begin
          ended = 1;
          state = 0;
        end
      end
      if (rst_n && ended && (stamped || lost)) begin
        if (cur.data.size() != cur.head_len) begin
          fail($sformatf("port %0d frame of %0d bytes, head said %0d", gp, cur.data.size(),
                         cur.head_len));
        end
        if (!stamped) cur.t = -1.0;
        sent_q[gp].push_back(cur);
        n_sent[gp]++;
        ended   = 0;
        stamped = 0;
      end
    end
  end

  // ===========================================================================
  // Frame fields
  // ===========================================================================

  function automatic longint unsigned field(input frame_t f, input int off, input int len);
    longint unsigned v = 0;
    for (int k = 0; k < len; k++) v = (v << 8) | longint'(f.data[off+k]);
    return v;
  endfunction

  function automatic logic [79:0] field80(input frame_t f, input int off);
    logic [79:0] v = '0;
    for (int k = 0; k < 10; k++) v = {v[71:0], f.data[off+k]};
    return v;
  endfunction

  // Common checks of a local frame, msg is the expected messageType
  task automatic check_common(input frame_t f, input int p, input int msg);
    int len;
    len = (msg == 1) ? 64 : 72;
    checks++;
    if (f.data.size() != len) begin
      fail($sformatf("port %0d message %0d of %0d bytes", p, msg, f.data.size()));
      return;
    end
    if (field(f, 0, 6) != ((msg == 1) ? 64'h011B_1900_0000 : 64'h0180_C200_000E))
      fail("destination address");
    if (field(f, 6, 6) != SRC_MAC) fail("source address");
    if (field(f, 12, 2) != 16'h88F7) fail("EtherType");
    if (f.data[14] != 8'(msg)) fail($sformatf("messageType %0h", f.data[14]));
    if (f.data[15] != 8'h02) fail("versionPTP");
    if (field(f, 16, 2) != ((msg == 1) ? 44 : 54)) fail("messageLength");
    if (field(f, 34, 8) != CLOCK_ID) fail("clockIdentity");
    if (field(f, 42, 2) != p + 1) fail("portNumber");
    if (f.data[46] != ((msg == 1) ? 8'd1 : 8'd5)) fail("controlField");
    if (f.desc.in_port != PORT_W'(p)) fail("descriptor port");
    if (msg == 1 && (f.data[58] != 0 || f.data[59] != 0)) fail("Delay_Req padding");
  endtask

  // ===========================================================================
  // Event counters
  // ===========================================================================

  int n_exchange[NUM_PORTS];
  int n_discard[NUM_PORTS];
  int n_rr_update;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        n_exchange[p] += int'(evt[p].pdly_exchange);
        n_discard[p]  += int'(evt[p].pdly_discard);
        if (evt[p][$bits(port_evt_t)-1:2] != '0) fail("event outside the peer-delay fields");
      end
      n_rr_update += int'(glob_evt.rr_update);
      if ({glob_evt.learn_refused, glob_evt.learn_new, glob_evt.age_removed,
           glob_evt.ts_set_full, glob_evt.ts_aged} != '0) begin
        fail("global event outside rr_update");
      end
    end
  end

  `include "tb_pdly_peer.svh"
  `include "tb_pdly_tests.svh"

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string phase = "all";
    void'($value$plusargs("phase=%s", phase));
    reg_req = '0;
    dreq    = '0;
    tc_cfg  = '0;
    tc_cfg.clock_id = CLOCK_ID;
    tc_cfg.gm_port  = 4'd15;
    tc_cfg.mode.p2p = 1'b1;
    port_cfg = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      port_cfg[p].link_delay = 32'h0001_0000 * (p + 1);
      port_cfg[p].ptp_tc     = 3'd7;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      stall[p]      = 0;
      drop_stamp[p] = 0;
    end
    run_all(phase);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #(WATCHDOG * 16ns);
    $display("ERROR watchdog of %0d cycles", WATCHDOG);
    $display("FAIL");
    $finish;
  end

endmodule
