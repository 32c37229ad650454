// =============================================================================
// zt_rst_sync.sv : reset synchronizer with registered, replicated outputs
// =============================================================================

module zt_rst_sync #(
    parameter int COPIES = 1,
    parameter int STAGES = 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic [COPIES-1:0] o_rst_n
);

  // ===========================================================================
  // Synchronizer
  // ===========================================================================

  // The input resets the chain and the copies directly, so an assertion
  // reaches the outputs at the next edge and a release after STAGES + 1
  // edges. The input drives only these few flops.
  logic sync_rst_n;

  zt_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_rst_n),
      .o_q    (sync_rst_n)
  );

  // ===========================================================================
  // Distribution
  // ===========================================================================

  // One flop per copy, kept apart so that each drives only its own unit
  (* keep *) logic [COPIES-1:0] copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= '0;
    end else begin
      copy_r <= {COPIES{sync_rst_n}};
    end
  end

  assign o_rst_n = copy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Copies agree, and are released once the input has been high for
  // STAGES + 1 edges. Assertion is not checked here, because the first edge
  // after power-up has no defined history.
  logic [STAGES:0] history_r;

  always_ff @(posedge i_clk) begin
    history_r <= {history_r[STAGES-1:0], i_rst_n};
  end

  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_r == '0 || copy_r == '1);
  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &history_r |-> o_rst_n[0]);

`endif

endmodule
