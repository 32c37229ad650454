// =============================================================================
// zt_gcl.sv : transmission selection per egress port
// =============================================================================

module zt_gcl
  import zt_pkg::*;
(
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,

  /* verilator lint_off UNUSEDSIGNAL */
  // Gate timing and the guard band are not built yet, so the time bus and the
  // head frame lengths are not read.
  input  timebus_t                                 i_timebus,
  input  qhead_t    [NUM_PORTS-1:0][NUM_TC-1:0]    i_qhead,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic      [NUM_PORTS-1:0]                i_local_req,
  input  logic      [NUM_PORTS-1:0]                i_sel_req,
  output eg_grant_t [NUM_PORTS-1:0]                o_grant,

  /* verilator lint_off UNUSEDSIGNAL */
  // The list tables are not built, so only valid and sel are decoded.
  input  tbl_req_t                                 i_tbl_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output tbl_rsp_t                                 o_tbl_rsp
);

  // ===========================================================================
  // Strict priority selection
  // ===========================================================================

  // A grant is followed by two blocked cycles, because zt_corr lowers sel_req
  // only after it has seen the grant.
  eg_grant_t [NUM_PORTS-1:0] grant_r;
  eg_grant_t [NUM_PORTS-1:0] grant_nxt;
  logic      [NUM_PORTS-1:0] hold_r;
  logic      [NUM_PORTS-1:0] queue_ready;
  logic      [NUM_PORTS-1:0][TC_W-1:0] top_tc;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      queue_ready[p] = 1'b0;
      top_tc[p]      = '0;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (i_qhead[p][tc].valid) begin
          queue_ready[p] = 1'b1;
          top_tc[p]      = TC_W'(tc);
        end
      end

      grant_nxt[p] = '0;
      if (i_sel_req[p] && !grant_r[p].valid && !hold_r[p]) begin
        if (i_local_req[p]) begin
          grant_nxt[p].valid     = 1'b1;
          grant_nxt[p].local_src = 1'b1;
        end else if (queue_ready[p]) begin
          grant_nxt[p].valid = 1'b1;
          grant_nxt[p].tc    = top_tc[p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
      hold_r  <= '0;
    end else begin
      grant_r <= grant_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        hold_r[p] <= grant_r[p].valid;
      end
    end
  end

  assign o_grant = grant_r;

  // ===========================================================================
  // Table bus
  // ===========================================================================

  // Gate control list tables are not built: every command ends with err.
  tbl_rsp_t tbl_rsp_r;
  logic     tbl_hold_r;
  logic     tbl_take;

  assign tbl_take = i_tbl_req.valid && (i_tbl_req.sel == TBL_GCL) && !tbl_rsp_r.done && !tbl_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_rsp_r  <= '0;
      tbl_hold_r <= 1'b0;
    end else begin
      tbl_rsp_r.done <= tbl_take;
      tbl_rsp_r.err  <= tbl_take;
      tbl_hold_r     <= tbl_rsp_r.done;
    end
  end

  assign o_tbl_rsp = tbl_rsp_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0]             granted_r;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] queue_valid_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int tc = 0; tc < NUM_TC; tc++) begin
        queue_valid_r[p][tc] <= i_qhead[p][tc].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grant_r[p].valid) begin
          granted_r[p] <= 1'b1;
        end else if (!i_sel_req[p]) begin
          granted_r[p] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    // At most one grant per sel_req
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_r[p].valid |-> !granted_r[p]);

    // Only while sel_req was asserted
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_r[p].valid |-> $past(i_sel_req[p]));

    // Only for a ready source, the highest class
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_r[p].valid && grant_r[p].local_src |-> $past(i_local_req[p]));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_r[p].valid && !grant_r[p].local_src |->
        queue_valid_r[p][grant_r[p].tc] && !$past(i_local_req[p]));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_r[p].valid && !grant_r[p].local_src |->
        ($past(queue_ready[p]) && $past(top_tc[p]) == grant_r[p].tc));
  end

  // One answer per table command
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tbl_rsp_r.done |=> !tbl_rsp_r.done);
`endif

endmodule
