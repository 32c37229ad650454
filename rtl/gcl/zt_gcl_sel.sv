// =============================================================================
// zt_gcl_sel.sv : guard band, shapers and selection of one port
// =============================================================================

module zt_gcl_sel
  import zt_pkg::*;
  import zt_gcl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Schedule
  input logic     [NUM_TC-1:0]             i_gates,
  input logic     [NUM_TC-1:0][OPEN_W-1:0] i_open_left,
  input logic                              i_busy,
  input sel_cfg_t                          i_cfg,
  input logic     [  TC_W-1:0]             i_ptp_tc,

  // Sources
  input qhead_t [NUM_TC-1:0] i_qhead,
  input qhead_t              i_local_head,

  // Handshake with the egress lane
  input  logic      i_sel_req,
  output eg_grant_t o_grant,

  // Transmit beats
  input tx_beat_t i_tx_beat,
  input logic     i_tx_ready,

  output logic o_gb_hold,
  output logic o_tx_overrun
);

  localparam int NEED_W = OPEN_W;
  localparam logic signed [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam logic signed [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};

  // ===========================================================================
  // Candidates and guard band
  // ===========================================================================

  qhead_t [NUM_TC-1:0]               cand;
  logic   [NUM_TC-1:0]               is_local;
  logic   [NUM_TC-1:0][   LEN_W-1:0] length;
  logic   [NUM_TC-1:0][  NEED_W-1:0] need;
  logic   [NUM_TC-1:0]               band_ok;
  logic                              wire_busy;
  logic   [NUM_TC-1:0]               shaped_wait;
  logic   [NUM_TC-1:0]               deferred;
  logic   [NUM_TC-1:0]               ready;
  logic   [NUM_TC-1:0]               eligible;
  logic   [NUM_TC-1:0]               in_flight;
  logic   [NUM_TC-1:0][CREDIT_W-1:0] credit_r;

  // While a frame is on the wire, a shaped class with a queue frame waiting
  // that only its credit or its own frame keeps from a grant holds back every
  // class below it until the last beat is charged. The request comes up to a
  // frame ahead, and a lower class granted then would take the frame boundary
  // at which the credit has to decide. Local frames do not wait.
  assign wire_busy = |in_flight;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      is_local[c] = (TC_W'(c) == i_ptp_tc) && i_local_head.valid;
      cand[c]     = is_local[c] ? i_local_head : i_qhead[c];
      if (cand[c].len_known) begin
        length[c] = cand[c].len;
      end else if (i_cfg.max_sdu[c] != '0) begin
        length[c] = i_cfg.max_sdu[c];
      end else begin
        length[c] = LEN_W'(MAX_FRAME);
      end
      need[c]        = ((NEED_W'(length[c]) + NEED_W'(PREAMBLE_LEN)) << 3) + NEED_W'(GB_START + GB_STALE);
      band_ok[c]     = (i_open_left[c] >= need[c]);
      shaped_wait[c] = i_cfg.cbs_en[c] && !is_local[c] && cand[c].valid && i_gates[c] && band_ok[c] &&
                       wire_busy && (in_flight[c] || credit_r[c][CREDIT_W-1]);
    end
    for (int c = 0; c < NUM_TC; c++) begin
      deferred[c] = |(shaped_wait >> c);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      ready[c]    = cand[c].valid && i_gates[c] && !i_busy && (!deferred[c] || is_local[c]) &&
                    (!i_cfg.cbs_en[c] || !credit_r[c][CREDIT_W-1] || is_local[c]);
      eligible[c] = ready[c] && band_ok[c];
    end
  end

  // ===========================================================================
  // Strict priority
  // ===========================================================================

  // A grant is followed by two blocked cycles, because zt_corr lowers sel_req
  // only after it has seen the grant.
  eg_grant_t              grant_r;
  eg_grant_t              grant_nxt;
  logic                   hold_r;
  logic                   take;
  logic      [  TC_W-1:0] top;
  logic      [NUM_TC-1:0] held;
  logic      [NUM_TC-1:0] counted_r;
  logic      [NUM_TC-1:0] counted_nxt;
  logic      [NUM_TC-1:0] counted_local_r;
  logic      [NUM_TC-1:0] counted_local_nxt;
  logic                   hold_event;

  assign take = i_sel_req && !grant_r.valid && !hold_r;

  always_comb begin
    top = '0;
    for (int c = 0; c < NUM_TC; c++) begin
      if (eligible[c]) begin
        top = TC_W'(c);
      end
    end

    grant_nxt = '0;
    if (take && (|eligible)) begin
      grant_nxt.valid     = 1'b1;
      grant_nxt.local_src = is_local[top];
      grant_nxt.tc        = top;
      grant_nxt.max_sdu   = i_cfg.max_sdu[top];
    end
  end

  // Guard-band holds, one per head frame. A deferred class is not ready and
  // counts no hold until its turn comes.
  always_comb begin
    counted_nxt       = counted_r;
    counted_local_nxt = counted_local_r;
    hold_event        = 1'b0;
    for (int c = 0; c < NUM_TC; c++) begin
      if (!cand[c].valid || counted_local_r[c] != is_local[c]) begin
        counted_nxt[c] = 1'b0;
      end
      held[c] = take && ready[c] && !band_ok[c] && !counted_nxt[c];
    end
    for (int c = NUM_TC - 1; c >= 0; c--) begin
      if (held[c] && !hold_event) begin
        hold_event           = 1'b1;
        counted_nxt[c]       = 1'b1;
        counted_local_nxt[c] = is_local[c];
      end
    end
    if (grant_nxt.valid) begin
      counted_nxt[grant_nxt.tc] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r         <= '0;
      hold_r          <= 1'b0;
      counted_r       <= '0;
      counted_local_r <= '0;
      o_gb_hold       <= 1'b0;
    end else begin
      grant_r         <= grant_nxt;
      hold_r          <= grant_r.valid;
      counted_r       <= counted_nxt;
      counted_local_r <= counted_local_nxt;
      o_gb_hold       <= hold_event;
    end
  end

  assign o_grant = grant_r;

  // ===========================================================================
  // Frame on the wire
  // ===========================================================================

  // A grant is followed by the first beat of its frame before the next grant,
  // unless zt_corr skips it, so the latest grant names the next frame.
  logic            beat_take;
  logic [TC_W-1:0] next_tc_r;
  logic            next_valid_r;
  logic            sending_r;
  logic [TC_W-1:0] send_tc_r;
  logic [TC_W-1:0] beat_tc;
  logic            beat_frame;
  logic            overrun_r;
  logic            overrun;

  assign beat_take  = i_tx_beat.valid && i_tx_ready;
  assign beat_frame = beat_take && (i_tx_beat.sof || sending_r);
  assign beat_tc    = i_tx_beat.sof ? next_tc_r : send_tc_r;
  assign overrun    = beat_frame && !i_gates[beat_tc] && (i_tx_beat.sof || !overrun_r);

  // Class on the wire, up to and including the last beat
  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      in_flight[c] = (sending_r && send_tc_r == TC_W'(c)) ||
                     (beat_frame && beat_tc == TC_W'(c));
    end
  end

  // Beat data and error are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_beat;
  assign unused_beat = ^{i_tx_beat.data, i_tx_beat.err};
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_tc_r    <= '0;
      next_valid_r <= 1'b0;
      sending_r    <= 1'b0;
      send_tc_r    <= '0;
      overrun_r    <= 1'b0;
      o_tx_overrun <= 1'b0;
    end else begin
      if (grant_r.valid) begin
        next_tc_r    <= grant_r.tc;
        next_valid_r <= 1'b1;
      end else if (take) begin
        next_valid_r <= 1'b0;
      end
      if (beat_take && i_tx_beat.sof) begin
        next_valid_r <= 1'b0;
        send_tc_r    <= next_tc_r;
        sending_r    <= !i_tx_beat.eof;
        overrun_r    <= overrun;
      end else if (beat_take && i_tx_beat.eof) begin
        sending_r <= 1'b0;
      end
      if (overrun) begin
        overrun_r <= 1'b1;
      end
      o_tx_overrun <= overrun;
    end
  end

  // ===========================================================================
  // Credit-based shapers
  // ===========================================================================

  localparam int BYTE_CREDIT = 8 * 65_536;

  // A granted frame counts as sending from its grant. Its queue head can fall
  // invalid before the first beat, which would otherwise clear a positive
  // credit that the class has earned while waiting. A new request ends a
  // grant that zt_corr skipped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      for (int c = 0; c < NUM_TC; c++) begin
        logic signed [CREDIT_W+1:0] sum;
        logic                       sending;
        logic                       waiting;
        sending = (beat_frame && beat_tc == TC_W'(c)) || (sending_r && send_tc_r == TC_W'(c)) ||
                  (next_valid_r && next_tc_r == TC_W'(c));
        waiting = cand[c].valid;
        sum     = (CREDIT_W + 2)'($signed(credit_r[c]));
        if (beat_frame && beat_tc == TC_W'(c)) begin
          sum = sum - (CREDIT_W + 2)'(BYTE_CREDIT * (i_tx_beat.hi_valid ? 2 : 1));
          if (i_tx_beat.sof) begin
            sum = sum - (CREDIT_W + 2)'(BYTE_CREDIT * WIRE_OVERHEAD);
          end
        end
        if (i_gates[c] && (waiting || sending || $signed(credit_r[c]) < 0)) begin
          sum = sum + (CREDIT_W + 2)'($signed({1'b0, i_cfg.idle_slope[c], 4'b0000}));
        end
        if (i_gates[c] && !waiting && !sending && $signed(credit_r[c]) > 0) begin
          sum = '0;
        end
        if (!i_cfg.cbs_en[c]) begin
          credit_r[c] <= '0;
        end else if (sum > (CREDIT_W + 2)'(CREDIT_MAX)) begin
          credit_r[c] <= CREDIT_MAX;
        end else if (sum < (CREDIT_W + 2)'(CREDIT_MIN)) begin
          credit_r[c] <= CREDIT_MIN;
        end else begin
          credit_r[c] <= CREDIT_W'(sum);
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= 1'b0;
    end else if (grant_r.valid) begin
      granted_r <= 1'b1;
    end else if (!i_sel_req) begin
      granted_r <= 1'b0;
    end
  end

  // At most one grant per sel_req, and only while it was asserted
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r.valid |-> !granted_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r.valid |-> $past(i_sel_req));

  // A grant only for an open gate with room for the frame
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_nxt.valid |-> i_gates[grant_nxt.tc] && band_ok[grant_nxt.tc] && !i_busy);

  // No eligible class above the granted one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_nxt.valid |-> (eligible >> grant_nxt.tc) == NUM_TC'(1));

  // No queue frame granted at or below a shaped class that waits for the
  // frame boundary
  a_shaped_defer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_nxt.valid && !grant_nxt.local_src |-> (shaped_wait >> grant_nxt.tc) == '0);

  // Start of a granted frame. The MAC takes the first beat after four cycles
  // of preamble, so the guard band's start lies three cycles before that take.
  localparam int START_LIMIT = GB_START / 16 + PREAMBLE_LEN / 2 - 1;

  logic [6:0] start_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_age_r <= '0;
    end else if (grant_r.valid) begin
      start_age_r <= 7'd1;
    end else if (next_valid_r && start_age_r != '1) begin
      start_age_r <= start_age_r + 1'b1;
    end
  end

  // Each frame starts before the next request, so the latest grant names it
  a_start_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_take && i_tx_beat.sof |-> next_valid_r);

  // Each frame starts within the guard band's 1,024 ns of its grant
  a_start_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_take && i_tx_beat.sof && next_valid_r |-> start_age_r <= 7'(START_LIMIT));

  // No shaped frame starts with negative credit. Frames of the local source
  // pass the shaper, so the source of the latest grant is kept.
  logic next_local_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_local_r <= 1'b0;
    end else if (grant_r.valid) begin
      next_local_r <= grant_r.local_src;
    end
  end

  a_start_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_take && i_tx_beat.sof && i_cfg.cbs_en[next_tc_r] && !next_local_r
      |-> !credit_r[next_tc_r][CREDIT_W-1]);
`endif

endmodule
