// =============================================================================
// zt_fdb_rr_fv.sv : grant and fairness properties of the round-robin pick
// =============================================================================

module zt_fdb_rr_fv #(
    parameter int N     = 9,
    parameter int IDX_W = $clog2(N)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic [N-1:0] i_urgent,
    input logic         i_take
);

  localparam int WAIT_W = $clog2(N + 1);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic [IDX_W-1:0] last_r;
  logic             any;
  logic [N-1:0]     grant;
  logic [IDX_W-1:0] index;
  logic             take;

  zt_fdb_rr #(
      .N(N)
  ) u_rr (
      .i_req   (i_req),
      .i_urgent(i_urgent),
      .i_last  (last_r),
      .o_any   (any),
      .o_grant (grant),
      .o_index (index)
  );

  // Every user keeps the last index it took, as zt_fdb does
  assign take = i_take && any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (take) begin
      last_r <= index;
    end
  end

  // ===========================================================================
  // Wait counts
  // ===========================================================================

  // A requester is a candidate while it requests and either it is urgent or
  // no request is. The count of picks it has lost runs while it stays a
  // candidate and restarts when it is granted or stops being one.
  logic             any_urgent;
  logic [N-1:0]     candidate;
  logic [N-1:0][WAIT_W-1:0] wait_r;

  assign any_urgent = |(i_req & i_urgent);
  assign candidate  = i_req & (any_urgent ? i_urgent : {N{1'b1}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!candidate[i] || (take && grant[i])) begin
          wait_r[i] <= '0;
        end else if (take) begin
          wait_r[i] <= wait_r[i] + WAIT_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_any :
  assert property (@(posedge i_clk) any == (i_req != '0));

  a_one_grant :
  assert property (@(posedge i_clk) any ? (grant != '0 && (grant & (grant - 1'b1)) == '0) : grant == '0);

  a_grant_requested :
  assert property (@(posedge i_clk) (grant & ~i_req) == '0);

  a_grant_candidate :
  assert property (@(posedge i_clk) (grant & ~candidate) == '0);

  a_index :
  assert property (@(posedge i_clk) !any || grant[index]);

  a_last_range :
  assert property (@(posedge i_clk) !i_rst_n || last_r < IDX_W'(N));

  // A candidate loses only to requesters between the last pick and itself,
  // and each loss moves the last pick closer, so it waits fewer than N picks.
  // The sum of its losses and the distance left never grows.
  for (genvar i = 0; i < N; i++) begin : g_fair
    int ahead;

    assign ahead = (i > int'(last_r)) ? i - int'(last_r) - 1 : i + N - int'(last_r) - 1;

    a_fair_distance :
    assert property (@(posedge i_clk) !i_rst_n || wait_r[i] == '0 || int'(wait_r[i]) + ahead < N);

    a_fair :
    assert property (@(posedge i_clk) !i_rst_n || wait_r[i] < WAIT_W'(N));
  end

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_any :
  assert property (@(posedge i_clk) any == (i_req != '0));

  s_one_grant :
  assert property (@(posedge i_clk) any |-> $onehot(grant));

  s_no_grant :
  assert property (@(posedge i_clk) !any |-> grant == '0);

  s_grant_candidate :
  assert property (@(posedge i_clk) (grant != '0) |-> (grant & ~candidate) == '0 && grant[index]);

  s_last_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_r < IDX_W'(N));

  for (genvar i = 0; i < N; i++) begin : g_fair_sim
    s_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (wait_r[i] != '0) |-> int'(wait_r[i]) + g_fair[i].ahead < N);
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // The longest wait the fairness bound allows, and an urgent request that
  // passes a waiting one
  c_longest_wait :
  cover property (@(posedge i_clk) i_rst_n && take && grant[0] && wait_r[0] == WAIT_W'(N - 1));

  c_urgent_first :
  cover property (@(posedge i_clk) i_rst_n && take && (grant & i_urgent) != '0 && (i_req & ~i_urgent) != '0);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
