// =============================================================================
// zt_fdb_learnq.sv : per-lane learn latches and learn queue
// =============================================================================

module zt_fdb_learnq
  import zt_pkg::*;
  import zt_fdb_pkg::*;
#(
  parameter int LANES  = NUM_BPORTS,
  parameter int DEPTH  = 16,
  parameter int LANE_W = $clog2(LANES),
  parameter int PTR_W  = $clog2(DEPTH),
  parameter int REFUSED_W = $clog2(LANES + 2)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  learn_req_t [LANES-1:0] i_learn,
  output logic                   o_valid,
  output fdb_learn_t             o_head,
  input  logic                   i_pop,
  output logic [REFUSED_W-1:0]   o_refused
);

  // ===========================================================================
  // Lane latches
  // ===========================================================================

  fdb_learn_t [LANES-1:0] latch_r;
  logic       [LANES-1:0] latch_valid_r;
  logic       [LANES-1:0] latch_valid_nxt;
  logic       [LANES-1:0] merge_grant;
  logic       [LANE_W-1:0] merge_index;
  logic                    merge_any;
  logic       [LANE_W-1:0] last_r;
  logic       [LANES-1:0] collide;

  zt_fdb_rr #(
    .N (LANES)
  ) u_rr (
    .i_req    (latch_valid_r),
    .i_urgent ('0),
    .i_last   (last_r),
    .o_any    (merge_any),
    .o_grant  (merge_grant),
    .o_index  (merge_index)
  );

  // A lane that learns again before its latch drains loses the new learn, and
  // it is counted as refused. The merge drains one lane per cycle, so this
  // needs two learns of one lane within nine cycles.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      collide[l]         = i_learn[l].valid && latch_valid_r[l] && !merge_grant[l];
      latch_valid_nxt[l] = (latch_valid_r[l] && !merge_grant[l]) || i_learn[l].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_valid_r <= '0;
      last_r        <= LANE_W'(LANES - 1);
    end else begin
      latch_valid_r <= latch_valid_nxt;
      if (merge_any) begin
        last_r <= merge_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_learn[l].valid && !collide[l]) begin
        latch_r[l] <= '{sa: i_learn[l].sa, vid: i_learn[l].vid, port: i_learn[l].port};
      end
    end
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  fdb_learn_t         mem_r [DEPTH];
  logic [PTR_W:0]     wr_ptr_r;
  logic [PTR_W:0]     rd_ptr_r;
  logic               full;
  logic               empty;
  logic               push;
  logic               overflow;

  assign full     = (wr_ptr_r[PTR_W] != rd_ptr_r[PTR_W]) &&
                    (wr_ptr_r[PTR_W-1:0] == rd_ptr_r[PTR_W-1:0]);
  assign empty    = (wr_ptr_r == rd_ptr_r);
  assign push     = merge_any && !full;
  assign overflow = merge_any && full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
    end
  end

  fdb_learn_t merged;

  always_comb begin
    merged = '0;
    for (int l = 0; l < LANES; l++) begin
      merged = merged | (merge_grant[l] ? latch_r[l] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r[PTR_W-1:0]] <= merged;
    end
  end

  assign o_valid   = !empty;
  assign o_head    = mem_r[rd_ptr_r[PTR_W-1:0]];
  always_comb begin
    o_refused = REFUSED_W'(overflow);
    for (int l = 0; l < LANES; l++) begin
      o_refused = o_refused + REFUSED_W'(collide[l]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> !empty);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(push && full));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_ptr_r - rd_ptr_r) <= (PTR_W + 1)'(DEPTH));
`endif

endmodule
