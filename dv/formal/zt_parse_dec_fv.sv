// =============================================================================
// zt_parse_dec_fv.sv : frame order of one lane's decision queue
// =============================================================================

module zt_parse_dec_fv
  import zt_pkg::*;
  import zt_parse_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input port_cfg_t   [NUM_BPORTS-1:0] i_port_cfg,
    input logic                         i_pre_valid,
    input pre_dec_t                     i_pre,
    input lkp_rsp_t                     i_lkp_rsp,
    input ts_lkp_rsp_t                  i_ts_lkp_rsp,
    input logic                         i_pick
);

  // The lane's places: its pending slots and its output register
  localparam int DEPTH = PEND_SLOTS + 1;
  localparam int FLIGHT_W = $clog2(DEPTH + 1);

  // ===========================================================================
  // Lane behaviour
  // ===========================================================================

  // Free inputs are masked to what a lane can present. A frame is offered
  // only when a place is free, which the waits of the decision queues
  // guarantee, so the queue fills to all DEPTH places. One lookup and one
  // two-step lookup are out at a time, and each frame carries its trigger
  // number as its id. The arbiter picks the decision offered when i_pick is
  // high, except in the cycle of its taken pulse, and the lane pops on the
  // pulse a cycle later.
  logic        [  CELL_W-1:0] trig_r;
  logic        [  CELL_W-1:0] popped_r;
  logic        [FLIGHT_W-1:0] flight_r;
  logic                       ts_out_r;
  logic                       pend_wait;
  logic        [FLIGHT_W-1:0] pending;
  logic                       room;
  logic                       pre_valid;
  pre_dec_t                   pre;
  ts_lkp_rsp_t                ts_rsp;
  dec_t                       dec;
  logic                       pick;
  logic                       pop;
  logic                       taken_r;
  port_evt_t                  evt;

  // With every pending slot taken, one frees only when the oldest pending
  // decision, its answers in, forms into a free or taken output register
  assign pending   = flight_r - FLIGHT_W'(dec.valid);
  assign room      = pending < FLIGHT_W'(PEND_SLOTS) ||
                     ((!dec.valid || taken_r) && !u_dec.pend_r[0].lk_wait && !u_dec.pend_r[0].ts_wait);
  assign pre_valid = i_pre_valid && room;

  always_comb begin
    pre          = i_pre;
    pre.id       = trig_r;
    pre.lk_wait  = i_pre.lk_wait && !pend_wait;
    pre.ts_wait  = i_pre.ts_wait && !ts_out_r;
    ts_rsp       = i_ts_lkp_rsp;
    ts_rsp.valid = i_ts_lkp_rsp.valid && ts_out_r;
  end

  assign pick = dec.valid && i_pick && !taken_r;
  assign pop = taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_r   <= '0;
      popped_r <= '0;
      flight_r <= '0;
      ts_out_r <= 1'b0;
      taken_r  <= 1'b0;
    end else begin
      trig_r   <= trig_r + CELL_W'(pre_valid);
      popped_r <= popped_r + CELL_W'(pop);
      flight_r <= flight_r + FLIGHT_W'(pre_valid) - FLIGHT_W'(pop);
      taken_r  <= pick;
      if (pre_valid && pre.ts_wait) begin
        ts_out_r <= 1'b1;
      end else if (ts_rsp.valid) begin
        ts_out_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  zt_parse_dec #(
      .LANE(0)
  ) u_dec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_cfg  (i_port_cfg),
      .i_pre_valid (pre_valid),
      .i_pre       (pre),
      .i_lkp_rsp   (i_lkp_rsp),
      .i_ts_lkp_rsp(ts_rsp),
      .o_pend_wait (pend_wait),
      .o_dec       (dec),
      .i_dec_taken (taken_r),
      .o_evt       (evt)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The decision offered is always the oldest frame not yet popped, so
  // decisions leave in frame order, none is skipped and none carries the id
  // of another frame.
  a_dec_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !dec.valid || dec.id == popped_r);

  // The taken pulse always finds the decision that was picked
  a_taken_offered :
  assert property (@(posedge i_clk) !i_rst_n || !taken_r || dec.valid);

  // A decision is offered only for a frame in flight
  a_dec_in_flight :
  assert property (@(posedge i_clk) !i_rst_n || !dec.valid || flight_r != '0);

  // Frames in flight are exactly those triggered and not popped
  a_flight_count :
  assert property (@(posedge i_clk) !i_rst_n || CELL_W'(flight_r) == trig_r - popped_r);

  // A frame offered always finds its place
  a_slot_free :
  assert property (@(posedge i_clk)
    !i_rst_n || !pre_valid || !u_dec.pend_valid_r[PEND_SLOTS-1] || u_dec.form);

  a_flight_bound :
  assert property (@(posedge i_clk) !i_rst_n || flight_r <= FLIGHT_W'(DEPTH));

  // Invariants of the queue, for the induction
  logic [FLIGHT_W-1:0] held;
  logic [  CELL_W-1:0] ts_count;

  always_comb begin
    held     = FLIGHT_W'(dec.valid);
    ts_count = '0;
    for (int k = 0; k < PEND_SLOTS; k++) begin
      held     = held + FLIGHT_W'(u_dec.pend_valid_r[k]);
      ts_count = ts_count + CELL_W'(u_dec.pend_valid_r[k] && u_dec.pend_r[k].ts_wait);
    end
  end

  a_flight_held :
  assert property (@(posedge i_clk) !i_rst_n || flight_r == held);

  a_ts_out :
  assert property (@(posedge i_clk) !i_rst_n || ts_count == CELL_W'(ts_out_r));

  for (genvar k = 0; k < PEND_SLOTS; k++) begin : g_slot
    a_slot_id :
    assert property (@(posedge i_clk)
      !i_rst_n || !u_dec.pend_valid_r[k] ||
      u_dec.pend_r[k].id == popped_r + CELL_W'(dec.valid) + CELL_W'(k));

    if (k > 0) begin : g_packed
      a_slot_packed :
      assert property (@(posedge i_clk)
        !i_rst_n || !u_dec.pend_valid_r[k] || u_dec.pend_valid_r[k-1]);
    end
  end

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_dec_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec.valid |-> dec.id == popped_r && flight_r != '0);

  s_flight_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) CELL_W'(flight_r) == trig_r - popped_r && flight_r == held);

  s_taken_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |=> dec.valid && taken_r);

  s_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pre_valid |-> !u_dec.pend_valid_r[PEND_SLOTS-1] || u_dec.form);

  s_ts_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ts_count == CELL_W'(ts_out_r));

  // A decision offered stays offered, with its frame, until its taken pulse
  s_dec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec.valid && !taken_r |=> dec.valid && $stable(dec.id));

  for (genvar k = 0; k < PEND_SLOTS; k++) begin : g_slot_sim
    s_slot_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dec.pend_valid_r[k] |-> u_dec.pend_r[k].id == popped_r + CELL_W'(dec.valid) + CELL_W'(k));
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // Every place taken, drained in order to empty, and a full queue whose
  // oldest frame waits for its lookup
  logic full_r;
  logic held_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r      <= 1'b0;
      held_full_r <= 1'b0;
    end else begin
      full_r      <= full_r || flight_r == FLIGHT_W'(DEPTH);
      held_full_r <= held_full_r || (flight_r == FLIGHT_W'(DEPTH) && u_dec.lk_waiting[0]);
    end
  end

  c_queue_full :
  cover property (@(posedge i_clk) i_rst_n && pop && flight_r == FLIGHT_W'(DEPTH));

  c_full_turn :
  cover property (@(posedge i_clk) i_rst_n && pop && pre_valid && flight_r == FLIGHT_W'(DEPTH));

  c_full_drained :
  cover property (@(posedge i_clk) i_rst_n && full_r && pop && flight_r == FLIGHT_W'(1) && !pre_valid);

  c_lookup_wait :
  cover property (@(posedge i_clk) i_rst_n && held_full_r && pop && flight_r == FLIGHT_W'(1));

  c_two_step :
  cover property (@(posedge i_clk) i_rst_n && ts_rsp.valid && u_dec.ts_waiting[1]);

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
