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

  // The chain is a plain delay line, not reset by its own input, so assertion
  // and release reach the outputs after the same number of edges. The reset
  // input must be held for at least STAGES edges, which the specified minimum
  // hold covers.
  logic sync_rst_n;

  zt_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    (i_rst_n),
      .o_q    (sync_rst_n)
  );

  // ===========================================================================
  // Distribution
  // ===========================================================================

  // One flop per copy, kept apart so that each drives only its own unit
  (* keep *) logic [COPIES-1:0] copy_r;

  always_ff @(posedge i_clk) begin
    copy_r <= {COPIES{sync_rst_n}};
  end

  assign o_rst_n = copy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Every copy follows the input after the same delay
  a_latency :
  assert property (@(posedge i_clk) $past(
      i_rst_n, STAGES + 1
  ) !== 1'bx |-> o_rst_n[0] == $past(
      i_rst_n, STAGES + 1
  ));

`endif

endmodule
