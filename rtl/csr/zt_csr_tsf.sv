// =============================================================================
// zt_csr_tsf.sv : host egress timestamp FIFO
// =============================================================================

module zt_csr_tsf
  import zt_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int PTR_W = $clog2(DEPTH),
    parameter int LANES = NUM_PORTS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  host_ts_t [LANES-1:0] i_ts,
    input  logic                 i_pop,
    output host_ts_t             o_head,
    output logic     [  PTR_W:0] o_count,
    output logic                 o_lost
);

  // ===========================================================================
  // Signals
  // ===========================================================================

  localparam int RANK_W = $clog2(LANES + 1);

  host_ts_t [DEPTH-1:0]            entry_r;
  logic     [PTR_W-1:0]            wr_ptr_r;
  logic     [PTR_W-1:0]            rd_ptr_r;
  logic     [  PTR_W:0]            count_r;
  logic     [  PTR_W:0]            count_nxt;
  logic                            pop;
  logic     [  PTR_W:0]            room;
  logic     [LANES-1:0]            ts_valid;
  logic     [LANES-1:0]            take;
  logic     [ RANK_W:0]            offered;
  logic     [PTR_W-1:0]            taken;
  logic     [LANES-1:0][ PTR_W:0]  rank;
  logic     [DEPTH-1:0][PTR_W-1:0] offset;
  logic     [DEPTH-1:0]            free;
  logic     [DEPTH-1:0]            free_before_pop;
  logic     [  PTR_W:0]            kept;
  logic     [PTR_W+1:0]            total;
  logic     [DEPTH-1:0][LANES-1:0] fill;
  host_ts_t [DEPTH-1:0]            fill_ts;

  // ===========================================================================
  // Push ranks
  // ===========================================================================

  // Stamps of one cycle are queued in lane order, and those beyond the room
  // left after this cycle's pop are lost.
  assign pop  = i_pop && count_r != '0;
  assign room = (PTR_W + 1)'(DEPTH) - count_r + (PTR_W + 1)'(pop);

  // The rank of a lane is the number of valid lanes below it. Each entry
  // knows its distance from the write pointer and whether it is free before
  // the stamps arrive, so a stamp only has to match its rank against that
  // distance. A pop frees just the head entry, so it is kept off the compares.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      ts_valid[k] = i_ts[k].valid;
      rank[k]     = '0;
      for (int j = 0; j < k; j++) begin
        rank[k] = rank[k] + (PTR_W + 1)'(i_ts[j].valid);
      end
      take[k] = ts_valid[k] && rank[k] < room;
    end

    for (int e = 0; e < DEPTH; e++) begin
      offset[e]          = PTR_W'(e) - wr_ptr_r;
      free_before_pop[e] = (PTR_W + 1)'(offset[e]) < (PTR_W + 1)'(DEPTH) - count_r;
      free[e]            = free_before_pop[e] || (pop && PTR_W'(e) == rd_ptr_r);
      for (int k = 0; k < LANES; k++) begin
        fill[e][k] = ts_valid[k] && free[e] && rank[k] == (PTR_W + 1)'(offset[e]);
      end
    end

    // At most one lane fills an entry, so the lanes are merged by AND-OR
    for (int e = 0; e < DEPTH; e++) begin
      fill_ts[e] = '0;
      for (int k = 0; k < LANES; k++) begin
        fill_ts[e] = fill_ts[e] | (i_ts[k] & {$bits(host_ts_t){fill[e][k]}});
      end
    end

    // The new count is the old one less the pop plus every stamp offered,
    // capped at the depth
    offered = '0;
    for (int k = 0; k < LANES; k++) begin
      offered = offered + (RANK_W + 1)'(ts_valid[k]);
    end
    kept      = count_r - (PTR_W + 1)'(pop);
    total     = (PTR_W + 2)'(kept) + (PTR_W + 2)'(offered);
    count_nxt = (total > (PTR_W + 2)'(DEPTH)) ? (PTR_W + 1)'(DEPTH) : (PTR_W + 1)'(total);
    taken     = PTR_W'(count_nxt - kept);
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (fill[e] != '0) begin
        entry_r[e] <= fill_ts[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + taken;
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      count_r  <= count_nxt;
    end
  end

  // ===========================================================================
  // Head
  // ===========================================================================

  always_comb begin
    o_head = '0;
    if (count_r != '0) begin
      o_head       = entry_r[rd_ptr_r];
      o_head.valid = 1'b1;
    end
  end

  assign o_count = count_r;
  assign o_lost  = (ts_valid & ~take) != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Occupancy bound
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));

  // Nothing lost while there is room
  a_no_loss_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($countones(
      ts_valid
  ) <= int'(room)) |-> (take == ts_valid));

  // Each entry filled by at most one lane, and every stamp taken fills one
  for (genvar e = 0; e < DEPTH; e++) begin : g_fill_check
    a_fill_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fill[e]));
  end
  a_fill_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(fill) == $countones(take));
  a_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(take) == int'(taken));

  // Pointers agree with the count
  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == (PTR_W + 1)'(DEPTH)) |-> (wr_ptr_r == rd_ptr_r));

`endif

endmodule
