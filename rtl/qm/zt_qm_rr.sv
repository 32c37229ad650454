// =============================================================================
// zt_qm_rr.sv : round-robin arbiter, one grant per cycle
// =============================================================================

module zt_qm_rr #(
    parameter int N = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_en,
    input  logic [N-1:0] i_req,
    output logic [N-1:0] o_gnt
);

  logic [N-1:0] last_r;
  logic [N-1:0] mask;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  // Requests above the last grant first, then from the bottom
  always_comb begin
    mask = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < i; j++) begin
        if (last_r[j]) begin
          mask[i] = 1'b1;
        end
      end
    end
    masked = i_req & mask;
    pick   = '0;
    if (|masked) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (masked[i]) begin
          pick = '0;
          pick[i] = 1'b1;
        end
      end
    end else begin
      for (int i = N - 1; i >= 0; i--) begin
        if (i_req[i]) begin
          pick = '0;
          pick[i] = 1'b1;
        end
      end
    end
  end

  assign o_gnt = i_en ? pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (|o_gnt) begin
      last_r <= o_gnt;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));

  a_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_en && |i_req) |-> |(o_gnt & i_req));
`endif

endmodule
