// =============================================================================
// zt_sync_stamp.sv : dual-edge toggle synchronizer for SFD stamps
// =============================================================================

module zt_sync_stamp (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_toggle,
    output logic o_seen,
    output logic o_fell
);

  // ===========================================================================
  // Rising-edge samples
  // ===========================================================================

  logic rise_meta_r;
  logic rise_sync_r;
  logic rise_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise_meta_r <= 1'b0;
      rise_sync_r <= 1'b0;
      rise_last_r <= 1'b0;
    end else begin
      rise_meta_r <= i_toggle;
      rise_sync_r <= rise_meta_r;
      rise_last_r <= rise_sync_r;
    end
  end

  // ===========================================================================
  // Falling-edge samples
  // ===========================================================================

  // The falling-edge flop gets half a core cycle to settle before the rising
  // edge takes it. At 62.5 MHz that is 8 ns, far above the flop's settling
  // constant, so one falling stage is enough.
  logic fall_meta_r;
  logic fall_sync_r;
  logic fall_last_r;

  always_ff @(negedge i_clk) begin
    if (!i_rst_n) begin
      fall_meta_r <= 1'b0;
    end else begin
      fall_meta_r <= i_toggle;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fall_sync_r <= 1'b0;
      fall_last_r <= 1'b0;
    end else begin
      fall_sync_r <= fall_meta_r;
      fall_last_r <= fall_sync_r;
    end
  end

  // ===========================================================================
  // Start after reset
  // ===========================================================================

  // The reset values are not samples of the toggle, so a toggle left high
  // by the other domain would look like an edge. Edges count only once every
  // rising-edge stage holds a real sample.
  localparam int PRIME = 3;

  logic [PRIME-1:0] primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= '0;
    end else begin
      primed_r <= {primed_r[PRIME-2:0], 1'b1};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // rise_sync_r holds the sample of the previous rising edge, rise_last_r the
  // one before, and fall_last_r the falling edge between those two.
  assign o_seen = primed_r[PRIME-1] && (rise_sync_r ^ rise_last_r);
  assign o_fell = o_seen & (fall_last_r ^ rise_last_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Toggles are at least several receive cycles apart
  a_seen_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seen |=> !o_seen);
`endif

endmodule
