// =============================================================================
// zt_servo.sv : Sync pairing, delay exchanges and the PI loop
// =============================================================================

module zt_servo
  import zt_pkg::*;
  import zt_servo_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,

  input  timebus_t                        i_timebus,
  input  tc_cfg_t                         i_tc_cfg,
  input  ptp_rec_t   [NUM_PORTS-1:0]      i_ptp_rec,
  input  logic       [NUM_PORTS-1:0][31:0] i_link_delay,

  output dreq_cmd_t                       o_dreq,
  input  dreq_sent_t                      i_dreq_sent,

  output servo_adj_t                      o_servo,
  output logic                            o_servo_en,

  input  reg_req_t                        i_reg_req,
  output reg_rsp_t                        o_reg_rsp,
  output logic                            o_irq
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  servo_cfg_t               cfg;
  logic                     rearm;
  logic                     adj_write;
  logic signed [ADJ_W-1:0]  adj_wdata;
  servo_status_t            status;
  servo_irq_t               irq_set;
  logic signed [ADJ_W-1:0]  adj_r;
  logic signed [31:0]       slew_r;
  logic [63:0]              offset_show_r;
  logic [63:0]              delay_show;
  logic [31:0]              sync_count_r;

  zt_servo_regs u_regs (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_reg_req    (i_reg_req),
    .o_reg_rsp    (o_reg_rsp),
    .o_cfg        (cfg),
    .o_rearm      (rearm),
    .o_adj_write  (adj_write),
    .o_adj_wdata  (adj_wdata),
    .i_status     (status),
    .i_irq_set    (irq_set),
    .i_adj        (adj_r),
    .i_slew       (slew_r),
    .i_offset     (offset_show_r),
    .i_delay      (delay_show),
    .i_sync_count (sync_count_r),
    .o_irq        (o_irq)
  );

  // ===========================================================================
  // Enable, set guard and flush
  // ===========================================================================

  logic                     en_r;
  logic                     en_rise;
  logic                     tod_set;
  logic                     flush;
  logic [GUARD_W:0]         guard_r;
  logic                     blocked;

  assign en_rise = cfg.en && !en_r;
  assign tod_set = cfg.en && i_timebus.tod_set;
  assign flush   = !cfg.en || tod_set;
  assign blocked = tod_set || (guard_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r    <= 1'b0;
      guard_r <= '0;
    end else begin
      en_r <= cfg.en;
      if (!cfg.en) begin
        guard_r <= '0;
      end else if (tod_set) begin
        guard_r <= (GUARD_W + 1)'(1 << GUARD_W);
      end else if (guard_r != '0) begin
        guard_r <= guard_r - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Record of the grandmaster port
  // ===========================================================================

  logic [PORT_W-1:0]        gm_port;
  logic [2:0]               gm_index;
  logic                     gm_ok;
  ptp_rec_t                 rec_in;
  logic                     rec_take;
  logic                     rec_valid_r;
  ptp_rec_t                 rec_r;
  logic signed [PHASE_W-1:0] rec_phase_r;

  assign gm_port  = i_tc_cfg.gm_port;
  assign gm_index = gm_port[2:0];
  assign gm_ok    = gm_port < PORT_W'(NUM_PORTS);
  assign rec_in   = i_ptp_rec[gm_index];
  assign rec_take = gm_ok && rec_in.valid && !blocked && (rec_in.domain == cfg.domain);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rec_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= rec_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_r       <= '0;
      rec_phase_r <= '0;
    end else if (rec_take) begin
      rec_r       <= rec_in;
      rec_phase_r <= phase_of(rec_in.stamp.tod.ns, rec_in.stamp.tod.sub, rec_in.stamp.rc.ns,
                              rec_in.stamp.rc.sub);
    end
  end

  // ===========================================================================
  // Sync and Follow_Up pairing
  // ===========================================================================

  logic                     is_sync;
  logic                     is_follow_up;
  logic                     is_delay_resp;
  logic                     two_step;
  logic                     pend_valid_r;
  logic [15:0]              pend_seq_r;
  logic [79:0]              pend_src_r;
  logic [CORR_W-1:0]        pend_corr_r;
  stamp_t                   pend_t2_r;
  logic signed [PHASE_W-1:0] pend_phase_r;
  logic                     fu_match;
  logic                     ms_go;
  stamp_t                   diff_stamp;
  logic signed [CORR_W:0]   diff_corr_a;
  logic signed [CORR_W:0]   diff_corr_b;
  logic signed [PHASE_W-1:0] diff_phase_in;

  assign is_sync       = rec_valid_r && (rec_r.msg_type == PTP_SYNC);
  assign is_follow_up  = rec_valid_r && (rec_r.msg_type == PTP_FOLLOW_UP);
  assign is_delay_resp = rec_valid_r && (rec_r.msg_type == PTP_DELAY_RESP);
  assign two_step      = rec_r.flags[9];
  assign fu_match      = is_follow_up && pend_valid_r && (rec_r.seq_id == pend_seq_r)
                       && (rec_r.src_port_id == pend_src_r);
  assign ms_go         = (is_sync && !two_step) || fu_match;

  // A second Sync replaces the one held for its Follow_Up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pend_valid_r <= 1'b0;
    end else if (is_sync && two_step) begin
      pend_valid_r <= 1'b1;
    end else if (fu_match) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_seq_r   <= '0;
      pend_src_r   <= '0;
      pend_corr_r  <= '0;
      pend_t2_r    <= '0;
      pend_phase_r <= '0;
    end else if (is_sync && two_step) begin
      pend_seq_r   <= rec_r.seq_id;
      pend_src_r   <= rec_r.src_port_id;
      pend_corr_r  <= rec_r.corr;
      pend_t2_r    <= rec_r.stamp.tod;
      pend_phase_r <= rec_phase_r;
    end
  end

  // ===========================================================================
  // Delay_Req exchange
  // ===========================================================================

  typedef enum logic [1:0] {
    DREQ_IDLE,
    DREQ_SENT_WAIT,
    DREQ_RESP_WAIT
  } dreq_state_e;

  dreq_state_e              dreq_state_r;
  logic [15:0]              dreq_seq_r;
  logic [15:0]              next_seq_r;
  logic [7:0]               dreq_count_r;
  stamp_t                   t3_r;
  logic signed [PHASE_W-1:0] t3_phase_r;
  logic                     sent_match;
  logic                     resp_match;
  logic [79:0]              own_port_id;
  logic                     dreq_go;
  logic                     ms_out_valid;
  logic [7:0]               dreq_every;

  assign own_port_id = {i_tc_cfg.clock_id, 16'(gm_port) + 16'd1};
  assign sent_match  = i_dreq_sent.valid && !blocked && (dreq_state_r == DREQ_SENT_WAIT)
                     && (i_dreq_sent.seq_id == dreq_seq_r);
  assign resp_match  = is_delay_resp && (dreq_state_r == DREQ_RESP_WAIT)
                     && (rec_r.seq_id == dreq_seq_r) && (rec_r.req_port_id == own_port_id);
  assign dreq_every  = (cfg.dreq_n == '0) ? 8'd1 : cfg.dreq_n;
  assign dreq_go     = ms_out_valid && !cfg.p2p && (dreq_count_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r <= '0;
    end else if (dreq_go) begin
      next_seq_r <= next_seq_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      dreq_state_r <= DREQ_IDLE;
      dreq_seq_r   <= '0;
      dreq_count_r <= '0;
    end else begin
      if (sent_match) begin
        dreq_state_r <= DREQ_RESP_WAIT;
      end else if (resp_match) begin
        dreq_state_r <= DREQ_IDLE;
      end

      // A new request replaces the exchange in flight
      if (dreq_go) begin
        dreq_state_r <= DREQ_SENT_WAIT;
        dreq_seq_r   <= next_seq_r;
      end

      if (ms_out_valid && !cfg.p2p) begin
        dreq_count_r <= (dreq_count_r + 1'b1 >= dreq_every) ? '0 : dreq_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_r       <= '0;
      t3_phase_r <= '0;
    end else if (sent_match) begin
      t3_r       <= i_dreq_sent.tod;
      t3_phase_r <= phase_of(i_timebus.tod.ns, i_timebus.tod.frac[FRAC_W-1-:SUB_W],
                             i_timebus.rc.ns, i_timebus.rc.frac[FRAC_W-1-:SUB_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dreq <= '0;
    end else begin
      o_dreq.valid  <= dreq_go && !flush;
      o_dreq.seq_id <= next_seq_r;
    end
  end

  // ===========================================================================
  // Differences
  // ===========================================================================

  logic                     diff_valid;
  logic                     diff_is_q;
  logic                     diff_far;
  logic signed [DIFF_W-1:0] diff;
  logic signed [PHASE_W-1:0] diff_phase;
  logic                     q_valid;

  // One difference pipeline serves both kinds, because one record comes per
  // cycle and a record is either a pairing or a Delay_Resp.
  always_comb begin
    if (is_delay_resp) begin
      diff_stamp    = t3_r;
      diff_corr_a   = -(CORR_W + 1)'(signed'(rec_r.corr));
      diff_corr_b   = '0;
      diff_phase_in = t3_phase_r;
    end else if (is_sync) begin
      diff_stamp    = rec_r.stamp.tod;
      diff_corr_a   = (CORR_W + 1)'(signed'(rec_r.corr));
      diff_corr_b   = '0;
      diff_phase_in = rec_phase_r;
    end else begin
      diff_stamp    = pend_t2_r;
      diff_corr_a   = (CORR_W + 1)'(signed'(pend_corr_r));
      diff_corr_b   = (CORR_W + 1)'(signed'(rec_r.corr));
      diff_phase_in = pend_phase_r;
    end
  end

  zt_servo_diff u_diff (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_kill   (flush),
    .i_valid  (ms_go || resp_match),
    .i_tag    (resp_match),
    .i_stamp  (diff_stamp),
    .i_ts     (rec_r.body_ts),
    .i_corr_a (diff_corr_a),
    .i_corr_b (diff_corr_b),
    .i_phase  (diff_phase_in),
    .o_valid  (diff_valid),
    .o_tag    (diff_is_q),
    .o_far    (diff_far),
    .o_diff   (diff),
    .o_phase  (diff_phase)
  );

  assign ms_out_valid = diff_valid && !diff_is_q;
  assign q_valid      = diff_valid && diff_is_q;

  // ===========================================================================
  // Path delay
  // ===========================================================================

  logic                     delay_valid;
  logic signed [DIFF_W-1:0] delay;

  zt_servo_delay u_delay (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_kill     (tod_set),
    .i_clear    (!cfg.en),
    .i_filt     (cfg.filt),
    .i_ms_valid (ms_out_valid),
    .i_ms_far   (diff_far),
    .i_ms       (diff),
    .i_ms_phase (diff_phase),
    .i_q_valid  (q_valid),
    .i_q_far    (diff_far),
    .i_q        (diff),
    .i_q_phase  (diff_phase),
    .o_valid    (delay_valid),
    .o_delay    (delay)
  );

  // ===========================================================================
  // Offset
  // ===========================================================================

  logic signed [DIFF_W-1:0] delay_used;
  logic                     o1_valid_r;
  logic                     o1_far_r;
  logic                     o1_ready_r;
  logic signed [DIFF_W-1:0] o1_theta_r;
  logic signed [DIFF_W-1:0] o1_delay_r;
  logic                     o2_valid_r;
  logic                     o2_far_r;
  logic                     o2_ready_r;
  logic signed [DIFF_W-1:0] o2_theta_r;
  logic [DIFF_W-1:0]        o2_abs_r;

  always_comb begin
    if (cfg.p2p) begin
      delay_used = DIFF_W'(i_link_delay[gm_index]);
    end else if (delay_valid) begin
      delay_used = delay;
    end else begin
      delay_used = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      o1_valid_r <= 1'b0;
      o2_valid_r <= 1'b0;
    end else begin
      o1_valid_r <= ms_out_valid;
      o2_valid_r <= o1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o1_far_r   <= 1'b0;
      o1_ready_r <= 1'b0;
      o1_theta_r <= '0;
      o1_delay_r <= '0;
      o2_far_r   <= 1'b0;
      o2_ready_r <= 1'b0;
      o2_theta_r <= '0;
      o2_abs_r   <= '0;
    end else begin
      if (ms_out_valid) begin
        o1_far_r   <= diff_far;
        o1_ready_r <= cfg.p2p || delay_valid;
        o1_theta_r <= diff - delay_used;
        o1_delay_r <= delay_used;
      end
      if (o1_valid_r) begin
        o2_far_r   <= o1_far_r;
        o2_ready_r <= o1_ready_r;
        o2_theta_r <= o1_theta_r;
        o2_abs_r   <= o1_theta_r[DIFF_W-1] ? DIFF_W'(-o1_theta_r) : DIFF_W'(o1_theta_r);
      end
    end
  end

  logic [63:0] shown_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_show_r <= '0;
      shown_delay_r <= '0;
      sync_count_r  <= '0;
    end else begin
      if (o1_valid_r) begin
        offset_show_r <= saturate64(o1_theta_r);
        shown_delay_r <= saturate64(o1_delay_r);
      end
      if (ms_out_valid) begin
        sync_count_r <= sync_count_r + 1'b1;
      end
    end
  end

  assign delay_show = cfg.p2p ? shown_delay_r : saturate64(delay);

  // ===========================================================================
  // Limit, lock and loop start
  // ===========================================================================

  logic                     over;
  logic                     in_bound;
  logic                     running;
  logic                     stop_event;
  logic                     loop_start;
  logic                     stopped_r;
  logic                     locked_r;
  logic                     locked_nxt;
  logic [15:0]              lock_run_r;
  logic [15:0]              lock_need;
  logic                     timed_out_r;
  logic                     timeout_event;
  logic [31:0]              quiet_r;

  assign over       = o2_valid_r && (o2_far_r || o2_abs_r > DIFF_W'({cfg.offset_limit, 16'd0}));
  assign in_bound   = o2_abs_r <= DIFF_W'({cfg.lock_bound, 16'd0});
  assign running    = !stopped_r || rearm;
  assign stop_event = over && running;
  assign loop_start = o2_valid_r && !over && o2_ready_r && running;
  assign lock_need  = (cfg.lock_count == '0) ? 16'd1 : cfg.lock_count;

  always_comb begin
    locked_nxt = locked_r;
    if (tod_set || stop_event || timeout_event) begin
      locked_nxt = 1'b0;
    end else if (loop_start) begin
      if (!in_bound) begin
        locked_nxt = 1'b0;
      end else if (lock_run_r + 1'b1 >= lock_need) begin
        locked_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cfg.en) begin
      stopped_r  <= 1'b0;
      locked_r   <= 1'b0;
      lock_run_r <= '0;
    end else begin
      if (stop_event) begin
        stopped_r <= 1'b1;
      end else if (rearm) begin
        stopped_r <= 1'b0;
      end

      locked_r <= locked_nxt;
      if (tod_set || stop_event || timeout_event || (loop_start && !in_bound)) begin
        lock_run_r <= '0;
      end else if (loop_start && lock_run_r != '1) begin
        lock_run_r <= lock_run_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Sync time-out
  // ===========================================================================

  assign timeout_event = cfg.en && !ms_out_valid && !timed_out_r && (cfg.sync_timeout != '0)
                       && (quiet_r + 1'b1 >= cfg.sync_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cfg.en) begin
      quiet_r     <= '0;
      timed_out_r <= 1'b0;
    end else if (ms_out_valid) begin
      quiet_r     <= '0;
      timed_out_r <= 1'b0;
    end else begin
      if (quiet_r != '1) begin
        quiet_r <= quiet_r + 1'b1;
      end
      if (timeout_event) begin
        timed_out_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // PI terms
  // ===========================================================================

  logic                     pi_busy;
  logic                     pi_done;
  logic signed [31:0]       pi_slew;
  logic signed [ADJ_W-1:0]  pi_adj;
  logic                     pi_take;
  logic                     adj_dirty_r;

  zt_servo_pi u_pi (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_kill      (flush),
    .i_start     (loop_start),
    .i_theta     (THETA_W'(o2_theta_r)),
    .i_kp        (cfg.kp),
    .i_ki        (cfg.ki),
    .i_slew_max  (cfg.slew_max),
    .i_adj_range (cfg.adj_range),
    .i_adj       (adj_r),
    .o_busy      (pi_busy),
    .o_done      (pi_done),
    .o_slew      (pi_slew),
    .o_adj       (pi_adj)
  );

  assign pi_take = pi_done && !flush;

  // A write of ADJUST while an update is computed wins over its result.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pi_busy) begin
      adj_dirty_r <= 1'b0;
    end else if (adj_write) begin
      adj_dirty_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Time base update
  // ===========================================================================

  logic signed [ADJ_W-1:0]  adj_nxt;
  logic signed [31:0]       slew_nxt;
  logic                     hold;
  logic                     update;
  servo_adj_t               servo_r;

  assign hold   = en_rise || tod_set || stop_event || timeout_event;
  assign update = cfg.en && (hold || pi_take || adj_write);

  always_comb begin
    adj_nxt = adj_r;
    if (adj_write) begin
      adj_nxt = adj_wdata;
    end else if (pi_take && !adj_dirty_r) begin
      adj_nxt = pi_adj;
    end

    slew_nxt = slew_r;
    if (hold || !cfg.en) begin
      slew_nxt = '0;
    end else if (pi_take) begin
      slew_nxt = pi_slew;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adj_r   <= '0;
      slew_r  <= '0;
      servo_r <= '0;
    end else begin
      adj_r          <= adj_nxt;
      slew_r         <= slew_nxt;
      servo_r.valid  <= update;
      servo_r.addend <= addend_t'($bits(addend_t)'(ADDEND_NOMINAL) + $bits(addend_t)'(adj_nxt));
      servo_r.slew   <= slew_nxt;
    end
  end

  assign o_servo    = servo_r;
  assign o_servo_en = cfg.en;

  // ===========================================================================
  // Status and interrupt events
  // ===========================================================================

  always_comb begin
    status.locked      = locked_r;
    status.stopped     = stopped_r;
    status.timed_out   = timed_out_r;
    status.delay_valid = cfg.p2p || delay_valid;

    irq_set.lock       = cfg.en && locked_nxt && !locked_r;
    irq_set.unlock     = cfg.en && !locked_nxt && locked_r;
    irq_set.stop       = cfg.en && stop_event && !stopped_r;
    irq_set.timeout    = timeout_event;
  end

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_timebus.tod.sec, i_timebus.tod.frac[FRAC_W-SUB_W-1:0],
                           i_timebus.rc.sec, i_timebus.rc.frac[FRAC_W-SUB_W-1:0],
                           i_timebus.rr_acc, i_timebus.addend, i_tc_cfg.mode,
                           i_tc_cfg.announce, i_tc_cfg.signaling, i_tc_cfg.management,
                           i_tc_cfg.eps, i_tc_cfg.rr_auto, rec_r.port, rec_r.domain,
                           rec_r.flags[15:10], rec_r.flags[8:0], rec_r.stamp.valid,
                           rec_r.stamp.rc, rec_r.stamp.rr_acc, rec_r.valid,
                           o2_theta_r[DIFF_W-1:THETA_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The offset limit keeps theta inside the multiplier width
  a_theta_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loop_start |-> o2_theta_r == DIFF_W'(THETA_W'(o2_theta_r)))
  else $error("offset wider than the loop multiplier");

  a_one_difference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ms_go && resp_match))
  else $error("pairing and Delay_Resp in one cycle");

  a_dreq_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dreq.valid |=> !o_dreq.valid)
  else $error("Delay_Req request longer than one cycle");

  a_update_pulse_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loop_start |-> !pi_busy)
  else $error("loop update while the previous one runs");

  a_offset_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ms_out_valid |-> !o1_valid_r && !o2_valid_r && !pi_busy)
  else $error("paired Syncs closer than the loop computation");

  a_slew_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_servo.valid |-> (o_servo.slew <= signed'({1'b0, cfg.slew_max}))
                   && (o_servo.slew >= -signed'({1'b0, cfg.slew_max})))
  else $error("slew beyond its clamp");

  a_addend_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_servo.valid |-> o_servo.addend.ns != '0)
  else $error("servo addend below one nanosecond");

  a_no_update_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_servo.valid |-> $past(cfg.en))
  else $error("servo update while disabled");
`endif

endmodule
