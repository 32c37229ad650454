// =============================================================================
// zt_fdb.sv : forwarding table, learning, aging and decision arbiter
// =============================================================================

module zt_fdb
  import zt_pkg::*;
  import zt_fdb_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  fdb_cfg_t                    i_cfg,
  output logic                        o_ready,

  // Lookups and learns from the parse lanes
  input  lkp_req_t   [NUM_BPORTS-1:0] i_lkp_req,
  output lkp_rsp_t   [NUM_BPORTS-1:0] o_lkp_rsp,
  input  learn_req_t [NUM_BPORTS-1:0] i_learn,

  // Decisions
  input  dec_t       [NUM_BPORTS-1:0] i_dec,
  output logic       [NUM_BPORTS-1:0] o_dec_taken,
  output dec_t                        o_dec,
  input  logic                        i_dec_ready,

  // Table bus
  /* verilator lint_off UNUSEDSIGNAL */
  // The op code, the index and the entry fields are all taken from addr and
  // wdata, so write, addr[3] and the read-only wdata fields are not used.
  input  tbl_req_t                    i_tbl_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output tbl_rsp_t                    o_tbl_rsp,

  output glob_evt_t                   o_evt
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int LANES          = NUM_BPORTS;
  localparam int LANE_W         = $clog2(LANES);
  localparam int REFUSED_W      = $clog2(LANES + 2);
  localparam int REFUSED_PEND_W = 8;
  localparam int REMOVED_PEND_W = 4;
  localparam int LAST_SET       = FDB_SETS - 1;

  // ===========================================================================
  // Clear after reset
  // ===========================================================================

  // The walk writes one set per cycle, so the table is usable 1,024 cycles
  // after reset. Lookups issued before then answer miss without a read.
  logic                 init_r;
  logic [FDB_SET_W-1:0] init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r     <= 1'b1;
      init_set_r <= '0;
    end else if (init_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == FDB_SET_W'(LAST_SET)) begin
        init_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Lookup request latches
  // ===========================================================================

  logic [LANES-1:0]             pend_valid_r;
  logic [LANES-1:0]             pend_urgent_r;
  logic [LANES-1:0][MAC_W-1:0]  pend_mac_r;
  logic [LANES-1:0][VID_W-1:0]  pend_vid_r;
  logic [LANES-1:0]             lkp_grant;
  logic [LANE_W-1:0]            lkp_index;
  logic                         lkp_any;
  logic [LANE_W-1:0]            lkp_last_r;
  logic                         issue_lkp;

  zt_fdb_rr #(
    .N (LANES)
  ) u_lkp_rr (
    .i_req    (pend_valid_r),
    .i_urgent (pend_urgent_r),
    .i_last   (lkp_last_r),
    .o_any    (lkp_any),
    .o_grant  (lkp_grant),
    .o_index  (lkp_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r  <= '0;
      pend_urgent_r <= '0;
      lkp_last_r    <= LANE_W'(LANES - 1);
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (i_lkp_req[l].valid) begin
          pend_valid_r[l]  <= 1'b1;
          pend_urgent_r[l] <= i_lkp_req[l].urgent;
        end else if (issue_lkp && lkp_grant[l]) begin
          pend_valid_r[l]  <= 1'b0;
          pend_urgent_r[l] <= 1'b0;
        end
      end
      if (issue_lkp) begin
        lkp_last_r <= lkp_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_lkp_req[l].valid) begin
        pend_mac_r[l] <= i_lkp_req[l].da;
        pend_vid_r[l] <= i_lkp_req[l].vid;
      end
    end
  end

  // ===========================================================================
  // Table command handshake
  // ===========================================================================

  // zt_csr drops valid only after it has seen done, so a command is not taken
  // again in the done cycle (busy) or the cycle after it (hold).
  logic tbl_busy_r;
  logic tbl_hold_r;
  logic tbl_want;
  logic issue_tbl;
  tbl_rsp_t tbl_rsp_r;
  tbl_rsp_t tbl_rsp_nxt;

  assign tbl_want = i_tbl_req.valid && (i_tbl_req.sel == TBL_FDB) && !tbl_busy_r && !tbl_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_busy_r <= 1'b0;
      tbl_hold_r <= 1'b0;
    end else begin
      if (issue_tbl) begin
        tbl_busy_r <= 1'b1;
      end else if (tbl_rsp_r.done) begin
        tbl_busy_r <= 1'b0;
      end
      tbl_hold_r <= tbl_rsp_r.done;
    end
  end

  // ===========================================================================
  // Learn queue
  // ===========================================================================

  logic       learn_valid;
  fdb_learn_t learn_head;
  logic       issue_learn;
  logic [REFUSED_W-1:0] queue_refused;

  zt_fdb_learnq #(
    .LANES     (LANES),
    .DEPTH     (16),
    .REFUSED_W (REFUSED_W)
  ) u_learnq (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_learn   (i_learn),
    .o_valid   (learn_valid),
    .o_head    (learn_head),
    .i_pop     (issue_learn),
    .o_refused (queue_refused)
  );

  // ===========================================================================
  // Aging timer and sweep
  // ===========================================================================

  // The first sweep starts in the cycle AGE_EN is set, not a period later.
  // Otherwise an entry learned before the first sweep reaches its set waits up
  // to a period plus a sweep for its first step and goes up to that long after
  // 3 periods. A period that ends during a sweep is remembered and starts the
  // next sweep as soon as the current one has issued its last set. Further
  // periods that end before then are merged into that one.
  logic [31:0]          age_cnt_r;
  logic                 age_en_r;
  logic                 age_start;
  logic                 age_tick;
  logic                 sweep_active_r;
  logic                 sweep_active_nxt;
  logic                 sweep_pending_r;
  logic                 sweep_pending_nxt;
  logic [FDB_SET_W-1:0] sweep_set_r;
  logic [FDB_SET_W-1:0] sweep_set_nxt;
  logic                 age_inflight;
  logic                 age_ok;
  logic                 issue_age;
  logic [REMOVED_PEND_W-1:0] removed_pend_r;

  assign age_start = i_cfg.age_en && !age_en_r;
  assign age_tick  = age_start || (i_cfg.age_en && (age_cnt_r >= i_cfg.age_period));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_en_r  <= 1'b0;
      age_cnt_r <= 32'd1;
    end else begin
      age_en_r <= i_cfg.age_en;
      if (!i_cfg.age_en || age_tick) begin
        age_cnt_r <= 32'd1;
      end else begin
        age_cnt_r <= age_cnt_r + 1'b1;
      end
    end
  end

  always_comb begin
    sweep_active_nxt  = sweep_active_r;
    sweep_pending_nxt = sweep_pending_r;
    sweep_set_nxt     = sweep_set_r;

    if (issue_age) begin
      if (sweep_set_r == FDB_SET_W'(LAST_SET)) begin
        sweep_set_nxt     = '0;
        sweep_active_nxt  = sweep_pending_r;
        sweep_pending_nxt = 1'b0;
      end else begin
        sweep_set_nxt = sweep_set_r + 1'b1;
      end
    end

    if (age_tick) begin
      if (sweep_active_nxt) begin
        sweep_pending_nxt = 1'b1;
      end else begin
        sweep_active_nxt = 1'b1;
      end
    end

    if (!i_cfg.age_en) begin
      sweep_active_nxt  = 1'b0;
      sweep_pending_nxt = 1'b0;
      sweep_set_nxt     = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r  <= 1'b0;
      sweep_pending_r <= 1'b0;
      sweep_set_r     <= '0;
    end else begin
      sweep_active_r  <= sweep_active_nxt;
      sweep_pending_r <= sweep_pending_nxt;
      sweep_set_r     <= sweep_set_nxt;
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  fdb_op_t s1_r;
  fdb_op_t s1_nxt;
  fdb_op_t s2_r;
  fdb_op_t s2_nxt;
  fdb_op_t s3_r;
  logic    bubble;
  logic    issue_other;
  tbl_op_e tbl_op;

  // The write-back of a read-modify-write takes the RAM two cycles after a
  // new operation would read it, so nothing issues while one sits in s2.
  // Lookups go first, so at most two such bubbles meet a burst of requests.
  // Nine requests in one cycle behind two bubbles issue in its cycles 3 to 11
  // and are answered by cycle 15, inside the bound of 16.
  assign bubble      = s2_r.valid && s2_r.rmw;
  assign issue_lkp   = !bubble && lkp_any;
  assign issue_other = !bubble && !lkp_any && !init_r;
  assign o_ready     = !init_r;
  assign issue_tbl   = issue_other && tbl_want;
  assign issue_learn = issue_other && !tbl_want && learn_valid;
  assign issue_age   = issue_other && !tbl_want && !learn_valid && age_ok;

  // Removal pulses leave one per cycle, so a step waits until at most three
  // are left and no other step is in flight.
  assign age_inflight = (s1_r.valid && s1_r.op == OP_AGE) ||
                        (s2_r.valid && s2_r.op == OP_AGE) ||
                        (s3_r.valid && s3_r.op == OP_AGE);
  assign age_ok       = sweep_active_r && !age_inflight && (removed_pend_r <= REMOVED_PEND_W'(3));

  assign tbl_op = tbl_op_e'(i_tbl_req.addr[2:0]);

  logic [MAC_W-1:0] lkp_mac;
  logic [VID_W-1:0] lkp_vid;

  always_comb begin
    lkp_mac = '0;
    lkp_vid = '0;
    for (int l = 0; l < LANES; l++) begin
      lkp_mac = lkp_mac | (lkp_grant[l] ? pend_mac_r[l] : '0);
      lkp_vid = lkp_vid | (lkp_grant[l] ? pend_vid_r[l] : '0);
    end
  end

  always_comb begin
    s1_nxt = '0;

    if (issue_lkp) begin
      s1_nxt.valid = 1'b1;
      s1_nxt.op    = OP_LOOKUP;
      s1_nxt.blind = init_r;
      s1_nxt.lane  = PORT_W'(lkp_index);
      s1_nxt.mac   = lkp_mac;
      s1_nxt.vid   = lkp_vid;
    end else if (issue_tbl) begin
      s1_nxt.valid     = 1'b1;
      s1_nxt.op        = OP_TABLE;
      s1_nxt.rmw       = (tbl_op == TOP_INSERT) || (tbl_op == TOP_DELETE);
      s1_nxt.tbl_op    = tbl_op;
      s1_nxt.mac       = i_tbl_req.wdata[47:0];
      s1_nxt.vid       = i_tbl_req.wdata[59:48];
      s1_nxt.port_mask = i_tbl_req.wdata[68:60];
      s1_nxt.sh_valid  = i_tbl_req.wdata[71];
      s1_nxt.sh        = i_tbl_req.wdata[79:72];
      s1_nxt.set       = i_tbl_req.addr[15:6];
      s1_nxt.way       = i_tbl_req.addr[5:4];
    end else if (issue_learn) begin
      s1_nxt.valid = 1'b1;
      s1_nxt.op    = OP_LEARN;
      s1_nxt.rmw   = 1'b1;
      s1_nxt.mac   = learn_head.sa;
      s1_nxt.vid   = learn_head.vid;
      s1_nxt.port  = learn_head.port;
    end else if (issue_age) begin
      s1_nxt.valid = 1'b1;
      s1_nxt.op    = OP_AGE;
      s1_nxt.rmw   = 1'b1;
      s1_nxt.set   = sweep_set_r;
    end
  end

  // ===========================================================================
  // Set index
  // ===========================================================================

  logic [FDB_SET_W-1:0] hash_set;
  logic                 direct_set;

  zt_fdb_hash u_hash (
    .i_mac (s1_r.mac),
    .i_vid (s1_r.vid),
    .o_set (hash_set)
  );

  assign direct_set = (s1_r.op == OP_AGE) || (s1_r.op == OP_TABLE && s1_r.tbl_op == TOP_READ);

  always_comb begin
    s2_nxt = s1_r;
    if (!direct_set) begin
      s2_nxt.set = hash_set;
    end
  end

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r <= '0;
      s2_r <= '0;
      s3_r <= '0;
    end else begin
      s1_r <= s1_nxt;
      s2_r <= s2_nxt;
      s3_r <= s2_r;
    end
  end

  // ===========================================================================
  // Table RAM
  // ===========================================================================

  logic                 ram_en;
  logic                 ram_we;
  logic [FDB_SET_W-1:0] ram_addr;
  fdb_line_t            ram_wdata;
  fdb_line_t            ram_rdata;
  logic                 s4_we_r;
  logic [FDB_SET_W-1:0] s4_set_r;
  fdb_line_t            s4_line_r;
  logic                 s2_read;

  assign s2_read = s2_r.valid && !s2_r.blind;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = s2_r.set;
    ram_wdata = s4_line_r;
    if (init_r) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_set_r;
      ram_wdata = '0;
    end else if (s4_we_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = s4_set_r;
    end else if (s2_read) begin
      ram_en = 1'b1;
    end
  end

  zt_ram_sp #(
    .DEPTH (FDB_SETS),
    .WIDTH (LINE_W)
  ) u_ram (
    .i_clk   (i_clk),
    .i_en    (ram_en),
    .i_we    (ram_we),
    .i_addr  (ram_addr),
    .i_wdata (ram_wdata),
    .i_wmask ({LINE_W{1'b1}}),
    .o_rdata (ram_rdata)
  );

  // ===========================================================================
  // Compare and update
  // ===========================================================================

  // The write-back of the operation one ahead lands in the cycle this one
  // compares, after its read, so that line is forwarded.
  fdb_line_t           line;
  fdb_line_t           line_nxt;
  logic                we_nxt;
  logic                learn_new;
  logic                learn_refused;
  logic [2:0]          removed;
  logic [FDB_WAYS-1:0] match;
  lkp_rsp_t            lkp_rsp;

  assign line = (s4_we_r && s4_set_r == s3_r.set) ? s4_line_r : ram_rdata;

  zt_fdb_update u_update (
    .i_op            (s3_r),
    .i_line          (line),
    .o_line          (line_nxt),
    .o_we            (we_nxt),
    .o_match         (match),
    .o_learn_new     (learn_new),
    .o_learn_refused (learn_refused),
    .o_removed       (removed),
    .o_lkp_rsp       (lkp_rsp),
    .o_tbl_rsp       (tbl_rsp_nxt)
  );

  // ===========================================================================
  // Write-back and responses
  // ===========================================================================

  lkp_rsp_t [LANES-1:0] lkp_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_we_r   <= 1'b0;
      lkp_rsp_r <= '0;
      tbl_rsp_r <= '0;
    end else begin
      s4_we_r <= we_nxt;
      for (int l = 0; l < LANES; l++) begin
        lkp_rsp_r[l] <= (s3_r.lane == PORT_W'(l)) ? lkp_rsp : '0;
      end
      tbl_rsp_r <= tbl_rsp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (we_nxt) begin
      s4_set_r  <= s3_r.set;
      s4_line_r <= line_nxt;
    end
  end

  assign o_lkp_rsp = lkp_rsp_r;
  assign o_tbl_rsp = tbl_rsp_r;

  // ===========================================================================
  // Events
  // ===========================================================================

  // Several refusals or removals can arise in one cycle, so they are counted
  // here and leave as one pulse per cycle. Refusals beyond one per cycle only
  // come from learns faster than one per lane every nine cycles.
  logic [REFUSED_PEND_W-1:0] refused_pend_r;
  logic             learn_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_pend_r <= '0;
      removed_pend_r <= '0;
      learn_new_r    <= 1'b0;
    end else begin
      refused_pend_r <= refused_pend_r + REFUSED_PEND_W'(queue_refused)
                        + REFUSED_PEND_W'(learn_refused) - REFUSED_PEND_W'(refused_pend_r != '0);
      removed_pend_r <= removed_pend_r + REMOVED_PEND_W'(removed)
                        - REMOVED_PEND_W'(removed_pend_r != '0);
      learn_new_r    <= learn_new;
    end
  end

  always_comb begin
    o_evt               = '0;
    o_evt.learn_refused = (refused_pend_r != '0);
    o_evt.learn_new     = learn_new_r;
    o_evt.age_removed   = (removed_pend_r != '0);
  end

  // ===========================================================================
  // Decision arbiter
  // ===========================================================================

  zt_fdb_arb #(
    .LANES (LANES)
  ) u_arb (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dec       (i_dec),
    .o_dec_taken (o_dec_taken),
    .o_dec       (o_dec),
    .i_dec_ready (i_dec_ready)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // One request per lane in flight
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lkp_req[l].valid |-> !pend_valid_r[l] || (issue_lkp && lkp_grant[l]));

    // Answer within 16 cycles of the request
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lkp_req[l].valid |-> ##[1:16] o_lkp_rsp[l].valid);
  end

  // The RAM port is never asked for a read and a write at once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s4_we_r && s2_read));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_r |-> !s4_we_r && !(s2_r.valid && s2_r.rmw));

  // Only a read-modify-write writes back
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    we_nxt |-> s3_r.valid && s3_r.rmw);

  // A key is held in at most one way
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_r.valid && !s3_r.blind |-> $onehot0(match));

  // One issue per cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({issue_lkp, issue_tbl, issue_learn, issue_age}));

  // Table answers once per command
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_tbl |-> !tbl_busy_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tbl_rsp_r.done |-> tbl_busy_r);

  // The first sweep starts with AGE_EN
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg.age_en && !age_en_r |=> sweep_active_r || !i_cfg.age_en);

  // Event counters never wrap
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refused_pend_r < REFUSED_PEND_W'(240) && removed_pend_r < REMOVED_PEND_W'(8));
`endif

endmodule
