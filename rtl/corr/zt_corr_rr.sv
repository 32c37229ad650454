// =============================================================================
// zt_corr_rr.sv : round-robin arbiter of the two-step table
// =============================================================================

module zt_corr_rr #(
  parameter int N = 4
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [N-1:0] i_req,
  output logic [N-1:0] o_gnt
);

  logic [N-1:0] last_r;
  logic [N-1:0] above;
  logic [N-1:0] masked;

  // Requests above the last grant first, then from the bottom
  always_comb begin
    above = '0;
    for (int i = 1; i < N; i++) begin
      above[i] = above[i-1] | last_r[i-1];
    end
    masked = i_req & above;
    o_gnt  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked != '0 ? masked[i] : i_req[i]) begin
        o_gnt    = '0;
        o_gnt[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (o_gnt != '0) begin
      last_r <= o_gnt;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt))
  else $error("more than one grant");

  a_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_gnt & i_req) != '0)
  else $error("request left without a grant");
`endif

endmodule
