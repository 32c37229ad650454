// =============================================================================
// tb_servo.sv : unit testbench of the servo with the time base
// =============================================================================

`timescale 1ns / 1ps

module tb_servo;

  import zt_pkg::*;
  import zt_servo_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void sm_config(
    int p2p,
    int filt,
    int dreq_n,
    real kp,
    real ki,
    real slew_max,
    real adj_range,
    real lock_bound,
    int lock_count,
    real limit,
    longint timeout
  );
  import "DPI-C" function void sm_reset();
  import "DPI-C" function void sm_enable(longint cycle);
  import "DPI-C" function void sm_adjust(real value);
  import "DPI-C" function void sm_rearm();
  import "DPI-C" function void sm_adjust_in_flight(real value);
  import "DPI-C" function void sm_tod_set(longint cycle);
  import "DPI-C" function void sm_set_link_delay(real amount);
  import "DPI-C" function void sm_sync(
    longint cycle,
    int seq,
    int two_step,
    longint src_hi,
    longint src_lo,
    longint corr,
    longint t1_sec,
    longint t1_ns,
    longint t2_sec,
    longint t2_ns,
    longint t2_sub,
    longint rc_ns,
    longint rc_sub
  );
  import "DPI-C" function void sm_follow_up(
    longint cycle,
    int seq,
    longint src_hi,
    longint src_lo,
    longint corr,
    longint t1_sec,
    longint t1_ns
  );
  import "DPI-C" function int sm_dreq_seq();
  import "DPI-C" function void sm_dreq_sent(
    longint cycle,
    int seq,
    longint t3_sec,
    longint t3_ns,
    longint t3_sub,
    longint tod_ns,
    longint tod_sub,
    longint rc_ns,
    longint rc_sub
  );
  import "DPI-C" function void sm_delay_resp(
    longint cycle,
    int seq,
    int own,
    longint corr,
    longint t4_sec,
    longint t4_ns
  );
  import "DPI-C" function int sm_next_update(
    longint cycle,
    output int kind,
    output real theta,
    output real slew,
    output real adj,
    output int updates
  );
  import "DPI-C" function int sm_locked();
  import "DPI-C" function real sm_delay();
  import "DPI-C" function real sm_last_theta();
  import "DPI-C" function real sm_slew();
  import "DPI-C" function real sm_adj();
  import "DPI-C" function int sm_paired_count();
  import "DPI-C" function int sm_stopped();
  import "DPI-C" function int sm_timed_out();

  // ===========================================================================
  // Clock, reset and the amount
  // ===========================================================================

  localparam int GM = 3;
  localparam int HIST = 65536;
  localparam logic [63:0] CLOCK_ID = 64'h0011_22FF_FE33_4455;
  localparam logic [79:0] GM_ID = 80'h00AA_BBFF_FECC_DDEE_0001;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  longint                        cyc = 0;

  always #8 clk = ~clk;

  timebus_t                      timebus;
  tod_cfg_t                      tod_cfg;
  tod_cmd_t                      tod_cmd;
  tc_cfg_t                       tc_cfg;
  ptp_rec_t   [NUM_PORTS-1:0]    ptp_rec;
  logic       [NUM_PORTS-1:0][31:0] link_delay;
  dreq_cmd_t                     dreq;
  dreq_sent_t                    dreq_sent;
  servo_adj_t                    servo;
  logic                          servo_en;
  reg_req_t                      reg_req;
  reg_rsp_t                      reg_rsp;
  logic                          irq;

  zt_tod u_tod (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cfg      (tod_cfg),
    .i_cmd      (tod_cmd),
    .i_eps      ('0),
    .i_servo    (servo),
    .i_capture  ('0),
    .o_capture  (),
    .o_pps      (),
    .o_timebus  (timebus)
  );

  zt_servo dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_timebus    (timebus),
    .i_tc_cfg     (tc_cfg),
    .i_ptp_rec    (ptp_rec),
    .i_link_delay (link_delay),
    .o_dreq       (dreq),
    .i_dreq_sent  (dreq_sent),
    .o_servo      (servo),
    .o_servo_en   (servo_en),
    .i_reg_req    (reg_req),
    .o_reg_rsp    (reg_rsp),
    .o_irq        (irq)
  );

  always_comb begin
    tod_cfg           = '0;
    tod_cfg.addend    = ADDEND_NOMINAL;
    tod_cfg.servo_en  = servo_en;
    tc_cfg            = '0;
    tc_cfg.gm_port    = PORT_W'(GM);
    tc_cfg.clock_id   = CLOCK_ID;
  end

  // ===========================================================================
  // Test settings
  // ===========================================================================

  string  test_name;
  int     seed;
  int     errors = 0;
  int     interval;
  real    ppm;
  real    phase_ns;
  int     path_cycles;
  bit     two_step;
  bit     p2p;
  int     dreq_n;
  int     filt;
  real    kp;
  real    ki;
  longint slew_max;
  longint adj_range;
  longint sync_timeout;
  longint offset_limit;
  int     lock_count;
  longint lock_bound;
  bit     verbose;
  bit     noise;
  bit     disturb;
  bit     align;
  int     tx_latency;
  int     wraps_seen = 0;

  function automatic real absr(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // ===========================================================================
  // Grandmaster time, 2^-32 ns
  // ===========================================================================

  logic [127:0] gm_base;
  logic [127:0] gm_inc;

  function automatic logic [127:0] gm_at(longint c);
    return gm_base + gm_inc * 128'(c);
  endfunction

  function automatic logic [127:0] tod_units(tod_t t);
    return ((128'(t.sec) * 128'(NS_PER_SEC) + 128'(t.ns)) << 32) + 128'(t.frac);
  endfunction

  // Split 2^-16 ns amount into whole ns (seconds, nanoseconds) and the rest
  function automatic void split_units(input logic [127:0] value16, output longint sec,
                                      output longint ns, output longint rest);
    logic [127:0] whole;
    whole = value16 >> 16;
    sec   = longint'(whole / 128'(NS_PER_SEC));
    ns    = longint'(whole % 128'(NS_PER_SEC));
    rest  = longint'(value16[15:0]);
  endfunction

  // ===========================================================================
  // Time bus history
  // ===========================================================================

  tod_t tod_hist[HIST];
  tod_t rc_hist[HIST];

  function automatic stamp_t stamp_of(tod_t t);
    stamp_t s;
    s.sec = t.sec;
    s.ns  = t.ns;
    s.sub = t.frac[FRAC_W-1-:SUB_W];
    return s;
  endfunction

  // Move a stamp by a few ns, as the receive stamp quantization would
  function automatic stamp_t move_stamp(stamp_t s, longint amount);
    longint whole;
    whole = longint'({s.ns, s.sub}) + amount;
    if (whole < 0) begin
      s.sec = s.sec - 1'b1;
      whole = whole + (longint'(NS_PER_SEC) <<< SUB_W);
    end else if (whole >= (longint'(NS_PER_SEC) <<< SUB_W)) begin
      s.sec = s.sec + 1'b1;
      whole = whole - (longint'(NS_PER_SEC) <<< SUB_W);
    end
    s.ns  = NS_W'(whole >>> SUB_W);
    s.sub = SUB_W'(whole);
    return s;
  endfunction

  // ===========================================================================
  // Scheduled records
  // ===========================================================================

  typedef struct {
    longint   due;
    int       port;
    ptp_rec_t rec;
    longint   stamp_cycle;
  } sched_t;

  // Records of one port are at least a minimum frame apart
  localparam longint REC_GAP = 42;

  sched_t rec_q[$];
  longint last_rec[NUM_PORTS];
  sched_t sent_q[$];

  function automatic void schedule(sched_t s, ref sched_t q[$]);
    int k;
    k = 0;
    while (k < q.size() && q[k].due <= s.due) k++;
    q.insert(k, s);
  endfunction

  // ===========================================================================
  // Grandmaster and path
  // ===========================================================================

  bit     sync_on = 1'b0;
  longint next_sync;
  int     sync_seq = 0;
  int     fu_delay;
  longint enable_cycle;
  int     model_en = 0;
  longint set_seen = -1;

  // Origin timestamp split into whole ns and corrections, as a master and
  // transparent clocks on the path would send it
  task automatic send_sync(longint c_send);
    logic [127:0] t1_units;
    longint       residence;
    longint       body_sec;
    longint       body_ns;
    longint       rest;
    longint       corr_s;
    longint       corr_f;
    longint       total;
    sched_t       s;
    sched_t       f;

    t1_units  = gm_at(c_send) >> 16;
    residence = longint'($urandom_range(0, 1 << 20)) << 10;
    split_units(t1_units - 128'(residence), body_sec, body_ns, rest);
    total  = longint'(t1_units - ((128'(body_sec) * 128'(NS_PER_SEC) + 128'(body_ns)) << 16));
    corr_s = two_step ? longint'($urandom_range(0, 1 << 30)) : total;
    corr_f = total - corr_s;

    s.due                 = c_send + path_cycles + 40 + $urandom_range(0, 60);
    s.port                = GM;
    s.stamp_cycle         = c_send + path_cycles;
    s.rec                 = '0;
    s.rec.valid           = 1'b1;
    s.rec.port            = PORT_W'(GM);
    s.rec.msg_type        = PTP_SYNC;
    s.rec.flags           = two_step ? 16'h0200 : 16'h0000;
    s.rec.corr            = corr_s;
    s.rec.src_port_id     = GM_ID;
    s.rec.seq_id          = 16'(sync_seq);
    s.rec.body_ts         = two_step ? 80'h0 : {48'(body_sec), 32'(body_ns)};
    schedule(s, rec_q);

    // A lost Follow_Up, or a Sync repeated before its Follow_Up
    if (two_step && disturb && $urandom_range(0, 4) == 0) begin
      f             = s;
      f.due         = s.due + 300;
      f.stamp_cycle = s.stamp_cycle + 200;
      f.rec.seq_id  = 16'(sync_seq + 1000);
      schedule(f, rec_q);
    end
    if (two_step && !(disturb && $urandom_range(0, 5) == 0)) begin
      f                 = s;
      f.due             = s.due + fu_delay + $urandom_range(0, 200);
      f.stamp_cycle     = -1;
      f.rec.msg_type    = PTP_FOLLOW_UP;
      f.rec.flags       = 16'h0000;
      f.rec.corr        = corr_f;
      f.rec.body_ts     = {48'(body_sec), 32'(body_ns)};
      if (disturb && $urandom_range(0, 5) == 0) begin
        f.rec.src_port_id = GM_ID ^ 80'h100;
      end
      schedule(f, rec_q);
    end

    // A Sync of another port and one of another domain
    if ($urandom_range(0, 3) == 0) begin
      f          = s;
      f.port     = (GM + 1) % NUM_PORTS;
      f.rec.port = PORT_W'(f.port);
      f.rec.body_ts = 80'h1234;
      f.rec.flags = 16'h0;
      schedule(f, rec_q);
      f          = s;
      f.due      = s.due + 45;
      f.rec.domain = 8'd7;
      f.rec.flags = 16'h0;
      f.rec.body_ts = 80'h5678;
      schedule(f, rec_q);
    end
    sync_seq++;
  endtask

  // Delay_Req leaves the port, reaches the master and is answered
  task automatic send_delay_req(longint c_req, logic [15:0] seq);
    longint       c_tx;
    logic [127:0] t4_units;
    longint       residence;
    longint       body_sec;
    longint       body_ns;
    longint       rest;
    sched_t       s;
    sched_t       r;

    c_tx      = c_req + 50 + longint'(tx_latency) + $urandom_range(0, 400);
    residence = longint'($urandom_range(0, 1 << 20)) << 8;
    t4_units  = (gm_at(c_tx + path_cycles) >> 16) + 128'(residence);
    split_units(t4_units, body_sec, body_ns, rest);

    s             = '{due: c_tx + 6, port: GM, rec: '0, stamp_cycle: c_tx};
    s.rec.seq_id  = seq;
    schedule(s, sent_q);

    r                 = '{due: c_tx + path_cycles + 500 + $urandom_range(0, 3000), port: GM,
                          rec: '0, stamp_cycle: -1};
    r.rec.valid       = 1'b1;
    r.rec.port        = PORT_W'(GM);
    r.rec.msg_type    = PTP_DELAY_RESP;
    r.rec.corr        = longint'(128'(body_sec * NS_PER_SEC + body_ns) * 65536 -
                                 (t4_units - 128'(residence)));
    r.rec.src_port_id = GM_ID;
    r.rec.seq_id      = seq;
    r.rec.body_ts     = {48'(body_sec), 32'(body_ns)};
    r.rec.req_port_id = {CLOCK_ID, 16'(GM + 1)};
    schedule(r, rec_q);

    // A Delay_Resp to another requester with the same sequenceId
    r.due = r.due - 45;
    r.rec.req_port_id = {CLOCK_ID ^ 64'h1, 16'(GM + 1)};
    r.rec.body_ts = 80'h9;
    schedule(r, rec_q);
  endtask

  // ===========================================================================
  // Record feed to the model
  // ===========================================================================

  function automatic void feed_model(ptp_rec_t rec, longint c);
    if (!model_en || rec.port != PORT_W'(GM) || rec.domain != 8'd0) return;
    case (rec.msg_type)
      PTP_SYNC: begin
        sm_sync(c, int'(rec.seq_id), int'(rec.flags[9]), longint'(rec.src_port_id[79:16]),
                longint'(rec.src_port_id[15:0]), longint'(rec.corr), longint'(rec.body_ts[79:32]),
                longint'(rec.body_ts[31:0]), longint'(rec.stamp.tod.sec),
                longint'(rec.stamp.tod.ns), longint'(rec.stamp.tod.sub), longint'(rec.stamp.rc.ns),
                longint'(rec.stamp.rc.sub));
      end
      PTP_FOLLOW_UP: begin
        sm_follow_up(c, int'(rec.seq_id), longint'(rec.src_port_id[79:16]),
                     longint'(rec.src_port_id[15:0]), longint'(rec.corr),
                     longint'(rec.body_ts[79:32]), longint'(rec.body_ts[31:0]));
      end
      PTP_DELAY_RESP: begin
        sm_delay_resp(c, int'(rec.seq_id), int'(rec.req_port_id == {CLOCK_ID, 16'(GM + 1)}),
                      longint'(rec.corr), longint'(rec.body_ts[79:32]),
                      longint'(rec.body_ts[31:0]));
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Cycle engine
  // ===========================================================================

  // Inputs are driven 1 ns after the edge and the time bus is read then, so
  // both are what the amount sample at the next edge.
  real    max_offset_ns;
  longint check_from = -1;
  longint updates_seen = 0;
  longint loop_updates = 0;
  real    worst_theta = 0;
  real    worst_slew = 0;
  real    worst_adj = 0;
  longint last_true_check = 0;
  longint last_bad = 0;
  longint check_start = 0;


  function automatic real true_offset_ns();
    logic signed [127:0] offset;
    offset = signed'(tod_units(timebus.tod)) - signed'(gm_at(cyc));
    return real'(longint'(offset >>> 16)) / 65536.0;
  endfunction

  task automatic check_update();
    int     kind;
    real    theta;
    real    slew;
    real    adj;
    int     n;
    real    rtl_adj;
    real    rtl_theta;
    real    adj_bound;
    real    slew_bound;
    if (sm_next_update(cyc, kind, theta, slew, adj, n) == 0) begin
      $display("ERROR %0d: servo update with none expected", cyc);
      errors++;
      return;
    end
    updates_seen++;
    if (verbose) begin
      $display("UPD %0d kind %0d theta %0d/%0.1f slew %0d/%0.1f adj %0d/%0.1f true %0.2f", cyc,
               kind, longint'(signed'(dut.offset_show_r)), theta, servo.slew, slew,
               longint'(servo.addend) - longint'(ADDEND_NOMINAL), adj, true_offset_ns());
    end
    rtl_adj   = real'(longint'(servo.addend) - longint'(ADDEND_NOMINAL));
    rtl_theta = real'(longint'(signed'(dut.offset_show_r)));
    adj_bound  = real'(n + 1) * (1.0 + ki / 65536.0);
    slew_bound = 1.0 + kp / 65536.0;
    if (kind == 1) begin
      loop_updates++;
      if (absr(rtl_theta - theta) > 256.0) begin
        $display("ERROR %0d: theta %0.1f expected %0.1f", cyc, rtl_theta, theta);
        errors++;
      end
      if (absr(rtl_theta - theta) > worst_theta) worst_theta = absr(rtl_theta - theta);
      if (dut.locked_r != (sm_locked() != 0)) begin
        $display("ERROR %0d: locked %0d expected %0d", cyc, dut.locked_r, sm_locked());
        errors++;
      end
    end
    if (absr(real'(servo.slew) - slew) > slew_bound) begin
      $display("ERROR %0d: slew %0d expected %0.2f (kind %0d)", cyc, servo.slew, slew, kind);
      errors++;
    end
    if (absr(rtl_adj - adj) > adj_bound) begin
      $display("ERROR %0d: adj %0.0f expected %0.2f (kind %0d, n %0d)", cyc, rtl_adj, adj, kind, n);
      errors++;
    end
    if (absr(real'(servo.slew) - slew) > worst_slew) worst_slew = absr(real'(servo.slew) - slew);
    if (absr(rtl_adj - adj) > worst_adj) worst_adj = absr(rtl_adj - adj);
  endtask

  initial begin
    ptp_rec   = '0;
    dreq_sent = '0;
    for (int p = 0; p < NUM_PORTS; p++) last_rec[p] = -1000;
    forever begin
      @(posedge clk);
      #1;
      cyc++;
      tod_hist[int'(cyc % HIST)] = timebus.tod;
      rc_hist[int'(cyc % HIST)]  = timebus.rc;
      ptp_rec   = '0;
      dreq_sent = '0;

      if (timebus.tod_set && model_en) begin
        sm_tod_set(cyc);
        set_seen = cyc;
      end

      // Grandmaster Syncs
      if (sync_on && cyc >= next_sync) begin
        send_sync(cyc);
        next_sync = next_sync + longint'(interval);
      end

      // Records due this cycle, one per port
      while (rec_q.size() > 0 && rec_q[0].due <= cyc) begin
        sched_t s;
        s = rec_q.pop_front();
        if (cyc - last_rec[s.port] < REC_GAP) begin
          s.due = last_rec[s.port] + REC_GAP;
          schedule(s, rec_q);
          continue;
        end
        last_rec[s.port] = cyc;
        if (s.stamp_cycle >= 0) begin
          s.rec.stamp.valid = 1'b1;
          s.rec.stamp.tod   = stamp_of(tod_hist[int'(s.stamp_cycle % HIST)]);
          s.rec.stamp.rc    = stamp_of(rc_hist[int'(s.stamp_cycle % HIST)]);
          if (noise) begin
            longint shift;
            shift = longint'($urandom_range(0, 8 << SUB_W)) - (4 <<< SUB_W);
            s.rec.stamp.tod = move_stamp(s.rec.stamp.tod, shift);
            s.rec.stamp.rc  = move_stamp(s.rec.stamp.rc, shift);
          end
        end
        ptp_rec[s.port] = s.rec;
        feed_model(s.rec, cyc);
      end

      // Delay_Req egress stamps
      if (sent_q.size() > 0 && sent_q[0].due <= cyc) begin
        sched_t s;
        tod_t   t3;
        s = sent_q.pop_front();
        t3 = tod_hist[int'(s.stamp_cycle % HIST)];
        dreq_sent.valid  = 1'b1;
        dreq_sent.seq_id = s.rec.seq_id;
        dreq_sent.tod    = stamp_of(t3);
        if (model_en) begin
          sm_dreq_sent(cyc, int'(s.rec.seq_id), longint'(t3.sec), longint'(t3.ns),
                       longint'(t3.frac[31:16]), longint'(timebus.tod.ns),
                       longint'(timebus.tod.frac[31:16]), longint'(timebus.rc.ns),
                       longint'(timebus.rc.frac[31:16]));
        end
      end

      // Delay_Req requests
      if (dreq.valid) begin
        if (sm_dreq_seq() != int'(dreq.seq_id)) begin
          $display("ERROR %0d: Delay_Req %0d expected %0d", cyc, dreq.seq_id, sm_dreq_seq());
          errors++;
        end
        send_delay_req(cyc, dreq.seq_id);
      end

      if (verbose && dut.u_delay.d1_valid_r) begin
        $display("PHASE %0d ms %0d q %0d d1 %0d", cyc, dut.u_delay.ms_phase_r,
                 dut.u_delay.i_q_phase, dut.u_delay.d1_phase_r);
      end

      // Exchanges whose ToD less RC crossed a second boundary
      if (dut.u_delay.d1_valid_r && (dut.u_delay.d1_phase_r >= dut.u_delay.HALF_MOD ||
                                     dut.u_delay.d1_phase_r < -dut.u_delay.HALF_MOD)) begin
        wraps_seen++;
      end

      // Updates against the model
      if (servo.valid && model_en) check_update();

      // True offset of the ToD from the grandmaster
      if (model_en && sync_on && cyc - last_true_check >= 16) begin
        real offset_ns;
        last_true_check = cyc;
        offset_ns = absr(true_offset_ns());
        if (offset_ns > 50.0) last_bad = cyc;
        if (check_from >= 0 && cyc >= check_from && offset_ns > max_offset_ns) begin
          max_offset_ns = offset_ns;
        end
      end
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    @(posedge clk);
    #2;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.strb  = 4'hF;
    @(posedge clk);
    #2;
    reg_req = '0;
    while (!reg_rsp.ready) begin
      @(posedge clk);
      #2;
    end
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b1, addr, wdata, rdata, err);
    if (err) begin
      $display("ERROR: write to 0x%03h refused", addr);
      errors++;
    end
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    logic err;
    reg_access(1'b0, addr, '0, rdata, err);
    if (err) begin
      $display("ERROR: read of 0x%03h refused", addr);
      errors++;
    end
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if ((rdata & mask) != (value & mask)) begin
      $display("ERROR %0d: %s reads 0x%08h, expected 0x%08h", cyc, what, rdata & mask,
               value & mask);
      errors++;
    end
  endtask

  task automatic wait_cycles(longint n);
    longint end_cycle;
    end_cycle = cyc + n;
    while (cyc < end_cycle) @(posedge clk);
  endtask

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================

  task automatic program_loop();
    logic [31:0] ctrl;
    reg_write(R_KP, 32'(longint'(kp)));
    reg_write(R_KI, 32'(longint'(ki)));
    reg_write(R_SLEW_MAX, 32'(slew_max));
    reg_write(R_ADDEND_RANGE, 32'(adj_range));
    reg_write(R_LOCK_BOUND, 32'(lock_bound));
    reg_write(R_LOCK_COUNT, 32'(lock_count));
    reg_write(R_OFFSET_LIMIT, 32'(offset_limit));
    reg_write(R_SYNC_TIMEOUT, 32'(sync_timeout));
    sm_config(int'(p2p), filt, dreq_n, kp, ki, real'(slew_max), real'(adj_range), real'(lock_bound),
              lock_count, real'(offset_limit), sync_timeout);
    ctrl = {8'd0, 8'd0, 8'(dreq_n), 3'd0, 3'(filt), p2p, 1'b0};
    reg_write(R_CTRL, ctrl);
  endtask

  task automatic enable_loop();
    logic [31:0] ctrl;
    ctrl = {8'd0, 8'd0, 8'(dreq_n), 3'd0, 3'(filt), p2p, 1'b1};
    sm_enable(cyc);
    model_en = 1;
    enable_cycle = cyc;
    reg_write(R_IRQ_ENABLE, 32'hF);
    reg_write(R_CTRL, ctrl);
  endtask

  // Start the grandmaster with the slave's ToD set phase_ns ahead of it
  task automatic start_grandmaster();
    logic [127:0] target;
    logic [127:0] whole;
    real          rate;
    rate    = 1.0 + ppm * 1.0e-6;
    gm_inc  = 128'(longint'(16.0 * 4294967296.0 * rate));
    // A second boundary falls 250 ns after the 20th Sync leaves
    gm_base = (128'(64'd1_798_000_001) * 128'(NS_PER_SEC) << 32)
            - gm_inc * 128'(1000 + 20 * longint'(interval)) - (128'(250) << 32);
    // Or the grandmaster starts at the sub-second phase of the RC, so the ToD
    // less RC passes through zero while the loop slews
    if (align) begin
      gm_base = ((128'(64'd1_798_000_000) * 128'(NS_PER_SEC) + 128'(timebus.rc.ns)) << 32)
              + 128'(timebus.rc.frac) + gm_inc * 128'(cyc);
    end
    gm_base = gm_base - gm_inc * 128'(cyc);
    link_delay = '0;
    link_delay[GM] = 32'((gm_inc * 128'(path_cycles)) >> 16);
    sm_set_link_delay(real'(link_delay[GM]));
    set_tod(longint'(phase_ns * 65536.0));
    wait_cycles(10);
    next_sync = cyc + 1000;
    sync_on = 1'b1;
  endtask

  // Set the ToD to the grandmaster time plus an offset in 2^-16 ns, taking the
  // set latency of the time base into account
  task automatic set_tod(longint offset16);
    logic [127:0] target;
    logic [127:0] whole;
    @(posedge clk);
    #2;
    target = gm_at(cyc + 4) + (128'(signed'(offset16)) << 16);
    whole  = target >> 32;
    tod_cmd.set = 1'b1;
    tod_cmd.sec = SEC_W'(whole / 128'(NS_PER_SEC));
    tod_cmd.ns  = NS_W'(whole % 128'(NS_PER_SEC));
    @(posedge clk);
    #2;
    tod_cmd = '0;
  endtask

  task automatic step_tod(longint ns);
    @(posedge clk);
    #2;
    tod_cmd.step = 1'b1;
    tod_cmd.neg  = ns < 0;
    tod_cmd.sec  = '0;
    tod_cmd.ns   = NS_W'(ns < 0 ? -ns : ns);
    @(posedge clk);
    #2;
    tod_cmd = '0;
  endtask

  task automatic expect_irq(int bit_index, bit value, string what);
    logic [31:0] rdata;
    reg_read(R_IRQ_STATUS, rdata);
    if (rdata[bit_index] != value) begin
      $display("ERROR %0d: IRQ_STATUS bit %0d (%s) is %0d", cyc, bit_index, what, rdata[bit_index]);
      errors++;
    end
  endtask

  // Check the true offset from this many Sync intervals after now
  task automatic begin_check(int intervals);
    check_start   = cyc;
    last_bad      = cyc;
    check_from    = cyc + longint'(intervals) * longint'(interval);
    max_offset_ns = 0.0;
  endtask

  task automatic check_lock_target(string what);
    if (max_offset_ns > 50.0) begin
      $display("ERROR: %s offset %0.2f ns in the checked window, target 50 ns", what,
               max_offset_ns);
      errors++;
    end else begin
      $display("INFO %s: worst offset %0.2f ns in the checked window", what, max_offset_ns);
      $display("INFO %s: within 50 ns for good %0.1f Sync intervals after the start", what,
               real'(last_bad - check_start) / real'(interval));
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // Read-only registers against the model, midway between two Syncs
  task automatic check_readback();
    logic [31:0] low;
    logic [31:0] high;
    real         value;
    while (cyc != next_sync - longint'(interval) / 2) @(posedge clk);
    reg_read(R_OFFSET_LO, low);
    reg_read(R_OFFSET_HI, high);
    value = real'(longint'({high, low}));
    if (absr(value - sm_last_theta()) > 256.0) begin
      $display("ERROR: OFFSET %0.1f expected %0.1f", value, sm_last_theta());
      errors++;
    end
    reg_read(R_DELAY_LO, low);
    reg_read(R_DELAY_HI, high);
    value = real'(longint'({high, low}));
    if (absr(value - (p2p ? real'(link_delay[GM]) : sm_delay())) > 256.0) begin
      $display("ERROR: DELAY %0.1f expected %0.1f", value,
               p2p ? real'(link_delay[GM]) : sm_delay());
      errors++;
    end
    reg_read(R_SLEW, low);
    if (absr(real'(int'(low)) - sm_slew()) > 1.0 + kp / 65536.0) begin
      $display("ERROR: SLEW %0d expected %0.1f", int'(low), sm_slew());
      errors++;
    end
    reg_read(R_ADJUST, low);
    if (absr(real'(int'(low)) - sm_adj()) > real'(loop_updates + 1) * (1.0 + ki / 65536.0)) begin
      $display("ERROR: ADJUST %0d expected %0.1f", int'(low), sm_adj());
      errors++;
    end
    reg_read(R_SYNC_COUNT, low);
    if (int'(low) != sm_paired_count()) begin
      $display("ERROR: SYNC_COUNT %0d expected %0d", low, sm_paired_count());
      errors++;
    end
  endtask

  // Lock from the set frequency and phase error and hold the target
  task automatic run_lock();
    start_grandmaster();
    enable_loop();
    begin_check(40);
    wait_cycles(48 * longint'(interval));
    check_lock_target(test_name);
    expect_reg(R_STATUS, 32'h1, 32'h1, "STATUS.LOCKED");
    expect_irq(0, 1'b1, "LOCK");
    check_readback();
  endtask

  // A far ToD and then one beyond the limit stop the loop, and software sets
  // the time and rearms each time
  task automatic expect_stop(string what);
    expect_reg(R_STATUS, 32'h2, 32'h2, {"STATUS.STOPPED, ", what});
    expect_irq(2, 1'b1, {"STOP, ", what});
    if (!irq) begin
      $display("ERROR: o_irq low with STOP pending (%s)", what);
      errors++;
    end
    if (dut.slew_r != 0) begin
      $display("ERROR: slew %0d while stopped (%s)", dut.slew_r, what);
      errors++;
    end
    reg_write(R_IRQ_STATUS, 32'h4);
    expect_irq(2, 1'b0, {"STOP cleared, ", what});
  endtask

  task automatic rearm_at(real offset_ns);
    set_tod(longint'(offset_ns * 65536.0));
    wait_cycles(3000);
    sm_rearm();
    reg_write(R_CMD, 32'h1);
    expect_reg(R_STATUS, 32'h2, 32'h0, "STATUS.STOPPED after rearm");
  endtask

  task automatic run_limit();
    real near_offsets[5] = '{1.5e9, -0.99e9, -2.5e9, -3.9e9, -4.5e9};
    phase_ns = -5.0e9;
    start_grandmaster();
    enable_loop();
    wait_cycles(3 * longint'(interval));
    expect_stop("ToD 5 s behind");
    // Near seconds differences of either sign, all beyond the limit
    foreach (near_offsets[k]) begin
      rearm_at(near_offsets[k]);
      wait_cycles(3 * longint'(interval));
      expect_stop($sformatf("ToD %0.2f s off", near_offsets[k] * 1.0e-9));
    end
    rearm_at(2.0e6);
    wait_cycles(3 * longint'(interval));
    expect_stop("ToD 2 ms ahead");
    rearm_at(-3000.0);
    begin_check(40);
    wait_cycles(44 * longint'(interval));
    check_lock_target("limit then rearm");
    expect_reg(R_STATUS, 32'h3, 32'h1, "STATUS.LOCKED after rearm");
  endtask

  // Sync loss holds the addend, then the loop relocks
  task automatic run_sync_loss();
    logic [31:0] held;
    start_grandmaster();
    enable_loop();
    wait_cycles(30 * longint'(interval));
    sync_on = 1'b0;
    wait_cycles(longint'(sync_timeout) + 4 * longint'(interval));
    expect_reg(R_STATUS, 32'h5, 32'h4, "STATUS.TIMED_OUT and not LOCKED");
    expect_irq(3, 1'b1, "TIMEOUT");
    expect_irq(1, 1'b1, "UNLOCK");
    if (dut.slew_r != 0) begin
      $display("ERROR: slew %0d after a time-out", dut.slew_r);
      errors++;
    end
    next_sync = cyc + 100;
    sync_on = 1'b1;
    begin_check(30);
    wait_cycles(34 * longint'(interval));
    expect_reg(R_STATUS, 32'h5, 32'h1, "STATUS.LOCKED after Syncs return");
    check_lock_target("after Sync loss");
  endtask

  // A software step while locked clears the lock, holds the addend and relocks
  task automatic run_set_during_lock();
    start_grandmaster();
    enable_loop();
    wait_cycles(40 * longint'(interval));
    expect_reg(R_STATUS, 32'h1, 32'h1, "STATUS.LOCKED before the step");
    // Step 500 cycles before a Sync is sent, so its record falls in the guard
    // window after the set and must be ignored
    while (cyc != next_sync - 500) @(posedge clk);
    step_tod(-800);
    wait_cycles(20);
    if (set_seen < 0) begin
      $display("ERROR: no tod_set pulse seen");
      errors++;
    end
    expect_reg(R_STATUS, 32'h1, 32'h0, "STATUS.LOCKED after the step");
    expect_irq(1, 1'b1, "UNLOCK");
    begin_check(30);
    wait_cycles(34 * longint'(interval));
    check_lock_target("after a ToD step");
    expect_reg(R_STATUS, 32'h1, 32'h1, "STATUS.LOCKED after the step");
  endtask

  // Tight clamps, a software addend write while running, other gains
  task automatic run_clamps();
    logic [31:0] rdata;
    start_grandmaster();
    enable_loop();
    wait_cycles(6 * longint'(interval));
    while (((cyc - next_sync) % longint'(interval)) != -longint'(interval) / 2) @(posedge clk);
    sm_adjust(-3000.0);
    reg_write(R_ADJUST, 32'hFFFF_F448);
    wait_cycles(4);
    if (dut.adj_r != -3000) begin
      $display("ERROR: ADJUST write not taken, adj %0d", dut.adj_r);
      errors++;
    end
    expect_reg(R_ADJUST, 32'hFFFF_FFFF, 32'hFFFF_F448, "ADJUST");
    wait_cycles(3 * longint'(interval));

    // A write while a loop update is computed keeps the written value
    @(posedge dut.pi_busy);
    sm_adjust_in_flight(1000.0);
    reg_write(R_ADJUST, 32'd1000);
    wait_cycles(40);
    if (dut.adj_r != 1000) begin
      $display("ERROR: ADJUST written during an update not kept, adj %0d", dut.adj_r);
      errors++;
    end
    wait_cycles(20 * longint'(interval));
  endtask

  // Core reset in mid-traffic, an access in the first cycle after it, relock
  task automatic run_reset();
    logic [31:0] rdata;
    start_grandmaster();
    enable_loop();
    wait_cycles(12 * longint'(interval) + longint'(interval) / 3);
    @(posedge clk);
    #2;
    rst_n    = 1'b0;
    model_en = 0;
    sm_reset();
    repeat (3) @(posedge clk);
    #2;
    rst_n         = 1'b1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr  = R_CTRL;
    reg_req.strb  = 4'hF;
    @(posedge clk);
    #2;
    reg_req = '0;
    if (!reg_rsp.ready || reg_rsp.err || reg_rsp.rdata != CTRL_RESET) begin
      $display("ERROR: first access after reset: ready %0d err %0d rdata 0x%08h", reg_rsp.ready,
               reg_rsp.err, reg_rsp.rdata);
      errors++;
    end
    if (servo_en || dut.adj_r != 0 || dut.locked_r) begin
      $display("ERROR: servo state not cleared by reset");
      errors++;
    end
    program_loop();
    set_tod(longint'(phase_ns * 65536.0));
    wait_cycles(10);
    enable_loop();
    begin_check(40);
    wait_cycles(44 * longint'(interval));
    check_lock_target("after reset");
    expect_reg(R_STATUS, 32'h1, 32'h1, "STATUS.LOCKED after reset");
  endtask

  // Register reset values, W1C, unknown offsets
  task automatic run_regs();
    logic [31:0] rdata;
    logic        err;
    expect_reg(R_CTRL, 32'hFFFF_FFFF, CTRL_RESET, "CTRL reset");
    expect_reg(R_KP, 32'hFFFF_FFFF, KP_RESET, "KP reset");
    expect_reg(R_KI, 32'hFFFF_FFFF, KI_RESET, "KI reset");
    expect_reg(R_SLEW_MAX, 32'hFFFF_FFFF, SLEW_MAX_RESET, "SLEW_MAX reset");
    expect_reg(R_ADDEND_RANGE, 32'hFFFF_FFFF, ADDEND_RANGE_RESET, "ADDEND_RANGE reset");
    expect_reg(R_LOCK_BOUND, 32'hFFFF_FFFF, LOCK_BOUND_RESET, "LOCK_BOUND reset");
    expect_reg(R_LOCK_COUNT, 32'hFFFF_FFFF, LOCK_COUNT_RESET, "LOCK_COUNT reset");
    expect_reg(R_OFFSET_LIMIT, 32'hFFFF_FFFF, OFFSET_LIMIT_RESET, "OFFSET_LIMIT reset");
    expect_reg(R_SYNC_TIMEOUT, 32'hFFFF_FFFF, SYNC_TIMEOUT_RESET, "SYNC_TIMEOUT reset");
    expect_reg(R_STATUS, 32'hFFFF_FFFF, 32'h0, "STATUS reset");
    expect_reg(R_ADJUST, 32'hFFFF_FFFF, 32'h0, "ADJUST reset");
    reg_write(R_CTRL, 32'hFFFF_FFFE);
    expect_reg(R_CTRL, 32'hFFFF_FFFF, 32'h00FF_FF1E, "CTRL reserved bits");
    reg_write(R_CTRL, CTRL_RESET);

    // Clamps and counts keep their reserved bits at zero
    reg_write(R_SLEW_MAX, 32'hFFFF_FFFF);
    expect_reg(R_SLEW_MAX, 32'hFFFF_FFFF, 32'h7FFF_FFFF, "SLEW_MAX reserved bit");
    reg_write(R_SLEW_MAX, SLEW_MAX_RESET);
    reg_write(R_ADDEND_RANGE, 32'hFFFF_FFFF);
    expect_reg(R_ADDEND_RANGE, 32'hFFFF_FFFF, 32'h7FFF_FFFF, "ADDEND_RANGE reserved bit");
    reg_write(R_ADDEND_RANGE, ADDEND_RANGE_RESET);
    reg_write(R_LOCK_COUNT, 32'hFFFF_FFFF);
    expect_reg(R_LOCK_COUNT, 32'hFFFF_FFFF, 32'h0000_FFFF, "LOCK_COUNT reserved bits");
    reg_write(R_LOCK_COUNT, LOCK_COUNT_RESET);
    reg_access(1'b0, 12'h100, '0, rdata, err);
    if (!err) begin
      $display("ERROR: unknown offset answered without err");
      errors++;
    end
    reg_access(1'b1, 12'h058, 32'h1, rdata, err);
    if (!err) begin
      $display("ERROR: write to an unknown offset answered without err");
      errors++;
    end
    // ADJUST write while disabled sends nothing
    reg_write(R_ADJUST, 32'd1234);
    wait_cycles(4);
    if (dut.adj_r != 1234 || servo.valid) begin
      $display("ERROR: ADJUST while disabled");
      errors++;
    end
    reg_write(R_ADJUST, 32'd0);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lock_p2p";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("interval=%d", interval)) interval = 488281;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 100.0;
    if (!$value$plusargs("phase=%f", phase_ns)) phase_ns = 10000.0;
    if (!$value$plusargs("path=%d", path_cycles)) path_cycles = 37;
    if (!$value$plusargs("dreq_n=%d", dreq_n)) dreq_n = 4;
    if (!$value$plusargs("filt=%d", filt)) filt = 2;
    two_step = $test$plusargs("two_step");
    verbose  = $test$plusargs("verbose");
    noise    = !$test$plusargs("exact");
    disturb  = $test$plusargs("disturb");
    align    = $test$plusargs("align");
    if (!$value$plusargs("tx_latency=%d", tx_latency)) tx_latency = 0;
    p2p      = $test$plusargs("p2p");
    fu_delay = 2000;
    void'($urandom(seed));

    // Gains and limits scale with the Sync interval
    // At 128 Syncs per second the reset gains and clamps are used. A shorter
    // interval scales the gains to the same loop and needs a wider slew clamp.
    if (interval == 488281) begin
      kp       = real'(KP_RESET);
      ki       = real'(KI_RESET);
      slew_max = longint'(SLEW_MAX_RESET);
    end else begin
      kp       = $floor(0.7 * 1099511627776.0 / real'(interval) + 0.5);
      ki       = $floor(0.3 * 1099511627776.0 / real'(interval) + 0.5);
      slew_max = 64'h7FFF_FFFF;
    end
    void'($value$plusargs("kp=%f", kp));
    void'($value$plusargs("ki=%f", ki));
    adj_range = longint'(ADDEND_RANGE_RESET);
    void'($value$plusargs("slew_max=%d", slew_max));
    void'($value$plusargs("adj_range=%d", adj_range));
    lock_bound     = 50;
    lock_count     = 8;
    offset_limit   = 1_000_000;
    sync_timeout   = 4 * longint'(interval);

    reg_req = '0;
    tod_cmd = '0;
    sm_reset();
    repeat (5) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    if (test_name != "regs") program_loop();

    case (test_name)
      "regs":    run_regs();
      "limit":   run_limit();
      "loss":    run_sync_loss();
      "set":     run_set_during_lock();
      "clamps":  run_clamps();
      "reset":   run_reset();
      default:   run_lock();
    endcase

    wait_cycles(10);
    begin
      int  kind;
      real theta;
      real slew;
      real adj;
      int  n;
      if (model_en && sm_next_update(cyc, kind, theta, slew, adj, n) != 0) begin
        $display("ERROR: model update (kind %0d) never seen from the servo", kind);
        errors++;
      end
    end
    if (align && wraps_seen == 0) begin
      $display("ERROR: no exchange crossed the zero of ToD less RC");
      errors++;
    end
    $display("INFO %s: %0d updates, %0d loop updates, worst theta %0.1f, slew %0.2f, adj %0.2f",
             test_name, updates_seen, loop_updates, worst_theta, worst_slew, worst_adj);
    $display("INFO %s: %0d exchanges across the zero of ToD less RC", test_name, wraps_seen);
    if (errors == 0 && (test_name == "regs" || loop_updates > 0)) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit_cycles;
    if (!$value$plusargs("max_cycles=%d", limit_cycles)) limit_cycles = 64'd200_000_000;
    wait (cyc >= limit_cycles);
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule
