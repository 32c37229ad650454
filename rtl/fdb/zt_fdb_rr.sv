// =============================================================================
// zt_fdb_rr.sv : urgent-first round-robin pick
// =============================================================================

module zt_fdb_rr #(
  parameter int N     = 9,
  parameter int IDX_W = $clog2(N)
) (
  input  logic [N-1:0]     i_req,
  input  logic [N-1:0]     i_urgent,
  input  logic [IDX_W-1:0] i_last,
  output logic             o_any,
  output logic [N-1:0]     o_grant,
  output logic [IDX_W-1:0] o_index
);

  // ===========================================================================
  // Candidate set
  // ===========================================================================

  logic [N-1:0] urgent_req;
  logic [N-1:0] cand;
  logic [N-1:0] above;
  logic [N-1:0] above_cand;
  logic [N-1:0] pick_from;

  assign urgent_req = i_req & i_urgent;
  assign cand       = (|urgent_req) ? urgent_req : i_req;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      above[i] = (i > int'(i_last));
    end
  end

  assign above_cand = cand & above;
  assign pick_from  = (|above_cand) ? above_cand : cand;

  // ===========================================================================
  // Lowest set bit
  // ===========================================================================

  always_comb begin
    o_grant = '0;
    o_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        o_grant = '0;
        o_grant[i] = 1'b1;
        o_index = IDX_W'(i);
      end
    end
  end

  assign o_any = |i_req;

endmodule
