// =============================================================================
// zt_psf_load_fv.sv : slot load bound of the stream filter units
// =============================================================================

module zt_psf_load_fv
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input lkp_rsp_t [NUM_BPORTS-1:0] i_lkp_rsp,
    input logic     [NUM_BPORTS-1:0] i_lkp_load,
    input logic     [NUM_BPORTS-1:0] i_cancel,
    input logic     [ NUM_SLOTS-1:0] i_slot_pin,
    input charge_t  [NUM_BPORTS-1:0] i_charge,
    input tbl_cmd_t                  i_flt_cmd,
    input tbl_cmd_t                  i_meter_cmd
);

  localparam int WAIT_W = 4;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The forwarding table answers at most one lookup a cycle. A lane has one
  // lookup out at a time, and its requests come with beats that complete
  // byte 18 of frames at least 12 cycles apart, so its answers are at least
  // 12 cycles apart as well. The register unit issues a command to a table
  // only once the one before is done. A lane's charge queue is never offered
  // a charge when full, which a_charge_room checks in the simulator.
  // Decisions are left out, because a decision loads a slot only for a
  // stream that its lane was never answered.
  localparam int ANSWER_GAP = 12;

  logic     [NUM_BPORTS-1:0]      lkp_load;
  logic     [NUM_BPORTS-1:0][3:0] since_r;
  tbl_cmd_t                       flt_cmd;
  tbl_cmd_t                       meter_cmd;
  charge_t  [NUM_BPORTS-1:0]      charge;

  always_comb begin
    lkp_load = '0;
    for (int l = 0; l < NUM_BPORTS; l++) begin
      if (i_lkp_load[l] && (lkp_load == '0) && (since_r[l] == '0)) begin
        lkp_load[l] = 1'b1;
      end
    end
    flt_cmd         = i_flt_cmd;
    flt_cmd.valid   = i_flt_cmd.valid && !u_filter.cmd_pend_r;
    meter_cmd       = i_meter_cmd;
    meter_cmd.valid = i_meter_cmd.valid && !u_meter.cmd_pend_r;
    charge          = i_charge;
    for (int l = 0; l < NUM_BPORTS; l++) begin
      charge[l].valid = i_charge[l].valid && !u_meter.pend_r[l][3].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_BPORTS; l++) begin
      if (!i_rst_n) begin
        since_r[l] <= '0;
      end else if (lkp_load[l]) begin
        since_r[l] <= 4'(ANSWER_GAP - 1);
      end else if (since_r[l] != '0) begin
        since_r[l] <= since_r[l] - 4'd1;
      end
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                                     flt_init_done;
  logic                                     meter_init_done;
  logic        [NUM_SLOTS-1:0]              slot_used;
  logic        [NUM_SLOTS-1:0]              slot_ok;
  logic        [NUM_SLOTS-1:0][   SH_W-1:0] slot_sh;
  filter_t     [NUM_SLOTS-1:0]              slot_flt;
  logic                                     loading;
  logic        [NUM_SLOTS-1:0]              target;
  logic        [NUM_SLOTS-1:0]              target_en;
  logic        [NUM_SLOTS-1:0][METER_W-1:0] target_meter;
  logic        [NUM_SLOTS-1:0]              refresh;
  logic        [NUM_SLOTS-1:0]              slot_drop;
  logic                                     stage;
  logic        [  METER_W-1:0]              stage_meter;
  logic                                     stage_ready;
  logic                                     commit;
  logic        [NUM_SLOTS-1:0]              commit_slots;
  logic                                     commit_en;
  meter_view_t [NUM_SLOTS-1:0]              view;

  zt_psf_filter u_filter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lkp_rsp     (i_lkp_rsp),
      .i_lkp_load    (lkp_load),
      .i_cancel      (i_cancel),
      .i_dec_need    (1'b0),
      .i_dec_lane    ('0),
      .i_dec_sh      ('0),
      .i_slot_pin    (i_slot_pin),
      .o_slot_used   (slot_used),
      .o_slot_ok     (slot_ok),
      .o_slot_sh     (slot_sh),
      .o_slot_flt    (slot_flt),
      .o_loading     (loading),
      .o_target      (target),
      .o_target_en   (target_en),
      .o_target_meter(target_meter),
      .o_refresh     (refresh),
      .o_drop        (slot_drop),
      .o_stage       (stage),
      .o_stage_meter (stage_meter),
      .i_stage_ready (stage_ready),
      .o_commit      (commit),
      .o_commit_slots(commit_slots),
      .o_commit_en   (commit_en),
      .i_cmd         (flt_cmd),
      .o_done        (),
      .o_init_done   (flt_init_done)
  );

  zt_psf_meter u_meter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_target      (target),
      .i_target_en   (target_en),
      .i_target_meter(target_meter),
      .i_refresh     (refresh),
      .i_drop        (slot_drop),
      .i_loading     (loading),
      .o_view        (view),
      .i_stage       (stage),
      .i_stage_meter (stage_meter),
      .o_stage_ready (stage_ready),
      .i_commit      (commit),
      .i_commit_slots(commit_slots),
      .i_commit_en   (commit_en),
      .i_charge      (charge),
      .i_cmd         (meter_cmd),
      .o_done        (),
      .o_init_done   (meter_init_done)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A used slot is ready at most LOAD_CYCLES after the lookup answer that
  // loaded it, counted as in zt_psf
  logic init_done;

  assign init_done = flt_init_done && meter_init_done;

  for (genvar c = 0; c < NUM_SLOTS; c++) begin : g_slot
    logic              ready;
    logic [WAIT_W-1:0] wait_r;

    assign ready = slot_ok[c] && (!slot_flt[c].ctl.meter_en || view[c].loaded);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !init_done || !slot_used[c] || ready) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end
    end

    a_load_bound :
    assert property (@(posedge i_clk) !i_rst_n || (32'(wait_r) < LOAD_CYCLES));

`ifndef FORMAL
    s_load_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r) < LOAD_CYCLES);
`endif

    // A load that takes its longest wait, on the first and the last lane
    if ((c == 0) || (c == NUM_SLOTS - 1)) begin : g_cover
      c_load_longest :
      cover property (@(posedge i_clk) i_rst_n && (32'(wait_r) == LOAD_CYCLES - 1));
    end
  end

  // Fetches overlapping a charge of their meter, which they take in flight.
  // A fetch of a new load never follows a charge issued the cycle before,
  // so the second is reached by the staged copy of a filter write.
  c_fwd_s1 :
  cover property (@(posedge i_clk) i_rst_n && u_meter.fwd_s1);

  c_fwd_s2 :
  cover property (@(posedge i_clk) i_rst_n && u_meter.fwd_s2);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    assume (!u_filter.init_r && !u_meter.init_r);
  end
`endif

endmodule
