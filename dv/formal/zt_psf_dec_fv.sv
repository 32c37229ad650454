// =============================================================================
// zt_psf_dec_fv.sv : ended frames of one stream filter lane
// =============================================================================

module zt_psf_dec_fv
  import zt_pkg::*;
  import zt_psf_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input timebus_t                   i_timebus,
    input port_cfg_t [NUM_BPORTS-1:0] i_port_cfg,
    input lkp_req_t  [NUM_BPORTS-1:0] i_lkp_req,
    input lkp_rsp_t  [NUM_BPORTS-1:0] i_lkp_rsp,
    input rx_beat_t  [NUM_BPORTS-1:0] i_rx_beat,
    input dec_t                       i_dec,
    input logic                       i_dec_ready,
    input reg_req_t                   i_reg_req
);

  localparam int COUNT_W = $clog2(ENDED_SLOTS + 1);

  // The proof runs once for each lane, with LANE set from the job. Every
  // other lane stays free, so each run also holds with any traffic and any
  // decisions of the lanes it does not follow.

  // ===========================================================================
  // Record of the lane
  // ===========================================================================

  logic                                  in_r;
  logic                                  decided_r;
  logic     [      LEN_W-1:0]            len_r;
  logic     [    COUNT_W-1:0]            count_r;
  logic     [ENDED_SLOTS-1:0][LEN_W-1:0] queue_r;

  logic     [      LEN_W-1:0]            bytes;
  logic     [        LEN_W:0]            sum;
  logic     [      LEN_W-1:0]            len_next;
  logic                                  ending;
  logic                                  keep;
  logic                                  decide;
  logic                                  pop;
  logic                                  owed;

  // ===========================================================================
  // Lane behaviour
  // ===========================================================================

  // Free inputs are masked to what the lane can present. Beats of the lane
  // start a frame exactly when none is open. A decision of the lane comes
  // only for an ended frame that waits or for the frame being received, in
  // frame order. An undecided frame of MIN_FRAME bytes or more never ends
  // while ENDED_SLOTS ended frames wait, unless the oldest is decided in the
  // same cycle, which is the per-lane bound of the parser's decisions. The
  // arbiter holds an offered decision until admission takes it, and the
  // decision is decided at its first offer.
  rx_beat_t [ NUM_BPORTS-1:0]            rx_beat;
  dec_t                                  dec;
  logic                                  dec_ready;
  dec_t                                  dec_out;
  logic                                  offered_r;
  dec_t                                  dec_held_r;
  dec_t                                  dec_out_r;

  assign owed = (count_r != '0) || (in_r && !decided_r);

  always_comb begin
    dec = i_dec;
    if (i_dec.in_port == PORT_W'(LANE) && !owed) begin
      dec.valid = 1'b0;
    end
    if (offered_r) begin
      dec = dec_held_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r  <= 1'b0;
      dec_held_r <= '0;
      dec_out_r  <= '0;
    end else begin
      offered_r  <= dec_out.valid && !i_dec_ready;
      dec_held_r <= dec;
      dec_out_r  <= dec_out;
    end
  end

  assign decide = dec_out.valid && !offered_r && (dec.in_port == PORT_W'(LANE));
  assign pop = decide && (count_r != '0);

  always_comb begin
    rx_beat = i_rx_beat;
    rx_beat[LANE].sof = !in_r;
    bytes = i_rx_beat[LANE].hi_valid ? LEN_W'(2) : LEN_W'(1);
    sum = (LEN_W + 1)'(len_r) + (LEN_W + 1)'(bytes);
    len_next = sum[LEN_W] ? '1 : sum[LEN_W-1:0];
    ending = i_rx_beat[LANE].valid && i_rx_beat[LANE].eof && in_r;
    keep = ending && !decided_r && !(decide && count_r == '0) && len_next >= LEN_W'(MIN_FRAME);
    if (keep && count_r == COUNT_W'(ENDED_SLOTS) && !pop) begin
      rx_beat[LANE].valid = 1'b0;
      ending              = 1'b0;
      keep                = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r      <= 1'b0;
      decided_r <= 1'b0;
      len_r     <= '0;
      count_r   <= '0;
      queue_r   <= '0;
    end else begin
      // Oldest ended frame out, new one in behind the rest
      if (pop) begin
        for (int k = 0; k < ENDED_SLOTS - 1; k++) begin
          queue_r[k] <= queue_r[k+1];
        end
      end
      if (keep) begin
        queue_r[count_r-COUNT_W'(pop)] <= len_next;
      end
      count_r <= count_r - COUNT_W'(pop) + COUNT_W'(keep);

      // Frame being received
      if (decide && count_r == '0) begin
        decided_r <= 1'b1;
      end
      if (rx_beat[LANE].valid) begin
        if (!in_r) begin
          in_r      <= !rx_beat[LANE].eof;
          len_r     <= bytes;
          decided_r <= 1'b0;
        end else begin
          len_r <= len_next;
          if (rx_beat[LANE].eof) begin
            in_r <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  zt_psf u_psf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_timebus  (i_timebus),
      .i_port_cfg (i_port_cfg),
      .i_lkp_req  (i_lkp_req),
      .i_lkp_rsp  (i_lkp_rsp),
      .i_rx_beat  (rx_beat),
      .i_dec      (dec),
      .o_dec_ready(dec_ready),
      .o_dec      (dec_out),
      .i_dec_ready(i_dec_ready),
      .o_sdu_err  (),
      .i_reg_req  (i_reg_req),
      .o_reg_rsp  (),
      .o_irq      (),
      .o_evt      ()
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [ENDED_SLOTS-1:0] held;

  assign held = ENDED_SLOTS'((1 << count_r) - 1);

  // The record never counts past the queue's depth, which the induction
  // needs once the count has values above it
  a_count_range :
  assert property (@(posedge i_clk) !i_rst_n || count_r <= COUNT_W'(ENDED_SLOTS));

  // The ended frames held are exactly those of the record, oldest first
  a_ended_held :
  assert property (@(posedge i_clk) !i_rst_n || u_psf.ended_vld_r[LANE] == held);

  for (genvar k = 0; k < ENDED_SLOTS; k++) begin : g_slot
    a_ended_len :
    assert property (@(posedge i_clk)
      !i_rst_n || !held[k] || u_psf.ended_len_r[LANE][k] == queue_r[k]);
  end

  // A decision belongs to the oldest ended frame, or to the frame being
  // received when none waits, and is checked against that frame's length
  a_dec_oldest :
  assert property (@(posedge i_clk)
    !i_rst_n || !pop || (u_psf.dec_ended && u_psf.dec_ended_len == queue_r[0]));

  a_dec_current :
  assert property (@(posedge i_clk)
    !i_rst_n || !decide || count_r != '0 || (!u_psf.dec_ended && u_psf.dec_rx_len == len_r));

  // No ended frame is added to a full queue
  a_ended_bound :
  assert property (@(posedge i_clk)
    !i_rst_n || !u_psf.ended_push[LANE] || u_psf.ended_pop[LANE] ||
    !u_psf.ended_vld_r[LANE][ENDED_SLOTS-1]);

  // An offer stays, unchanged, until admission takes it, and ready is the decide
  a_offer_kept :
  assert property (@(posedge i_clk)
    !i_rst_n || !offered_r || (dec_out.valid && dec_out == dec_out_r));

  a_offer_ready :
  assert property (@(posedge i_clk) !i_rst_n || dec_ready == (dec_out.valid && i_dec_ready));

  a_offer_state :
  assert property (@(posedge i_clk) !i_rst_n || offered_r == u_psf.offered_r);

  // Frame being received, for the induction
  a_lane_state :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_psf.in_frame_r[LANE] == in_r && u_psf.decided_r[LANE] == decided_r &&
                 u_psf.len_r[LANE] == len_r));

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_ended_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_psf.ended_vld_r[LANE] == held);

  s_ended_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != '0 |-> u_psf.ended_len_r[LANE][0] == queue_r[0]);

  s_dec_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> u_psf.dec_ended && u_psf.dec_ended_len == queue_r[0]);

  s_dec_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && count_r == '0 |-> !u_psf.dec_ended && u_psf.dec_rx_len == len_r);

  s_ended_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_psf.ended_push[LANE] && !u_psf.ended_pop[LANE] |-> !u_psf.ended_vld_r[LANE][ENDED_SLOTS-1]);

  s_lane_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_psf.in_frame_r[LANE] == in_r && u_psf.decided_r[LANE] == decided_r && u_psf.len_r[LANE] == len_r);
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A queue that fills to its depth and drains in order
  logic full_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_seen_r <= 1'b0;
    end else if (count_r == COUNT_W'(ENDED_SLOTS)) begin
      full_seen_r <= 1'b1;
    end
  end

  c_kept :
  cover property (@(posedge i_clk) i_rst_n && count_r == COUNT_W'(1));

  c_full :
  cover property (@(posedge i_clk) i_rst_n && count_r == COUNT_W'(ENDED_SLOTS));

  c_full_turn :
  cover property (@(posedge i_clk) i_rst_n && count_r == COUNT_W'(ENDED_SLOTS) && pop && keep);

  c_drained :
  cover property (@(posedge i_clk) i_rst_n && full_seen_r && pop && count_r == COUNT_W'(1) && !keep);

`ifdef FORMAL_GUIDE
  // Witness search along frames of exactly MIN_FRAME bytes on the lane, with
  // decisions of that lane only and none before the queue is full
  always_comb begin
    assume (i_rx_beat[LANE].valid && i_rx_beat[LANE].hi_valid);
    assume (!in_r || i_rx_beat[LANE].eof == (len_next == LEN_W'(MIN_FRAME)));
    assume (!i_dec.valid || (i_dec.in_port == PORT_W'(LANE) && full_seen_r));
  end
`endif

`ifdef FORMAL_WITNESS
  w_drained :
  assert property (@(posedge i_clk) !(i_rst_n && full_seen_r && pop && count_r == COUNT_W'(1) && !keep));
`endif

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
