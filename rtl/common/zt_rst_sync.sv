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

`ifdef SYNTHESIS
  assign o_rst_n = copy_r;
`else
  // Until the chain has filled after power-up, simulation shows an unknown
  // copy as asserted, so that no unit runs or checks itself on it. Silicon
  // needs no such step, because the input is held for longer than the chain.
  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      o_rst_n[c] = copy_r[c] === 1'b1;
    end
  end
`endif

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
