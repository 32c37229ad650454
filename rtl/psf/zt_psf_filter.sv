// =============================================================================
// zt_psf_filter.sv : filter table and per-lane filter slots
// =============================================================================

module zt_psf_filter
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookups and the lane of the decision
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the stream handle of an answer is used, its valid comes gated
    input lkp_rsp_t [NUM_BPORTS-1:0] i_lkp_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_BPORTS-1:0] i_lkp_load,
    input logic     [NUM_BPORTS-1:0] i_cancel,
    input logic                      i_dec_need,
    input logic     [    LANE_W-1:0] i_dec_lane,
    input logic     [      SH_W-1:0] i_dec_sh,
    input logic     [ NUM_SLOTS-1:0] i_slot_pin,

    // Slot contents, LANE_SLOTS slots per lane
    output logic    [NUM_SLOTS-1:0]           o_slot_used,
    output logic    [NUM_SLOTS-1:0]           o_slot_ok,
    output logic    [NUM_SLOTS-1:0][SH_W-1:0] o_slot_sh,
    output filter_t [NUM_SLOTS-1:0]           o_slot_flt,

    // Answer that loads a slot, then the meter of each newly loaded slot
    output logic                              o_loading,
    output logic [NUM_SLOTS-1:0]              o_target,
    output logic [NUM_SLOTS-1:0]              o_target_en,
    output logic [NUM_SLOTS-1:0][METER_W-1:0] o_target_meter,
    output logic [NUM_SLOTS-1:0]              o_refresh,
    output logic [NUM_SLOTS-1:0]              o_drop,

    // Staged meter copy of a filter write, then its commit into the slots
    output logic                 o_stage,
    output logic [  METER_W-1:0] o_stage_meter,
    input  logic                 i_stage_ready,
    output logic                 o_commit,
    output logic [NUM_SLOTS-1:0] o_commit_slots,
    output logic                 o_commit_en,

    // Software access to the filter table
    /* verilator lint_off UNUSEDSIGNAL */
    // One command record serves every table, so some fields are not used here
    input  tbl_cmd_t  i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output tbl_done_t o_done,

    output logic o_init_done
);

  localparam int LANES = NUM_BPORTS;

  // ===========================================================================
  // Lane slots
  // ===========================================================================

  logic    [NUM_SLOTS-1:0]            slot_used_r;
  logic    [NUM_SLOTS-1:0]            slot_ok_r;
  logic    [NUM_SLOTS-1:0]            slot_req_r;
  logic    [NUM_SLOTS-1:0][ SH_W-1:0] slot_sh_r;
  logic    [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen_r;
  filter_t [NUM_SLOTS-1:0]            slot_flt_r;
  logic    [NUM_SLOTS-1:0][AGE_W-1:0] slot_age_r;

  // Filter RAM: init, the slot load of a lookup answer, software, then the
  // other slot reads. The forwarding table answers one lookup a cycle, so a
  // slot loaded by a lookup always reads in the cycle of its answer.
  logic                               init_r;
  logic    [     SH_W-1:0]            init_idx_r;
  logic                               flt_en;
  logic                               flt_we;
  logic    [     SH_W-1:0]            flt_addr;
  filter_t                            flt_wdata;
  logic    [ FILTER_W-1:0]            flt_rdata;
  logic                               rd_slot_r;
  logic    [   SLOT_W-1:0]            rd_idx_r;
  logic    [    GEN_W-1:0]            rd_gen_r;
  logic                               rd_cmd_r;
  logic                               cmd_pend_r;
  logic                               cmd_write_r;
  logic    [     SH_W-1:0]            cmd_index_r;
  logic    [          1:0][     31:0] cmd_data_r;
  logic                               cmd_take;
  logic                               cmd_ready;
  logic                               stage_sent_r;
  logic    [NUM_SLOTS-1:0]            slot_take;
  logic                               wr_now;
  filter_t                            cmd_row;
  logic    [NUM_SLOTS-1:0]            commit_hit;
  logic    [NUM_SLOTS-1:0]            slot_load;
  logic    [NUM_SLOTS-1:0]            slot_lkp;
  logic    [NUM_SLOTS-1:0][ SH_W-1:0] slot_load_sh;

  assign cmd_row.ctl.enable         = cmd_data_r[0][0];
  assign cmd_row.ctl.prio_any       = cmd_data_r[0][1];
  assign cmd_row.ctl.prio           = cmd_data_r[0][4:2];
  assign cmd_row.ctl.gate           = cmd_data_r[0][9:5];
  assign cmd_row.ctl.meter_en       = cmd_data_r[0][10];
  assign cmd_row.ctl.meter          = cmd_data_r[0][18:11];
  assign cmd_row.ctl.block_oversize = cmd_data_r[0][19];
  assign cmd_row.max_sdu            = cmd_data_r[1][LEN_W-1:0];

  always_comb begin
    flt_en    = 1'b0;
    flt_we    = 1'b0;
    flt_addr  = '0;
    flt_wdata = '0;
    cmd_take  = 1'b0;
    slot_take = '0;
    if (init_r) begin
      flt_en   = 1'b1;
      flt_we   = 1'b1;
      flt_addr = init_idx_r;
    end else if (slot_lkp != '0) begin
      for (int c = NUM_SLOTS - 1; c >= 0; c--) begin
        if (slot_lkp[c]) begin
          flt_addr     = slot_load_sh[c];
          slot_take    = '0;
          slot_take[c] = 1'b1;
        end
      end
      flt_en = 1'b1;
    end else if (cmd_pend_r && cmd_ready) begin
      flt_en    = 1'b1;
      flt_we    = cmd_write_r;
      flt_addr  = cmd_index_r;
      flt_wdata = cmd_row;
      cmd_take  = 1'b1;
    end else begin
      for (int c = NUM_SLOTS - 1; c >= 0; c--) begin
        if (slot_load[c] || slot_req_r[c]) begin
          flt_addr     = slot_load[c] ? slot_load_sh[c] : slot_sh_r[c];
          slot_take    = '0;
          slot_take[c] = 1'b1;
        end
      end
      flt_en = (slot_take != '0);
    end
  end

  assign wr_now = cmd_take && cmd_write_r;

  zt_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(FILTER_W)
  ) u_filter_ram (
      .i_clk  (i_clk),
      .i_en   (flt_en),
      .i_we   (flt_we),
      .i_addr (flt_addr),
      .i_wdata(flt_wdata),
      .i_wmask('1),
      .o_rdata(flt_rdata)
  );

  // Filter read returned to its slot, whose state is selected by compare so
  // that an index past the slots reads nothing
  filter_t             flt_row;
  logic                flt_load;
  logic                rd_slot_ok;
  logic                rd_slot_req;
  logic    [GEN_W-1:0] rd_slot_gen;
  logic                rd_slot_hit;
  logic                rd_slot_commit;

  assign flt_row = filter_t'(flt_rdata);

  always_comb begin
    rd_slot_ok = 1'b0;
    rd_slot_req = 1'b0;
    rd_slot_gen = '0;
    rd_slot_hit = 1'b0;
    rd_slot_commit = 1'b0;
    for (int c = 0; c < NUM_SLOTS; c++) begin
      if (rd_idx_r == SLOT_W'(c)) begin
        rd_slot_commit = commit_hit[c];
        rd_slot_ok = slot_ok_r[c];
        rd_slot_req = slot_req_r[c];
        rd_slot_gen = slot_gen_r[c];
        rd_slot_hit = 1'b1;
      end
    end
  end

  // A filter write is committed to the RAM and to every slot that holds its
  // stream in one cycle. A write with METER_EN first stages a copy of its
  // meter, which the commit hands to those slots, so that no slot reloads.

  assign cmd_ready = !cmd_write_r || !cmd_row.ctl.meter_en || (stage_sent_r && i_stage_ready);
  assign o_stage = cmd_pend_r && cmd_write_r && cmd_row.ctl.meter_en && !stage_sent_r;
  assign o_stage_meter = cmd_row.ctl.meter;

  always_comb begin
    for (int c = 0; c < NUM_SLOTS; c++) begin
      commit_hit[c] = wr_now && slot_used_r[c] && (slot_sh_r[c] == cmd_index_r);
    end
  end

  assign o_commit = wr_now;
  assign o_commit_slots = commit_hit & ~slot_load;
  assign o_commit_en = cmd_row.ctl.meter_en;

  // A read that returns in the cycle of a commit to its slot is stale
  assign flt_load = rd_slot_r && rd_slot_hit && (rd_slot_gen == rd_gen_r) && !rd_slot_req &&
                    !rd_slot_ok && !rd_slot_commit;

  always_comb begin
    o_target       = '0;
    o_target_en    = '0;
    o_target_meter = '0;
    for (int c = 0; c < NUM_SLOTS; c++) begin
      if (flt_load && (rd_idx_r == SLOT_W'(c))) begin
        o_target[c]       = 1'b1;
        o_target_en[c]    = flt_row.ctl.meter_en;
        o_target_meter[c] = flt_row.ctl.meter;
      end
    end
  end

  // Slot pick per lane. A lookup that names a stream that one of the lane's
  // slots holds keeps that slot and only refreshes the meter copy behind it,
  // which stays in use until the fetch returns. Another stream loads the
  // unpinned slot looked up least recently. No lookup ever waits. Within the
  // ingress waits a lane has an unpinned slot at every answer, and a lookup
  // that finds none loads nothing, so that its decision loads its own slot.
  logic [    LANES-1:0][      SH_W-1:0] lkp_sh_value;
  logic [    LANES-1:0]                 lkp_none;
  logic [    LANES-1:0][LANE_SLOTS-1:0] open_r;
  logic [    LANES-1:0][LANE_SLOTS-1:0] free;
  logic [    LANES-1:0]                 lkp_sh;
  logic [    LANES-1:0]                 lkp_new;
  logic [    LANES-1:0]                 dec_miss;
  logic [    LANES-1:0][LANE_SLOTS-1:0] lkp_same;
  logic [    LANES-1:0][LANE_SLOTS-1:0] dec_same;
  logic [    LANES-1:0][LANE_SLOTS-1:0] victim;
  logic [    LANES-1:0][LANE_SLOTS-1:0] touch;
  logic [NUM_SLOTS-1:0][     AGE_W-1:0] slot_age_nxt;

  always_comb begin
    slot_load    = '0;
    slot_lkp     = '0;
    slot_load_sh = '0;
    o_refresh    = '0;
    o_drop       = '0;
    slot_age_nxt = slot_age_r;
    for (int l = 0; l < LANES; l++) begin
      logic [AGE_W-1:0] touch_age;

      lkp_sh[l] = i_lkp_load[l];
      lkp_sh_value[l] = i_lkp_rsp[l].sh;
      for (int k = 0; k < LANE_SLOTS; k++) begin
        lkp_same[l][k] = slot_used_r[l*LANE_SLOTS+k] &&
                         (slot_sh_r[l*LANE_SLOTS+k] == lkp_sh_value[l]);
        dec_same[l][k] = slot_used_r[l*LANE_SLOTS+k] && (slot_sh_r[l*LANE_SLOTS+k] == i_dec_sh);
        free[l][k] = !i_slot_pin[l*LANE_SLOTS+k];
      end

      // Oldest unpinned slot
      for (int k = 0; k < LANE_SLOTS; k++) begin
        victim[l][k] = free[l][k];
        for (int j = 0; j < LANE_SLOTS; j++) begin
          if (free[l][j] && (slot_age_r[l*LANE_SLOTS+j] > slot_age_r[l*LANE_SLOTS+k])) begin
            victim[l][k] = 1'b0;
          end
        end
      end

      lkp_new[l]  = lkp_sh[l] && (lkp_same[l] == '0) && (free[l] != '0);
      lkp_none[l] = lkp_sh[l] && (lkp_same[l] == '0) && (free[l] == '0);
      dec_miss[l] = !lkp_sh[l] && i_dec_need && (i_dec_lane == LANE_W'(l)) && (dec_same[l] == '0);

      for (int k = 0; k < LANE_SLOTS; k++) begin
        o_refresh[l*LANE_SLOTS+k] = lkp_sh[l] && lkp_same[l][k] && slot_ok_r[l*LANE_SLOTS+k];
        if ((lkp_new[l] || dec_miss[l]) && victim[l][k]) begin
          slot_load[l*LANE_SLOTS+k]    = 1'b1;
          slot_lkp[l*LANE_SLOTS+k]     = lkp_new[l];
          slot_load_sh[l*LANE_SLOTS+k] = lkp_new[l] ? lkp_sh_value[l] : i_dec_sh;
        end

        // A slot loaded for a frame that ends as a runt is given up
        o_drop[l*LANE_SLOTS+k] = i_cancel[l] && open_r[l][k];
      end

      // Ages: the touched slot becomes the youngest, and the slots younger
      // than it age by one
      if (lkp_new[l] || dec_miss[l]) begin
        touch[l] = victim[l];
      end else begin
        touch[l] = lkp_sh[l] ? lkp_same[l] : '0;
      end
      touch_age = '0;
      for (int k = 0; k < LANE_SLOTS; k++) begin
        if (touch[l][k]) begin
          touch_age = slot_age_r[l*LANE_SLOTS+k];
        end
      end
      if (touch[l] != '0) begin
        for (int k = 0; k < LANE_SLOTS; k++) begin
          if (touch[l][k]) begin
            slot_age_nxt[l*LANE_SLOTS+k] = '0;
          end else if (slot_age_r[l*LANE_SLOTS+k] < touch_age) begin
            slot_age_nxt[l*LANE_SLOTS+k] = slot_age_r[l*LANE_SLOTS+k] + AGE_W'(1);
          end
        end
      end
    end
  end

  // Taken from the answers that name a new stream, ahead of the slot pick,
  // so that neither the victim search nor a decision lies on the meter's
  // issue path. Every such answer reads the filter in its own cycle.
  assign o_loading = (lkp_new != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_idx_r  <= '0;
      slot_used_r <= '0;
      slot_ok_r   <= '0;
      slot_req_r  <= '0;
      slot_sh_r   <= '0;
      slot_gen_r  <= '0;
      slot_flt_r  <= '0;
      for (int c = 0; c < NUM_SLOTS; c++) begin
        slot_age_r[c] <= AGE_W'(c % LANE_SLOTS);
      end
      open_r    <= '0;
      rd_slot_r <= 1'b0;
      rd_idx_r  <= '0;
      rd_gen_r  <= '0;
    end else begin
      if (init_r) begin
        init_idx_r <= init_idx_r + SH_W'(1);
        if (init_idx_r == SH_W'(NUM_STREAMS - 1)) begin
          init_r <= 1'b0;
        end
      end

      rd_slot_r <= (slot_take != '0);
      rd_idx_r  <= '0;
      rd_gen_r  <= '0;
      for (int c = 0; c < NUM_SLOTS; c++) begin
        if (slot_take[c]) begin
          rd_idx_r <= SLOT_W'(c);
          rd_gen_r <= slot_load[c] ? slot_gen_r[c] + GEN_W'(1) : slot_gen_r[c];
        end
      end

      slot_age_r <= slot_age_nxt;
      for (int l = 0; l < LANES; l++) begin
        if (lkp_sh[l] || i_cancel[l]) begin
          open_r[l] <= lkp_new[l] ? victim[l] : '0;
        end
      end

      for (int c = 0; c < NUM_SLOTS; c++) begin
        if (flt_load && (rd_idx_r == SLOT_W'(c))) begin
          slot_ok_r[c]  <= 1'b1;
          slot_flt_r[c] <= flt_row;
        end

        // Committed filter write, also into a slot still loading
        if (commit_hit[c]) begin
          slot_ok_r[c]  <= 1'b1;
          slot_req_r[c] <= 1'b0;
          slot_flt_r[c] <= cmd_row;
          slot_gen_r[c] <= slot_gen_r[c] + GEN_W'(1);
        end

        // New stream handle from a lookup, or from a decision that missed
        if (slot_load[c]) begin
          slot_used_r[c] <= 1'b1;
          slot_ok_r[c]   <= 1'b0;
          slot_req_r[c]  <= 1'b1;
          slot_sh_r[c]   <= slot_load_sh[c];
          slot_gen_r[c]  <= slot_gen_r[c] + GEN_W'(1);
        end
        if (slot_take[c]) begin
          slot_req_r[c] <= 1'b0;
        end

        if (o_drop[c]) begin
          slot_used_r[c] <= 1'b0;
          slot_ok_r[c]   <= 1'b0;
          slot_req_r[c]  <= 1'b0;
          slot_gen_r[c]  <= slot_gen_r[c] + GEN_W'(1);
        end
      end
    end
  end

  assign o_slot_used = slot_used_r;
  assign o_slot_ok   = slot_ok_r;
  assign o_slot_sh   = slot_sh_r;
  assign o_slot_flt  = slot_flt_r;
  assign o_init_done = !init_r;

  // ===========================================================================
  // Filter commands
  // ===========================================================================

  tbl_done_t done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pend_r   <= 1'b0;
      cmd_write_r  <= 1'b0;
      cmd_index_r  <= '0;
      cmd_data_r   <= '0;
      stage_sent_r <= 1'b0;
      rd_cmd_r     <= 1'b0;
      done_r       <= '0;
    end else begin
      rd_cmd_r <= cmd_take && !cmd_write_r;
      done_r   <= '0;
      if (o_stage) begin
        stage_sent_r <= 1'b1;
      end
      if (i_cmd.valid) begin
        stage_sent_r <= 1'b0;
        cmd_pend_r   <= 1'b1;
        cmd_write_r  <= i_cmd.write;
        cmd_index_r  <= i_cmd.index;
        cmd_data_r   <= i_cmd.data[1:0];
      end else if (cmd_take) begin
        cmd_pend_r <= 1'b0;
        if (cmd_write_r) begin
          done_r.done      <= 1'b1;
          done_r.data[1:0] <= cmd_data_r;
        end
      end
      if (rd_cmd_r) begin
        done_r.done <= 1'b1;
        done_r.data <= '0;
        done_r.data[0] <= {
          12'd0,
          flt_row.ctl.block_oversize,
          flt_row.ctl.meter,
          flt_row.ctl.meter_en,
          flt_row.ctl.gate,
          flt_row.ctl.prio,
          flt_row.ctl.prio_any,
          flt_row.ctl.enable
        };
        done_r.data[1] <= 32'(flt_row.max_sdu);
      end
    end
  end

  assign o_done = done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cmd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.valid |-> !cmd_pend_r);

  a_load_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_target));

  // A read always returns to a lane
  a_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_slot_r |-> rd_slot_hit);

  // A stream handle sits in at most one slot of a lane, and the ages of a
  // lane's slots are distinct
  for (genvar l = 0; l < LANES; l++) begin : g_check
    for (genvar j = 0; j < LANE_SLOTS; j++) begin : g_pair
      for (genvar k = j + 1; k < LANE_SLOTS; k++) begin : g_other
        a_slot_unique :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(slot_used_r[l*LANE_SLOTS+j] && slot_used_r[l*LANE_SLOTS+k] &&
            (slot_sh_r[l*LANE_SLOTS+j] == slot_sh_r[l*LANE_SLOTS+k])));

        a_age_distinct :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          slot_age_r[l*LANE_SLOTS+j] != slot_age_r[l*LANE_SLOTS+k]);
      end
    end
  end

  // A pinned slot is never replaced, and a lookup always finds an unpinned
  // slot of its lane
  a_pin_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_load & i_slot_pin) == '0);

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lkp_none == '0);

  // One lookup answer a cycle, so its slot read never waits
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_lkp_load));

  a_lkp_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_r |-> ((slot_lkp & ~slot_take) == '0));

  // A staged write commits only with its meter copy loaded
  a_commit_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_now && cmd_row.ctl.meter_en |-> stage_sent_r && i_stage_ready);
`endif

endmodule
