// =============================================================================
// zt_tod.sv : time base, residence counter, PPS and captures
// =============================================================================

module zt_tod
  import zt_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  input  tod_cfg_t             i_cfg,
  input  tod_cmd_t             i_cmd,
  input  logic [EPS_W-1:0]     i_eps,
  input  servo_adj_t           i_servo,

  input  logic [1:0]           i_capture,
  output rx_stamp_t [1:0]      o_capture,
  output logic                 o_pps,

  output timebus_t             o_timebus
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [63:0] SEC_NF = 64'd4_294_967_296_000_000_000;
  localparam int SYNC_STAGES = 2;

  // An input edge is sampled by the first stage 0 to 16 ns after it occurs,
  // then waits one more cycle per stage and one for the edge detector. The
  // mean delay is taken off the capture.
  localparam int CAP_LAT_NS = CORE_NS * (SYNC_STAGES - 1) + CORE_NS / 2;

  // ===========================================================================
  // Rate source
  // ===========================================================================

  addend_t            servo_addend_r;
  logic signed [31:0] servo_slew_r;
  logic               servo_seen_r;
  addend_t            addend_r;
  logic signed [31:0] slew_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      servo_addend_r <= ADDEND_NOMINAL;
      servo_slew_r   <= '0;
      servo_seen_r   <= 1'b0;
      addend_r       <= ADDEND_NOMINAL;
      slew_r         <= '0;
    end else begin
      if (!i_cfg.servo_en) begin
        servo_seen_r <= 1'b0;
      end else if (i_servo.valid) begin
        servo_seen_r   <= 1'b1;
        servo_addend_r <= i_servo.addend;
        servo_slew_r   <= i_servo.slew;
      end

      if (i_cfg.servo_en && servo_seen_r) begin
        addend_r <= servo_addend_r;
        slew_r   <= servo_slew_r;
      end else begin
        addend_r <= i_cfg.addend;
        slew_r   <= i_cfg.slew;
      end
    end
  end

  // ===========================================================================
  // Set and step
  // ===========================================================================

  // A step is applied in one cycle as a seconds adjustment and a positive
  // nanosecond adjustment below one second. A negative step of S seconds and
  // N ns becomes -(S + 1) s plus (10^9 - N) ns.
  tod_cmd_t           cmd_r;
  logic               load_r;
  logic [SEC_W-1:0]   load_sec_r;
  logic [NS_W-1:0]    load_ns_r;
  logic               step_r;
  logic [SEC_W-1:0]   step_sec_r;
  logic [NS_W-1:0]    step_ns_r;
  logic               tod_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r      <= '0;
      load_r     <= 1'b0;
      load_sec_r <= '0;
      load_ns_r  <= '0;
      step_r     <= 1'b0;
      step_sec_r <= '0;
      step_ns_r  <= '0;
    end else begin
      cmd_r      <= i_cmd;
      load_r     <= cmd_r.set;
      load_sec_r <= cmd_r.sec;
      load_ns_r  <= cmd_r.ns;
      step_r     <= cmd_r.step && !cmd_r.set;
      if (!cmd_r.neg) begin
        step_sec_r <= cmd_r.sec;
        step_ns_r  <= cmd_r.ns;
      end else if (cmd_r.ns == '0) begin
        step_sec_r <= -cmd_r.sec;
        step_ns_r  <= '0;
      end else begin
        step_sec_r <= ~cmd_r.sec;
        step_ns_r  <= NS_W'(NS_PER_SEC) - cmd_r.ns;
      end
    end
  end

  // ===========================================================================
  // Increment candidates
  // ===========================================================================

  logic [1:0][63:0]          rc_inc_r;
  logic [1:0][SEC_W-1:0]     rc_sec_inc_r;
  logic [2:0][63:0]          tod_inc_r;
  logic [2:0][SEC_W-1:0]     tod_sec_inc_r;
  logic                      tod_load_r;
  logic [SEC_W-1:0]          tod_load_sec_r;
  logic [NS_W-1:0]           tod_load_ns_r;
  logic                      tod_adjust_r;
  addend_t                   bus_addend_r;
  logic [63:0]               addend_ext;
  logic [63:0]               tod_base;
  logic [SEC_W-1:0]          tod_sec_base;

  always_comb begin
    addend_ext   = {24'd0, addend_r};
    tod_base     = addend_ext + 64'(slew_r);
    tod_sec_base = '0;
    if (step_r) begin
      tod_base     = tod_base + {2'd0, step_ns_r, 32'd0};
      tod_sec_base = step_sec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 2; k++) begin
        rc_inc_r[k]     <= {24'd0, ADDEND_NOMINAL} - 64'(k) * SEC_NF;
        rc_sec_inc_r[k] <= SEC_W'(k);
      end
      for (int k = 0; k < 3; k++) begin
        tod_inc_r[k]     <= {24'd0, ADDEND_NOMINAL} - 64'(k) * SEC_NF;
        tod_sec_inc_r[k] <= SEC_W'(k);
      end
      tod_load_r     <= 1'b0;
      tod_load_sec_r <= '0;
      tod_load_ns_r  <= '0;
      tod_adjust_r   <= 1'b0;
      bus_addend_r   <= ADDEND_NOMINAL;
    end else begin
      for (int k = 0; k < 2; k++) begin
        rc_inc_r[k]     <= addend_ext - 64'(k) * SEC_NF;
        rc_sec_inc_r[k] <= SEC_W'(k);
      end
      for (int k = 0; k < 3; k++) begin
        tod_inc_r[k]     <= tod_base - 64'(k) * SEC_NF;
        tod_sec_inc_r[k] <= tod_sec_base + SEC_W'(k);
      end
      tod_load_r     <= load_r;
      tod_load_sec_r <= load_sec_r;
      tod_load_ns_r  <= load_ns_r;
      tod_adjust_r   <= load_r || step_r;
      bus_addend_r   <= addend_r;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  tod_t tod;
  tod_t rc;
  logic tod_rollover;
  logic rc_rollover;

  zt_tod_counter #(
    .CANDIDATES(3)
  ) u_tod_count (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_inc      (tod_inc_r),
    .i_sec_inc  (tod_sec_inc_r),
    .i_load     (tod_load_r),
    .i_load_sec (tod_load_sec_r),
    .i_load_ns  (tod_load_ns_r),
    .o_count    (tod),
    .o_rollover (tod_rollover)
  );

  zt_tod_counter #(
    .CANDIDATES(2)
  ) u_rc_count (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_inc      (rc_inc_r),
    .i_sec_inc  (rc_sec_inc_r),
    .i_load     (1'b0),
    .i_load_sec ('0),
    .i_load_ns  ('0),
    .o_count    (rc),
    .o_rollover (rc_rollover)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_set_r <= 1'b0;
    end else begin
      tod_set_r <= tod_adjust_r;
    end
  end

  // ===========================================================================
  // Rate accumulator
  // ===========================================================================

  logic [RR_ACC_W-1:0] rr_acc;

  zt_tod_rate u_rate (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_addend (bus_addend_r),
    .i_eps    (i_eps),
    .o_rr_acc (rr_acc)
  );

  // ===========================================================================
  // Time bus
  // ===========================================================================

  always_comb begin
    o_timebus.tod     = tod;
    o_timebus.rc      = rc;
    o_timebus.rr_acc  = rr_acc;
    o_timebus.addend  = bus_addend_r;
    o_timebus.tod_set = tod_set_r;
  end

  // ===========================================================================
  // PPS
  // ===========================================================================

  // A set or step that crosses a second gives no pulse, because the ToD did
  // not pass that second by counting.
  logic        pps_r;
  logic [31:0] pps_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_r      <= 1'b0;
      pps_left_r <= '0;
    end else if (tod_rollover && !tod_set_r && i_cfg.pps_width != '0) begin
      pps_r      <= 1'b1;
      pps_left_r <= i_cfg.pps_width - 1'b1;
    end else if (pps_left_r != '0) begin
      pps_left_r <= pps_left_r - 1'b1;
    end else begin
      pps_r <= 1'b0;
    end
  end

  assign o_pps = pps_r;

  // ===========================================================================
  // Captures
  // ===========================================================================

  logic [1:0] capture_sync;
  logic [1:0] capture_last_r;
  logic [1:0] capture_edge;

  zt_sync #(
    .WIDTH  (2),
    .STAGES (SYNC_STAGES)
  ) u_capture_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (i_capture),
    .o_q     (capture_sync)
  );

  assign capture_edge = capture_sync & ~capture_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_last_r <= '0;
    end else begin
      capture_last_r <= capture_sync;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_capture

    logic                held_r;
    tod_t                held_tod_r;
    tod_t                held_rc_r;
    logic [RR_ACC_W-1:0] held_rr_r;
    rx_stamp_t           stamp_r;

    function automatic stamp_t back_off(input tod_t t);
      stamp_t s;
      s.sub = t.frac[FRAC_W-1:FRAC_W-SUB_W];
      if (t.ns >= NS_W'(CAP_LAT_NS)) begin
        s.ns  = t.ns - NS_W'(CAP_LAT_NS);
        s.sec = t.sec;
      end else begin
        s.ns  = t.ns + NS_W'(NS_PER_SEC - CAP_LAT_NS);
        s.sec = t.sec - 1'b1;
      end
      return s;
    endfunction

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r     <= 1'b0;
        held_tod_r <= '0;
        held_rc_r  <= '0;
        held_rr_r  <= '0;
        stamp_r    <= '0;
      end else begin
        held_r <= capture_edge[i];
        if (capture_edge[i]) begin
          held_tod_r <= tod;
          held_rc_r  <= rc;
          held_rr_r  <= rr_acc;
        end

        stamp_r.valid <= held_r;
        if (held_r) begin
          stamp_r.tod    <= back_off(held_tod_r);
          stamp_r.rc     <= back_off(held_rc_r);
          stamp_r.rr_acc <= held_rr_r;
        end
      end
    end

    assign o_capture[i] = stamp_r;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cmd_ns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd.set || i_cmd.step) |-> i_cmd.ns < NS_W'(NS_PER_SEC))
  else $error("set or step nanoseconds not below one second");

  a_cmd_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd.set || i_cmd.step) |-> ##4 o_timebus.tod_set)
  else $error("set or step did not take effect in time");

  a_addend_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) addend_r.ns != '0)
  else $error("addend below one nanosecond");

  a_rc_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rc_rollover == (rc.sec == $past(
    rc.sec
  ) + 1'b1))
  else $error("residence counter seconds moved without a rollover");

  a_capture_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_capture[0].valid |=> !o_capture[0].valid)
  else $error("capture valid longer than one cycle");
`endif

endmodule
