// =============================================================================
// zt_psf_meter.sv : flow meter buckets, charges and slot copies
// =============================================================================

module zt_psf_meter
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Filter slots
    input  logic        [NUM_SLOTS-1:0]              i_target,
    input  logic        [NUM_SLOTS-1:0]              i_target_en,
    input  logic        [NUM_SLOTS-1:0][METER_W-1:0] i_target_meter,
    input  logic        [NUM_SLOTS-1:0]              i_refresh,
    input  logic        [NUM_SLOTS-1:0]              i_drop,
    input  logic                                     i_loading,
    output meter_view_t [NUM_SLOTS-1:0]              o_view,

    // Staged copy of a filter write, handed to its slots at the commit
    input  logic                 i_stage,
    input  logic [  METER_W-1:0] i_stage_meter,
    output logic                 o_stage_ready,
    input  logic                 i_commit,
    input  logic [NUM_SLOTS-1:0] i_commit_slots,
    input  logic                 i_commit_en,

    // Charges of passed frames
    input charge_t [NUM_BPORTS-1:0] i_charge,

    // Software access to the meter table
    /* verilator lint_off UNUSEDSIGNAL */
    // One command record serves every table, so some fields are not used here
    input  tbl_cmd_t  i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output tbl_done_t o_done,

    output logic o_init_done
);

  localparam int LANES = NUM_BPORTS;
  localparam int DEPTH = 4;
  localparam int WIDE_W = REFILL_W + 4;
  localparam int ONE_BYTE = 1 << FRAC_BITS;

  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_INIT   = 3'd1,
    OP_CHARGE = 3'd2,
    OP_FETCH  = 3'd3,
    OP_WRITE  = 3'd4,
    OP_READ   = 3'd5
  } op_e;

  typedef struct packed {
    op_e                kind;
    logic [METER_W-1:0] meter;
    logic [COPY_W-1:0]  slot;
    logic [GEN_W-1:0]   gen;
    logic               yellow;
    logic [LEN_W-1:0]   len;
  } op_t;

  // ===========================================================================
  // Bucket arithmetic
  // ===========================================================================

  // Refill by elapsed product, the same as that many per-cycle steps
  function automatic bucket_t refill(
      input bucket_t b, input logic [BURST_W-1:0] cbs_bytes, input logic [BURST_W-1:0] ebs_bytes,
      input logic cf, input logic [REFILL_W-1:0] add_c, input logic [REFILL_W-1:0] add_e,
      input logic [LEN_W-1:0] take_c, input logic [LEN_W-1:0] take_e);
    logic signed [WIDE_W-1:0] cbs;
    logic signed [WIDE_W-1:0] ebs;
    logic signed [WIDE_W-1:0] sum_c;
    logic signed [WIDE_W-1:0] sum_e;
    logic signed [WIDE_W-1:0] over;
    bucket_t                  result;

    cbs = WIDE_W'({cbs_bytes, FRAC_BITS'(0)});
    ebs = WIDE_W'({ebs_bytes, FRAC_BITS'(0)});
    sum_c = WIDE_W'(b.c) - WIDE_W'({take_c, FRAC_BITS'(0)}) + WIDE_W'(add_c);
    over = (cf && (sum_c > cbs)) ? (sum_c - cbs) : '0;
    sum_e = WIDE_W'(b.e) - WIDE_W'({take_e, FRAC_BITS'(0)}) + WIDE_W'(add_e) + over;

    result.c = BUCKET_W'((sum_c > cbs) ? cbs : sum_c);
    result.e = BUCKET_W'((sum_e > ebs) ? ebs : sum_e);
    return result;
  endfunction

  // ===========================================================================
  // Cycle count and init walk
  // ===========================================================================

  logic [STAMP_W-1:0] cycle_r;
  logic               init_r;
  logic [METER_W-1:0] init_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + STAMP_W'(1);
    end
  end

  // ===========================================================================
  // Slot copies
  // ===========================================================================

  logic       [     COPIES-1:0]              used_r;
  logic       [     COPIES-1:0]              want_r;
  logic       [     COPIES-1:0]              loaded_r;
  logic       [     COPIES-1:0][METER_W-1:0] meter_r;
  logic       [     COPIES-1:0][  GEN_W-1:0] gen_r;
  meter_cfg_t [     COPIES-1:0]              cfg_r;
  bucket_t    [     COPIES-1:0]              bucket_r;

  // ===========================================================================
  // Pending charges, two per lane
  // ===========================================================================

  charge_t    [      LANES-1:0][  DEPTH-1:0] pend_r;

  // ===========================================================================
  // Pipeline: read, elapsed, multiply, write
  // ===========================================================================

  op_t                                       s1_r;
  op_t                                       s2_r;
  op_t                                       s3_r;
  meter_cfg_t                                s2_cfg_r;
  bucket_t                                   s2_bucket_r;
  meter_cfg_t                                s3_cfg_r;
  bucket_t                                   s3_bucket_r;
  logic       [  ELAPSED_W-1:0]              s2_elapsed_r;
  logic       [   REFILL_W-1:0]              s3_add_c_r;
  logic       [   REFILL_W-1:0]              s3_add_e_r;
  logic       [METER_ROW_W-1:0]              ram_rdata;

  logic                                      s3_writes;
  logic                                      s1_writes;
  logic                                      port_busy;
  logic                                      write_hold;
  logic                                      fwd_s1;
  logic                                      fwd_s2;

  assign s3_writes = (s3_r.kind == OP_INIT) || (s3_r.kind == OP_CHARGE) || (s3_r.kind == OP_WRITE);
  assign s1_writes = (s1_r.kind == OP_CHARGE) || (s1_r.kind == OP_WRITE);
  assign port_busy = s3_writes;

  // No write is issued in the cycle after another, nor in the cycle of a
  // lookup answer that loads a slot, whose fetch wants the port from the
  // next cycle on. The RAM then never writes in two cycles in a row, and a fetch
  // leaves at most one cycle after it first wants to.
  assign write_hold = s1_writes || i_loading;

  // A fetch never waits for a charge of its meter in flight. The charge's
  // row is taken in place of the RAM's when it is written while the fetch is
  // in stage 1 or stage 2.
  assign fwd_s1 = (s1_r.kind == OP_FETCH) && (s3_r.kind == OP_CHARGE) && (s3_r.meter == s1_r.meter);
  assign fwd_s2 = (s2_r.kind == OP_FETCH) && (s3_r.kind == OP_CHARGE) && (s3_r.meter == s2_r.meter);

  // A charge or command of a meter waits while a write of that meter is in
  // flight
  logic [2:0]              flight_wr;
  logic [2:0][METER_W-1:0] flight_meter;

  assign flight_wr = {
    (s3_r.kind == OP_CHARGE) || (s3_r.kind == OP_WRITE),
    (s2_r.kind == OP_CHARGE) || (s2_r.kind == OP_WRITE),
    (s1_r.kind == OP_CHARGE) || (s1_r.kind == OP_WRITE)
  };
  assign flight_meter = {s3_r.meter, s2_r.meter, s1_r.meter};

  function automatic logic blocked(input logic [METER_W-1:0] meter, input logic [2:0] wr,
                                   input logic [2:0][METER_W-1:0] in_flight);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < 3; s++) begin
      if (wr[s] && (in_flight[s] == meter)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // A copy loaded in this cycle may fetch at once, so that the fetch leaves
  // in the cycle after the filter read
  logic [COPIES-1:0]              want_now;
  logic [COPIES-1:0]              loaded_now;
  logic [COPIES-1:0][METER_W-1:0] meter_now;
  logic [COPIES-1:0][  GEN_W-1:0] gen_now;

  always_comb begin
    want_now   = want_r;
    loaded_now = loaded_r;
    meter_now  = meter_r;
    gen_now    = gen_r;
    for (int c = 0; c < NUM_SLOTS; c++) begin
      if (i_target[c]) begin
        want_now[c]   = i_target_en[c];
        loaded_now[c] = 1'b0;
        meter_now[c]  = i_target_meter[c];
        gen_now[c]    = gen_r[c] + GEN_W'(1);
      end
      if (i_drop[c]) begin
        want_now[c] = 1'b0;
      end
    end
    if (i_stage) begin
      want_now[STAGE]   = 1'b1;
      loaded_now[STAGE] = 1'b0;
      meter_now[STAGE]  = i_stage_meter;
      gen_now[STAGE]    = gen_r[STAGE] + GEN_W'(1);
    end
  end

  // Issue pick. The fetch of a copy that is not yet loaded goes first, in the
  // order of the loads, so that a slot is ready soon after its lookup. A lane
  // with one free place left in its charge queue comes next, then the staged
  // copy of a filter write. Charges follow, round robin over the lanes, then
  // software commands, and a refresh of a loaded copy comes last.
  op_t                      issue;
  logic [  LANES-1:0]       charge_take;
  logic [ COPIES-1:0]       fetch_take;
  logic                     cmd_take;
  logic                     cmd_pend_r;
  logic                     cmd_write_r;
  logic [METER_W-1:0]       cmd_index_r;
  logic [        3:0][31:0] cmd_data_r;
  logic [ LANE_W-1:0]       charge_last_r;
  logic [  LANES-1:0]       charge_ok;
  logic [  LANES-1:0]       charge_full;
  logic [ COPIES-1:0]       fetch_ok;
  logic [ COPIES-1:0]       fetch_new;
  logic                     cmd_ok;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      charge_ok[l]   = pend_r[l][0].valid && !blocked(pend_r[l][0].meter, flight_wr, flight_meter);
      charge_full[l] = charge_ok[l] && pend_r[l][DEPTH-2].valid;
    end
    for (int c = 0; c < COPIES; c++) begin
      fetch_ok[c]  = want_now[c];
      fetch_new[c] = fetch_ok[c] && !loaded_now[c];
    end
    cmd_ok = cmd_pend_r && !blocked(cmd_index_r, flight_wr, flight_meter);
  end

  // Loads of new copies, in the order of their targets
  logic [COPIES-1:0] waiting;
  logic              head_wants;
  logic [COPY_W-1:0] head;
  logic              head_ok;
  logic              head_take;

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      waiting[c] = want_now[c] && !loaded_now[c];
    end
    head_ok = head_wants;
  end

  zt_psf_loadq u_loadq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_target   (i_target),
      .i_target_en(i_target_en),
      .i_waiting  (waiting),
      .i_take     (head_take),
      .o_wants    (head_wants),
      .o_head     (head)
  );

  // Lane after the last one served, then onwards
  function automatic logic [LANES-1:0] rr_pick(input logic [LANES-1:0] req,
                                               input logic [LANE_W-1:0] last);
    logic [LANES-1:0] pick;
    logic             found;
    pick  = '0;
    found = 1'b0;
    for (int step = 1; step <= LANES; step++) begin
      logic [LANE_W:0] lane;
      lane = (LANE_W + 1)'(last) + (LANE_W + 1)'(step);
      if (lane >= (LANE_W + 1)'(LANES)) begin
        lane = lane - (LANE_W + 1)'(LANES);
      end
      for (int l = 0; l < LANES; l++) begin
        if ((lane == (LANE_W + 1)'(l)) && req[l] && !found) begin
          pick[l] = 1'b1;
          found   = 1'b1;
        end
      end
    end
    return pick;
  endfunction

  function automatic logic [COPIES-1:0] first_of(input logic [COPIES-1:0] req);
    logic [COPIES-1:0] pick;
    pick = '0;
    for (int c = COPIES - 1; c >= 0; c--) begin
      if (req[c]) begin
        pick    = '0;
        pick[c] = 1'b1;
      end
    end
    return pick;
  endfunction

  always_comb begin
    logic [LANES-1:0] charge_set;

    issue       = '0;
    charge_take = '0;
    fetch_take  = '0;
    cmd_take    = 1'b0;
    charge_set  = '0;
    head_take   = 1'b0;

    if (!port_busy) begin
      if (init_r) begin
        issue.kind  = OP_INIT;
        issue.meter = init_idx_r;
      end else if (head_ok) begin
        head_take = 1'b1;
        for (int c = 0; c < COPIES; c++) begin
          fetch_take[c] = (head == COPY_W'(c));
        end
      end else if ((charge_full != '0) && !write_hold) begin
        charge_set = charge_full;
      end else if (fetch_new[STAGE]) begin
        fetch_take[STAGE] = 1'b1;
      end else if ((charge_ok != '0) && !write_hold) begin
        charge_set = charge_ok;
      end else if (cmd_ok && (!cmd_write_r || !write_hold)) begin
        issue.kind  = cmd_write_r ? OP_WRITE : OP_READ;
        issue.meter = cmd_index_r;
        cmd_take    = 1'b1;
      end else begin
        fetch_take = first_of(fetch_ok & loaded_now);
      end
    end

    charge_take = rr_pick(charge_set, charge_last_r);
    for (int l = 0; l < LANES; l++) begin
      if (charge_take[l]) begin
        issue.kind   = OP_CHARGE;
        issue.meter  = pend_r[l][0].meter;
        issue.yellow = pend_r[l][0].yellow;
        issue.len    = pend_r[l][0].len;
      end
    end
    for (int c = 0; c < COPIES; c++) begin
      if (fetch_take[c]) begin
        issue.kind  = OP_FETCH;
        issue.meter = meter_now[c];
        issue.slot  = COPY_W'(c);
        issue.gen   = gen_now[c];
      end
    end
  end

  // RAM
  meter_row_t               wr_row;
  logic                     ram_en;
  logic                     ram_we;
  logic       [METER_W-1:0] ram_addr;

  assign ram_en   = port_busy || (issue.kind != OP_NONE);
  assign ram_we   = port_busy;
  assign ram_addr = port_busy ? s3_r.meter : issue.meter;

  zt_ram_sp #(
      .DEPTH(NUM_METERS),
      .WIDTH(METER_ROW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(wr_row),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  // Stage 3 result, valid for the cycle after stage 3
  bucket_t    s3_now;
  bucket_t    s3_after;
  meter_cfg_t s3_cfg;

  always_comb begin
    s3_cfg = s3_cfg_r;
    if (s3_r.kind == OP_WRITE) begin
      s3_cfg.cir         = cmd_data_r[0][RATE_W-1:0];
      s3_cfg.eir         = cmd_data_r[0][16+:RATE_W];
      s3_cfg.cbs         = cmd_data_r[1][BURST_W-1:0];
      s3_cfg.ebs         = cmd_data_r[2][BURST_W-1:0];
      s3_cfg.cf          = cmd_data_r[3][0];
      s3_cfg.drop_yellow = cmd_data_r[3][1];
      s3_cfg.mark_red_en = cmd_data_r[3][2];
    end
    s3_now = refill(s3_bucket_r, s3_cfg_r.cbs, s3_cfg_r.ebs, s3_cfg_r.cf, s3_add_c_r, s3_add_e_r,
                    '0, '0);
    s3_after = s3_now;
    if (s3_r.kind == OP_CHARGE) begin
      if (s3_r.yellow) begin
        s3_after.e = s3_now.e - BUCKET_W'({s3_r.len, FRAC_BITS'(0)});
      end else begin
        s3_after.c = s3_now.c - BUCKET_W'({s3_r.len, FRAC_BITS'(0)});
      end
    end

    wr_row = '0;
    if (s3_r.kind == OP_WRITE) begin
      wr_row.cfg      = s3_cfg;
      wr_row.bucket.c = BUCKET_W'({s3_cfg.cbs, FRAC_BITS'(0)});
      wr_row.bucket.e = BUCKET_W'({s3_cfg.ebs, FRAC_BITS'(0)});
      wr_row.stamp    = cycle_r;
    end else if (s3_r.kind == OP_CHARGE) begin
      wr_row.cfg    = s3_cfg_r;
      wr_row.bucket = s3_after;
      wr_row.stamp  = cycle_r;
    end
  end

  // ===========================================================================
  // Stamp age
  // ===========================================================================

  // The stamp wraps after 2^48 cycles, so each meter counts the carries into
  // bit 46 since its last write. After three of them at least 2^47 cycles have
  // passed, and the refill takes the clipped count instead of the wrapped one.
  localparam logic [1:0] AGE_OLD = 2'd3;

  logic [NUM_METERS-1:0][1:0] age_r;
  logic                       tick;

  assign tick = (cycle_r[AGE_TICK_W-1:0] == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int m = 0; m < NUM_METERS; m++) begin
        if (s3_writes && (s3_r.meter == METER_W'(m))) begin
          age_r[m] <= '0;
        end else if (tick && (age_r[m] != AGE_OLD)) begin
          age_r[m] <= age_r[m] + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r         <= '0;
      s2_r         <= '0;
      s3_r         <= '0;
      s2_cfg_r     <= '0;
      s2_bucket_r  <= '0;
      s3_cfg_r     <= '0;
      s3_bucket_r  <= '0;
      s2_elapsed_r <= '0;
      s3_add_c_r   <= '0;
      s3_add_e_r   <= '0;
      init_r       <= 1'b1;
      init_idx_r   <= '0;
    end else begin
      logic       [STAMP_W-1:0] elapsed;
      meter_row_t               row;

      s1_r <= issue;
      s2_r <= s1_r;
      s3_r <= s2_r;

      if (issue.kind == OP_INIT) begin
        init_idx_r <= init_idx_r + METER_W'(1);
        if (init_idx_r == METER_W'(NUM_METERS - 1)) begin
          init_r <= 1'b0;
        end
      end

      // A fetch targets the cycle after its stage 3, a charge its stage 3
      row     = fwd_s1 ? wr_row : meter_row_t'(ram_rdata);
      elapsed = cycle_r + ((s1_r.kind == OP_FETCH) ? STAMP_W'(3) : STAMP_W'(2)) - row.stamp;
      s2_cfg_r <= (s1_r.kind == OP_NONE) ? '0 : row.cfg;
      s2_bucket_r <= (s1_r.kind == OP_NONE) ? '0 : row.bucket;
      if (fwd_s1) begin
        s2_elapsed_r <= ELAPSED_W'(3);
      end else begin
        s2_elapsed_r <= ((elapsed[STAMP_W-1:ELAPSED_W] != '0) || (age_r[s1_r.meter] == AGE_OLD)) ?
                        '1 : elapsed[ELAPSED_W-1:0];
      end

      // The row written now is two cycles short of the fetch's target
      if (fwd_s2) begin
        s3_cfg_r    <= wr_row.cfg;
        s3_bucket_r <= wr_row.bucket;
        s3_add_c_r  <= REFILL_W'(wr_row.cfg.cir) << 1;
        s3_add_e_r  <= REFILL_W'(wr_row.cfg.eir) << 1;
      end else begin
        s3_cfg_r    <= s2_cfg_r;
        s3_bucket_r <= s2_bucket_r;
        s3_add_c_r  <= REFILL_W'(s2_elapsed_r) * REFILL_W'(s2_cfg_r.cir);
        s3_add_e_r  <= REFILL_W'(s2_elapsed_r) * REFILL_W'(s2_cfg_r.eir);
      end
    end
  end

  // ===========================================================================
  // Software command
  // ===========================================================================

  tbl_done_t done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pend_r    <= 1'b0;
      cmd_write_r   <= 1'b0;
      cmd_index_r   <= '0;
      cmd_data_r    <= '0;
      charge_last_r <= '0;
      done_r        <= '0;
    end else begin
      done_r <= '0;
      for (int l = 0; l < LANES; l++) begin
        if (charge_take[l]) begin
          charge_last_r <= LANE_W'(l);
        end
      end
      if (i_cmd.valid) begin
        cmd_pend_r  <= 1'b1;
        cmd_write_r <= i_cmd.write;
        cmd_index_r <= i_cmd.index;
        cmd_data_r  <= i_cmd.data[3:0];
      end else if (cmd_take) begin
        cmd_pend_r <= 1'b0;
      end
      if ((s3_r.kind == OP_READ) || (s3_r.kind == OP_WRITE)) begin
        done_r.done    <= 1'b1;
        done_r.data[0] <= {s3_cfg.eir, s3_cfg.cir};
        done_r.data[1] <= 32'(s3_cfg.cbs);
        done_r.data[2] <= 32'(s3_cfg.ebs);
        done_r.data[3] <= {29'd0, s3_cfg.mark_red_en, s3_cfg.drop_yellow, s3_cfg.cf};
        if (s3_r.kind == OP_READ) begin
          done_r.data[4] <= 32'(s3_now.c >>> FRAC_BITS);
          done_r.data[5] <= 32'(s3_now.e >>> FRAC_BITS);
        end else begin
          done_r.data[4] <= {12'd0, s3_cfg.cbs};
          done_r.data[5] <= {12'd0, s3_cfg.ebs};
        end
      end
    end
  end

  assign o_done      = done_r;
  assign o_init_done = !init_r;

  // ===========================================================================
  // Pending charges
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        charge_t [DEPTH-1:0] q;
        logic                placed;
        q = pend_r[l];
        if (charge_take[l]) begin
          for (int k = 0; k < DEPTH - 1; k++) begin
            q[k] = q[k+1];
          end
          q[DEPTH-1] = '0;
        end
        placed = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          if (i_charge[l].valid && !placed && !q[k].valid) begin
            q[k]   = i_charge[l];
            placed = 1'b1;
          end
        end
        pend_r[l] <= q;
      end
    end
  end

  // ===========================================================================
  // Copies: load, write, charge, tick, stage and commit
  // ===========================================================================

  bucket_t [COPIES-1:0] bucket_nxt;

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      logic [LEN_W-1:0] take_c;
      logic [LEN_W-1:0] take_e;
      logic             hit;

      hit = used_r[c] && loaded_r[c] && (meter_r[c] == s3_r.meter);
      take_c = (hit && (s3_r.kind == OP_CHARGE) && !s3_r.yellow) ? s3_r.len : '0;
      take_e = (hit && (s3_r.kind == OP_CHARGE) && s3_r.yellow) ? s3_r.len : '0;
      bucket_nxt[c] = refill(
        bucket_r[c],
        cfg_r[c].cbs,
        cfg_r[c].ebs,
        cfg_r[c].cf,
        REFILL_W'(cfg_r[c].cir),
        REFILL_W'(cfg_r[c].eir),
        take_c,
        take_e
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r   <= '0;
      want_r   <= '0;
      loaded_r <= '0;
      meter_r  <= '0;
      gen_r    <= '0;
      cfg_r    <= '0;
      bucket_r <= '0;
    end else begin
      for (int c = 0; c < COPIES; c++) begin
        bucket_r[c] <= bucket_nxt[c];

        if ((s3_r.kind == OP_FETCH) && (s3_r.slot == COPY_W'(c)) && (s3_r.gen == gen_r[c])) begin
          loaded_r[c] <= 1'b1;
          cfg_r[c]    <= s3_cfg_r;
          bucket_r[c] <= s3_now;
        end

        // A rewritten meter is copied into every copy that holds it, in the
        // cycle of its RAM write, so that no decision waits for a fetch. A
        // fetch in flight read the old row and is dropped.
        if ((s3_r.kind == OP_WRITE) && used_r[c] && (meter_r[c] == s3_r.meter)) begin
          loaded_r[c] <= 1'b1;
          want_r[c]   <= 1'b0;
          cfg_r[c]    <= wr_row.cfg;
          bucket_r[c] <= wr_row.bucket;
          gen_r[c]    <= gen_r[c] + GEN_W'(1);
        end
      end

      for (int c = 0; c < NUM_SLOTS; c++) begin
        // Refresh of a loaded copy, which stays in use until the fetch returns
        if (i_refresh[c] && used_r[c] && loaded_r[c]) begin
          want_r[c] <= 1'b1;
          gen_r[c]  <= gen_r[c] + GEN_W'(1);
        end

        if (i_target[c]) begin
          used_r[c]   <= i_target_en[c];
          loaded_r[c] <= 1'b0;
          want_r[c]   <= i_target_en[c];
          meter_r[c]  <= i_target_meter[c];
          gen_r[c]    <= gen_r[c] + GEN_W'(1);
        end

        // The slot of a committed filter write takes the staged copy as it
        // stands after this cycle, or none without METER_EN
        if (i_commit && i_commit_slots[c]) begin
          used_r[c]   <= i_commit_en;
          loaded_r[c] <= i_commit_en;
          want_r[c]   <= 1'b0;
          meter_r[c]  <= meter_r[STAGE];
          cfg_r[c]    <= cfg_r[STAGE];
          bucket_r[c] <= bucket_nxt[STAGE];
          gen_r[c]    <= gen_r[c] + GEN_W'(1);
        end
      end

      if (i_stage) begin
        used_r[STAGE]   <= 1'b1;
        loaded_r[STAGE] <= 1'b0;
        want_r[STAGE]   <= 1'b1;
        meter_r[STAGE]  <= i_stage_meter;
        gen_r[STAGE]    <= gen_r[STAGE] + GEN_W'(1);
      end else if (i_commit) begin
        used_r[STAGE]   <= 1'b0;
        loaded_r[STAGE] <= 1'b0;
      end

      for (int c = 0; c < COPIES; c++) begin
        if (fetch_take[c]) begin
          want_r[c] <= 1'b0;
        end
      end

      // Copy of a slot given up at the end of its runt
      for (int c = 0; c < NUM_SLOTS; c++) begin
        if (i_drop[c]) begin
          used_r[c]   <= 1'b0;
          want_r[c]   <= 1'b0;
          loaded_r[c] <= 1'b0;
          gen_r[c]    <= gen_r[c] + GEN_W'(1);
        end
      end
    end
  end

  assign o_stage_ready = loaded_r[STAGE];

  always_comb begin
    for (int c = 0; c < NUM_SLOTS; c++) begin
      o_view[c].loaded      = loaded_r[c];
      o_view[c].green       = (bucket_r[c].c >= BUCKET_W'(ONE_BYTE));
      o_view[c].yellow      = (bucket_r[c].e >= BUCKET_W'(ONE_BYTE));
      o_view[c].drop_yellow = cfg_r[c].drop_yellow;
      o_view[c].mark_red_en = cfg_r[c].mark_red_en;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_charge_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge[l].valid |-> !pend_r[l][DEPTH-1].valid);

    a_charge_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[l][0].valid && !charge_take[l] |-> ##[0:40] charge_take[l]);
  end

  a_write_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_busy |-> (issue.kind == OP_NONE));

  a_cmd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.valid |-> !cmd_pend_r);
`endif

endmodule
