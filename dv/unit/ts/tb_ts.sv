// =============================================================================
// tb_ts.sv : unit testbench of the two-step table
// =============================================================================

`timescale 1ns / 1ps

module tb_ts;

  import zt_pkg::*;
  import zt_corr_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void ts_reset();
  import "DPI-C" function int ts_set_of(input int is_dreq, input int domain, input int id_hi,
                                        input longint id_lo, input int seq, input int port);
  import "DPI-C" function longint ts_id_for_set(input int is_dreq, input int domain,
                                                input int id_hi, input longint id_lo,
                                                input int seq, input int port, input int set);
  import "DPI-C" function int ts_insert(input int is_dreq, input int domain, input int id_hi,
                                        input longint id_lo, input int seq, input int port,
                                        input longint value, input int epoch,
                                        input int skip_set, input int skip_way);
  import "DPI-C" function int ts_lookup(input int is_dreq, input int domain, input int id_hi,
                                        input longint id_lo, input int seq, input int port,
                                        output longint value);
  import "DPI-C" function int ts_read(input int set, input int way, input int clear,
                                      input int now_epoch, output int entry, output int seq,
                                      output int id0, output int id1, output int id2,
                                      output longint value);
  import "DPI-C" function int ts_occupancy();
  import "DPI-C" function int ts_last_set();
  import "DPI-C" function int ts_last_way();
  import "DPI-C" function int ts_age_all();

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int LANE_LKP = NUM_PORTS;
  localparam int IN_LKP   = 2 * NUM_PORTS;
  localparam int NUM_REQ  = 2 * NUM_PORTS + NUM_BPORTS;
  localparam int WAIT_MAX = TS_REQS - 1;
  localparam int WATCHDOG = 400_000;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #8 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  ts_ins_t     [NUM_PORTS-1:0]  ins;
  logic        [NUM_PORTS-1:0]  ins_gnt;
  ts_lkp_req_t [NUM_PORTS-1:0]  lane_lkp;
  ts_lkp_rsp_t [NUM_PORTS-1:0]  lane_rsp;
  ts_lkp_req_t [NUM_BPORTS-1:0] in_lkp;
  ts_lkp_rsp_t [NUM_BPORTS-1:0] in_rsp;
  reg_req_t                     reg_req;
  reg_rsp_t                     reg_rsp;
  logic                         irq;
  glob_evt_t                    glob_evt;

  zt_corr_ts dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_ins      (ins),
    .o_ins_gnt  (ins_gnt),
    .i_lane_lkp (lane_lkp),
    .o_lane_rsp (lane_rsp),
    .i_in_lkp   (in_lkp),
    .o_in_rsp   (in_rsp),
    .i_reg_req  (reg_req),
    .o_reg_rsp  (reg_rsp),
    .o_irq      (irq),
    .o_glob_evt (glob_evt)
  );

  // ===========================================================================
  // Requests
  // ===========================================================================

  // Request r: 0 to 7 lane inserts, 8 to 15 lane lookups, 16 to 24 ingress
  // lookups
  typedef struct {
    ts_key_t key;
    int      port;
    longint  value;
  } op_t;

  op_t    pend_q[NUM_REQ][$];
  bit     active[NUM_REQ];
  op_t    cur[NUM_REQ];
  int     errors = 0;
  int     checked = 0;
  int     hits = 0;
  int     misses = 0;
  int     refused = 0;
  int     dut_hits = 0;
  int     dut_misses = 0;
  int     worst_wait = 0;
  int     lane_only_worst = 0;

  function automatic int key_set(ts_key_t k, int port);
    return ts_set_of(int'(k.is_dreq), int'(k.domain), int'(k.port_id[79:64]),
                     longint'(k.port_id[63:0]), int'(k.seq_id), port);
  endfunction

  // Random key, or one forced into the given set
  function automatic ts_key_t new_key(int port, int set);
    ts_key_t k;
    k.is_dreq = 1'($urandom_range(1));
    k.domain  = 8'($urandom_range(3));
    k.port_id = {16'($urandom_range(3)), $urandom, $urandom};
    k.seq_id  = 16'($urandom);
    if (set >= 0) begin
      k.port_id[63:0] = 64'(ts_id_for_set(int'(k.is_dreq), int'(k.domain), int'(k.port_id[79:64]),
                                          longint'(k.port_id[63:0]), int'(k.seq_id), port, set));
    end
    return k;
  endfunction

  task automatic queue_insert(int lane, ts_key_t k, longint value);
    pend_q[lane].push_back('{key: k, port: lane, value: value});
  endtask

  task automatic queue_lane_lookup(int lane, ts_key_t k);
    pend_q[LANE_LKP + lane].push_back('{key: k, port: lane, value: 0});
  endtask

  task automatic queue_in_lookup(int lane, ts_key_t k, int port);
    pend_q[IN_LKP + lane].push_back('{key: k, port: port, value: 0});
  endtask

  // Drivers, one request at a time per requester, held until served
  always @(posedge clk) begin
    if (!rst_n) begin
      ins      <= '0;
      lane_lkp <= '0;
      in_lkp   <= '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        active[r] = 1'b0;
      end
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        bit done;
        if (r < NUM_PORTS) begin
          done = ins_gnt[r];
        end else if (r < IN_LKP) begin
          done = lane_rsp[r - LANE_LKP].valid;
        end else begin
          done = in_rsp[r - IN_LKP].valid;
        end
        if (active[r] && done) begin
          active[r] = 1'b0;
        end
        if (!active[r] && pend_q[r].size() != 0 && !(done && $urandom_range(1) == 0)) begin
          cur[r]    = pend_q[r].pop_front();
          active[r] = 1'b1;
        end
        if (r < NUM_PORTS) begin
          ins[r].valid <= active[r];
          ins[r].port  <= PORT_W'(cur[r].port);
          ins[r].key   <= cur[r].key;
          ins[r].value <= CORR_W'(cur[r].value);
        end else if (r < IN_LKP) begin
          lane_lkp[r - LANE_LKP].valid <= active[r];
          lane_lkp[r - LANE_LKP].port  <= PORT_W'(cur[r].port);
          lane_lkp[r - LANE_LKP].key   <= cur[r].key;
        end else begin
          in_lkp[r - IN_LKP].valid <= active[r];
          in_lkp[r - IN_LKP].port  <= PORT_W'(cur[r].port);
          in_lkp[r - IN_LKP].key   <= cur[r].key;
        end
      end
    end
  end

  // ===========================================================================
  // Register window
  // ===========================================================================

  localparam logic [11:0] TS_CTRL      = 12'h000;
  localparam logic [11:0] TS_AGE_TICK  = 12'h004;
  localparam logic [11:0] TS_OCCUPANCY = 12'h008;
  localparam logic [11:0] TS_EPOCH     = 12'h00C;
  localparam logic [11:0] TS_CMD       = 12'h010;
  localparam logic [11:0] TS_ENTRY     = 12'h014;
  localparam logic [11:0] TS_SEQ_ID    = 12'h018;
  localparam logic [11:0] TS_PORT_ID0  = 12'h01C;
  localparam logic [11:0] TS_PORT_ID1  = 12'h020;
  localparam logic [11:0] TS_PORT_ID2  = 12'h024;
  localparam logic [11:0] TS_VALUE_LO  = 12'h028;
  localparam logic [11:0] TS_VALUE_HI  = 12'h02C;

  bit     cmd_wait = 0;
  bit     cmd_clear;
  int     cmd_set;
  int     cmd_way;
  bit     reg_err;

  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited = 0;
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata, strb: 4'hF};
    if (write && addr == TS_CMD) begin
      cmd_wait  = 1;
      cmd_set   = int'(wdata[7:2]);
      cmd_way   = int'(wdata[1:0]);
      cmd_clear = wdata[8];
    end
    @(posedge clk);
    reg_req <= '0;
    while (!reg_rsp.ready) begin
      @(posedge clk);
      waited++;
      if (waited > 32) begin
        $error("register access at %03x not answered", addr);
        errors++;
        break;
      end
    end
    rdata   = reg_rsp.rdata;
    reg_err = reg_rsp.err;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] got;
    reg_read(addr, got);
    checked++;
    if (got !== want || reg_err) begin
      $error("%s: register %03x is %08x, expected %08x", what, addr, got, want);
      errors++;
    end
  endtask

  // ===========================================================================
  // Grant order and model
  // ===========================================================================

  // A grant at cycle t is seen as an insert grant at t, a lookup answer at
  // t + 3, or a command answer at t + 3. Slot t is replayed on the model at
  // t + 3, in grant order.
  typedef enum int {
    G_NONE,
    G_INS,
    G_LKP,
    G_CMD
  } gkind_e;

  typedef struct {
    gkind_e kind;
    int     req;
    op_t    op;
    bit     hit;
    longint value;
  } grant_t;

  grant_t slot[8];
  int     exp_set_full = 0;
  int     got_set_full = 0;
  int     got_aged = 0;
  int     model_epoch = 0;
  bit     lanes_only = 0;
  int     wait_cnt[NUM_REQ];

  function automatic void note_wait(int r, int waited);
    if (waited > worst_wait) begin
      worst_wait = waited;
    end
    if (lanes_only && waited > lane_only_worst) begin
      lane_only_worst = waited;
    end
    if (waited > WAIT_MAX) begin
      $error("request %0d waited %0d cycles for its grant", r, waited);
      errors++;
    end
  endfunction

  function automatic void take_slot(longint t, grant_t g);
    int i = int'(t % 8);
    if (slot[i].kind != G_NONE) begin
      $error("two grants in cycle %0d", t);
      errors++;
    end
    slot[i] = g;
  endfunction

  // Removal of the grant before, which an insert granted next may not use
  longint rm_cycle = -10;
  int     rm_set;
  int     rm_way;

  function automatic void replay(grant_t g, longint t);
    longint value;
    int     way;
    int     hit;
    bit     near;
    near = (rm_cycle == t - 1);
    case (g.kind)
      G_INS: begin
        way = ts_insert(int'(g.op.key.is_dreq), int'(g.op.key.domain),
                        int'(g.op.key.port_id[79:64]), longint'(g.op.key.port_id[63:0]),
                        int'(g.op.key.seq_id), g.op.port, g.op.value, model_epoch,
                        near ? rm_set : -1, near ? rm_way : -1);
        if (way < 0) begin
          exp_set_full++;
          refused++;
        end
      end
      G_LKP: begin
        hit = ts_lookup(int'(g.op.key.is_dreq), int'(g.op.key.domain),
                        int'(g.op.key.port_id[79:64]), longint'(g.op.key.port_id[63:0]),
                        int'(g.op.key.seq_id), g.op.port, value);
        checked++;
        if (hit != int'(g.hit) || (hit != 0 && value != g.value)) begin
          $error("lookup of set %0d by request %0d: hit %0d value %0h, expected hit %0d value %0h",
                 key_set(g.op.key, g.op.port), g.req, g.hit, g.value, hit, value);
          errors++;
        end
        hits += hit;
        misses += (hit == 0);
        dut_hits += int'(g.hit);
        dut_misses += int'(!g.hit);
        if (hit != 0) begin
          rm_cycle = t;
          rm_set   = ts_last_set();
          rm_way   = ts_last_way();
        end
      end
      default: begin
      end
    endcase
  endfunction

  // Command results are compared once the command has been replayed
  bit     cmd_pending = 0;
  int     cmd_entry;
  int     cmd_seq;
  int     cmd_id0;
  int     cmd_id1;
  int     cmd_id2;
  longint cmd_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 8; i++) begin
        slot[i].kind = G_NONE;
      end
    end else begin
      grant_t g;
      // Requests as presented to the table, which holds them until served
      for (int r = 0; r < NUM_PORTS; r++) begin
        if (ins_gnt[r]) begin
          g = '{kind: G_INS, req: r, op: '{key: ins[r].key, port: int'(ins[r].port),
                                          value: longint'(ins[r].value)}, hit: 0, value: 0};
          take_slot(cycle, g);
          note_wait(r, wait_cnt[r]);
          wait_cnt[r] = 0;
        end else if (ins[r].valid) begin
          wait_cnt[r]++;
        end
      end
      for (int r = LANE_LKP; r < NUM_REQ; r++) begin
        ts_lkp_rsp_t rsp;
        ts_lkp_req_t req;
        rsp = (r < IN_LKP) ? lane_rsp[r - LANE_LKP] : in_rsp[r - IN_LKP];
        req = (r < IN_LKP) ? lane_lkp[r - LANE_LKP] : in_lkp[r - IN_LKP];
        if (rsp.valid) begin
          g = '{kind: G_LKP, req: r, op: '{key: req.key, port: int'(req.port), value: 0},
                hit: rsp.hit, value: longint'(rsp.corr)};
          take_slot(cycle - 3, g);
          note_wait(r, wait_cnt[r] - 3);
          wait_cnt[r] = 0;
        end else if (req.valid) begin
          wait_cnt[r]++;
        end
      end
      if (cmd_wait && reg_rsp.ready) begin
        cmd_wait = 0;
        g = '{kind: G_CMD, req: 0, op: '{key: '0, port: 0, value: 0}, hit: 0, value: 0};
        take_slot(cycle - 3, g);
        if (ts_read(cmd_set, cmd_way, int'(cmd_clear), model_epoch, cmd_entry, cmd_seq, cmd_id0,
                    cmd_id1, cmd_id2, cmd_value) != 0) begin
          rm_cycle = cycle - 3;
          rm_set   = cmd_set;
          rm_way   = cmd_way;
        end
        cmd_pending = 1;
      end

      // Slots before t - 3 are complete
      replay(slot[int'((cycle + 5) % 8)], cycle - 3);
      slot[int'((cycle + 5) % 8)].kind = G_NONE;

      got_set_full += glob_evt.ts_set_full;
      got_aged     += glob_evt.ts_aged;
      if (irq) begin
        $error("interrupt raised");
        errors++;
      end
      if (cycle > WATCHDOG) begin
        $error("watchdog");
        errors++;
        $finish;
      end
    end
  end

  // The command is replayed on the model when it answers, before the three
  // slots still open. Those can only hold operations granted after it.
  task automatic read_entry(int set, int way, bit clear, string what);
    logic [31:0] got;
    cmd_pending = 0;
    reg_write(TS_CMD, {23'd0, clear, 6'(set), 2'(way)});
    wait (cmd_pending);
    if (cmd_entry[0] == 1'b0) begin
      // Only VALID is defined for a free way
      reg_read(TS_ENTRY, got);
      checked++;
      if (got[0] !== 1'b0) begin
        $error("%s: set %0d way %0d reads valid (%08x), model holds %0d entries", what, set, way,
               got, ts_occupancy());
        errors++;
      end
      return;
    end
    reg_expect(TS_ENTRY, cmd_entry, what);
    reg_expect(TS_SEQ_ID, cmd_seq, what);
    reg_expect(TS_PORT_ID0, cmd_id0, what);
    reg_expect(TS_PORT_ID1, cmd_id1, what);
    reg_expect(TS_PORT_ID2, cmd_id2, what);
    reg_expect(TS_VALUE_LO, cmd_value[31:0], what);
    reg_expect(TS_VALUE_HI, cmd_value[63:32], what);
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 8) begin
      bit busy = 0;
      @(posedge clk);
      for (int r = 0; r < NUM_REQ; r++) begin
        busy |= active[r] || pend_q[r].size() != 0;
      end
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  task automatic check_state(string what);
    wait_idle();
    reg_expect(TS_OCCUPANCY, ts_occupancy(), what);
    if (got_set_full != exp_set_full) begin
      $error("%s: %0d refused inserts counted, expected %0d", what, got_set_full, exp_set_full);
      errors++;
    end
    $display("%s: %0d checks, %0d hits, %0d misses, %0d refused, worst wait %0d, errors %0d",
             what, checked, hits, misses, refused, worst_wait, errors);
  endtask

  // Reset with no request in flight, after which the table is empty and
  // aging runs with its reset settings
  task automatic quiet_reset();
    wait_idle();
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    ts_reset();
    exp_set_full = 0;
    got_set_full = 0;
    rst_n <= 1'b1;
    reg_expect(TS_OCCUPANCY, 0, "after a quiet reset");
  endtask

  // Every entry is read back by set and way
  task automatic read_all(string what);
    for (int s = 0; s < TS_SETS; s++) begin
      for (int w = 0; w < TS_WAYS; w++) begin
        read_entry(s, w, 1'b0, what);
      end
    end
  endtask

  // ===========================================================================
  // Load rule
  // ===========================================================================

  // A source sends events with consecutive sequenceIds, each with one entry
  // on every port of its mask. Its live events run from first to next - 1.
  typedef struct {
    ts_key_t              key;
    logic [NUM_PORTS-1:0] ports;
    int                   first;
    int                   next;
  } source_t;

  localparam int NUM_SOURCES = 5;
  localparam int WINDOW      = 8;

  source_t src[NUM_SOURCES];
  int      set_live[TS_SETS];
  bit      rule_stored[longint];
  int      rule_refused = 0;
  int      rule_hits = 0;
  int      rule_misses = 0;

  function automatic ts_key_t src_key(int s, int seq);
    ts_key_t k;
    k        = src[s].key;
    k.seq_id = 16'(seq);
    return k;
  endfunction

  function automatic longint entry_id(int s, int seq, int port);
    return (longint'(s) << 24) | (longint'(seq & 16'hFFFF) << 4) | longint'(port);
  endfunction

  // New source on the given ports, with its fold made equal to that of
  // source like when like is not negative
  task automatic new_source(int s, bit is_dreq, logic [NUM_PORTS-1:0] ports, int seq, int like);
    src[s].key.is_dreq = is_dreq;
    src[s].key.domain  = 8'($urandom);
    src[s].key.port_id = {16'($urandom), $urandom, $urandom};
    src[s].key.seq_id  = '0;
    if (like >= 0) begin
      src[s].key.port_id[63:0] =
          64'(ts_id_for_set(int'(is_dreq), int'(src[s].key.domain),
                            int'(src[s].key.port_id[79:64]), longint'(src[s].key.port_id[63:0]),
                            0, 0, key_set(src[like].key, 0)));
    end
    src[s].ports = ports;
    src[s].first = seq;
    src[s].next  = seq;
  endtask

  // Next event of source s. By the rule an insert is refused exactly when
  // four live entries are already in its set.
  task automatic send_event(int s);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (src[s].ports[p]) begin
        automatic ts_key_t k = src_key(s, src[s].next);
        automatic int set = key_set(k, p);
        if (set_live[set] == TS_WAYS) begin
          rule_refused++;
        end else begin
          set_live[set]++;
          rule_stored[entry_id(s, src[s].next, p)] = 1'b1;
        end
        queue_insert(p, k, {$urandom, $urandom});
      end
    end
    src[s].next++;
  endtask

  // Follow_Up of the oldest Sync, looked up by each egress lane, or
  // Delay_Resp of the oldest Delay_Req, looked up by the ingress lane
  task automatic answer_event(int s);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (src[s].ports[p]) begin
        automatic ts_key_t k = src_key(s, src[s].first);
        automatic longint id = entry_id(s, src[s].first, p);
        if (rule_stored.exists(id)) begin
          rule_stored.delete(id);
          set_live[key_set(k, p)]--;
          rule_hits++;
        end else begin
          rule_misses++;
        end
        if (k.is_dreq) begin
          queue_in_lookup(p, k, p);
        end else begin
          queue_lane_lookup(p, k);
        end
      end
    end
    src[s].first++;
  endtask

  // Sources 0 to n - 1 fill their windows of eight events
  task automatic fill_sources(int n);
    for (int e = 0; e < WINDOW; e++) begin
      for (int s = 0; s < n; s++) begin
        send_event(s);
      end
      wait_idle();
    end
  endtask

  // Every live event of sources 0 to n - 1 is answered
  task automatic drain_sources(int n);
    for (int s = 0; s < n; s++) begin
      while (src[s].first != src[s].next) begin
        answer_event(s);
      end
    end
    wait_idle();
  endtask

  // Each round answers the oldest event of every source and then sends the
  // next, so every window holds eight events when the inserts are granted
  task automatic slide_sources(int n, int rounds);
    int order[$];
    for (int s = 0; s < n; s++) begin
      order.push_back(s);
    end
    for (int r = 0; r < rounds; r++) begin
      order.shuffle();
      foreach (order[i]) begin
        answer_event(order[i]);
      end
      wait_idle();
      foreach (order[i]) begin
        send_event(order[i]);
      end
      wait_idle();
    end
  endtask

  function automatic int rule_occupancy();
    int n = 0;
    foreach (set_live[i]) begin
      n += set_live[i];
    end
    return n;
  endfunction

  // Outcome of a load case against the counts the rule predicts
  int load_base_full;
  int load_base_hit;
  int load_base_miss;
  int load_base_rule_hit;
  int load_base_rule_miss;
  int load_base_rule_refused;

  task automatic load_start();
    wait_idle();
    load_base_full         = got_set_full;
    load_base_hit          = dut_hits;
    load_base_miss         = dut_misses;
    load_base_rule_hit     = rule_hits;
    load_base_rule_miss    = rule_misses;
    load_base_rule_refused = rule_refused;
  endtask

  task automatic load_check(string what, int want_refused, int want_miss);
    int full;
    int hit;
    int miss;
    wait_idle();
    full = got_set_full - load_base_full;
    hit  = dut_hits - load_base_hit;
    miss = dut_misses - load_base_miss;
    checked++;
    if (rule_refused - load_base_rule_refused != want_refused ||
        rule_misses - load_base_rule_miss != want_miss) begin
      $error("%s: the rule gives %0d refused and %0d misses, the case was built for %0d and %0d",
             what, rule_refused - load_base_rule_refused, rule_misses - load_base_rule_miss,
             want_refused, want_miss);
      errors++;
    end
    checked++;
    if (full != want_refused || hit != rule_hits - load_base_rule_hit || miss != want_miss) begin
      $error("%s: %0d inserts refused, %0d hits, %0d misses, expected %0d, %0d and %0d", what,
             full, hit, miss, want_refused, rule_hits - load_base_rule_hit, want_miss);
      errors++;
    end
    $display("%s: %0d inserts refused, %0d hits, %0d misses", what, full, hit, miss);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  ts_key_t key_pool[$];
  int      key_port[$];
  int      seq_base;
  int      base_miss;
  int      base_refused;
  int      base_hit;
  int      epoch_start;
  longint  cycle_start;

  initial begin
    int          seed;
    logic [31:0] data;
    ts_key_t     k;
    ts_key_t     same_set[6];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    reg_req = '0;
    ts_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // The hash of the design against the one of the specification
    for (int i = 0; i < 1000; i++) begin
      automatic int port = $urandom_range(NUM_BPORTS - 1);
      k = new_key(port, (i % 2 == 0) ? $urandom_range(TS_SETS - 1) : -1);
      if (int'(ts_hash(k, TS_PORT_SET_W'(port))) != key_set(k, port)) begin
        $error("hash of %h port %0d is %0d, expected %0d", k, port, ts_hash(k, TS_PORT_SET_W'(port)),
               key_set(k, port));
        errors++;
        break;
      end
    end

    // First cycle after reset: a register read and an insert together
    queue_insert(0, new_key(0, -1), 64'h1234_5678_9ABC);
    reg_expect(TS_CTRL, 32'h0000_1001, "reset");
    reg_expect(TS_AGE_TICK, 32'h0000_0200, "reset");
    reg_write(TS_CTRL, 32'h0000_1000);
    reg_expect(TS_CTRL, 32'h0000_1000, "aging off");
    reg_read(12'h030, data);
    if (!reg_err) begin
      $error("access to an unlisted offset answered without error");
      errors++;
    end
    check_state("first cycle");

    // Insert and look up, hit removes, second lookup misses
    for (int i = 0; i < 40; i++) begin
      automatic int lane = $urandom_range(NUM_PORTS - 1);
      k = new_key(lane, -1);
      queue_insert(lane, k, {$urandom, $urandom});
      wait_idle();
      if ($urandom_range(1)) begin
        queue_lane_lookup(lane, k);
      end else begin
        queue_in_lookup($urandom_range(NUM_BPORTS - 1), k, lane);
      end
      wait_idle();
      queue_lane_lookup(lane, k);
      k.seq_id++;
      queue_lane_lookup(lane, k);
    end
    check_state("insert and look up");

    // A fifth insert into one set is refused, and a key on another port misses
    for (int i = 0; i < 6; i++) begin
      same_set[i] = new_key(2, 17);
      queue_insert(2, same_set[i], 64'(i + 1));
      wait_idle();
    end
    queue_lane_lookup(3, same_set[0]);
    wait_idle();
    read_all("full set");
    for (int i = 0; i < 6; i++) begin
      queue_lane_lookup(2, same_set[i]);
      wait_idle();
    end
    check_state("full set");

    // The same key inserted twice is found twice
    k = new_key(5, -1);
    queue_insert(5, k, 64'd100);
    wait_idle();
    queue_insert(5, k, 64'd200);
    wait_idle();
    for (int i = 0; i < 3; i++) begin
      queue_in_lookup(5, k, 5);
      wait_idle();
    end
    check_state("same key twice");

    // Full set: a way removed by a lookup is taken by an insert granted after
    // it, and an insert granted while all four ways are valid is refused
    for (int w = 0; w < TS_WAYS; w++) begin
      read_entry(40, w, 1'b1, "removal then insert");
    end
    base_miss    = misses;
    base_refused = refused;
    base_hit     = hits;
    for (int i = 0; i < 4; i++) begin
      same_set[i] = new_key(i, 40);
      queue_insert(i, same_set[i], 64'(i + 11));
      wait_idle();
    end
    queue_lane_lookup(1, same_set[1]);
    wait_idle();
    same_set[4] = new_key(5, 40);
    queue_insert(5, same_set[4], 64'd15);
    wait_idle();
    same_set[5] = new_key(6, 40);
    queue_insert(6, same_set[5], 64'd16);
    wait_idle();
    queue_lane_lookup(2, same_set[2]);
    wait_idle();
    queue_lane_lookup(6, same_set[5]);
    queue_lane_lookup(5, same_set[4]);
    queue_lane_lookup(0, same_set[0]);
    queue_lane_lookup(3, same_set[3]);
    check_state("removal then insert");
    checked++;
    if (hits - base_hit != 5 || misses - base_miss != 1 || refused - base_refused != 1) begin
      $error("removal then insert: %0d hits, %0d misses, %0d refused, expected 5, 1 and 1",
             hits - base_hit, misses - base_miss, refused - base_refused);
      errors++;
    end

    // Bursts: every requester at once, keys drawn from a small pool so that
    // sets fill, inserts meet lookups of their own key and most lookups hit
    for (int round = 0; round < 60; round++) begin
      automatic int focus = (round % 3 == 0) ? $urandom_range(TS_SETS - 1) : -1;
      for (int lane = 0; lane < NUM_PORTS; lane++) begin
        k = new_key(lane, focus);
        key_pool.push_back(k);
        key_port.push_back(lane);
        queue_insert(lane, k, {$urandom, $urandom});
      end
      for (int r = 0; r < NUM_PORTS + NUM_BPORTS; r++) begin
        automatic int pick = $urandom_range(key_pool.size() - 1);
        if (r < NUM_PORTS) begin
          queue_lane_lookup(r, key_pool[pick]);
          if (key_port[pick] != r) begin
            queue_lane_lookup(r, new_key(r, -1));
          end
        end else begin
          queue_in_lookup(r - NUM_PORTS, key_pool[pick], key_port[pick]);
        end
      end
      if (key_pool.size() > 48) begin
        void'(key_pool.pop_front());
        void'(key_port.pop_front());
      end
      if (round % 10 == 9) begin
        automatic int s = $urandom_range(TS_SETS - 1);
        read_entry(s, $urandom_range(TS_WAYS - 1), 1'($urandom_range(1)), "burst read");
      end
      if ($urandom_range(3) == 0) begin
        wait_idle();
      end else begin
        repeat ($urandom_range(12)) @(posedge clk);
      end
    end
    check_state("bursts");
    read_all("bursts");

    // Clear every entry through the register window
    for (int s = 0; s < TS_SETS; s++) begin
      for (int w = 0; w < TS_WAYS; w++) begin
        read_entry(s, w, 1'b1, "clear");
      end
    end
    check_state("clear");

    // Line rate on all eight lanes: each lane inserts a Sync and looks up
    // its Follow_Up once every 42 cycles, and no insert is lost
    lanes_only = 1;
    base_miss = misses;
    base_refused = refused;
    seq_base = $urandom_range(60000);
    for (int n = 0; n < 40; n++) begin
      for (int lane = 0; lane < NUM_PORTS; lane++) begin
        k = '{is_dreq: 1'b0, domain: 8'd0, port_id: {16'd1, 64'h0011_22FF_FE33_4455},
              seq_id: 16'(seq_base + n)};
        queue_insert(lane, k, {$urandom, $urandom});
      end
      repeat (21) @(posedge clk);
      for (int lane = 0; lane < NUM_PORTS; lane++) begin
        k = '{is_dreq: 1'b0, domain: 8'd0, port_id: {16'd1, 64'h0011_22FF_FE33_4455},
              seq_id: 16'(seq_base + n)};
        queue_lane_lookup(lane, k);
      end
      repeat (21) @(posedge clk);
    end
    lanes_only = 0;
    check_state("line rate");
    if (misses != base_miss || refused != base_refused) begin
      $error("line rate: %0d lookups missed, %0d inserts refused", misses - base_miss,
             refused - base_refused);
      errors++;
    end
    $display("line rate: worst grant wait of a lane request %0d cycles", lane_only_worst);

    // At the load rule: four sources, each with eight events in flight on
    // every port it uses, never meet a full set. Syncs of four clocks on all
    // eight ports fill the table, two of them with one fold and one across
    // the sequenceId wrap.
    check_state("before load");
    quiet_reset();
    load_start();
    new_source(0, 1'b0, '1, $urandom_range(16'hFFFF), -1);
    new_source(1, 1'b0, '1, $urandom_range(16'hFFFF), 0);
    new_source(2, 1'b0, '1, 16'hFFFB + $urandom_range(3), -1);
    new_source(3, 1'b0, '1, $urandom_range(16'hFFFF), -1);
    fill_sources(4);
    reg_expect(TS_OCCUPANCY, rule_occupancy(), "load rule, full");
    slide_sources(4, 12);
    drain_sources(4);

    // Two clocks, one on five ports, and two Delay_Req requesters on the
    // master port, one of them with the identity of the first clock
    begin
      automatic int gm = $urandom_range(NUM_PORTS - 1);
      new_source(0, 1'b0, '1, $urandom_range(16'hFFFF), -1);
      new_source(1, 1'b0, 8'b1011_0101, $urandom_range(16'hFFFF), -1);
      new_source(2, 1'b1, NUM_PORTS'(1) << gm, $urandom_range(16'hFFFF), -1);
      new_source(3, 1'b1, NUM_PORTS'(1) << gm, $urandom_range(16'hFFFF), -1);
      src[3].key.domain  = src[0].key.domain;
      src[3].key.port_id = src[0].key.port_id;
    end
    fill_sources(4);
    slide_sources(4, 12);
    drain_sources(4);
    load_check("load rule", 0, 0);
    check_state("load rule");

    // Past the load rule: with the table full, a ninth sequenceId and a
    // fifth source are refused on every port
    load_start();
    for (int s = 0; s < 4; s++) begin
      new_source(s, 1'b0, '1, $urandom_range(16'hFFFF), -1);
    end
    new_source(4, 1'b0, '1, $urandom_range(16'hFFFF), -1);
    fill_sources(4);
    reg_expect(TS_OCCUPANCY, TS_ENTRIES, "past the load rule, full");
    send_event(0);
    wait_idle();
    send_event(4);
    wait_idle();
    drain_sources(5);
    load_check("ninth sequenceId and fifth source", 2 * NUM_PORTS, 2 * NUM_PORTS);

    // With the fourth source on ports 0 to 3, its sets are the full ones. A
    // fifth source meets them on four of its eight ports, and a ninth
    // sequenceId of the fourth source on all four of its ports.
    load_start();
    for (int s = 0; s < 3; s++) begin
      new_source(s, 1'b0, '1, $urandom_range(16'hFFFF), -1);
    end
    new_source(3, 1'b0, 8'b0000_1111, $urandom_range(16'hFFFF), -1);
    new_source(4, 1'b0, '1, $urandom_range(16'hFFFF), -1);
    fill_sources(4);
    send_event(4);
    wait_idle();
    send_event(3);
    wait_idle();
    drain_sources(5);
    load_check("fifth source on a partial load", 8, 8);
    check_state("past the load rule");

    // Reset in mid-traffic empties the table, and requests resume at once
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      for (int i = 0; i < 4; i++) begin
        queue_insert(lane, new_key(lane, -1), {$urandom, $urandom});
      end
    end
    repeat (9) @(posedge clk);
    rst_n <= 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      pend_q[r].delete();
    end
    repeat (2) @(posedge clk);
    ts_reset();
    exp_set_full = 0;
    got_set_full = 0;
    rst_n <= 1'b1;
    k = new_key(4, -1);
    queue_insert(4, k, 64'd77);
    queue_in_lookup(0, new_key(4, -1), 4);
    reg_expect(TS_CTRL, 32'h0000_1001, "after reset");
    reg_write(TS_CTRL, 32'h0000_1000);
    wait_idle();
    queue_lane_lookup(4, k);
    check_state("reset");

    // Aging: entries inserted with aging off pass a limit of 3 epochs of
    // 2,048 cycles once aging runs, and later entries, with epochs of 4,096
    // cycles, stay until their turn
    for (int i = 0; i < 30; i++) begin
      automatic int lane = $urandom_range(NUM_PORTS - 1);
      queue_insert(lane, new_key(lane, -1), {$urandom, $urandom});
    end
    check_state("before aging");
    got_aged = 0;
    reg_write(TS_AGE_TICK, 32'd1);
    reg_read(TS_EPOCH, data);
    epoch_start = int'(data[7:0]);
    reg_write(TS_CTRL, 32'h0000_0301);
    cycle_start = cycle;
    repeat (16_000) @(posedge clk);
    reg_read(TS_EPOCH, data);
    begin
      automatic int ticks = int'((cycle - cycle_start) / 2048);
      automatic int moved = int'(data[7:0]) - epoch_start;
      checked++;
      if (moved < ticks - 1 || moved > ticks + 1) begin
        $error("aging: epoch moved by %0d in %0d cycles", moved, cycle - cycle_start);
        errors++;
      end
    end
    begin
      automatic int n = ts_age_all();
      if (got_aged != n) begin
        $error("aging: %0d entries removed, expected %0d", got_aged, n);
        errors++;
      end
    end
    reg_write(TS_AGE_TICK, 32'd2);
    for (int i = 0; i < 20; i++) begin
      automatic int lane = $urandom_range(NUM_PORTS - 1);
      k = new_key(lane, -1);
      key_pool.push_back(k);
      key_port.push_back(lane);
      queue_insert(lane, k, {$urandom, $urandom});
    end
    check_state("aged once");
    got_aged = 0;
    repeat (30_000) @(posedge clk);
    begin
      automatic int n = ts_age_all();
      if (got_aged != n) begin
        $error("aging: %0d later entries removed, expected %0d", got_aged, n);
        errors++;
      end
    end
    check_state("aged twice");

    if (errors == 0) begin
      $display("PASS: %0d checks", checked);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  final begin
    if (errors != 0) begin
      $error("testbench failed");
    end
  end

endmodule
