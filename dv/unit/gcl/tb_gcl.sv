// =============================================================================
// tb_gcl.sv : unit testbench of the gate engines and guard band
// =============================================================================

`timescale 1ns / 1ps

module tb_gcl;
  import zt_pkg::*;

  // ===========================================================================
  // Clock, time and DUT
  // ===========================================================================

  localparam int CLK_HALF = 8;
  localparam int WATCHDOG = 3_000_000;
  localparam longint NS_SEC = 64'd1_000_000_000;
  localparam longint LEAD = 24_576;
  localparam longint GB_FIXED = 1_056;
  localparam int BUSY_BOUND = 1_100;
  localparam int WIN_SPAN = 7;
  localparam int LEN_NO_SDU = 2_000;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  timebus_t                               timebus;
  port_cfg_t [NUM_BPORTS-1:0]             port_cfg;
  qhead_t    [ NUM_PORTS-1:0][NUM_TC-1:0] qhead;
  qhead_t    [ NUM_PORTS-1:0]             local_head;
  logic      [ NUM_PORTS-1:0]             sel_req;
  eg_grant_t [ NUM_PORTS-1:0]             grant;
  tx_beat_t  [ NUM_PORTS-1:0]             tx_beat;
  logic      [ NUM_PORTS-1:0]             tx_ready;
  reg_req_t                               reg_req;
  reg_rsp_t                               reg_rsp;
  logic                                   irq;
  port_evt_t [ NUM_PORTS-1:0]             evt;

  always #(CLK_HALF) clk = ~clk;

  zt_gcl u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_timebus   (timebus),
    .i_port_cfg  (port_cfg),
    .i_qhead     (qhead),
    .i_local_head(local_head),
    .i_sel_req   (sel_req),
    .o_grant     (grant),
    .i_tx_beat   (tx_beat),
    .i_tx_ready  (tx_ready),
    .i_reg_req   (reg_req),
    .o_reg_rsp   (reg_rsp),
    .o_irq       (irq),
    .o_evt       (evt)
  );

  // Probes of the present gate states, the busy flag and the credits
  logic [NUM_PORTS-1:0][NUM_TC-1:0]       dut_gates;
  logic [NUM_PORTS-1:0]                   dut_busy;
  logic [NUM_PORTS-1:0][NUM_TC-1:0][31:0] dut_credit;
  logic [NUM_PORTS-1:0][NUM_TC-1:0][15:0] dut_open;
  logic [NUM_PORTS-1:0][NUM_TC-1:0][15:0] open_prev;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_probe
    assign dut_gates[p] = u_dut.g_port[p].gates;
    assign dut_busy[p]  = u_dut.g_port[p].busy;
    assign dut_open[p]  = u_dut.g_port[p].open_left;
    for (genvar c = 0; c < NUM_TC; c++) begin : g_class
      assign dut_credit[p][c] = u_dut.g_port[p].u_sel.credit_r[c];
    end
  end

  // Shaped classes as written to CBS_EN
  logic [NUM_PORTS-1:0][NUM_TC-1:0] shaped = '0;

  // ===========================================================================
  // Time of day, linear ns
  // ===========================================================================

  longint tod;
  logic   set_pulse;
  bit     time_set_now = 1'b0;

  function automatic void drive_tod();
    timebus           = '0;
    timebus.tod.sec   = SEC_W'(tod / NS_SEC);
    timebus.tod.ns    = NS_W'(tod % NS_SEC);
    timebus.addend.ns = 8'd16;
    timebus.tod_set   = set_pulse;
  endfunction

  // ===========================================================================
  // Reference model of the schedule
  // ===========================================================================

  typedef struct {
    longint   base;
    longint   cycle;
    longint   ext;
    int       len;
    bit [7:0] gates[256];
    longint   ivl[256];
  } list_m;

  list_m  oper_m       [NUM_PORTS];
  bit     oper_ok      [NUM_PORTS];
  list_m  next_m       [NUM_PORTS];
  bit     next_ok      [NUM_PORTS];
  longint swap_at      [NUM_PORTS];
  longint stretch_at   [NUM_PORTS];
  bit     exact = 1'b1;

  function automatic longint pmod(longint a, longint m);
    longint r;
    r = a % m;
    return (r < 0) ? r + m : r;
  endfunction

  function automatic bit [7:0] list_gates(list_m l, longint t);
    longint off;
    longint acc;
    off = pmod(t - l.base, l.cycle);
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      if (i == l.len - 1 || off < acc + l.ivl[i]) return l.gates[i];
      acc += l.ivl[i];
    end
    return l.gates[l.len-1];
  endfunction

  // Next time after t at which the list may change
  function automatic longint list_next(list_m l, longint t);
    longint off;
    longint acc;
    longint start;
    off   = pmod(t - l.base, l.cycle);
    start = t - off;
    acc   = 0;
    for (int i = 0; i < l.len - 1; i++) begin
      acc += l.ivl[i];
      if (acc >= l.cycle) break;
      if (acc > off) return start + acc;
    end
    return start + l.cycle;
  endfunction

  function automatic bit [7:0] gate_at(int p, longint t);
    if (next_ok[p] && t >= swap_at[p]) return list_gates(next_m[p], t);
    if (!oper_ok[p]) return 8'hFF;
    if (next_ok[p] && stretch_at[p] >= 0 && t >= stretch_at[p])
      return list_gates(oper_m[p], stretch_at[p] - 1);
    return list_gates(oper_m[p], t);
  endfunction

  function automatic longint edge_after(int p, longint t);
    longint e;
    e = t + 64'd1_000_000;
    if (next_ok[p] && t >= swap_at[p]) return list_next(next_m[p], t);
    if (oper_ok[p]) begin
      e = list_next(oper_m[p], t);
    end
    if (next_ok[p]) begin
      if (stretch_at[p] >= 0 && t >= stretch_at[p]) e = swap_at[p];
      if (stretch_at[p] > t && stretch_at[p] < e) e = stretch_at[p];
      if (swap_at[p] < e) e = swap_at[p];
    end
    return e;
  endfunction

  // Time from 'from' to the close of gate c, capped
  function automatic longint open_left(int p, int c, longint now, longint from);
    longint t;
    t = now;
    if (!gate_at(p, t) [c]) return 0;
    while (t < from + 70_000) begin
      t = edge_after(p, t);
      if (!gate_at(p, t) [c]) return (t - from > 65_535) ? 65_535 : t - from;
    end
    return 65_535;
  endfunction

  // Change time and stretch start of a request seen at t
  function automatic void plan_change(int p, longint t);
    longint bound;
    longint first;
    bound = t + LEAD + next_m[p].ext;
    if (next_m[p].base >= bound) swap_at[p] = next_m[p].base;
    else swap_at[p] = bound + pmod(next_m[p].base - bound, next_m[p].cycle);
    stretch_at[p] = -1;
    if (oper_ok[p]) begin
      first = oper_m[p].base +
              (swap_at[p] - next_m[p].ext - oper_m[p].base + oper_m[p].cycle - 1) /
              oper_m[p].cycle * oper_m[p].cycle;
      while (first - oper_m[p].cycle >= swap_at[p] - next_m[p].ext) first -= oper_m[p].cycle;
      while (first < swap_at[p] - next_m[p].ext) first += oper_m[p].cycle;
      if (first < swap_at[p]) stretch_at[p] = first;
    end
  endfunction

  // ===========================================================================
  // Errors
  // ===========================================================================

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("tb_gcl: ERROR at %0t tod %0d: %s", $time, tod, msg);
  endfunction

  // ===========================================================================
  // Register access
  // ===========================================================================

  localparam logic [11:0] R_CTRL = 12'h00;
  localparam logic [11:0] R_STATUS = 12'h04;
  localparam logic [11:0] R_BASE_NS = 12'h08;
  localparam logic [11:0] R_BASE_LO = 12'h0C;
  localparam logic [11:0] R_BASE_HI = 12'h10;
  localparam logic [11:0] R_CYCLE = 12'h14;
  localparam logic [11:0] R_EXT = 12'h18;
  localparam logic [11:0] R_LEN = 12'h1C;
  localparam logic [11:0] R_OPER_LEN = 12'h34;
  localparam logic [11:0] R_CHG_NS = 12'h38;
  localparam logic [11:0] R_CHG_LO = 12'h3C;
  localparam logic [11:0] R_INDEX = 12'h44;
  localparam logic [11:0] R_GATES = 12'h48;
  localparam logic [11:0] R_IVL = 12'h4C;
  localparam logic [11:0] R_CBS_EN = 12'h50;
  localparam logic [11:0] R_GATE_NOW = 12'h54;
  localparam logic [11:0] R_MAX_SDU = 12'h60;
  localparam logic [11:0] R_SLOPE = 12'h80;
  localparam logic [11:0] R_IRQ = 12'h800;
  localparam logic [11:0] R_IRQ_EN = 12'h804;

  longint ready_tod;

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    #2;
    reg_req       = '0;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.strb  = 4'hF;
    @(negedge clk);
    #2;
    reg_req = '0;
    waited  = 0;
    while (!reg_rsp.ready) begin
      @(negedge clk);
      #2;
      waited++;
      if (waited > 32) begin
        fail($sformatf("no answer to register 0x%03h", addr));
        break;
      end
    end
    ready_tod = tod;
    rdata     = reg_rsp.rdata;
    err       = reg_rsp.err;
  endtask

  task automatic wr(int p, logic [11:0] offset, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    reg_access(1'b1, (p < 0) ? offset : (12'(p) << 8) | offset, data, rdata, err);
    if (err != expect_err) fail($sformatf("write 0x%03h port %0d err %0d", offset, p, err));
  endtask

  task automatic rd(int p, logic [11:0] offset, output logic [31:0] data);
    bit err;
    reg_access(1'b0, (p < 0) ? offset : (12'(p) << 8) | offset, '0, data, err);
    if (err) fail($sformatf("read 0x%03h port %0d refused", offset, p));
  endtask

  // Admin list and change request, the model learns the change time
  task automatic load_admin(int p, list_m l);
    logic [31:0] rdata;
    wr(p, R_BASE_NS, 32'(l.base % NS_SEC));
    wr(p, R_BASE_LO, 32'(l.base / NS_SEC));
    wr(p, R_BASE_HI, 32'((l.base / NS_SEC) >> 32));
    wr(p, R_CYCLE, 32'(l.cycle));
    wr(p, R_EXT, 32'(l.ext));
    wr(p, R_LEN, 32'(l.len));
    wr(p, R_INDEX, 0);
    for (int i = 0; i < l.len; i++) begin
      wr(p, R_GATES, 32'(l.gates[i]));
      wr(p, R_IVL, 32'(l.ivl[i]));
    end
    wr(p, R_INDEX, 32'(l.len - 1));
    rd(p, R_IVL, rdata);
    if (rdata != 32'(l.ivl[l.len-1])) fail("admin entry read back");
  endtask

  task automatic request_change(int p, list_m l);
    logic   [31:0] lo;
    logic   [31:0] ns;
    longint        seen;
    next_m[p] = l;
    wr(p, R_CTRL, 1);
    plan_change(p, ready_tod + 32);
    next_ok[p] = 1'b1;
    repeat (130) @(negedge clk);
    rd(p, R_CHG_NS, ns);
    rd(p, R_CHG_LO, lo);
    seen = longint'(lo) * NS_SEC + longint'(ns);
    if (seen != swap_at[p]) fail($sformatf("change time %0d, model %0d", seen, swap_at[p]));
  endtask

  // ===========================================================================
  // Traffic and egress lane model
  // ===========================================================================

  typedef struct {
    int len;
    bit known;
    bit local_src;
    int tc;
  } frame_t;

  frame_t queue             [NUM_PORTS] [NUM_TC] [$];
  frame_t local_q           [NUM_PORTS] [     $];
  int     fill_len          [NUM_PORTS] [NUM_TC];
  int     fill_max          [NUM_PORTS] [NUM_TC];
  bit     fill_on           [NUM_PORTS] [NUM_TC];
  bit     lane_next         [NUM_PORTS];
  frame_t next_frame        [NUM_PORTS];
  longint next_start        [NUM_PORTS];
  bit     lane_send         [NUM_PORTS];
  frame_t send_frame        [NUM_PORTS];
  int     beats_left        [NUM_PORTS];
  int     beat_tc           [NUM_PORTS];
  bit     beat_exempt       [NUM_PORTS];
  bit     next_exempt       [NUM_PORTS];
  longint last_end          [NUM_PORTS];
  longint cycle_no = 0;
  int     sent              [NUM_PORTS] [NUM_TC];
  longint wire_ns           [NUM_PORTS] [NUM_TC];
  longint wire_beat_ns      [NUM_PORTS] [NUM_TC];
  int     holds             [NUM_PORTS];
  int     overruns          [NUM_PORTS];
  bit     traffic_on = 1'b0;
  int     ask_lead = 20;

  function automatic frame_t new_frame(int p, int c);
    frame_t f;
    if (fill_max[p][c] > 0) f.len = $urandom_range(fill_len[p][c], fill_max[p][c]);
    else if (fill_len[p][c] > 0) f.len = fill_len[p][c];
    else f.len = $urandom_range(64, 1522);
    f.known     = $urandom_range(0, 1);
    f.local_src = 1'b0;
    f.tc        = c;
    return f;
  endfunction

  // Decision data of the previous cycles
  qhead_t [NUM_PORTS-1:0][NUM_TC-1:0] head_prev;
  qhead_t [NUM_PORTS-1:0]             local_prev;
  logic   [NUM_PORTS-1:0]             take_prev;
  logic   [NUM_PORTS-1:0]             busy_prev;
  logic   [NUM_PORTS-1:0][NUM_TC-1:0] debt_prev;
  logic   [NUM_PORTS-1:0][NUM_TC-1:0] debt_now;
  logic   [NUM_PORTS-1:0][NUM_TC-1:0] flight_prev;
  logic   [NUM_PORTS-1:0]             wire_prev;
  logic   [NUM_PORTS-1:0]             grant_prev;
  logic   [NUM_PORTS-1:0]             grant_prev2;
  logic   [NUM_PORTS-1:0][NUM_TC-1:0] max_sdu_set;
  int                                 max_sdu            [NUM_PORTS] [NUM_TC];
  longint                             tod_prev;
  longint                             tod_prev2;
  bit                                 check_prio = 1'b1;
  bit                                 check_gates = 1'b1;
  int                                 busy_len           [NUM_PORTS];
  int                                 local_past_wait    [NUM_PORTS];

  function automatic int need_of(int p, int c, qhead_t h);
    int len;
    len = h.len_known ? int'(h.len) : (max_sdu[p][c] != 0 ? max_sdu[p][c] : LEN_NO_SDU);
    return 8 * (len + 8) + int'(GB_FIXED);
  endfunction

  // Expected grant from the decision cycle. While a frame is on the wire, a
  // shaped class with a queue frame next, its gate open and its guard band
  // clear, which a negative credit or its own frame keeps from a grant, holds
  // back every class below it. The local frame is not held back.
  function automatic void check_grant(int p);
    bit       is_local[NUM_TC];
    bit       band    [NUM_TC];
    bit [7:0] gates;
    int       top;
    int       defer;
    qhead_t   h;
    top   = -1;
    defer = -1;
    gates = gate_at(p, tod_prev);
    for (int c = 0; c < NUM_TC; c++) begin
      is_local[c] = local_prev[p].valid && port_cfg[p].ptp_tc == TC_W'(c);
      h           = is_local[c] ? local_prev[p] : head_prev[p][c];
      band[c]     = 1'b0;
      if (h.valid && gates[c] && !busy_prev[p])
        band[c] = open_left(p, c, tod_prev, tod_prev2) >= need_of(p, c, h);
      if (shaped[p][c] && !is_local[c] && band[c] && wire_prev[p] &&
          (flight_prev[p][c] || debt_prev[p][c]))
        defer = c;
    end
    for (int c = 0; c < NUM_TC; c++) begin
      if (!band[c]) continue;
      if (c <= defer && !is_local[c]) continue;
      if (debt_prev[p][c] && !is_local[c]) continue;
      top = c;
    end

    if (grant[p].valid) begin
      if (!take_prev[p])
        fail($sformatf("port %0d grant without request", p));
      else if (top < 0)
        fail($sformatf("port %0d grant of class %0d with none ready", p, grant[p].tc));
      else if (int'(grant[p].tc) > top || (exact && int'(grant[p].tc) != top))
        fail($sformatf("port %0d granted class %0d, model %0d", p, grant[p].tc, top));
      else if (grant[p].local_src != is_local[grant[p].tc])
        fail($sformatf("port %0d class %0d grant source %0d", p, grant[p].tc, grant[p].local_src));
      if (grant[p].local_src && defer >= int'(grant[p].tc)) local_past_wait[p]++;
    end else if (take_prev[p] && top >= 0 && exact && check_prio) begin
      fail($sformatf("port %0d no grant, model class %0d left %0d rtl left %0d gates %02h", p, top,
                     open_left(p, top, tod_prev, tod_prev2), open_prev[p][top], gate_at(p, tod_prev)));
    end
  endfunction

  // Gaps from the last beat of a frame to the first beat of the next, apart
  // for frames decided after that last beat although asked for during it
  bit     asked_on_wire[NUM_PORTS];
  bit     next_late    [NUM_PORTS];
  bit     sent_any     [NUM_PORTS];
  int     gap_count    [NUM_PORTS] [2];
  longint gap_min      [NUM_PORTS] [2];
  longint gap_max      [NUM_PORTS] [2];
  longint gap_sum      [NUM_PORTS] [2];

  function automatic void count_gap(int p, bit late, longint gap);
    if (gap_count[p][late] == 0 || gap < gap_min[p][late]) gap_min[p][late] = gap;
    if (gap_count[p][late] == 0 || gap > gap_max[p][late]) gap_max[p][late] = gap;
    gap_count[p][late]++;
    gap_sum[p][late] += gap;
  endfunction

  function automatic void clear_gaps(int p);
    for (int k = 0; k < 2; k++) begin
      gap_count[p][k] = 0;
      gap_sum[p][k]   = 0;
    end
  endfunction

  function automatic void show_gaps(int p);
    string name[2] = '{"ahead", "after last beat"};
    for (int k = 0; k < 2; k++) begin
      if (gap_count[p][k] == 0) $display("tb_gcl: MEASURE gap, decided %s: no frames", name[k]);
      else
        $display("tb_gcl: MEASURE gap, decided %s: %0d frames, %0d to %0d cycles, mean %0.2f", name[k],
                 gap_count[p][k], gap_min[p][k], gap_max[p][k], real'(gap_sum[p][k]) / gap_count[p][k]);
    end
  endfunction

  // One cycle of every lane
  task automatic lane_cycle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      // Grant taken by the lane
      if (grant[p].valid) begin
        frame_t f;
        if (grant[p].local_src) begin
          f = local_q[p].pop_front();
        end else begin
          f = queue[p][grant[p].tc].pop_front();
        end
        if (grant[p].max_sdu != LEN_W'(max_sdu[p][grant[p].tc])) fail("grant max_sdu");

        // The lane ends a frame at queueMaxSDU, as zt_corr does (TX_TRUNC)
        if (grant[p].max_sdu != '0 && f.len > int'(grant[p].max_sdu)) f.len = int'(grant[p].max_sdu);
        lane_next[p]     = 1'b1;
        next_exempt[p]   = 1'b0;
        next_frame[p]    = f;
        next_start[p]    = cycle_no + $urandom_range(4, 12);
        next_late[p]     = asked_on_wire[p] && !tx_beat[p].valid;
        asked_on_wire[p] = 1'b0;
      end

      // Beats, taken by the MAC at once. A frame starts ten cycles or more
      // after the last beat of the one ahead, for the gap and the preamble.
      tx_beat[p]  = '0;
      tx_ready[p] = 1'b0;
      if (!lane_send[p] && lane_next[p] && cycle_no >= next_start[p] && cycle_no >= last_end[p] + 11) begin
        lane_send[p]   = 1'b1;
        lane_next[p]   = 1'b0;
        beat_exempt[p] = next_exempt[p];
        send_frame[p]  = next_frame[p];
        beats_left[p]  = (next_frame[p].len + 1) / 2;
        tx_beat[p].sof = 1'b1;
        if (sent_any[p]) count_gap(p, next_late[p], cycle_no - last_end[p]);
        sent_any[p] = 1'b1;
      end
      if (lane_send[p]) begin
        tx_beat[p].valid = 1'b1;
        tx_ready[p]      = 1'b1;
        beats_left[p]--;
        tx_beat[p].eof      = (beats_left[p] == 0);
        tx_beat[p].hi_valid = !(tx_beat[p].eof && send_frame[p].len % 2 == 1);
        beat_tc[p]          = send_frame[p].tc;
        wire_beat_ns[p][beat_tc[p]] += (tx_beat[p].hi_valid ? 16 : 8) + (tx_beat[p].sof ? 160 : 0);
        if (tx_beat[p].eof) begin
          lane_send[p] = 1'b0;
          last_end[p]  = cycle_no;
          sent[p][send_frame[p].tc]++;
          wire_ns[p][send_frame[p].tc] += 8 * (send_frame[p].len + 20);
        end
      end

      // Request a frame once the one ahead is nearly out
      sel_req[p] = traffic_on && !lane_next[p] && !grant[p].valid &&
                   (!lane_send[p] || beats_left[p] <= ask_lead);
      if (sel_req[p] && tx_beat[p].valid) asked_on_wire[p] = 1'b1;

      // Queue heads
      for (int c = 0; c < NUM_TC; c++) begin
        if (fill_on[p][c] && queue[p][c].size() < 2) queue[p][c].push_back(new_frame(p, c));
        qhead[p][c] = '0;
        if (traffic_on && queue[p][c].size() != 0) begin
          qhead[p][c].valid     = 1'b1;
          qhead[p][c].len_known = queue[p][c][0].known;
          qhead[p][c].len       = LEN_W'(queue[p][c][0].len);
        end
      end
      local_head[p] = '0;
      if (traffic_on && local_q[p].size() != 0) begin
        local_head[p].valid     = 1'b1;
        local_head[p].len_known = 1'b1;
        local_head[p].len       = LEN_W'(local_q[p][0].len);
      end
    end
  endtask

  // ===========================================================================
  // Shaper model
  // ===========================================================================

  // Credits kept from the beats that the lane hands to the MAC, one step for
  // the edge that takes the inputs just driven
  localparam longint CREDIT_TOP = 64'sd2_147_483_647;
  localparam longint CREDIT_BOTTOM = -64'sd2_147_483_648;
  localparam longint BYTE_CREDIT = 8 * 65_536;

  int     slope_set[NUM_PORTS][NUM_TC];
  longint credit_m [NUM_PORTS][NUM_TC];
  int     starts_shaped = 0;

  function automatic void shaper_step(int p);
    for (int c = 0; c < NUM_TC; c++) begin
      bit     own_beat;
      bit     gate;
      bit     waiting;
      bit     sending;
      longint sum;
      own_beat = tx_beat[p].valid && tx_ready[p] && beat_tc[p] == c;
      gate     = gate_at(p, tod) [c];
      waiting  = (local_head[p].valid && port_cfg[p].ptp_tc == TC_W'(c)) || qhead[p][c].valid;
      sending  = own_beat || (lane_next[p] && !grant[p].valid && next_frame[p].tc == c);

      // The shaper's own credit must follow the model, and a shaped queue
      // frame must start on a model credit of zero or more
      if (shaped[p][c] && credit_m[p][c] != longint'($signed(dut_credit[p][c])))
        fail($sformatf("port %0d class %0d credit %0d, model %0d", p, c, $signed(dut_credit[p][c]),
                       credit_m[p][c]));
      if (own_beat && tx_beat[p].sof && shaped[p][c] && !send_frame[p].local_src) begin
        starts_shaped++;
        if (credit_m[p][c] < 0)
          fail($sformatf("port %0d class %0d frame started on credit %0d", p, c, credit_m[p][c]));
      end

      sum = credit_m[p][c];
      if (own_beat) begin
        sum -= BYTE_CREDIT * (tx_beat[p].hi_valid ? 2 : 1);
        if (tx_beat[p].sof) sum -= BYTE_CREDIT * 20;
      end
      if (gate && (waiting || sending || credit_m[p][c] < 0)) sum += 16 * slope_set[p][c];
      if (gate && !waiting && !sending && credit_m[p][c] > 0) sum = 0;
      if (!shaped[p][c]) sum = 0;
      else if (sum > CREDIT_TOP) sum = CREDIT_TOP;
      else if (sum < CREDIT_BOTTOM) sum = CREDIT_BOTTOM;
      credit_m[p][c] = sum;
    end
  endfunction

  // Boundaries that a shaped class must win. A request during a frame of a
  // lower class finds the watched class waiting on a negative credit. When
  // the credit is back at zero or above once the last beat is charged, the
  // next frame must be the watched class's.
  int watch_tc = -1;
  bit watch_armed = 1'b0;
  bit watch_due = 1'b0;
  int boundary_won = 0;
  int boundary_lost = 0;
  int boundary_debt = 0;

  function automatic void watch_boundary(int p);
    bit take;
    int w;
    if (p != 0 || watch_tc < 0) return;
    w    = watch_tc;
    take = sel_req[0] && !grant[0].valid && !grant_prev[0];
    if (watch_due && tx_beat[0].valid && tx_beat[0].sof) begin
      watch_due = 1'b0;
      if (beat_tc[0] == w) begin
        boundary_won++;
      end else begin
        boundary_lost++;
        fail($sformatf("class %0d took the boundary from class %0d", beat_tc[0], w));
      end
    end
    if (watch_armed && !tx_beat[0].valid) begin
      watch_armed = 1'b0;
      if (credit_m[0][w] >= 0 && qhead[0][w].valid && gate_at(0, tod) [w]) watch_due = 1'b1;
      else boundary_debt++;
    end
    if (take && tx_beat[0].valid && beat_tc[0] < w && qhead[0][w].valid && gate_at(0, tod) [w] &&
        credit_m[0][w] < 0)
      watch_armed = 1'b1;
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  // Inputs for the next edge are driven first, then the outputs that the edge
  // will sample are checked against the model
  always @(negedge clk) begin
    lane_cycle();
    cycle_no++;
    if (!time_set_now) begin
      set_pulse = 1'b0;
      tod += 16;
    end
    time_set_now = 1'b0;
    drive_tod();
    #1;

    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dut_busy[p]) begin
          busy_len[p]++;
          if (busy_len[p] > BUSY_BOUND) fail($sformatf("port %0d busy past the bound", p));
        end else begin
          busy_len[p] = 0;
          if (check_gates) begin
            if (exact && dut_gates[p] != gate_at(p, tod))
              fail($sformatf("port %0d gates %02h, model %02h", p, dut_gates[p], gate_at(p, tod)));
            if ((dut_gates[p] & ~gate_at(p, tod)) != '0)
              fail($sformatf(
                   "port %0d gate open early %02h, model %02h", p, dut_gates[p], gate_at(p, tod)));
          end
        end

        if (tx_beat[p].valid && tx_ready[p] && !beat_exempt[p] && !gate_at(p, tod) [beat_tc[p]])
          fail($sformatf("port %0d class %0d beat outside its window", p, beat_tc[p]));

        // The model credits before this step are the ones the edge decides on
        check_grant(p);
        watch_boundary(p);
        for (int c = 0; c < NUM_TC; c++) debt_now[p][c] = shaped[p][c] && credit_m[p][c] < 0;
        shaper_step(p);

        // Swap in the model once no check looks before it
        if (next_ok[p] && tod_prev2 >= swap_at[p] && tod >= swap_at[p]) begin
          oper_m[p]  = next_m[p];
          oper_ok[p] = 1'b1;
          next_ok[p] = 1'b0;
        end
        if (evt[p].tx_overrun) overruns[p]++;
        if (evt[p].gb_hold) holds[p]++;
        begin
          port_evt_t other;
          other            = evt[p];
          other.gb_hold    = 1'b0;
          other.tx_overrun = 1'b0;
          if (other != '0) fail("event outside gb_hold and tx_overrun");
        end
      end

      // Decision data for the next check
      for (int p = 0; p < NUM_PORTS; p++) begin
        take_prev[p]  = sel_req[p] && !grant[p].valid && !grant_prev[p];
        busy_prev[p]  = dut_busy[p];
        debt_prev[p]  = debt_now[p];
        wire_prev[p]  = tx_beat[p].valid && tx_ready[p];
        for (int c = 0; c < NUM_TC; c++) begin
          flight_prev[p][c] = wire_prev[p] && beat_tc[p] == c;
        end
        open_prev[p]  = dut_open[p];
        grant_prev[p] = grant[p].valid;
      end
      head_prev  = qhead;
      local_prev = local_head;
      tod_prev2  = tod_prev;
      tod_prev   = tod;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        take_prev[p]  = 1'b0;
        grant_prev[p] = 1'b0;
        busy_len[p]   = 0;
        for (int c = 0; c < NUM_TC; c++) credit_m[p][c] = 0;
      end
    end
  end

  // The new time and its pulse are driven together at the next edge
  task automatic set_time(longint value);
    @(posedge clk);
    tod          = value;
    set_pulse    = 1'b1;
    time_set_now = 1'b1;

    // Frames granted before the set keep going under the old schedule
    for (int p = 0; p < NUM_PORTS; p++) begin
      beat_exempt[p] = 1'b1;
      next_exempt[p] = 1'b1;
    end
  endtask

  initial begin
    int cycles = 0;
    while (cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    $display("tb_gcl: FAIL watchdog");
    $finish;
  end

  // ===========================================================================
  // Lists
  // ===========================================================================

  function automatic list_m make_list(longint base, longint cycle, longint ext, int len);
    list_m l;
    l.base  = base;
    l.cycle = cycle;
    l.ext   = ext;
    l.len   = len;
    for (int i = 0; i < 256; i++) begin
      l.gates[i] = '0;
      l.ivl[i]   = 0;
    end
    return l;
  endfunction

  // Random list of len entries between lo and hi ns, class 7 open in every other
  function automatic list_m random_list(longint base, int len, int lo, int hi);
    list_m  l;
    longint sum;
    l   = make_list(base, 0, 0, len);
    sum = 0;
    for (int i = 0; i < len; i++) begin
      l.gates[i] = 8'($urandom());
      l.ivl[i]   = $urandom_range(lo, hi);
      sum += l.ivl[i];
    end
    l.cycle = sum + $urandom_range(0, 1) * $urandom_range(1, hi);
    return l;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic start_traffic(int p, bit [7:0] classes, int len = 0);
    for (int c = 0; c < NUM_TC; c++) begin
      fill_on[p][c]  = classes[c];
      fill_len[p][c] = len;
    end
    traffic_on = 1'b1;
  endtask

  task automatic set_slope(int p, int c, int slope);
    wr(p, R_SLOPE + 12'(4 * c), 32'(slope));
    slope_set[p][c] = slope;
  endtask

  task automatic set_cbs(int p, bit [7:0] classes);
    wr(p, R_CBS_EN, 32'(classes));
    shaped[p] = classes;
  endtask

  task automatic run_ns(longint ns);
    repeat (ns / 16) @(negedge clk);
  endtask

  task automatic expect_no_overrun();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (overruns[p] != 0) fail($sformatf("port %0d reported %0d overruns", p, overruns[p]));
    end
  endtask

  // Strict priority with every gate open
  task automatic test_open();
    start_traffic(0, 8'hFF);
    start_traffic(5, 8'h81);
    run_ns(400_000);
    for (int c = 0; c < NUM_TC - 1; c++) begin
      if (sent[0][c] != 0) fail($sformatf("class %0d sent below a saturated class 7", c));
    end
    if (sent[0][7] < 20) fail("class 7 starved");
  endtask

  // A list with long entries, edges and guard band exact
  task automatic test_basic();
    list_m l;
    l = random_list(tod + 200_000, 6, 3_000, 40_000);
    load_admin(0, l);
    start_traffic(0, 8'hFF);
    request_change(0, l);
    run_ns(700_000);
    if (oper_ok[0] != 1'b1) fail("no swap");
    for (int c = 0; c < NUM_TC; c++) begin
      if (sent[0][c] == 0 && l.gates[0][c] + l.gates[1][c] + l.gates[2][c] > 1)
        $display("tb_gcl: class %0d sent nothing", c);
    end
  endtask

  // Eight entries of 5 us that keep class 0 open pass 1,522-byte frames at line rate
  task automatic test_short();
    list_m l;
    int    first_count;
    l = make_list(tod + 100_000, 40_000, 0, 8);
    for (int i = 0; i < 8; i++) begin
      l.gates[i] = 8'h01 | 8'($urandom());
      l.ivl[i]   = 5_000;
    end
    load_admin(0, l);
    request_change(0, l);
    run_ns(100_000);
    start_traffic(0, 8'h01, 1522);
    run_ns(40_000);
    first_count = sent[0][0];
    run_ns(400_000);
    if (sent[0][0] - first_count < 31)
      fail($sformatf("%0d frames of 1,522 bytes in 400 us", sent[0][0] - first_count));
    if (holds[0] != 0) fail($sformatf("%0d guard-band holds on an open class", holds[0]));
  endtask

  // Entries shorter than the exact horizon, checks conservative only
  task automatic test_tiny();
    list_m l;
    exact = 1'b0;
    l = random_list(tod + 100_000, 64, 64, 900);
    for (int i = 0; i < l.len; i += 4) l.gates[i] = 8'hFF;
    load_admin(0, l);
    request_change(0, l);
    start_traffic(0, 8'hFF);
    run_ns(600_000);
  endtask

  // Base time a second in the past, odd cycle time
  task automatic test_past();
    list_m l;
    l = random_list(tod - NS_SEC - 12_345, 5, 4_000, 30_000);
    l.cycle = l.cycle + 7;
    load_admin(0, l);
    start_traffic(0, 8'hFF);
    request_change(0, l);
    run_ns(500_000);
  endtask

  // Base time nearer than the horizon, then a change during traffic
  task automatic test_late();
    list_m a;
    list_m b;
    a = random_list(tod + 60_000, 4, 5_000, 20_000);
    load_admin(0, a);
    request_change(0, a);
    start_traffic(0, 8'hFF);
    run_ns(200_000);
    b = random_list(tod + 5_000, 5, 5_000, 20_000);
    load_admin(0, b);
    request_change(0, b);
    if (swap_at[0] < ready_tod + LEAD) fail("change sooner than the horizon");
    run_ns(300_000);
  endtask

  // Cycle-time extension, stretched then cut
  task automatic test_ext();
    list_m a;
    list_m b;
    a = random_list(tod + 60_000, 4, 5_000, 12_000);
    a.gates[a.len-1] = 8'hA5;
    load_admin(0, a);
    request_change(0, a);
    start_traffic(0, 8'hFF);
    run_ns(150_000);

    // Base time just after an oper cycle start, within the extension
    b = random_list(0, 3, 4_000, 9_000);
    b.ext = 3_000;
    b.base = oper_m[0].base + ((tod + 200_000 - oper_m[0].base) / oper_m[0].cycle) * oper_m[0].cycle + 2_000;
    load_admin(0, b);
    request_change(0, b);
    if (stretch_at[0] < 0) fail("stretch case not set up");
    run_ns(300_000);

    // Base time well past an oper cycle start, beyond the extension
    a.base = oper_m[0].base + ((tod + 200_000 - oper_m[0].base) / oper_m[0].cycle) * oper_m[0].cycle +
             oper_m[0].cycle / 2;
    a.ext = 1_000;
    load_admin(0, a);
    request_change(0, a);
    if (stretch_at[0] >= 0) fail("cut case not set up");
    run_ns(300_000);
  endtask

  // A new list of one entry whose cycle is shorter than the fetch horizon,
  // with class 7 open through both lists, so the guard band needs the new
  // list's later cycles before the swap to stay exact
  task automatic test_cycle_short();
    list_m a;
    list_m b;
    a = random_list(tod + 60_000, 4, 5_000, 12_000);
    for (int i = 0; i < a.len; i++) a.gates[i][7] = 1'b1;
    load_admin(0, a);
    request_change(0, a);
    start_traffic(0, 8'hFF, 400);
    run_ns(150_000);

    b          = make_list(tod + 100_000, 2_500, 0, 1);
    b.gates[0] = 8'($urandom()) | 8'h80;
    b.ivl[0]   = 2_500;
    load_admin(0, b);
    request_change(0, b);
    run_ns(200_000);
    if (sent[0][7] == 0) fail("class 7 sent nothing");
  endtask

  // Time set back by a second, then forward from zero to a present-day time
  task automatic test_tod();
    list_m l;
    l = random_list(tod + 60_000, 5, 4_000, 25_000);
    load_admin(0, l);
    load_admin(3, l);
    request_change(0, l);
    next_m[3] = l;
    wr(3, R_CTRL, 1);
    plan_change(3, ready_tod + 32);
    next_ok[3] = 1'b1;
    start_traffic(0, 8'hFF);
    start_traffic(3, 8'hFF);
    run_ns(200_000);
    set_time(tod - NS_SEC);
    run_ns(200_000);
    set_time(0);
    run_ns(100_000);
    set_time(64'd1_766_000_000 * NS_SEC + 123_456_789);
    run_ns(200_000);

    // Frames in flight at a set may overrun, at most two per port and set
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (overruns[p] > 6)
        fail($sformatf("port %0d %0d overruns over three time sets", p, overruns[p]));
      overruns[p] = 0;
    end
  endtask

  // A time set while a change is pending, checked against the rule
  task automatic test_tod_pending();
    list_m         a;
    list_m         b;
    logic   [31:0] lo;
    logic   [31:0] ns;
    logic   [31:0] status;
    longint        set_tod;
    longint        seen;
    a = random_list(tod + 60_000, 4, 5_000, 20_000);
    load_admin(0, a);
    request_change(0, a);
    start_traffic(0, 8'hFF);
    run_ns(150_000);
    b = random_list(tod + 2 * NS_SEC, 3, 5_000, 20_000);
    load_admin(0, b);
    request_change(0, b);
    check_gates = 1'b0;
    set_time(tod + NS_SEC + 500);
    set_tod = tod;
    repeat (2) @(negedge clk);
    while (dut_busy[0]) @(negedge clk);
    rd(0, R_CHG_NS, ns);
    rd(0, R_CHG_LO, lo);
    seen = longint'(lo) * NS_SEC + longint'(ns);
    if (pmod(seen - b.base, b.cycle) != 0 || seen < b.base || seen < set_tod + LEAD)
      fail($sformatf("change time %0d after the time set", seen));
    if (seen > b.base && seen >= tod + LEAD + b.cycle)
      fail($sformatf("change time %0d is not the first one", seen));
    swap_at[0] = seen;
    plan_change(0, seen - LEAD - b.ext);
    swap_at[0]  = seen;
    check_gates = 1'b1;
    run_ns(100_000);
    rd(0, R_STATUS, status);
    if (status[0] && tod > seen) fail("change still pending after its time");
    if (overruns[0] > 2) fail($sformatf("%0d overruns over one time set", overruns[0]));
    overruns[0] = 0;
  endtask

  // Requests that meet: second change, admin writes while pending
  task automatic test_requests();
    list_m        a;
    logic  [31:0] status;
    a = random_list(tod + 2_000_000, 4, 5_000, 20_000);
    load_admin(0, a);
    request_change(0, a);
    wr(0, R_CTRL, 1, 1'b1);
    wr(0, R_IVL, 1234, 1'b1);
    wr(0, R_CYCLE, 1234, 1'b1);
    rd(0, R_STATUS, status);
    if (status[0] != 1'b1) fail("pending not shown");
    wr(1, R_LEN, 0);
    wr(1, R_CYCLE, 1000);
    wr(1, R_CTRL, 1, 1'b1);
    wr(0, 12'h0F0, 0, 1'b1);
    wr(-1, R_IRQ_EN, 32'hFF);
    start_traffic(0, 8'hFF);
    run_ns(2_100_000);
    if (!irq) fail("no swap interrupt");
    wr(-1, R_IRQ, 32'h01);
    if (irq) fail("interrupt not cleared");
  endtask

  // Shaper share at saturation and credit held while the gate is closed
  task automatic test_cbs();
    list_m         l;
    longint        total;
    real           share;
    logic   [31:0] held;
    bit            held_set;
    set_slope(0, 6, 16_384);
    set_cbs(0, 8'h40);
    start_traffic(0, 8'h44);
    run_ns(1_000_000);
    total = wire_ns[0][6] + wire_ns[0][2];
    share = real'(wire_ns[0][6]) / real'(total);
    $display("tb_gcl: MEASURE cbs_share %0.4f", share);
    if (share < 0.24 || share > 0.26) fail($sformatf("class 6 share %0.4f", share));

    l = make_list(tod + 100_000, 100_000, 0, 2);
    l.gates[0] = 8'hBF;
    l.ivl[0] = 50_000;
    l.gates[1] = 8'hFF;
    l.ivl[1] = 50_000;
    load_admin(0, l);
    request_change(0, l);
    held_set = 1'b0;
    repeat (20_000) begin
      @(negedge clk);
      if (!dut_gates[0][6]) begin
        if (held_set && u_dut.g_port[0].u_sel.credit_r[6] != held)
          fail("credit changed while the gate was closed");
        held     = u_dut.g_port[0].u_sel.credit_r[6];
        held_set = 1'b1;
      end else begin
        held_set = 1'b0;
      end
    end
  endtask

  // A shaped class and the class below it, both always backlogged, with every
  // gate open. The shaped class must get IDLE_SLOPE / 65,536 of the wire time
  // over the window, to within one frame of each class.
  task automatic cbs_backlog(int c, int slope, int own_min, int own_max, int low_min, int low_max,
                             longint span);
    longint t0;
    longint w0;
    longint low0;
    real    share;
    real    low_share;
    real    target;
    real    tolerance;
    set_slope(0, c, slope);
    set_cbs(0, 8'(1 << c));
    start_traffic(0, 8'(3 << (c - 1)));
    fill_len[0][c]   = own_min;
    fill_max[0][c]   = own_max;
    fill_len[0][c-1] = low_min;
    fill_max[0][c-1] = low_max;
    run_ns(20_000);

    t0   = tod;
    w0   = wire_beat_ns[0][c];
    low0 = wire_beat_ns[0][c-1];
    clear_gaps(0);
    run_ns(span);
    share     = real'(wire_beat_ns[0][c] - w0) / real'(tod - t0);
    low_share = real'(wire_beat_ns[0][c-1] - low0) / real'(tod - t0);
    target    = real'(slope) / 65_536.0;
    tolerance = 8.0 * real'(own_max + 20 + low_max + 20) / real'(tod - t0);
    $display("tb_gcl: MEASURE class %0d share %0.4f target %0.4f tolerance %0.4f, class %0d share %0.4f",
             c, share, target, tolerance, c - 1, low_share);
    $display("tb_gcl: MEASURE wire use %0.4f", share + low_share);
    show_gaps(0);
    if (share < target - tolerance || share > target + tolerance)
      fail($sformatf("class %0d share %0.4f, target %0.4f within %0.4f", c, share, target, tolerance));
    if (sent[0][c-1] == 0) fail("lower class sent nothing");
    if (starts_shaped == 0) fail("no shaped frame started");
  endtask

  // Short shaped frames above full-size ones
  task automatic test_cbs_short();
    cbs_backlog(3, 17_649, 64, 64, 1518, 1518, 400_000);
  endtask

  // Frames of 64 to 300 bytes in both classes
  task automatic test_cbs_equal();
    cbs_backlog(3, 34_334, 64, 300, 64, 300, 1_000_000);
  endtask

  // Frames of 1,000 to 1,518 bytes in class 2 below 64-byte frames of a
  // shaped class 3, whose credit often comes back to zero in the last beats of
  // a class 2 frame. The lane asks 48 beats ahead, which still starts the
  // next frame within the guard band's 1,024 ns of its grant. Class 3 must win
  // every boundary at which its credit has come back.
  task automatic test_cbs_late();
    set_slope(0, 3, 3_460);
    set_cbs(0, 8'h08);
    watch_tc = 3;
    ask_lead = 48;
    start_traffic(0, 8'h0C);
    fill_len[0][3] = 64;
    fill_len[0][2] = 1000;
    fill_max[0][2] = 1518;
    clear_gaps(0);
    run_ns(3_000_000);
    $display("tb_gcl: MEASURE boundaries after a late credit: %0d won, %0d lost, %0d still in debt",
             boundary_won, boundary_lost, boundary_debt);
    show_gaps(0);
    if (boundary_won < 5 || boundary_debt < 5)
      fail($sformatf("%0d boundaries won and %0d in debt, 5 of each needed", boundary_won, boundary_debt));
  endtask

  // Local frames of class 2 below a shaped class 3, both classes backlogged.
  // While class 3 holds back the classes below it, the local frame must still
  // be granted.
  task automatic test_local_defer();
    frame_t f;
    port_cfg[0].ptp_tc = 3'd2;
    f.len              = 68;
    f.known            = 1'b1;
    f.local_src        = 1'b1;
    f.tc               = 2;
    set_slope(0, 3, 26_214);
    set_cbs(0, 8'h08);
    start_traffic(0, 8'h0C);
    fill_len[0][3] = 200;
    fill_max[0][3] = 600;
    fill_len[0][2] = 64;
    fill_max[0][2] = 1518;
    repeat (40) begin
      run_ns($urandom_range(2_000, 8_000));
      local_q[0].push_back(f);
    end
    run_ns(2 * 8 * (1_522 + 20) + 2_000);
    $display("tb_gcl: MEASURE local frames granted past a waiting shaped class: %0d of 40",
             local_past_wait[0]);
    if (local_q[0].size() != 0) fail("local frames left");
    if (local_past_wait[0] < 10)
      fail($sformatf("only %0d local frames granted past a waiting class", local_past_wait[0]));
  endtask

  // A local frame and a queue frame of the PTP class in one cycle
  task automatic test_local();
    frame_t f;
    port_cfg[0].ptp_tc = 3'd5;
    f.len              = 68;
    f.known            = 1'b1;
    f.local_src        = 1'b1;
    f.tc               = 5;
    start_traffic(0, 8'h20);
    repeat (20) begin
      run_ns(3_000);
      local_q[0].push_back(f);
      @(negedge clk);
    end

    // The last local frame can wait for the queue frame on the wire and the
    // one already granted behind it, two frames of 1,522 bytes and their gaps
    run_ns(2 * 8 * (1_522 + 20) + 2_000);
    if (local_q[0].size() != 0) fail("local frames left");
  endtask

  // Reset in mid-traffic, an access in the first cycle after it
  task automatic test_reset();
    list_m        l;
    logic  [31:0] status;
    l = random_list(tod + 60_000, 4, 5_000, 20_000);
    load_admin(0, l);
    request_change(0, l);
    start_traffic(0, 8'hFF);
    run_ns(150_000);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grant[p].valid) fail("grant during reset");
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      oper_ok[p]   = 1'b0;
      next_ok[p]   = 1'b0;
      lane_next[p] = 1'b0;
    end
    rst_n = 1'b1;
    rd(0, R_STATUS, status);
    if (status[1:0] != 2'b00) fail("state kept through reset");
    run_ns(100_000);
  endtask

  // Writes that reach the list RAM at the held entry
  int held_hits = 0;

  always @(negedge clk) begin
    if (u_dut.g_port[0].u_sched.i_list_req.valid && u_dut.g_port[0].u_sched.i_list_req.write &&
        u_dut.g_port[0].u_sched.ent_valid_r &&
        u_dut.g_port[0].u_sched.ram_addr ==
          {u_dut.g_port[0].u_sched.ent_bank_r, u_dut.g_port[0].u_sched.ent_idx_r})
      held_hits++;
  end

  // Write of the admin entry that the engine holds in its entry register. The
  // register window refuses admin writes while the change is pending, which is
  // the only time the engine reads the admin list, so the refusal is forced off
  // for this one write. After the swap the gates must follow the list as last
  // written.
  task automatic test_held();
    list_m       l;
    int          index;
    int          hits;
    logic  [7:0] gates;
    l = make_list(tod + 100_000, 60_000, 0, 6);
    for (int i = 0; i < l.len; i++) begin
      l.gates[i] = 8'($urandom());
      l.ivl[i]   = 10_000;
    end
    load_admin(0, l);
    request_change(0, l);
    start_traffic(0, 8'hFF);

    while (!(u_dut.g_port[0].u_sched.ent_valid_r &&
             u_dut.g_port[0].u_sched.ent_bank_r != u_dut.g_port[0].u_sched.oper_bank_r &&
             u_dut.g_port[0].u_sched.ent_idx_r != '0))
      @(negedge clk);
    index = int'(u_dut.g_port[0].u_sched.ent_idx_r);
    gates = ~l.gates[index];

    force u_dut.u_regs.pending = 1'b0;
    wr(0, R_INDEX, 32'(index));
    wr(0, R_GATES, 32'(gates));
    hits = held_hits;
    wr(0, R_IVL, 32'(l.ivl[index]));
    release u_dut.u_regs.pending;
    if (held_hits == hits) fail($sformatf("write of entry %0d missed the entry register", index));
    next_m[0].gates[index] = gates;

    run_ns(200_000);
    if (oper_ok[0] != 1'b1) fail("no swap");
  endtask

  // The same write without the force, as software would make it. While the
  // change is pending the write of LIST_INTERVAL is refused and neither the
  // RAM nor the entry register changes. After the swap the entry register
  // holds oper entries only, and a write of the same admin index is taken
  // without reaching them.
  task automatic test_held_refused();
    list_m       l;
    int          index;
    int          hits;
    logic [31:0] value;
    l = make_list(tod + 100_000, 60_000, 0, 6);
    for (int i = 0; i < l.len; i++) begin
      l.gates[i] = 8'($urandom());
      l.ivl[i]   = 10_000;
    end
    load_admin(0, l);
    request_change(0, l);
    start_traffic(0, 8'hFF);

    while (!(u_dut.g_port[0].u_sched.ent_valid_r &&
             u_dut.g_port[0].u_sched.ent_bank_r != u_dut.g_port[0].u_sched.oper_bank_r &&
             u_dut.g_port[0].u_sched.ent_idx_r != '0))
      @(negedge clk);
    index = int'(u_dut.g_port[0].u_sched.ent_idx_r);

    hits = held_hits;
    wr(0, R_INDEX, 32'(index));
    wr(0, R_GATES, 32'(~l.gates[index]));
    wr(0, R_IVL, 32'(l.ivl[index] + 512), 1'b1);
    if (held_hits != hits) fail($sformatf("refused write of entry %0d reached the list RAM", index));
    if (!u_dut.g_port[0].u_sched.ent_valid_r)
      fail($sformatf("refused write of entry %0d dropped the entry register", index));

    run_ns(200_000);
    if (oper_ok[0] != 1'b1) fail("no swap");
    wr(0, R_INDEX, 32'(index) | 32'h100);
    rd(0, R_GATES, value);
    if (value[7:0] != l.gates[index]) fail($sformatf("oper entry %0d gates %02x", index, value[7:0]));
    rd(0, R_IVL, value);
    if (value != 32'(l.ivl[index])) fail($sformatf("oper entry %0d interval %0d", index, value));

    // After the swap, the admin entry of the index now in use
    while (!(u_dut.g_port[0].u_sched.ent_valid_r &&
             u_dut.g_port[0].u_sched.ent_bank_r == u_dut.g_port[0].u_sched.oper_bank_r))
      @(negedge clk);
    index = int'(u_dut.g_port[0].u_sched.ent_idx_r);
    hits  = held_hits;
    wr(0, R_INDEX, 32'(index));
    wr(0, R_GATES, 32'(~l.gates[index]));
    wr(0, R_IVL, 32'(l.ivl[index] + 512));
    if (held_hits != hits) fail($sformatf("admin write of entry %0d reached the oper entry", index));
    run_ns(100_000);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "open";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    tod       = 64'd1_700_000_000 * NS_SEC + 64'd999_000_000;
    set_pulse = 1'b0;
    drive_tod();
    reg_req    = '0;
    qhead      = '0;
    local_head = '0;
    sel_req    = '0;
    tx_beat    = '0;
    tx_ready   = '0;
    port_cfg   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p].ptp_tc = 3'd7;
      oper_ok[p]         = 1'b0;
      next_ok[p]         = 1'b0;
      lane_next[p]       = 1'b0;
      lane_send[p]       = 1'b0;
      last_end[p]        = 0;
      holds[p]           = 0;
      overruns[p]        = 0;
      local_past_wait[p] = 0;
      asked_on_wire[p]   = 1'b0;
      sent_any[p]        = 1'b0;
      clear_gaps(p);
      for (int c = 0; c < NUM_TC; c++) begin
        fill_on[p][c]      = 1'b0;
        fill_len[p][c]     = 0;
        fill_max[p][c]     = 0;
        max_sdu[p][c]      = 0;
        sent[p][c]         = 0;
        wire_ns[p][c]      = 0;
        wire_beat_ns[p][c] = 0;
        slope_set[p][c]    = 0;
        credit_m[p][c]     = 0;
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // queueMaxSDU on a few classes
    max_sdu[0][3] = 1200;
    wr(0, R_MAX_SDU + 12'h0C, 1200);

    case (test)
      "open":         test_open();
      "basic":        test_basic();
      "short":        test_short();
      "tiny":         test_tiny();
      "past":         test_past();
      "late":         test_late();
      "ext":          test_ext();
      "tod":          test_tod();
      "tod_pending":  test_tod_pending();
      "requests":     test_requests();
      "cbs":          test_cbs();
      "cbs_short":    test_cbs_short();
      "cbs_equal":    test_cbs_equal();
      "cbs_late":     test_cbs_late();
      "local_defer":  test_local_defer();
      "local":        test_local();
      "reset":        test_reset();
      "held":         test_held();
      "held_refused": test_held_refused();
      "cycle_short":  test_cycle_short();
      default:        fail({"unknown test ", test});
    endcase
    expect_no_overrun();

    for (int c = 0; c < NUM_TC; c++) begin
      $display("tb_gcl: port 0 class %0d frames %0d", c, sent[0][c]);
    end
    if (errors == 0) $display("tb_gcl: PASS %s", test);
    else $display("tb_gcl: FAIL %s, %0d errors", test, errors);
    $finish;
  end

endmodule
