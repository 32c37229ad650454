// =============================================================================
// zt_corr_ts.sv : two-step correction table with aging
// =============================================================================

module zt_corr_ts
  import zt_pkg::*;
  import zt_corr_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  // Lane inserts and Follow_Up lookups
  input  ts_ins_t      [NUM_PORTS-1:0]   i_ins,
  output logic         [NUM_PORTS-1:0]   o_ins_gnt,
  input  ts_lkp_req_t  [NUM_PORTS-1:0]   i_lane_lkp,
  output ts_lkp_rsp_t  [NUM_PORTS-1:0]   o_lane_rsp,

  // Ingress Delay_Resp lookups
  input  ts_lkp_req_t  [NUM_BPORTS-1:0]  i_in_lkp,
  output ts_lkp_rsp_t  [NUM_BPORTS-1:0]  o_in_rsp,

  // Register window
  input  reg_req_t                       i_reg_req,
  output reg_rsp_t                       o_reg_rsp,
  output logic                           o_irq,

  output glob_evt_t                      o_glob_evt
);

  // Requester positions in the arbiter
  localparam int LANE_LKP_BASE = NUM_PORTS;
  localparam int IN_LKP_BASE   = 2 * NUM_PORTS;
  localparam int CMD_REQ       = 2 * NUM_PORTS + NUM_BPORTS;
  localparam int SWEEP_REQ     = CMD_REQ + 1;

  // Register offsets
  localparam logic [11:0] OFF_CTRL      = 12'h000;
  localparam logic [11:0] OFF_AGE_TICK  = 12'h004;
  localparam logic [11:0] OFF_OCCUPANCY = 12'h008;
  localparam logic [11:0] OFF_EPOCH     = 12'h00C;
  localparam logic [11:0] OFF_CMD       = 12'h010;
  localparam logic [11:0] OFF_ENTRY     = 12'h014;
  localparam logic [11:0] OFF_SEQ_ID    = 12'h018;
  localparam logic [11:0] OFF_PORT_ID0  = 12'h01C;
  localparam logic [11:0] OFF_PORT_ID1  = 12'h020;
  localparam logic [11:0] OFF_PORT_ID2  = 12'h024;
  localparam logic [11:0] OFF_VALUE_LO  = 12'h028;
  localparam logic [11:0] OFF_VALUE_HI  = 12'h02C;

  localparam int OCC_W = 9;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  logic                  age_en_r;
  logic [TS_LIMIT_W-1:0] age_limit_r;
  logic [15:0]           age_tick_r;
  logic [TS_SET_W-1:0]   cmd_set_r;
  logic [TS_WAY_W-1:0]   cmd_way_r;
  logic                  cmd_clear_r;
  logic                  cmd_pend_r;
  logic                  cmd_done;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  logic [NUM_PORTS-1:0]  lane_busy_r;
  logic [NUM_BPORTS-1:0] in_busy_r;
  logic                  sweep_busy_r;
  logic                  sweep_req;
  logic [TS_REQS-1:0]    req;
  logic [TS_REQS-1:0]    gnt;

  assign sweep_req = age_en_r && !sweep_busy_r;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      req[i]                 = i_ins[i].valid;
      req[LANE_LKP_BASE + i] = i_lane_lkp[i].valid && !lane_busy_r[i];
    end
    for (int i = 0; i < NUM_BPORTS; i++) begin
      req[IN_LKP_BASE + i] = i_in_lkp[i].valid && !in_busy_r[i];
    end
    req[CMD_REQ]   = cmd_pend_r;
    req[SWEEP_REQ] = sweep_req;
  end

  zt_corr_rr #(
    .N (TS_REQS)
  ) u_arb (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (req),
    .o_gnt   (gnt)
  );

  assign o_ins_gnt = gnt[NUM_PORTS-1:0];

  // Granted request
  logic                  g_valid;
  ts_op_e                g_op;
  logic [TS_REQ_W-1:0]   g_index;
  ts_key_t               g_key;
  logic [PORT_W-1:0]     g_port;
  logic [CORR_W-1:0]     g_value;
  logic [TS_SET_W-1:0]   g_set;
  logic [TS_SET_W-1:0]   sweep_set_r;

  always_comb begin
    g_valid = |gnt;
    g_op    = TS_OP_SWEEP;
    g_index = '0;
    g_key   = '0;
    g_port  = '0;
    g_value = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (gnt[i]) begin
        g_op    = TS_OP_INSERT;
        g_index = TS_REQ_W'(i);
        g_key   = i_ins[i].key;
        g_port  = i_ins[i].port;
        g_value = i_ins[i].value;
      end
      if (gnt[LANE_LKP_BASE + i]) begin
        g_op    = TS_OP_LOOKUP;
        g_index = TS_REQ_W'(LANE_LKP_BASE + i);
        g_key   = i_lane_lkp[i].key;
        g_port  = i_lane_lkp[i].port;
      end
    end
    for (int i = 0; i < NUM_BPORTS; i++) begin
      if (gnt[IN_LKP_BASE + i]) begin
        g_op    = TS_OP_LOOKUP;
        g_index = TS_REQ_W'(IN_LKP_BASE + i);
        g_key   = i_in_lkp[i].key;
        g_port  = i_in_lkp[i].port;
      end
    end
    if (gnt[CMD_REQ]) begin
      g_op = TS_OP_CMD;
    end

    if (gnt[CMD_REQ]) begin
      g_set = cmd_set_r;
    end else if (gnt[SWEEP_REQ]) begin
      g_set = sweep_set_r;
    end else begin
      g_set = ts_hash(g_key, g_port[TS_PORT_SET_W-1:0]);
    end
  end

  // ===========================================================================
  // Stage 1, RAM access
  // ===========================================================================

  logic                  s1_valid_r;
  ts_op_e                s1_op_r;
  logic [TS_REQ_W-1:0]   s1_index_r;
  ts_key_t               s1_key_r;
  logic [PORT_W-1:0]     s1_port_r;
  logic [CORR_W-1:0]     s1_value_r;
  logic [TS_SET_W-1:0]   s1_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= g_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (g_valid) begin
      s1_op_r    <= g_op;
      s1_index_r <= g_index;
      s1_key_r   <= g_key;
      s1_port_r  <= g_port;
      s1_value_r <= g_value;
      s1_set_r   <= g_set;
    end
  end

  // Valid bits live in flops, so a removal never writes the RAM
  logic [TS_SETS-1:0][TS_WAYS-1:0] valid_r;
  logic [TS_EPOCH_W-1:0]           epoch_r;
  logic [TS_WAYS-1:0]              s1_free;
  logic [TS_WAY_W-1:0]             s1_way;
  logic                            s1_insert;
  logic                            s1_full;
  ts_entry_t                       s1_entry;
  logic [TS_WAYS*TS_ENTRY_W-1:0]   ram_wmask;
  logic [TS_WAYS*TS_ENTRY_W-1:0]   ram_rdata;

  always_comb begin
    s1_free = ~valid_r[s1_set_r];
    s1_way  = '0;
    for (int w = TS_WAYS - 1; w >= 0; w--) begin
      if (s1_free[w]) begin
        s1_way = TS_WAY_W'(w);
      end
    end
    s1_insert = s1_valid_r && s1_op_r == TS_OP_INSERT && (|s1_free);
    s1_full   = s1_valid_r && s1_op_r == TS_OP_INSERT && !(|s1_free);

    s1_entry.key   = s1_key_r;
    s1_entry.port  = s1_port_r;
    s1_entry.value = s1_value_r;
    s1_entry.epoch = epoch_r;

    ram_wmask = '0;
    ram_wmask[TS_ENTRY_W*s1_way+:TS_ENTRY_W] = '1;
  end

  zt_ram_sp #(
    .DEPTH (TS_SETS),
    .WIDTH (TS_WAYS * TS_ENTRY_W)
  ) u_ram (
    .i_clk   (i_clk),
    .i_en    (s1_valid_r && !s1_full),
    .i_we    (s1_op_r == TS_OP_INSERT),
    .i_addr  (s1_set_r),
    .i_wdata ({TS_WAYS{s1_entry}}),
    .i_wmask (ram_wmask),
    .o_rdata (ram_rdata)
  );

  // ===========================================================================
  // Stage 2, compare and remove
  // ===========================================================================

  logic                  s2_valid_r;
  ts_op_e                s2_op_r;
  logic [TS_REQ_W-1:0]   s2_index_r;
  ts_key_t               s2_key_r;
  logic [PORT_W-1:0]     s2_port_r;
  logic [TS_SET_W-1:0]   s2_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && s1_op_r != TS_OP_INSERT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_op_r    <= s1_op_r;
      s2_index_r <= s1_index_r;
      s2_key_r   <= s1_key_r;
      s2_port_r  <= s1_port_r;
      s2_set_r   <= s1_set_r;
    end
  end

  ts_entry_t [TS_WAYS-1:0]     way_entry;
  logic      [TS_WAYS-1:0]     way_valid;
  logic      [TS_WAYS-1:0]     match;
  logic      [TS_WAYS-1:0]     expired;
  logic      [TS_WAYS-1:0]     pick;
  logic      [TS_WAY_W-1:0]    pick_way;
  logic                        s2_lookup;
  logic                        s2_sweep;
  logic                        s2_cmd;
  logic                        s2_remove;
  logic                        sweep_stay;
  ts_entry_t                   cmd_entry;

  always_comb begin
    way_entry = ram_rdata;
    way_valid = valid_r[s2_set_r];
    s2_lookup = s2_valid_r && s2_op_r == TS_OP_LOOKUP;
    s2_sweep  = s2_valid_r && s2_op_r == TS_OP_SWEEP;
    s2_cmd    = s2_valid_r && s2_op_r == TS_OP_CMD;

    for (int w = 0; w < TS_WAYS; w++) begin
      logic [TS_EPOCH_W-1:0] age;
      age        = epoch_r - way_entry[w].epoch;
      match[w]   = way_valid[w] && way_entry[w].key == s2_key_r && way_entry[w].port == s2_port_r;
      expired[w] = way_valid[w] && age > TS_EPOCH_W'(age_limit_r);
    end

    pick = '0;
    if (s2_lookup) begin
      pick = match;
    end else if (s2_sweep) begin
      pick = expired;
    end
    pick_way = '0;
    for (int w = TS_WAYS - 1; w >= 0; w--) begin
      if (pick[w]) begin
        pick_way = TS_WAY_W'(w);
      end
    end
    if (s2_cmd) begin
      pick_way = cmd_way_r;
    end

    cmd_entry  = way_entry[cmd_way_r];
    s2_remove  = (|pick) || (s2_cmd && cmd_clear_r && way_valid[cmd_way_r]);
    sweep_stay = $countones(expired) > 1;
  end

  assign cmd_done = s2_cmd;

  // Valid bits and occupancy
  logic [OCC_W-1:0] occupancy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      occupancy_r <= '0;
    end else begin
      if (s1_insert) begin
        valid_r[s1_set_r][s1_way] <= 1'b1;
      end
      if (s2_remove) begin
        valid_r[s2_set_r][pick_way] <= 1'b0;
      end
      occupancy_r <= occupancy_r + OCC_W'(s1_insert) - OCC_W'(s2_remove);
    end
  end

  // Lookup answers
  logic                         rsp_valid_r;
  logic                         rsp_hit_r;
  logic [CORR_W-1:0]            rsp_corr_r;
  logic [TS_REQ_W-1:0]          rsp_index_r;
  ts_lkp_rsp_t                  rsp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_hit_r   <= 1'b0;
    end else begin
      rsp_valid_r <= s2_lookup;
      rsp_hit_r   <= |match;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_lookup) begin
      rsp_corr_r  <= (|match) ? way_entry[pick_way].value : '0;
      rsp_index_r <= s2_index_r;
    end
  end

  assign rsp.valid = rsp_valid_r;
  assign rsp.hit   = rsp_hit_r;
  assign rsp.corr  = rsp_corr_r;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_lane_rsp[i]       = rsp;
      o_lane_rsp[i].valid = rsp_valid_r && rsp_index_r == TS_REQ_W'(LANE_LKP_BASE + i);
    end
    for (int i = 0; i < NUM_BPORTS; i++) begin
      o_in_rsp[i]       = rsp;
      o_in_rsp[i].valid = rsp_valid_r && rsp_index_r == TS_REQ_W'(IN_LKP_BASE + i);
    end
  end

  // Requests in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_busy_r  <= '0;
      in_busy_r    <= '0;
      sweep_busy_r <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (gnt[LANE_LKP_BASE + i]) begin
          lane_busy_r[i] <= 1'b1;
        end else if (o_lane_rsp[i].valid) begin
          lane_busy_r[i] <= 1'b0;
        end
      end
      for (int i = 0; i < NUM_BPORTS; i++) begin
        if (gnt[IN_LKP_BASE + i]) begin
          in_busy_r[i] <= 1'b1;
        end else if (o_in_rsp[i].valid) begin
          in_busy_r[i] <= 1'b0;
        end
      end
      if (gnt[SWEEP_REQ]) begin
        sweep_busy_r <= 1'b1;
      end else if (s2_sweep) begin
        sweep_busy_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Aging
  // ===========================================================================

  logic [TS_PRESCALE_W-1:0] prescale_r;
  logic [15:0]              tick_count_r;
  logic                     tick_end;

  assign tick_end = tick_count_r + 16'd1 >= age_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r   <= '0;
      tick_count_r <= '0;
      epoch_r      <= '0;
      sweep_set_r  <= '0;
    end else begin
      if (age_en_r) begin
        prescale_r <= prescale_r + 1'b1;
        if (&prescale_r) begin
          if (tick_end) begin
            tick_count_r <= '0;
            epoch_r      <= epoch_r + 1'b1;
          end else begin
            tick_count_r <= tick_count_r + 16'd1;
          end
        end
      end
      if (s2_sweep && !sweep_stay) begin
        sweep_set_r <= sweep_set_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Register window
  // ===========================================================================

  logic                  cmd_valid_r;
  ts_key_t               cmd_key_r;
  logic [PORT_W-1:0]     cmd_port_r;
  logic [CORR_W-1:0]     cmd_value_r;
  logic [TS_EPOCH_W-1:0] cmd_age_r;
  reg_rsp_t              reg_rsp_r;
  logic [31:0]           rdata;
  logic                  addr_ok;
  logic [15:0]           wmask;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      wmask[8*b+:8] = {8{i_reg_req.strb[b]}};
    end

    addr_ok = 1'b1;
    rdata   = '0;
    unique case (i_reg_req.addr)
      OFF_CTRL: begin
        rdata[0]    = age_en_r;
        rdata[14:8] = age_limit_r;
      end
      OFF_AGE_TICK: begin
        rdata[15:0] = age_tick_r;
      end
      OFF_OCCUPANCY: begin
        rdata[OCC_W-1:0] = occupancy_r;
      end
      OFF_EPOCH: begin
        rdata[TS_EPOCH_W-1:0] = epoch_r;
      end
      OFF_CMD: begin
        rdata[7:0] = {cmd_set_r, cmd_way_r};
        rdata[8]   = cmd_clear_r;
      end
      OFF_ENTRY: begin
        rdata[0]     = cmd_valid_r;
        rdata[1]     = cmd_key_r.is_dreq;
        rdata[7:4]   = cmd_port_r;
        rdata[15:8]  = cmd_key_r.domain;
        rdata[23:16] = cmd_age_r;
      end
      OFF_SEQ_ID: begin
        rdata[15:0] = cmd_key_r.seq_id;
      end
      OFF_PORT_ID0: begin
        rdata = cmd_key_r.port_id[31:0];
      end
      OFF_PORT_ID1: begin
        rdata = cmd_key_r.port_id[63:32];
      end
      OFF_PORT_ID2: begin
        rdata[15:0] = cmd_key_r.port_id[79:64];
      end
      OFF_VALUE_LO: begin
        rdata = cmd_value_r[31:0];
      end
      OFF_VALUE_HI: begin
        rdata = cmd_value_r[63:32];
      end
      default: begin
        addr_ok = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_en_r    <= 1'b1;
      age_limit_r <= TS_LIMIT_W'(16);
      age_tick_r  <= 16'd512;
      cmd_set_r   <= '0;
      cmd_way_r   <= '0;
      cmd_clear_r <= 1'b0;
      cmd_pend_r  <= 1'b0;
      reg_rsp_r   <= '0;
    end else begin
      reg_rsp_r.ready <= 1'b0;
      reg_rsp_r.err   <= 1'b0;
      if (gnt[CMD_REQ]) begin
        cmd_pend_r <= 1'b0;
      end
      if (cmd_done) begin
        reg_rsp_r.ready <= 1'b1;
      end

      if (i_reg_req.valid) begin
        if (i_reg_req.write && i_reg_req.addr == OFF_CTRL) begin
          if (i_reg_req.strb[0]) begin
            age_en_r <= i_reg_req.wdata[0];
          end
          if (i_reg_req.strb[1]) begin
            age_limit_r <= i_reg_req.wdata[14:8];
          end
        end
        if (i_reg_req.write && i_reg_req.addr == OFF_AGE_TICK) begin
          age_tick_r <= (age_tick_r & ~wmask) | (i_reg_req.wdata[15:0] & wmask);
        end

        // A command write answers when its read is done
        if (i_reg_req.write && i_reg_req.addr == OFF_CMD) begin
          if (i_reg_req.strb[0]) begin
            {cmd_set_r, cmd_way_r} <= i_reg_req.wdata[7:0];
          end
          if (i_reg_req.strb[1]) begin
            cmd_clear_r <= i_reg_req.wdata[8];
          end
          cmd_pend_r <= 1'b1;
        end else begin
          reg_rsp_r.ready <= 1'b1;
          reg_rsp_r.err   <= !addr_ok;
          reg_rsp_r.rdata <= i_reg_req.write ? '0 : rdata;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      cmd_key_r   <= '0;
      cmd_port_r  <= '0;
      cmd_value_r <= '0;
      cmd_age_r   <= '0;
    end else if (cmd_done) begin
      cmd_valid_r <= way_valid[cmd_way_r];
      cmd_key_r   <= cmd_entry.key;
      cmd_port_r  <= cmd_entry.port;
      cmd_value_r <= cmd_entry.value;
      cmd_age_r   <= epoch_r - cmd_entry.epoch;
    end
  end

  assign o_reg_rsp = reg_rsp_r;
  assign o_irq     = 1'b0;

  // ===========================================================================
  // Events
  // ===========================================================================

  glob_evt_t glob_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glob_evt_r <= '0;
    end else begin
      glob_evt_r             <= '0;
      glob_evt_r.ts_set_full <= s1_full;
      glob_evt_r.ts_aged     <= s2_sweep && (|expired);
    end
  end

  assign o_glob_evt = glob_evt_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Requests hold until served
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_lane_checks
    a_ins_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ins[i].valid && !o_ins_gnt[i] |=> i_ins[i].valid && $stable(i_ins[i]))
    else $error("insert of lane %0d withdrawn before its grant", i);

    a_lkp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_busy_r[i] |-> i_lane_lkp[i].valid)
    else $error("lookup of lane %0d withdrawn before its answer", i);

    a_ins_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ins[i].valid |-> ##[0:TS_REQS-1] o_ins_gnt[i])
    else $error("insert of lane %0d waited too long", i);

    a_lkp_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_lane_lkp[i].valid) |-> ##[3:TS_REQS+2] o_lane_rsp[i].valid)
    else $error("lookup of lane %0d answered late", i);
  end

  for (genvar i = 0; i < NUM_BPORTS; i++) begin : g_in_checks
    a_in_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_busy_r[i] |-> i_in_lkp[i].valid)
    else $error("ingress lookup %0d withdrawn before its answer", i);

    a_in_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_in_lkp[i].valid) |-> ##[3:TS_REQS+2] o_in_rsp[i].valid)
    else $error("ingress lookup %0d answered late", i);
  end

  // A way is never set and cleared in one cycle
  a_way_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_insert && s2_remove |-> !(s1_set_r == s2_set_r && s1_way == pick_way))
  else $error("insert and removal met on one way");

  // Occupancy follows the valid bits
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    occupancy_r == OCC_W'($countones(valid_r)))
  else $error("occupancy %0d differs from the valid bits", occupancy_r);

  a_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_req.valid |-> !cmd_pend_r && !(s1_valid_r && s1_op_r == TS_OP_CMD) &&
      !(s2_valid_r && s2_op_r == TS_OP_CMD))
  else $error("register access during a table command");

  a_cmd_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_req.valid |-> ##[1:30] o_reg_rsp.ready)
  else $error("register access not answered in 30 cycles");
`endif

endmodule
