// =============================================================================
// tb_fdb.sv : unit testbench of the forwarding table
// =============================================================================

`timescale 1ns / 1ps

module tb_fdb;

  import zt_pkg::*;

  import "DPI-C" function int unsigned zt_ref_set(
    input longint unsigned mac,
    input int unsigned     vid
  );
  import "DPI-C" function int unsigned zt_ref_check();

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int     LANES        = NUM_BPORTS;
  localparam int     KEY_W        = MAC_W + VID_W;
  localparam int     LOOKUP_BOUND = 16;
  localparam int     INIT_BOUND   = 1100;
  localparam int     TABLE_BOUND  = 64;
  localparam longint WATCHDOG     = 600_000;
  localparam int     AGE_PERIOD   = 8192;
  localparam int     AGE_SWEEP    = 6000;
  localparam int     AGE_SLACK    = 64;
  localparam int     RACERS       = 6;

  typedef logic [KEY_W-1:0] key_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk   = 1'b0;
  logic rst_n = 1'b0;

  always #8 clk = ~clk;

  fdb_cfg_t                    cfg;
  lkp_req_t   [LANES-1:0]      lkp_req;
  lkp_rsp_t   [LANES-1:0]      lkp_rsp;
  learn_req_t [LANES-1:0]      learn;
  dec_t       [LANES-1:0]      dec_in;
  logic       [LANES-1:0]      dec_taken;
  dec_t                        dec_out;
  logic                        dec_out_ready;
  tbl_req_t                    tbl_req;
  tbl_rsp_t                    tbl_rsp;
  glob_evt_t                   evt;

  lkp_req_t                    lkp_req_u [LANES];
  learn_req_t                  learn_u   [LANES];
  dec_t                        dec_in_u  [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lkp_req[l] = lkp_req_u[l];
      learn[l]   = learn_u[l];
      dec_in[l]  = dec_in_u[l];
    end
  end

  zt_fdb u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_cfg       (cfg),
    .i_lkp_req   (lkp_req),
    .o_lkp_rsp   (lkp_rsp),
    .i_learn     (learn),
    .i_dec       (dec_in),
    .o_dec_taken (dec_taken),
    .o_dec       (dec_out),
    .i_dec_ready (dec_out_ready),
    .i_tbl_req   (tbl_req),
    .o_tbl_rsp   (tbl_rsp),
    .o_evt       (evt)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint cyc       = 0;
  int     errors    = 0;
  int     n_new     = 0;
  int     n_refused = 0;
  int     n_removed = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $error("watchdog: %0d cycles", cyc);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      n_new     <= n_new + int'(evt.learn_new);
      n_refused <= n_refused + int'(evt.learn_refused);
      n_removed <= n_removed + int'(evt.age_removed);
      if (evt.ts_set_full) begin
        $error("ts_set_full pulsed");
        errors++;
      end
    end
  end

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  // ===========================================================================
  // Reference table
  // ===========================================================================

  typedef struct {
    bit                  is_static;
    bit [NUM_BPORTS-1:0] mask;
    bit                  sh_valid;
    bit [SH_W-1:0]       sh;
  } ref_entry_t;

  ref_entry_t model [key_t];
  int         set_fill [FDB_SETS];

  function automatic int ref_set(key_t key);
    return int'(zt_ref_set(64'(key[MAC_W-1:0]), 32'(key[KEY_W-1:MAC_W])));
  endfunction

  function automatic key_t make_key(bit [MAC_W-1:0] mac, bit [VID_W-1:0] vid);
    return {vid, mac};
  endfunction

  // Random unicast key not yet in the model
  function automatic key_t new_key();
    key_t key;
    do begin
      key = {12'($urandom), 16'($urandom), 32'($urandom)};
      key[40] = 1'b0;
    end while (model.exists(key));
    return key;
  endfunction

  // Random new key whose set is the given one
  function automatic key_t key_in_set(int set);
    key_t key;
    do begin
      key = new_key();
    end while (ref_set(key) != set);
    return key;
  endfunction

  // 0 new, 1 refresh or move, 2 static, 3 refused
  function automatic int model_learn(key_t key, int port);
    ref_entry_t entry;
    if (model.exists(key)) begin
      if (model[key].is_static) begin
        return 2;
      end
      model[key].mask = NUM_BPORTS'(1) << port;
      return 1;
    end
    if (set_fill[ref_set(key)] >= FDB_WAYS) begin
      return 3;
    end
    entry = '{is_static: 1'b0, mask: NUM_BPORTS'(1) << port, sh_valid: 1'b0, sh: '0};
    model[key] = entry;
    set_fill[ref_set(key)]++;
    return 0;
  endfunction

  function automatic bit model_insert(key_t key, bit [NUM_BPORTS-1:0] mask, bit sh_valid,
                                      bit [SH_W-1:0] sh);
    ref_entry_t entry;
    entry = '{is_static: 1'b1, mask: mask, sh_valid: sh_valid, sh: sh};
    if (model.exists(key)) begin
      model[key] = entry;
      return 1'b0;
    end
    if (set_fill[ref_set(key)] >= FDB_WAYS) begin
      return 1'b1;
    end
    model[key] = entry;
    set_fill[ref_set(key)]++;
    return 1'b0;
  endfunction

  function automatic bit model_delete(key_t key);
    if (!model.exists(key)) begin
      return 1'b0;
    end
    model.delete(key);
    set_fill[ref_set(key)]--;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Lookup lanes
  // ===========================================================================

  longint req_cyc [LANES][$];
  key_t   req_key [LANES][$];
  bit     blind_ok = 1'b0;
  int     max_latency = 0;
  int     n_lookups   = 0;

  initial begin
    for (int l = 0; l < LANES; l++) begin
      lkp_req_u[l] = '0;
      learn_u[l]   = '0;
      dec_in_u[l]  = '0;
    end
  end

  // Called right after a rising edge; the request is seen at the next one
  task automatic lane_lookup(int l, key_t key, bit urgent);
    lkp_req_u[l] <= '{valid: 1'b1, urgent: urgent, da: key[MAC_W-1:0], vid: key[KEY_W-1:MAC_W]};
    req_cyc[l].push_back(cyc);
    req_key[l].push_back(key);
    @(posedge clk);
    lkp_req_u[l] <= '0;
  endtask

  // Responses are compared with the model when they arrive
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (lkp_rsp[l].valid) begin
          if (req_cyc[l].size() == 0) begin
            fail($sformatf("lane %0d: response without request", l));
          end else begin
            automatic longint latency = cyc - 1 - req_cyc[l].pop_front();
            automatic key_t   key     = req_key[l].pop_front();
            automatic bit     exp_hit = model.exists(key);
            n_lookups++;
            if (latency > max_latency) begin
              max_latency = int'(latency);
            end
            if (latency > LOOKUP_BOUND) begin
              fail($sformatf("lane %0d: answer after %0d cycles", l, latency));
            end
            if (blind_ok && lkp_rsp[l].hit) begin
              fail($sformatf("lane %0d: hit while the table is cleared", l));
            end else if (!blind_ok && lkp_rsp[l].hit != exp_hit) begin
              fail($sformatf("lane %0d: key %h hit %0b, expected %0b", l, key,
                             lkp_rsp[l].hit, exp_hit));
            end else if (!blind_ok && exp_hit) begin
              if (lkp_rsp[l].port_mask != model[key].mask ||
                  lkp_rsp[l].sh_valid != model[key].sh_valid ||
                  (model[key].sh_valid && lkp_rsp[l].sh != model[key].sh)) begin
                fail($sformatf("lane %0d: key %h wrong entry %p", l, key, lkp_rsp[l]));
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Table bus
  // ===========================================================================

  bit in_init         = 1'b1;
  int max_tbl_latency = 0;

  always @(posedge clk) begin
    if (rst_n && tbl_rsp.done && !tbl_req.valid) begin
      fail("table done without a command");
    end
  end

  task automatic tbl_cmd(input bit [2:0] op, input key_t key, input bit [NUM_BPORTS-1:0] mask,
                         input bit sh_valid, input bit [SH_W-1:0] sh, input int set, input int way,
                         output bit err, output bit [127:0] rdata);
    tbl_req_t req;
    longint   start;
    req              = '0;
    req.valid        = 1'b1;
    req.write        = 1'b1;
    req.sel          = TBL_FDB;
    req.addr         = {10'(set), 2'(way), 1'b0, op};
    req.wdata[47:0]  = key[MAC_W-1:0];
    req.wdata[59:48] = key[KEY_W-1:MAC_W];
    req.wdata[68:60] = mask;
    req.wdata[71]    = sh_valid;
    req.wdata[79:72] = sh;
    @(posedge clk);
    tbl_req <= req;
    start = cyc;
    do begin
      @(posedge clk);
    end while (!tbl_rsp.done);
    tbl_req <= '0;
    err   = tbl_rsp.err;
    rdata = tbl_rsp.rdata;
    if (!in_init && (cyc - 1 - start) > max_tbl_latency) begin
      max_tbl_latency = int'(cyc - 1 - start);
    end
    if (!in_init && (cyc - 1 - start) > TABLE_BOUND) begin
      fail($sformatf("table command took %0d cycles", cyc - 1 - start));
    end
  endtask

  task automatic check_entry(bit [127:0] rdata, key_t key, string what);
    if (rdata[47:0] != key[MAC_W-1:0] || rdata[59:48] != key[KEY_W-1:MAC_W]) begin
      fail($sformatf("%s: key %h read as %h", what, key, rdata[59:0]));
    end else if (rdata[70] != 1'b1 || rdata[69] != model[key].is_static ||
                 rdata[68:60] != model[key].mask) begin
      fail($sformatf("%s: key %h fields %h", what, key, rdata[81:60]));
    end else if (model[key].is_static && (rdata[71] != model[key].sh_valid ||
                                          rdata[79:72] != model[key].sh)) begin
      fail($sformatf("%s: key %h stream handle %h", what, key, rdata[79:71]));
    end
  endtask

  // The key must sit in exactly one way of its reference set
  task automatic check_placed(key_t key);
    bit         err;
    bit [127:0] rdata;
    int         found = 0;
    for (int w = 0; w < FDB_WAYS; w++) begin
      tbl_cmd(3'd4, '0, '0, 1'b0, '0, ref_set(key), w, err, rdata);
      if (rdata[70] && rdata[59:0] == key) begin
        found++;
        check_entry(rdata, key, "read by index");
        if (rdata[127] != 1'b1) begin
          fail("read by index: FOUND clear on a valid entry");
        end
      end
    end
    if (found != 1) begin
      fail($sformatf("key %h found %0d times in set %0d", key, found, ref_set(key)));
    end
  endtask

  // ===========================================================================
  // Learns
  // ===========================================================================

  // One learn per cycle keeps the queue order equal to the call order
  task automatic do_learn(key_t key, int port, int lane);
    @(posedge clk);
    learn_u[lane] <= '{valid: 1'b1, sa: key[MAC_W-1:0], vid: key[KEY_W-1:MAC_W],
                       port: PORT_W'(port)};
    @(posedge clk);
    learn_u[lane] <= '0;
  endtask

  // ===========================================================================
  // Decision arbiter
  // ===========================================================================

  dec_t dec_sent [LANES][$];
  int   dec_got  [LANES];
  bit   dec_check_urgent = 1'b1;
  int   dec_total = 0;

  // A lane holds its decision until the taken pulse, which comes a cycle after
  // the take, and may offer the next one in the cycle after the pulse, as a
  // parser lane does. Urgency of each decision: -1 random, 0 never, 1 always.
  task automatic dec_lane(int l, int count, int max_gap, int urgency = -1);
    dec_t dec;
    for (int i = 0; i < count; i++) begin
      repeat ($urandom_range(0, max_gap)) @(posedge clk);
      dec         = '0;
      dec.valid   = 1'b1;
      dec.id      = CELL_W'($urandom);
      dec.in_port = PORT_W'(l);
      dec.dest    = NUM_BPORTS'($urandom);
      dec.tc      = TC_W'($urandom);
      dec.urgent  = (urgency < 0) ? ($urandom_range(0, 3) == 0) : (urgency > 0);
      dec.tag     = 8'(i);
      dec.sh      = SH_W'($urandom);
      dec_in_u[l] <= dec;
      dec_sent[l].push_back(dec);
      do begin
        @(posedge clk);
      end while (!dec_taken[l]);
      dec_in_u[l] <= '0;
    end
  endtask

  // Rounds of the arbiter: a lane is served at most once in a round, urgency
  // orders the lanes still open in it, and a new round opens when no valid
  // lane is left open. A take shows as the taken pulse a cycle later, so each
  // pulse is checked against the lanes as they were offered in the cycle
  // before. A lane is not offering in the cycle of its pulse.
  localparam int ROUND_PASS = 2 * (LANES - 1);

  logic [LANES-1:0] round_served = '0;
  logic [LANES-1:0] offered_before = '0;
  logic [LANES-1:0] eligible_before = '0;
  logic [LANES-1:0] urgent_before = '0;
  bit               new_round_before = 1'b0;
  int               dec_passed   [LANES];
  int               dec_most_passed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_served    = '0;
      offered_before  = '0;
      eligible_before = '0;
      foreach (dec_passed[l]) dec_passed[l] = 0;
    end else begin
      automatic logic [LANES-1:0] served_now = round_served;
      automatic logic [LANES-1:0] offered_now;
      automatic logic [LANES-1:0] open_now;
      automatic bit               granted = (dec_taken != '0);

      if (!$onehot0(dec_taken)) begin
        fail($sformatf("dec taken pulses %b", dec_taken));
      end
      for (int l = 0; l < LANES; l++) begin
        if (dec_taken[l] && !dec_in[l].valid) begin
          fail($sformatf("dec lane %0d: taken pulse without valid", l));
        end
        if (dec_taken[l]) begin
          if (!eligible_before[l]) begin
            fail($sformatf("dec lane %0d taken while not eligible", l));
          end
          if (dec_check_urgent && !urgent_before[l] && (eligible_before & urgent_before) != '0) begin
            fail($sformatf("dec lane %0d taken before urgent lanes %b", l,
                           eligible_before & urgent_before));
          end
          served_now = (new_round_before ? '0 : round_served) | (LANES'(1) << l);
        end
      end

      // Decisions of other lanes taken while a lane offered its own
      for (int l = 0; l < LANES; l++) begin
        if (!offered_before[l] || dec_taken[l]) begin
          dec_passed[l] = 0;
        end else if (granted) begin
          dec_passed[l]++;
          if (dec_passed[l] > dec_most_passed) dec_most_passed = dec_passed[l];
          if (dec_passed[l] > ROUND_PASS) begin
            fail($sformatf("dec lane %0d passed over %0d times", l, dec_passed[l]));
          end
        end
      end

      for (int l = 0; l < LANES; l++) begin
        offered_now[l] = dec_in[l].valid && !dec_taken[l];
      end
      open_now         = offered_now & ~served_now;
      round_served     = served_now;
      offered_before   = offered_now;
      new_round_before = (open_now == '0);
      eligible_before  = new_round_before ? offered_now : open_now;
      for (int l = 0; l < LANES; l++) begin
        urgent_before[l] = dec_in[l].urgent;
      end

      if (dec_out.valid && dec_out_ready) begin
        automatic int l = int'(dec_out.in_port);
        dec_total++;
        if (l >= LANES || dec_sent[l].size() == 0) begin
          fail("decision out of nowhere");
        end else begin
          automatic dec_t exp = dec_sent[l].pop_front();
          dec_got[l]++;
          if (dec_out != exp) begin
            fail($sformatf("dec lane %0d: %p, expected %p", l, dec_out, exp));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  key_t       statics  [$];
  key_t       learned  [$];
  key_t       refreshed[$];
  key_t       full_keys[$];
  key_t       stale    [$];
  longint     age_start;
  bit         err;
  bit [127:0] rdata;
  int         init_done_cycle;
  longint     rst_cyc;
  int         n_learned_before;
  int         n_new_before;
  int         n_ref_before;
  int         n_rm_before;

  task automatic settle(int n);
    repeat (n) @(posedge clk);
  endtask

  // All lanes look up the given keys, every lane at most once per window
  task automatic lookup_all(key_t keys[$]);
    int idx = 0;
    while (idx < keys.size()) begin
      fork
        begin
          for (int l = 0; l < LANES; l++) begin
            automatic int lane = l;
            automatic int k    = idx + l;
            if (k < keys.size()) begin
              fork
                lane_lookup(lane, keys[k], ($urandom_range(0, 2) == 0));
              join_none
            end
          end
          wait fork;
        end
      join
      settle(20);
      idx += LANES;
    end
  endtask

  // Random lookups on every lane at line-rate pacing
  task automatic lookup_storm(int cycles, key_t pool[$]);
    for (int l = 0; l < LANES; l++) begin
      automatic int lane = l;
      fork
        begin
          longint stop = cyc + cycles;
          while (cyc < stop) begin
            lane_lookup(lane, pool[$urandom_range(0, pool.size() - 1)], ($urandom_range(0, 3) == 0));
            settle($urandom_range(18, 30));
          end
        end
      join_none
    end
  endtask

  initial begin
    cfg           = '0;
    tbl_req       = '0;
    dec_out_ready = 1'b1;

    if (zt_ref_check() != 1) begin
      fail("zlib check value wrong");
    end

    // -------------------------------------------------------------------------
    // Reset and clear
    // -------------------------------------------------------------------------
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    rst_cyc = cyc;
    blind_ok = 1'b1;
    @(posedge clk);

    // Lookups during the clear answer miss, even for keys of stale RAM content
    for (int l = 0; l < LANES; l++) begin
      automatic int lane = l;
      fork
        lane_lookup(lane, new_key(), 1'b0);
      join_none
    end
    settle(40);

    // A command issued at once completes when the clear has finished
    tbl_cmd(3'd4, '0, '0, 1'b0, '0, 5, 0, err, rdata);
    init_done_cycle = int'(cyc - 2 - rst_cyc);
    in_init = 1'b0;
    blind_ok = 1'b0;
    $display("first table command done %0d cycles after reset", init_done_cycle);
    if (init_done_cycle > INIT_BOUND) begin
      fail($sformatf("clear took %0d cycles", init_done_cycle));
    end
    if (rdata[70]) begin
      fail("entry valid after the clear");
    end
    for (int i = 0; i < 64; i++) begin
      tbl_cmd(3'd4, '0, '0, 1'b0, '0, $urandom_range(0, FDB_SETS - 1), $urandom_range(0, 3), err,
              rdata);
      if (rdata[70] || rdata[127] || err) begin
        fail("entry valid after the clear");
      end
    end

    // -------------------------------------------------------------------------
    // Static entries and set index
    // -------------------------------------------------------------------------
    for (int i = 0; i < 200; i++) begin
      automatic key_t                  key  = new_key();
      automatic bit [NUM_BPORTS-1:0] mask = NUM_BPORTS'($urandom);
      automatic bit                  shv  = 1'(($urandom));
      automatic bit [SH_W-1:0]       sh   = SH_W'($urandom);
      automatic bit                  exp_err;
      exp_err = model_insert(key, mask, shv, sh);
      tbl_cmd(3'd1, key, mask, shv, sh, 0, 0, err, rdata);
      if (err != exp_err) begin
        fail($sformatf("insert %h: FAIL %0b, expected %0b", key, err, exp_err));
      end
      if (!exp_err) begin
        statics.push_back(key);
      end
    end
    foreach (statics[i]) begin
      check_placed(statics[i]);
      tbl_cmd(3'd2, statics[i], '0, 1'b0, '0, 0, 0, err, rdata);
      if (!rdata[127] || err) begin
        fail($sformatf("table look up of %h: not found", statics[i]));
      end else begin
        check_entry(rdata, statics[i], "table look up");
      end
    end

    // Rewrite one static entry in place
    begin
      automatic key_t key = statics[0];
      void'(model_insert(key, 9'h1F0, 1'b1, 8'hA5));
      tbl_cmd(3'd1, key, 9'h1F0, 1'b1, 8'hA5, 0, 0, err, rdata);
      check_placed(key);
    end

    // Unknown op and a look up that misses
    tbl_cmd(3'd6, '0, '0, 1'b0, '0, 0, 0, err, rdata);
    if (!err) begin
      fail("unknown op without FAIL");
    end
    tbl_cmd(3'd2, new_key(), '0, 1'b0, '0, 0, 0, err, rdata);
    if (rdata[127] || err) begin
      fail("look up of an absent key found");
    end

    // -------------------------------------------------------------------------
    // Full set, delete and re-insert
    // -------------------------------------------------------------------------
    begin
      automatic int set = $urandom_range(0, FDB_SETS - 1);
      while (set_fill[set] != 0) begin
        set = $urandom_range(0, FDB_SETS - 1);
      end
      for (int i = 0; i < 5; i++) begin
        full_keys.push_back(key_in_set(set));
      end
      for (int i = 0; i < 5; i++) begin
        automatic bit exp_err = model_insert(full_keys[i], 9'(1 << i), 1'b0, '0);
        tbl_cmd(3'd1, full_keys[i], 9'(1 << i), 1'b0, '0, 0, 0, err, rdata);
        if (err != exp_err || (i == 4) != err) begin
          fail($sformatf("full set insert %0d: FAIL %0b", i, err));
        end
      end
      tbl_cmd(3'd3, full_keys[1], '0, 1'b0, '0, 0, 0, err, rdata);
      if (!rdata[127] || !model_delete(full_keys[1])) begin
        fail("delete did not find the key");
      end
      tbl_cmd(3'd3, full_keys[1], '0, 1'b0, '0, 0, 0, err, rdata);
      if (rdata[127]) begin
        fail("second delete found the key");
      end
      tbl_cmd(3'd2, full_keys[1], '0, 1'b0, '0, 0, 0, err, rdata);
      if (rdata[127]) begin
        fail("deleted key found");
      end
      void'(model_insert(full_keys[4], 9'h010, 1'b0, '0));
      tbl_cmd(3'd1, full_keys[4], 9'h010, 1'b0, '0, 0, 0, err, rdata);
      if (err) begin
        fail("insert after delete failed");
      end
      check_placed(full_keys[4]);
      statics.push_back(full_keys[0]);
      statics.push_back(full_keys[2]);
      statics.push_back(full_keys[3]);
      statics.push_back(full_keys[4]);
    end

    // -------------------------------------------------------------------------
    // Lane lookups of static entries and misses
    // -------------------------------------------------------------------------
    begin
      key_t keys[$];
      foreach (statics[i]) begin
        keys.push_back(statics[i]);
        keys.push_back(new_key());
      end
      lookup_all(keys);
    end

    // -------------------------------------------------------------------------
    // Learning
    // -------------------------------------------------------------------------
    n_new_before = n_new;
    n_ref_before = n_refused;
    begin
      automatic int exp_new = 0;
      automatic int exp_ref = 0;
      for (int i = 0; i < 150; i++) begin
        automatic key_t key  = new_key();
        automatic int   port = $urandom_range(0, NUM_PORTS - 1);
        automatic int   res  = model_learn(key, port);
        if (res == 0) begin
          exp_new++;
          learned.push_back(key);
        end else if (res == 3) begin
          exp_ref++;
        end
        do_learn(key, port, $urandom_range(0, LANES - 1));
      end

      // Learns of static keys change nothing, a learn into the full set is refused
      for (int i = 0; i < 10; i++) begin
        automatic key_t key = statics[$urandom_range(0, statics.size() - 1)];
        void'(model_learn(key, 3));
        do_learn(key, 3, 0);
      end
      begin
        automatic key_t key = key_in_set(ref_set(full_keys[0]));
        if (model_learn(key, 2) != 3) begin
          fail("model: set not full");
        end
        exp_ref++;
        do_learn(key, 2, 1);
      end
      settle(100);
      if (n_new - n_new_before != exp_new || n_refused - n_ref_before != exp_ref) begin
        fail($sformatf("learn events new %0d refused %0d, expected %0d and %0d",
                       n_new - n_new_before, n_refused - n_ref_before, exp_new, exp_ref));
      end
    end

    // Stations move and come back
    for (int i = 0; i < 30; i++) begin
      automatic key_t key  = learned[$urandom_range(0, learned.size() - 1)];
      automatic int   port = $urandom_range(0, NUM_PORTS - 1);
      void'(model_learn(key, port));
      do_learn(key, port, $urandom_range(0, LANES - 1));
    end
    settle(100);
    foreach (learned[i]) begin
      if (i % 4 == 0) begin
        check_placed(learned[i]);
      end
    end
    begin
      key_t keys[$];
      foreach (learned[i]) keys.push_back(learned[i]);
      foreach (statics[i]) keys.push_back(statics[i]);
      lookup_all(keys);
    end

    // A look up right behind a learn of the same key
    for (int i = 0; i < 20; i++) begin
      automatic key_t key  = new_key();
      automatic int   port = $urandom_range(0, NUM_PORTS - 1);
      do_learn(key, port, 0);
      settle(i % 3);
      void'(model_learn(key, port));
      if (model.exists(key) && !model[key].is_static) begin
        learned.push_back(key);
      end
      @(posedge clk);
      lane_lookup(1 + (i % 8), key, 1'b0);
      settle(12);
    end

    // -------------------------------------------------------------------------
    // Lookup storm with learns, table commands and decisions
    // -------------------------------------------------------------------------
    begin
      key_t pool[$];
      key_t storm_learns[$];
      int   storm_ports[$];
      foreach (statics[i]) pool.push_back(statics[i]);
      foreach (learned[i]) pool.push_back(learned[i]);
      for (int i = 0; i < 100; i++) pool.push_back(new_key());
      n_new_before = n_new;
      n_ref_before = n_refused;

      lookup_storm(6000, pool);
      for (int l = 0; l < LANES; l++) begin
        automatic int lane = l;
        fork
          dec_lane(lane, 300, 6);
        join_none
      end
      fork
        begin
          for (int i = 0; i < 400; i++) begin
            automatic key_t key = new_key();
            automatic int   port = $urandom_range(0, NUM_PORTS - 1);
            storm_learns.push_back(key);
            storm_ports.push_back(port);
            do_learn(key, port, $urandom_range(0, LANES - 1));
            settle($urandom_range(0, 12));
          end
        end
        begin
          for (int i = 0; i < 150; i++) begin
            bit         e;
            bit [127:0] d;
            tbl_cmd(3'd4, '0, '0, 1'b0, '0, $urandom_range(0, FDB_SETS - 1),
                    $urandom_range(0, 3), e, d);
            tbl_cmd(3'd2, statics[$urandom_range(0, statics.size() - 1)], '0, 1'b0, '0, 0, 0, e, d);
            if (!d[127]) begin
              fail("static key lost during the storm");
            end
          end
        end
        begin
          repeat (6000) begin
            @(posedge clk);
            dec_out_ready <= ($urandom_range(0, 3) != 0);
          end
        end
      join
      wait fork;
      dec_out_ready = 1'b1;
      settle(100);

      // The storm's learns only added keys that nobody looked up
      begin
        automatic int exp_new = 0;
        automatic int exp_ref = 0;
        foreach (storm_learns[i]) begin
          automatic int res = model_learn(storm_learns[i], storm_ports[i]);
          if (res == 0) begin
            exp_new++;
            learned.push_back(storm_learns[i]);
          end else if (res == 3) begin
            exp_ref++;
          end
        end
        if (n_new - n_new_before != exp_new || n_refused - n_ref_before != exp_ref) begin
          fail($sformatf("storm learn events new %0d refused %0d, expected %0d and %0d",
                         n_new - n_new_before, n_refused - n_ref_before, exp_new, exp_ref));
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (dec_sent[l].size() != 0 || dec_got[l] != 300) begin
          fail($sformatf("dec lane %0d: %0d delivered, %0d left", l, dec_got[l],
                         dec_sent[l].size()));
        end
      end
    end

    // -------------------------------------------------------------------------
    // Worst case: nine lookups at once behind back-to-back learns
    // -------------------------------------------------------------------------
    for (int round = 0; round < 40; round++) begin
      automatic key_t k1 = new_key();
      automatic key_t k2 = new_key();
      void'(model_learn(k1, 1));
      void'(model_learn(k2, 2));
      if (model.exists(k1)) learned.push_back(k1);
      if (model.exists(k2)) learned.push_back(k2);
      @(posedge clk);
      learn_u[0] <= '{valid: 1'b1, sa: k1[MAC_W-1:0], vid: k1[KEY_W-1:MAC_W], port: 4'd1};
      @(posedge clk);
      learn_u[0] <= '{valid: 1'b1, sa: k2[MAC_W-1:0], vid: k2[KEY_W-1:MAC_W], port: 4'd2};
      @(posedge clk);
      learn_u[0] <= '0;
      settle(round % 4);
      for (int l = 0; l < LANES; l++) begin
        automatic int lane = l;
        fork
          lane_lookup(lane, statics[$urandom_range(0, statics.size() - 1)], (lane == 8));
        join_none
      end
      settle(30);
    end

    // Throughput of the decision arbiter with every lane busy
    begin
      automatic int dec_before = dec_total;
      automatic longint start;
      foreach (dec_got[l]) dec_got[l] = 0;
      dec_check_urgent = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        automatic int lane = l;
        fork
          dec_lane(lane, 50, 0);
        join_none
      end
      settle(3);
      start = cyc;
      settle(200);
      if (dec_total - dec_before < 198) begin
        fail($sformatf("arbiter passed %0d decisions in 200 cycles", dec_total - dec_before));
      end
      wait fork;
      settle(20);
    end

    // One busy lane alone is taken in every cycle that it offers, one
    // decision every two cycles
    begin
      automatic longint start;
      foreach (dec_got[l]) dec_got[l] = 0;
      settle(3);
      start = cyc;
      dec_lane(4, 40, 0);
      if (cyc - start > 2 * 40 + 1) begin
        fail($sformatf("one lane passed 40 decisions in %0d cycles", cyc - start));
      end
      settle(20);
      if (dec_got[4] != 40) begin
        fail($sformatf("one lane: %0d of 40 decisions delivered", dec_got[4]));
      end
    end

    // A best-effort lane among eight lanes that always hold an urgent
    // decision is still served once in every round
    begin
      automatic int dec_before = dec_got[0];
      for (int l = 0; l < LANES; l++) begin
        automatic int lane = l;
        fork
          dec_lane(lane, (lane == 0) ? 10 : 60, 0, (lane == 0) ? 0 : 1);
        join_none
      end
      settle(3);
      settle(150);
      if (dec_got[0] - dec_before < 10) begin
        fail($sformatf("best-effort lane served %0d times in 150 cycles", dec_got[0] - dec_before));
      end
      wait fork;
      settle(20);
    end
    $display("decisions most passed over %0d", dec_most_passed);

    $display("lookups checked %0d, worst latency %0d cycles", n_lookups, max_latency);

    // -------------------------------------------------------------------------
    // Aging
    // -------------------------------------------------------------------------
    n_rm_before = n_removed;
    n_learned_before = learned.size();
    stale.delete();
    foreach (learned[i]) begin
      if (i % 3 == 0) begin
        refreshed.push_back(learned[i]);
      end else begin
        stale.push_back(learned[i]);
      end
    end
    cfg.age_period = AGE_PERIOD;
    cfg.age_en     = 1'b1;
    age_start      = cyc;

    // A third of the entries are refreshed every half period
    fork
      begin
        while (cyc < age_start + 3 * AGE_PERIOD + AGE_SWEEP) begin
          foreach (refreshed[i]) begin
            automatic int port = (model[refreshed[i]].mask == 9'h001) ? 1 : 0;
            do_learn(refreshed[i], port, i % LANES);
            void'(model_learn(refreshed[i], port));
          end
          settle(AGE_PERIOD / 2 - 2 * refreshed.size());
        end
      end
    join_none

    // The first sweep starts with AGE_EN. After each sweep the others have
    // aged by one, and the third sweep removes them, 2 periods after AGE_EN.
    // Every check lies before the next period starts.
    for (int k = 0; k <= 2; k++) begin
      while (cyc < age_start + k * AGE_PERIOD + AGE_SWEEP) @(posedge clk);
      if (k == 2 && n_removed - n_rm_before != stale.size()) begin
        fail($sformatf("age_removed %0d, expected %0d", n_removed - n_rm_before, stale.size()));
      end
      for (int i = 0; i < stale.size() && i < 40; i++) begin
        tbl_cmd(3'd2, stale[i], '0, 1'b0, '0, 0, 0, err, rdata);
        if (k < 2 && (!rdata[127] || rdata[81:80] != 2'(k + 1))) begin
          fail($sformatf("sweep %0d at %0d: key %h set %0d sweep at %0d found %0b age %0d", k, cyc - age_start, stale[i], ref_set(stale[i]), u_dut.sweep_set_r, rdata[127],
                         rdata[81:80]));
        end
        if (k == 2 && rdata[127]) begin
          fail($sformatf("third sweep: key %h not removed", stale[i]));
        end
      end
      tbl_cmd(3'd2, statics[0], '0, 1'b0, '0, 0, 0, err, rdata);
      if (rdata[81:80] != 2'd0) begin
        fail("static entry aged");
      end
      if (cyc >= age_start + (k + 1) * AGE_PERIOD) begin
        fail("aging checks ran into the next period");
      end
    end
    wait fork;
    foreach (stale[i]) void'(model_delete(stale[i]));
    if (n_removed - n_rm_before != stale.size()) begin
      fail($sformatf("age_removed %0d at the end, expected %0d", n_removed - n_rm_before,
                     stale.size()));
    end
    learned = refreshed;

    begin
      key_t keys[$];
      foreach (learned[i]) keys.push_back(learned[i]);
      foreach (statics[i]) keys.push_back(statics[i]);
      lookup_all(keys);
    end

    // A period shorter than a sweep: sweeps run back to back, entries still go
    n_rm_before = n_removed;
    cfg.age_period = 32'd700;
    settle(30000);
    if (n_removed - n_rm_before != learned.size()) begin
      fail($sformatf("short period: age_removed %0d, expected %0d", n_removed - n_rm_before,
                     learned.size()));
    end
    foreach (learned[i]) void'(model_delete(learned[i]));
    learned.delete();
    cfg.age_en = 1'b0;
    begin
      key_t keys[$];
      foreach (statics[i]) keys.push_back(statics[i]);
      lookup_all(keys);
    end

    // -------------------------------------------------------------------------
    // Entries learned once aging is on
    // -------------------------------------------------------------------------
    // One key is learned just after AGE_EN is set and before the first period
    // ends, the others while the first sweep is at their set, each a cycle
    // later than the one before so that the learn meets the age step of that
    // set at every offset. Each must go between 2 and 3 periods after its
    // learn. AGE_SLACK covers the sweep being held up by the table commands
    // that poll it.
    begin
      key_t   early [$];
      key_t   track [$];
      longint learn_cyc [$];
      key_t   late;
      int     n_new_start;

      late        = make_key(48'h0200_005A_0607, 12'd1);
      n_new_start = n_new;
      for (int i = 0; i < 25; i++) begin
        automatic key_t key  = new_key();
        automatic int   port = $urandom_range(0, NUM_PORTS - 1);
        if (model_learn(key, port) == 0) begin
          early.push_back(key);
        end
        do_learn(key, port, i % LANES);
      end
      settle(100);

      n_rm_before    = n_removed;
      cfg.age_period = AGE_PERIOD;
      cfg.age_en     = 1'b1;
      age_start      = cyc;
      settle(20);

      if (model_learn(late, 6) != 0) begin
        fail("late key not new");
      end
      do_learn(late, 6, 6);
      track.push_back(late);
      learn_cyc.push_back(cyc);

      while (cyc < learn_cyc[0] + AGE_PERIOD) @(posedge clk);
      tbl_cmd(3'd2, late, '0, 1'b0, '0, 0, 0, err, rdata);
      if (!rdata[127]) begin
        fail($sformatf("key %h not found one period after its learn", late));
      end

      // Learns that race the first sweep
      for (int r = 0; r < RACERS; r++) begin
        automatic int   set = 100 + 40 * r;
        automatic key_t key = key_in_set(set);
        while (set_fill[set] >= FDB_WAYS - 1) begin
          set++;
          key = key_in_set(set);
        end
        void'(model_learn(key, r % NUM_PORTS));
        wait (u_dut.sweep_active_r && u_dut.sweep_set_r == FDB_SET_W'(set));
        @(posedge clk);
        settle(r);
        do_learn(key, r % NUM_PORTS, r % LANES);
        track.push_back(key);
        learn_cyc.push_back(cyc);
      end

      // Found until 2 periods, gone after 3
      begin
        longint at    [$];
        int     which [$];
        bit     want  [$];
        foreach (track[i]) begin
          if (i != 0) begin
            at.push_back(learn_cyc[i] + AGE_PERIOD);
            which.push_back(i);
            want.push_back(1'b1);
          end
          at.push_back(learn_cyc[i] + 2 * AGE_PERIOD - AGE_SLACK);
          which.push_back(i);
          want.push_back(1'b1);
          at.push_back(learn_cyc[i] + 3 * AGE_PERIOD + AGE_SLACK);
          which.push_back(i);
          want.push_back(1'b0);
        end
        at.push_back(learn_cyc[0] + (9 * AGE_PERIOD) / 2);
        which.push_back(0);
        want.push_back(1'b0);

        while (at.size() != 0) begin
          automatic int first = 0;
          foreach (at[i]) begin
            if (at[i] < at[first]) first = i;
          end
          while (cyc < at[first]) @(posedge clk);
          if (cyc > at[first] + AGE_SLACK / 2) begin
            fail($sformatf("aging check of key %0d ran %0d cycles late", which[first],
                           cyc - at[first]));
          end
          tbl_cmd(3'd2, track[which[first]], '0, 1'b0, '0, 0, 0, err, rdata);
          if (rdata[127] != want[first]) begin
            fail($sformatf("key %h learned at %0d: found %0b at %0d, expected %0b",
                           track[which[first]], learn_cyc[which[first]] - age_start, rdata[127],
                           cyc - age_start, want[first]));
          end
          at.delete(first);
          which.delete(first);
          want.delete(first);
        end
      end

      // Entries learned before AGE_EN are gone after the third sweep
      while (cyc < age_start + 3 * AGE_PERIOD + AGE_SWEEP) @(posedge clk);
      foreach (early[i]) begin
        tbl_cmd(3'd2, early[i], '0, 1'b0, '0, 0, 0, err, rdata);
        if (rdata[127]) begin
          fail($sformatf("key %h learned before AGE_EN not removed", early[i]));
        end
      end
      settle(10);
      if (n_new - n_new_start != early.size() + track.size()) begin
        fail($sformatf("learn_new %0d, expected %0d", n_new - n_new_start,
                       early.size() + track.size()));
      end
      if (n_removed - n_rm_before != early.size() + track.size()) begin
        fail($sformatf("learned once aging is on: age_removed %0d, expected %0d",
                       n_removed - n_rm_before, early.size() + track.size()));
      end
      foreach (early[i]) void'(model_delete(early[i]));
      foreach (track[i]) void'(model_delete(track[i]));
      cfg.age_en = 1'b0;

      // A frame to the removed address is flooded
      lane_lookup(2, late, 1'b0);
      settle(20);
    end

    // -------------------------------------------------------------------------
    // Learn queue overflow
    // -------------------------------------------------------------------------
    begin
      key_t burst[$];
      n_new_before = n_new;
      n_ref_before = n_refused;
      for (int round = 0; round < 8; round++) begin
        @(posedge clk);
        for (int l = 0; l < LANES; l++) begin
          automatic key_t key = new_key();
          burst.push_back(key);
          model[key] = '{is_static: 1'b0, mask: '0, sh_valid: 1'b0, sh: '0};
          learn_u[l] <= '{valid: 1'b1, sa: key[MAC_W-1:0], vid: key[KEY_W-1:MAC_W],
                          port: PORT_W'(l % NUM_PORTS)};
        end
        @(posedge clk);
        for (int l = 0; l < LANES; l++) learn_u[l] <= '0;
      end
      foreach (burst[i]) model.delete(burst[i]);
      settle(200);
      if ((n_new - n_new_before) + (n_refused - n_ref_before) != burst.size() ||
          n_refused == n_ref_before) begin
        fail($sformatf("overflow: new %0d refused %0d of %0d", n_new - n_new_before,
                       n_refused - n_ref_before, burst.size()));
      end
      begin
        automatic int present = 0;
        foreach (burst[i]) begin
          tbl_cmd(3'd2, burst[i], '0, 1'b0, '0, 0, 0, err, rdata);
          present += int'(rdata[127]);
        end
        if (present != n_new - n_new_before) begin
          fail($sformatf("overflow: %0d keys present, %0d learned", present, n_new - n_new_before));
        end
      end
      $display("overflow burst: %0d learned, %0d refused", n_new - n_new_before,
               n_refused - n_ref_before);
    end

    // -------------------------------------------------------------------------
    // Reset under traffic
    // -------------------------------------------------------------------------
    begin
      lookup_storm(300, statics);
      settle(150);
      rst_n <= 1'b0;
      settle(3);

      // Requests sampled in reset, or answered in it, are lost
      @(negedge clk);
      foreach (req_cyc[l]) begin
        while (req_cyc[l].size() != 0 && req_cyc[l][0] <= cyc - 2) begin
          void'(req_cyc[l].pop_front());
          void'(req_key[l].pop_front());
        end
      end
      model.delete();
      foreach (set_fill[s]) set_fill[s] = 0;
      rst_n = 1'b1;
      wait fork;
      in_init = 1'b1;
      tbl_cmd(3'd2, statics[0], '0, 1'b0, '0, 0, 0, err, rdata);
      in_init = 1'b0;
      if (rdata[127]) begin
        fail("entry survived a reset");
      end
      begin
        key_t keys[$];
        foreach (statics[i]) keys.push_back(statics[i]);
        lookup_all(keys);
      end
    end

    settle(50);
    $display("lookups checked %0d, worst latency %0d cycles", n_lookups, max_latency);
    $display("worst table command latency %0d cycles", max_tbl_latency);
    if (errors == 0) begin
      $display("PASS tb_fdb");
    end else begin
      $display("FAIL tb_fdb: %0d errors", errors);
      $fatal(1, "tb_fdb failed");
    end
    $finish;
  end

endmodule
