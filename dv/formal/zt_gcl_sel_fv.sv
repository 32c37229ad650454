// =============================================================================
// zt_gcl_sel_fv.sv : selection grants the top allowed class in time
// =============================================================================

module zt_gcl_sel_fv
  import zt_pkg::*;
  import zt_gcl_pkg::*;
#(
    // Covers of selection (bit 0) and of the shaper's deferral (bit 1). A
    // cover task names at most five, because the tool's summary lists no more.
    parameter logic [1:0] COVERS = 2'b11
)
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic     [NUM_TC-1:0]            i_gates,
    input logic     [NUM_TC-1:0][OPEN_W-1:0] i_open_left,
    input logic                             i_busy,
    input sel_cfg_t                         i_cfg,
    input logic     [TC_W-1:0]              i_ptp_tc,
    input qhead_t   [NUM_TC-1:0]            i_qhead,
    input qhead_t                           i_local_head,
    input logic                             i_sel_req,
    input tx_beat_t                         i_tx_beat,
    input logic                             i_tx_ready
);

  localparam int WAIT_MAX = 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  eg_grant_t grant;

  zt_gcl_sel u_sel (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_gates     (i_gates),
      .i_open_left (i_open_left),
      .i_busy      (i_busy),
      .i_cfg       (i_cfg),
      .i_ptp_tc    (i_ptp_tc),
      .i_qhead     (i_qhead),
      .i_local_head(i_local_head),
      .i_sel_req   (i_sel_req),
      .o_grant     (grant),
      .i_tx_beat   (i_tx_beat),
      .i_tx_ready  (i_tx_ready),
      .o_gb_hold   (),
      .o_tx_overrun()
  );

  // ===========================================================================
  // Frame on the wire
  // ===========================================================================

  // A frame takes the class of the latest grant at its first beat and is on
  // the wire up to and including its last beat
  logic              beat;
  logic              beat_on;
  logic [TC_W-1:0]   beat_class;
  logic              wire_on_r;
  logic [TC_W-1:0]   wire_tc_r;
  logic [TC_W-1:0]   granted_tc_r;
  logic [NUM_TC-1:0] flight;

  assign beat       = i_tx_beat.valid && i_tx_ready;
  assign beat_on    = beat && (i_tx_beat.sof || wire_on_r);
  assign beat_class = i_tx_beat.sof ? granted_tc_r : wire_tc_r;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      flight[c] = (wire_on_r && wire_tc_r == TC_W'(c)) || (beat_on && beat_class == TC_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wire_on_r    <= 1'b0;
      wire_tc_r    <= '0;
      granted_tc_r <= '0;
    end else begin
      if (grant.valid) begin
        granted_tc_r <= grant.tc;
      end
      if (beat && i_tx_beat.sof) begin
        wire_on_r <= !i_tx_beat.eof;
        wire_tc_r <= granted_tc_r;
      end else if (beat && i_tx_beat.eof) begin
        wire_on_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Allowed classes
  // ===========================================================================

  // A class is allowed when it has a head frame, its gate is open, the frame
  // ends 1,056 ns plus 8 ns a byte of preamble and frame before the gate
  // closes, and its shaper, if enabled, holds a credit at or above zero. The
  // credit is read from the shaper and may take any value. While a frame is
  // on the wire, a shaped class with a queue frame next, its gate open and
  // its guard band clear, which a negative credit or its own frame keeps from
  // a grant, holds back every class below it. The local frame is not held.
  logic [NUM_TC-1:0] local_head;
  logic [NUM_TC-1:0] debt;
  logic [NUM_TC-1:0] band_ok;
  logic [NUM_TC-1:0] band_exact;
  logic              wire_on;
  logic [NUM_TC-1:0] shaped_wait;
  logic [NUM_TC-1:0] allowed;
  logic [NUM_TC-1:0] band_short;
  logic [TC_W-1:0]   top;
  logic              any_allowed;

  assign wire_on = |flight;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      qhead_t      head;
      logic [31:0] bytes;
      logic [31:0] need;

      local_head[c] = (TC_W'(c) == i_ptp_tc) && i_local_head.valid;
      head          = local_head[c] ? i_local_head : i_qhead[c];
      if (head.len_known) begin
        bytes = 32'(head.len);
      end else if (i_cfg.max_sdu[c] != '0) begin
        bytes = 32'(i_cfg.max_sdu[c]);
      end else begin
        bytes = 32'd2000;
      end
      need           = 32'd8 * (bytes + 32'd8) + 32'd1056;
      band_ok[c]     = 32'(i_open_left[c]) >= need;
      band_exact[c]  = 32'(i_open_left[c]) == need;
      debt[c]        = i_cfg.cbs_en[c] && u_sel.credit_r[c][CREDIT_W-1];
      shaped_wait[c] = i_cfg.cbs_en[c] && !local_head[c] && i_qhead[c].valid && i_gates[c] && band_ok[c] &&
                       wire_on && (flight[c] || debt[c]);
    end
  end

  always_comb begin
    allowed    = '0;
    band_short = '0;
    top        = '0;
    for (int c = 0; c < NUM_TC; c++) begin
      logic ready;
      ready         = (local_head[c] || i_qhead[c].valid) && i_gates[c] && !i_busy &&
                      (local_head[c] || (!debt[c] && (shaped_wait >> c) == '0));
      allowed[c]    = ready && band_ok[c];
      band_short[c] = ready && !band_ok[c];
      if (allowed[c]) begin
        top = TC_W'(c);
      end
    end
    any_allowed = |allowed;
  end

  // ===========================================================================
  // Waits
  // ===========================================================================

  // Cycles in which the port asks for a frame and some class is allowed but
  // no grant is shown
  logic [2:0]        wait_r;
  logic              expect_r;
  logic [TC_W-1:0]   expect_tc_r;
  logic              asked_r;
  logic [NUM_TC-1:0] shaped_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r        <= '0;
      expect_r      <= 1'b0;
      expect_tc_r   <= '0;
      asked_r       <= 1'b0;
      shaped_wait_r <= '0;
    end else begin
      if (grant.valid || !(i_sel_req && any_allowed)) begin
        wait_r <= '0;
      end else if (wait_r != 3'd7) begin
        wait_r <= wait_r + 3'd1;
      end
      expect_r      <= any_allowed;
      expect_tc_r   <= top;
      asked_r       <= i_sel_req;
      shaped_wait_r <= shaped_wait;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_progress :
  assert property (@(posedge i_clk) !i_rst_n || wait_r <= 3'(WAIT_MAX));

  a_grant_top :
  assert property (@(posedge i_clk) !i_rst_n || !grant.valid || (expect_r && grant.tc == expect_tc_r));

  a_grant_asked :
  assert property (@(posedge i_clk) !i_rst_n || !grant.valid || asked_r);

  a_shaped_defer :
  assert property (@(posedge i_clk) !i_rst_n || !grant.valid || grant.local_src ||
                   (shaped_wait_r >> grant.tc) == '0);

  // The shaper's frame tracking agrees with the one above
  a_wire :
  assert property (@(posedge i_clk) !i_rst_n ||
    (wire_on_r == u_sel.sending_r && granted_tc_r == u_sel.next_tc_r &&
     (!wire_on_r || wire_tc_r == u_sel.send_tc_r) && flight == u_sel.in_flight));

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  // Three cycles of asking with a class allowed and no grant fail
  s_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sel_req && any_allowed && !grant.valid) [*3] |-> 1'b0);

  s_grant_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant.valid |-> $past(any_allowed) && grant.tc == $past(top));

  s_grant_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant.valid |-> $past(i_sel_req));

  s_shaped_defer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant.valid && !grant.local_src |-> ($past(shaped_wait) >> grant.tc) == '0);
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // The longest wait, a frame that fits its guard band exactly, a lower class
  // sent while a higher one waits for its next window, and the local frame.
  // At the decision after the last beat of a frame that a shaped class waited
  // for, with a lower class allowed, the grant goes to the lower class on a
  // negative credit, and to the shaped class when its credit came back during
  // another class's frame. And a local frame granted past a waiting class.
  logic              exact_r;
  logic              passed_r;
  logic              local_r;
  logic [TC_W-1:0]   wait_top;
  logic [NUM_TC-1:0] debt_asked;
  logic [NUM_TC-1:0] debt_asked_r;
  logic              ended_r;
  logic              ended_other_r;
  logic [TC_W-1:0]   ended_tc_r;
  logic              lower_ok;
  logic              after_debt_r;
  logic              after_credit_r;
  logic [TC_W-1:0]   decide_tc_r;

  always_comb begin
    wait_top = '0;
    for (int c = 0; c < NUM_TC; c++) begin
      if (shaped_wait[c]) begin
        wait_top = TC_W'(c);
      end
    end
  end

  // Shaped classes asked for in debt during the frame of another class
  assign debt_asked = debt_asked_r | ({NUM_TC{i_sel_req}} & shaped_wait & debt & ~flight);
  assign lower_ok   = (allowed & ((NUM_TC'(1) << ended_tc_r) - NUM_TC'(1))) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exact_r        <= 1'b0;
      passed_r       <= 1'b0;
      local_r        <= 1'b0;
      debt_asked_r   <= '0;
      ended_r        <= 1'b0;
      ended_other_r  <= 1'b0;
      ended_tc_r     <= '0;
      after_debt_r   <= 1'b0;
      after_credit_r <= 1'b0;
      decide_tc_r    <= '0;
    end else begin
      exact_r        <= any_allowed && band_exact[top];
      passed_r       <= any_allowed && (band_short >> top) > NUM_TC'(1);
      local_r        <= any_allowed && top == i_ptp_tc && i_local_head.valid;
      debt_asked_r   <= (beat_on && i_tx_beat.eof) ? '0 : debt_asked;
      ended_r        <= beat_on && i_tx_beat.eof && shaped_wait != '0 && i_sel_req;
      ended_other_r  <= debt_asked[wait_top] && beat_class != wait_top;
      ended_tc_r     <= wait_top;
      after_debt_r   <= ended_r && i_sel_req && lower_ok && debt[ended_tc_r];
      after_credit_r <= ended_r && ended_other_r && i_sel_req && lower_ok && allowed[ended_tc_r];
      decide_tc_r    <= ended_tc_r;
    end
  end

  if (COVERS[0]) begin : g_select
    c_wait_bound :
    cover property (@(posedge i_clk) i_rst_n && grant.valid && wait_r == 3'(WAIT_MAX));

    c_band_exact :
    cover property (@(posedge i_clk) i_rst_n && grant.valid && exact_r);

    c_lower_passes :
    cover property (@(posedge i_clk) i_rst_n && grant.valid && passed_r);

    c_local :
    cover property (@(posedge i_clk) i_rst_n && grant.valid && grant.local_src && local_r);
  end

  if (COVERS[1]) begin : g_defer
    c_boundary_debt :
    cover property (@(posedge i_clk) i_rst_n && grant.valid && after_debt_r && grant.tc < decide_tc_r);

    c_boundary_credit :
    cover property (@(posedge i_clk) i_rst_n && grant.valid && after_credit_r && grant.tc == decide_tc_r);

    c_local_past :
    cover property (@(posedge i_clk) i_rst_n && grant.valid && grant.local_src &&
                    (shaped_wait_r >> grant.tc) != '0);
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
