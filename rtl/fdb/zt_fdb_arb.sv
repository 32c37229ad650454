// =============================================================================
// zt_fdb_arb.sv : decision arbiter over the ingress lanes
// =============================================================================

module zt_fdb_arb
  import zt_pkg::*;
#(
    parameter int LANES  = NUM_BPORTS,
    parameter int LANE_W = $clog2(LANES)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  dec_t [LANES-1:0] i_dec,
    output logic [LANES-1:0] o_dec_taken,
    output dec_t             o_dec,
    input  logic             i_dec_ready
);

  // ===========================================================================
  // Lane pick
  // ===========================================================================

  // Lanes are served in rounds. A lane is served at most once in a round, and
  // urgency orders the lanes only within it, so a waiting lane sees at most
  // the rest of this round and one more round of other lanes ahead of it.
  //
  // A lane learns of its take from taken_r, a cycle later, and pops then. Its
  // decision is still offered in that cycle, so the lane is masked for it.
  logic [ LANES-1:0] taken_r;
  logic [ LANES-1:0] taken_nxt;
  logic [ LANES-1:0] lane_valid;
  logic [ LANES-1:0] lane_urgent;
  logic [ LANES-1:0] served_r;
  logic [ LANES-1:0] served_nxt;
  logic [ LANES-1:0] open_req;
  logic              round_new;
  logic [ LANES-1:0] eligible;
  logic [ LANES-1:0] grant;
  logic [LANE_W-1:0] grant_index;
  logic              any_valid;
  logic [LANE_W-1:0] last_r;
  logic [LANE_W-1:0] last_nxt;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_valid[l]  = i_dec[l].valid && !taken_r[l];
      lane_urgent[l] = i_dec[l].urgent;
    end
  end

  assign open_req  = lane_valid & ~served_r;
  assign round_new = (open_req == '0);
  assign eligible  = round_new ? lane_valid : open_req;

  zt_fdb_rr #(
      .N(LANES)
  ) u_rr (
      .i_req   (eligible),
      .i_urgent(lane_urgent),
      .i_last  (last_r),
      .o_any   (any_valid),
      .o_grant (grant),
      .o_index (grant_index)
  );

  // ===========================================================================
  // Output register with skid
  // ===========================================================================

  // The skid entry keeps the pick free of any path from i_dec_ready.
  dec_t out_r;
  dec_t out_nxt;
  dec_t skid_r;
  dec_t skid_nxt;
  dec_t picked;
  logic accept;
  logic take;
  logic drain;

  assign accept    = !skid_r.valid;
  assign take      = accept && any_valid;
  assign taken_nxt = take ? grant : '0;
  assign drain     = !out_r.valid || i_dec_ready;

  always_comb begin
    picked = '0;
    for (int l = 0; l < LANES; l++) begin
      picked = picked | (grant[l] ? i_dec[l] : '0);
    end
  end

  always_comb begin
    out_nxt = out_r;
    skid_nxt = skid_r;
    last_nxt = take ? grant_index : last_r;

    // Round state
    served_nxt = served_r;
    if (take) begin
      served_nxt = (round_new ? '0 : served_r) | grant;
    end

    if (drain) begin
      if (skid_r.valid) begin
        out_nxt  = skid_r;
        skid_nxt = '0;
      end else if (take) begin
        out_nxt = picked;
      end else begin
        out_nxt = '0;
      end
    end else if (take) begin
      skid_nxt = picked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r    <= '0;
      skid_r   <= '0;
      last_r   <= LANE_W'(LANES - 1);
      served_r <= '0;
      taken_r  <= '0;
    end else begin
      out_r    <= out_nxt;
      skid_r   <= skid_nxt;
      last_r   <= last_nxt;
      served_r <= served_nxt;
      taken_r  <= taken_nxt;
    end
  end

  assign o_dec       = out_r;
  assign o_dec_taken = taken_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int ROUND_PASS = 2 * (LANES - 1);
  localparam int PASS_W = $clog2(ROUND_PASS + 2);

  // Output held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_r.valid && !i_dec_ready |=> out_r.valid && $stable(
      out_r
  ));

  // Lanes hold their decision until the taken pulse, and the pulse finds the
  // decision that was taken still offered
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    a_lane_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec[l].valid && !taken_r[l] |=> i_dec[l].valid && $stable(
        i_dec[l]
    ));

    a_taken_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r[l] |-> i_dec[l].valid);
  end

  // One lane taken per cycle, only a valid one, and never twice in a row
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      taken_nxt
  ) && ((taken_nxt & ~lane_valid) == '0) && ((taken_nxt & taken_r) == '0));

  // The pulse names the lane of the decision taken in the cycle before
  a_taken_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> taken_r == $past(grant));

  // Within a round an urgent lane is never passed over for a non-urgent one
  a_urgent_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && |(eligible & lane_urgent) |-> |(grant & lane_urgent));

  // A lane is served at most once in a round
  a_round_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && !round_new |-> (grant & served_r) == '0);

  // A waiting lane sees at most ROUND_PASS decisions of other lanes taken
  // ahead of it, the rest of its round and one whole round
  for (genvar l = 0; l < LANES; l++) begin : g_wait_check
    logic [PASS_W-1:0] passed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        passed_r <= '0;
      end else if (!lane_valid[l] || taken_nxt[l]) begin
        passed_r <= '0;
      end else if (take) begin
        passed_r <= passed_r + PASS_W'(1);
      end
    end

    a_lane_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passed_r) <= ROUND_PASS);
  end

  // The skid entry fills only behind a stalled output
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_r.valid |-> out_r.valid);
`endif

endmodule
