// =============================================================================
// zt_corr.sv : egress editor, eight lanes
// =============================================================================

module zt_corr
  import zt_pkg::*;
  import zt_corr_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  input  timebus_t                      i_timebus,
  input  logic       [EPS_W-1:0]        i_rr_eps,
  input  port_cfg_t  [NUM_BPORTS-1:0]   i_port_cfg,
  // Only the port toward the grandmaster is read, the mode travels with frames
  /* verilator lint_off UNUSEDSIGNAL */
  input  tc_cfg_t                       i_tc_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Selection
  input  eg_grant_t  [NUM_PORTS-1:0]    i_grant,
  output logic       [NUM_PORTS-1:0]    o_sel_req,

  // Frame sources
  input  eg_word_t   [NUM_PORTS-1:0]    i_eg_word,
  input  desc_t      [NUM_PORTS-1:0]    i_eg_desc,
  output logic       [NUM_PORTS-1:0]    o_eg_ready,
  input  eg_word_t   [NUM_PORTS-1:0]    i_local_word,
  input  desc_t      [NUM_PORTS-1:0]    i_local_desc,
  output logic       [NUM_PORTS-1:0]    o_local_ready,

  // MACs
  output tx_beat_t   [NUM_PORTS-1:0]    o_tx_beat,
  input  logic       [NUM_PORTS-1:0]    i_tx_ready,
  input  tx_commit_t [NUM_PORTS-1:0]    i_tx_commit,
  input  tx_stamp_t  [NUM_PORTS-1:0]    i_tx_stamp,
  output host_ts_t   [NUM_PORTS-1:0]    o_host_ts,
  output tx_stamp_t  [NUM_PORTS-1:0]    o_local_stamp,

  // Delay_Resp lookups of the parser lanes
  input  ts_lkp_req_t [NUM_BPORTS-1:0]  i_ts_lkp_req,
  output ts_lkp_rsp_t [NUM_BPORTS-1:0]  o_ts_lkp_rsp,

  // Register window
  input  reg_req_t                      i_reg_req,
  output reg_rsp_t                      o_reg_rsp,
  output logic                          o_irq,

  output port_evt_t  [NUM_PORTS-1:0]    o_evt,
  output class_evt_t [NUM_PORTS-1:0]    o_class_evt,
  output glob_evt_t                     o_glob_evt
);

  // ===========================================================================
  // Rate accumulator step
  // ===========================================================================

  // The accumulator step is measured from the bus rather than carried on it.
  // It moves by at most 2^14 units per cycle, so 16 bits of the difference
  // hold it.
  logic [RR_ACC_W-1:0]         rr_last_r;
  logic signed [RR_STEP_W-1:0] rr_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_last_r <= '0;
      rr_step_r <= '0;
    end else begin
      rr_last_r <= i_timebus.rr_acc;
      rr_step_r <= RR_STEP_W'(i_timebus.rr_acc - rr_last_r);
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  ts_ins_t     [NUM_PORTS-1:0] ins;
  logic        [NUM_PORTS-1:0] ins_gnt;
  ts_lkp_req_t [NUM_PORTS-1:0] lane_lkp;
  ts_lkp_rsp_t [NUM_PORTS-1:0] lane_rsp;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lane
    zt_corr_lane #(
      .PORT(p)
    ) u_lane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_timebus     (i_timebus),
      .i_rr_step     (rr_step_r),
      .i_port_cfg    (i_port_cfg),
      .i_gm_port     (i_tc_cfg.gm_port),
      .i_rr_eps      (i_rr_eps),
      .i_grant       (i_grant[p]),
      .o_sel_req     (o_sel_req[p]),
      .i_eg_word     (i_eg_word[p]),
      .i_eg_desc     (i_eg_desc[p]),
      .o_eg_ready    (o_eg_ready[p]),
      .i_local_word  (i_local_word[p]),
      .i_local_desc  (i_local_desc[p]),
      .o_local_ready (o_local_ready[p]),
      .o_tx_beat     (o_tx_beat[p]),
      .i_tx_ready    (i_tx_ready[p]),
      .i_tx_commit   (i_tx_commit[p]),
      .i_tx_stamp    (i_tx_stamp[p]),
      .o_host_ts     (o_host_ts[p]),
      .o_local_stamp (o_local_stamp[p]),
      .o_ins         (ins[p]),
      .i_ins_gnt     (ins_gnt[p]),
      .o_lkp         (lane_lkp[p]),
      .i_lkp_rsp     (lane_rsp[p]),
      .o_evt         (o_evt[p]),
      .o_class_evt   (o_class_evt[p])
    );
  end

  // ===========================================================================
  // Two-step table
  // ===========================================================================

  zt_corr_ts u_ts (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ins      (ins),
    .o_ins_gnt  (ins_gnt),
    .i_lane_lkp (lane_lkp),
    .o_lane_rsp (lane_rsp),
    .i_in_lkp   (i_ts_lkp_req),
    .o_in_rsp   (o_ts_lkp_rsp),
    .i_reg_req  (i_reg_req),
    .o_reg_rsp  (o_reg_rsp),
    .o_irq      (o_irq),
    .o_glob_evt (o_glob_evt)
  );

endmodule
