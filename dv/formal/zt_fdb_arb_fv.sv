// =============================================================================
// zt_fdb_arb_fv.sv : rounds and lane wait of the decision arbiter
// =============================================================================

module zt_fdb_arb_fv
  import zt_pkg::*;
#(
    parameter int LANES     = NUM_BPORTS,
    parameter int ADMIT_GAP = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [LANES-1:0] i_offer,
    input logic [LANES-1:0] i_urgent,
    input logic             i_hold,
    input logic [      3:0] i_watch
);

  // Decisions of other lanes that a waiting lane can see taken ahead of it,
  // the rest of its round and one whole round, and the cycles it waits when
  // admission takes one decision every ADMIT_GAP cycles. Each take costs at
  // most ADMIT_GAP cycles. A lane that must wait for all 16 was served alone
  // in its round and offers again two cycles after that take at the
  // earliest, when the admission gap has run out, so the first decision
  // ahead costs it at most one cycle, and 15 more and its own take follow.
  localparam int ROUND_PASS = 2 * (LANES - 1);
  localparam int WAIT_BOUND = ADMIT_GAP * ROUND_PASS + 1;
  localparam int PASS_W     = $clog2(ROUND_PASS + 2);
  localparam int WAIT_W     = $clog2(WAIT_BOUND + 2);
  localparam int GAP_W      = $clog2(ADMIT_GAP + 1);
  localparam int COUNT_W    = $clog2(LANES + 1);
  localparam int SEQ_W      = 3;

  // ===========================================================================
  // Lanes and admission
  // ===========================================================================

  // Each lane offers a decision from free inputs and holds it, with its
  // urgency, until the arbiter's taken pulse, a cycle after the take. On the
  // pulse the lane pops and may offer its next decision at once, as a parser
  // lane does. A decision carries its lane as its ingress port and the count
  // of the lane's decisions popped before it as its id. Admission takes one
  // decision at most every ADMIT_GAP cycles and may hold for any number of
  // cycles (i_hold).
  logic [LANES-1:0]            valid_r;
  logic [LANES-1:0]            urgent_r;
  logic [LANES-1:0][SEQ_W-1:0] popped_r;
  logic [LANES-1:0][SEQ_W-1:0] admitted_r;
  logic [GAP_W-1:0] gap_r;
  dec_t [LANES-1:0] dec;
  logic [LANES-1:0] dec_taken;
  logic [LANES-1:0] grant;
  logic [LANES-1:0] offered;
  dec_t             out;
  logic             admit;
  logic             held;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      dec[l]         = '0;
      dec[l].valid   = valid_r[l];
      dec[l].urgent  = urgent_r[l];
      dec[l].in_port = PORT_W'(l);
      dec[l].id      = CELL_W'(popped_r[l]);
    end
  end

  // Takes of this cycle, and lanes that offer a decision not yet taken
  assign grant   = u_arb.taken_nxt;
  assign offered = valid_r & ~dec_taken;

  assign admit = (gap_r == '0) && !i_hold;
  assign held  = (gap_r == '0) && i_hold && out.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      urgent_r   <= '0;
      popped_r   <= '0;
      admitted_r <= '0;
      gap_r      <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (out.valid && admit && out.in_port == PORT_W'(l)) begin
          admitted_r[l] <= admitted_r[l] + 1'b1;
        end
        if (dec_taken[l]) begin
          valid_r[l]  <= i_offer[l];
          urgent_r[l] <= i_urgent[l];
          popped_r[l] <= popped_r[l] + 1'b1;
        end else if (!valid_r[l] && i_offer[l]) begin
          valid_r[l]  <= 1'b1;
          urgent_r[l] <= i_urgent[l];
        end
      end
      if (out.valid && admit) begin
        gap_r <= GAP_W'(ADMIT_GAP - 1);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - GAP_W'(1);
      end
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  zt_fdb_arb #(
      .LANES(LANES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dec      (dec),
      .o_dec_taken(dec_taken),
      .o_dec      (out),
      .i_dec_ready(admit)
  );

  // ===========================================================================
  // Watched lane
  // ===========================================================================

  // One lane, picked by a free value at reset, is followed. Its count of
  // decisions of other lanes taken ahead of it and its count of cycles
  // waited, less the cycles in which admission held a decision, restart with
  // each decision it offers.
  logic [       3:0] watch_r;
  logic [PASS_W-1:0] passed_r;
  logic [WAIT_W-1:0] wait_r;
  logic              waiting;
  logic              served;
  logic              take;

  assign waiting = offered[watch_r];
  assign served  = grant[watch_r];
  assign take    = grant != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r  <= (i_watch < 4'(LANES)) ? i_watch : '0;
      passed_r <= '0;
      wait_r   <= '0;
    end else if (!waiting || served) begin
      passed_r <= '0;
      wait_r   <= '0;
    end else begin
      passed_r <= passed_r + PASS_W'(take);
      wait_r   <= wait_r + WAIT_W'(!held);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [LANES-1:0]   others;
  logic [COUNT_W-1:0] served_others;
  logic [LANES-1:0]   open_req;
  logic [LANES-1:0]   eligible;

  assign others   = u_arb.served_r & ~(LANES'(1) << watch_r);
  assign open_req = offered & ~u_arb.served_r;
  assign eligible = (open_req == '0) ? offered : open_req;

  always_comb begin
    served_others = '0;
    for (int l = 0; l < LANES; l++) begin
      served_others = served_others + COUNT_W'(others[l]);
    end
  end

  // A waiting lane sees at most ROUND_PASS decisions of other lanes taken
  // ahead of it
  a_lane_pass :
  assert property (@(posedge i_clk) !i_rst_n || 32'(passed_r) <= ROUND_PASS);

  // With admission free of holds the lane is taken within WAIT_BOUND cycles
  // of offering, and every cycle of a hold adds one
  a_lane_wait :
  assert property (@(posedge i_clk) !i_rst_n || 32'(wait_r) <= WAIT_BOUND);

  // A lane is served at most once in a round
  a_round_once :
  assert property (@(posedge i_clk)
    !i_rst_n || !take || (open_req == '0) || (grant & u_arb.served_r) == '0);

  // Within a round an urgent lane is never passed over for a non-urgent one
  a_urgent_first :
  assert property (@(posedge i_clk)
    !i_rst_n || !take || (eligible & urgent_r) == '0 || (grant & urgent_r) != '0);

  // One lane taken at a time, and only one that offers a decision not yet
  // taken
  a_take_one :
  assert property (@(posedge i_clk)
    !i_rst_n || ((grant & (grant - 1'b1)) == '0 && (grant & ~offered) == '0));

  // The pulse follows the take, and only the take
  logic [LANES-1:0] grant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
    end else begin
      grant_r <= grant;
    end
  end

  a_taken_pulse :
  assert property (@(posedge i_clk) !i_rst_n || (dec_taken == grant_r && (dec_taken & ~valid_r) == '0));

  // Decisions leave to admission in each lane's order, none lost, repeated
  // or given another lane
  dec_t             skid;
  logic [SEQ_W-1:0] out_next;
  logic [SEQ_W-1:0] skid_next;

  assign skid      = u_arb.skid_r;
  assign out_next  = admitted_r[out.in_port];
  assign skid_next = admitted_r[skid.in_port] + SEQ_W'(out.in_port == skid.in_port);

  a_out_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !out.valid || (out.in_port < PORT_W'(LANES) && out.id == CELL_W'(out_next)));

  // Decisions between a lane and admission sit in the output and skid
  // registers, for the induction
  a_skid_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !skid.valid || (skid.in_port < PORT_W'(LANES) && skid.id == CELL_W'(skid_next)));

  for (genvar l = 0; l < LANES; l++) begin : g_lane_count
    a_lane_count :
    assert property (@(posedge i_clk)
      !i_rst_n || popped_r[l] + SEQ_W'(dec_taken[l]) ==
                admitted_r[l] + SEQ_W'(out.valid && out.in_port == PORT_W'(l)) +
                SEQ_W'(skid.valid && skid.in_port == PORT_W'(l)));
  end

  // Invariants for the induction. Before its round is open again, a lane
  // has seen no more decisions taken than lanes served in the round, and in
  // its open round no more than that plus one whole round.
  a_pass_served :
  assert property (@(posedge i_clk)
    !i_rst_n || !waiting || !u_arb.served_r[watch_r] || passed_r <= PASS_W'(served_others));

  a_pass_open :
  assert property (@(posedge i_clk)
    !i_rst_n || !waiting || u_arb.served_r[watch_r] ||
    32'(passed_r) <= 32'(served_others) + LANES - 1);

  // Cycles to the next take while the lane waits: none with the skid entry
  // free, else the admission gap left and one more. Each decision that can
  // still be taken ahead of the lane costs at most ADMIT_GAP cycles, and the
  // sum never grows.
  logic [ GAP_W:0] to_take;
  logic [PASS_W:0] left;
  logic            alone;

  assign to_take = u_arb.skid_r.valid ? (GAP_W + 1)'(gap_r) + 1'b1 : '0;
  assign left    = (PASS_W + 1)'(LANES - 1) - (PASS_W + 1)'(served_others) +
                   (u_arb.served_r[watch_r] ? (PASS_W + 1)'(LANES - 1) : '0);
  assign alone   = u_arb.served_r == (LANES'(1) << watch_r);

  a_wait_pace :
  assert property (@(posedge i_clk)
    !i_rst_n || !waiting || 32'(wait_r) + 32'(to_take) + ADMIT_GAP * 32'(left) <= WAIT_BOUND);

  // A lane served alone in its round meets a full skid entry only once the
  // admission gap has run out
  a_fresh_skid :
  assert property (@(posedge i_clk)
    !i_rst_n || !waiting || !alone || !u_arb.skid_r.valid || gap_r == '0);

  a_watch_range :
  assert property (@(posedge i_clk) !i_rst_n || watch_r < 4'(LANES));

  a_gap_range :
  assert property (@(posedge i_clk) !i_rst_n || 32'(gap_r) < ADMIT_GAP);

  a_skid_behind :
  assert property (@(posedge i_clk) !i_rst_n || !u_arb.skid_r.valid || out.valid);

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_lane_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passed_r) <= ROUND_PASS);

  s_lane_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r) <= WAIT_BOUND);

  s_round_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && open_req != '0 |-> (grant & u_arb.served_r) == '0);

  s_urgent_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && (eligible & urgent_r) != '0 |-> (grant & urgent_r) != '0);

  s_out_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out.valid |-> out.in_port < PORT_W'(LANES) && out.id == CELL_W'(out_next));

  s_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(grant) && (grant & ~offered) == '0);

  s_taken_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> dec_taken == $past(grant));
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // The watched lane served after the most decisions of other lanes, and
  // after the longest wait with no hold, both reached in the witness trace
  // of w_worst (step 56)
`ifndef FORMAL
  c_pass_full :
  cover property (@(posedge i_clk) i_rst_n && served && 32'(passed_r) == ROUND_PASS);

  c_wait_full :
  cover property (@(posedge i_clk) i_rst_n && served && 32'(wait_r) == WAIT_BOUND);
`endif

  // Two decisions of one lane in the output and skid registers at once, a
  // lane served alone in its round that offers again behind a full skid
  // entry, and an urgent lane that passes a waiting one
  c_lane_twice :
  cover property (@(posedge i_clk)
    i_rst_n && out.valid && skid.valid && out.in_port == skid.in_port && admit);

  c_served_alone :
  cover property (@(posedge i_clk) i_rst_n && waiting && alone && u_arb.skid_r.valid);

  c_urgent_pass :
  cover property (@(posedge i_clk)
    i_rst_n && take && !served && waiting && !urgent_r[watch_r] && (grant & urgent_r) != '0);

`ifdef FORMAL_GUIDE
  // Witness search with lane 0 followed and admission free of holds
  always_comb begin
    assume (!i_hold);
    assume (i_watch == '0);
  end
`endif

`ifdef FORMAL_WITNESS
  w_worst :
  assert property (@(posedge i_clk)
    !(i_rst_n && served && 32'(passed_r) == ROUND_PASS && 32'(wait_r) == WAIT_BOUND));
`endif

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
