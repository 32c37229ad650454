// =============================================================================
// zt_sync.sv : level synchronizer for gray or quasi-static buses
// =============================================================================

module zt_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2,
    parameter bit SETTLE = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  // ===========================================================================
  // Synchronizer chain
  // ===========================================================================

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r[0] <= i_d;
      for (int s = 1; s < STAGES; s++) begin
        stage_r[s] <= stage_r[s-1];
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  if (SETTLE) begin : g_settle

    // A bus that may change several bits at once is taken only after it has
    // been the same for two samples, so a half-updated value never leaves.
    logic [WIDTH-1:0] last_r;
    logic [WIDTH-1:0] q_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_r <= '0;
        q_r    <= '0;
      end else begin
        last_r <= stage_r[STAGES-1];
        if (last_r == stage_r[STAGES-1]) begin
          q_r <= last_r;
        end
      end
    end

    assign o_q = q_r;

  end else begin : g_plain

    assign o_q = stage_r[STAGES-1];

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("zt_sync needs at least two stages");
  end
`endif

endmodule
