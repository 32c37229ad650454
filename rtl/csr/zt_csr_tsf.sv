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

  host_ts_t [ DEPTH-1:0]            entry_r;
  logic     [ PTR_W-1:0]            wr_ptr_r;
  logic     [ PTR_W-1:0]            rd_ptr_r;
  logic     [   PTR_W:0]            count_r;
  logic     [   PTR_W:0]            count_nxt;
  logic                             pop;
  logic     [   PTR_W:0]            room;
  logic     [ LANES-1:0]            ts_valid;
  logic     [ LANES-1:0]            take;
  logic     [RANK_W-1:0]            taken;
  logic     [ LANES-1:0][PTR_W-1:0] slot;

  // ===========================================================================
  // Push ranks
  // ===========================================================================

  // Stamps of one cycle are queued in lane order, and those beyond the room
  // left after this cycle's pop are lost.
  assign pop  = i_pop && count_r != '0;
  assign room = (PTR_W + 1)'(DEPTH) - count_r + (PTR_W + 1)'(pop);

  always_comb begin
    logic [RANK_W-1:0] running;

    running = '0;
    taken   = '0;
    for (int k = 0; k < LANES; k++) begin
      ts_valid[k] = i_ts[k].valid;
      take[k] = i_ts[k].valid && ((PTR_W + 1)'(running) < room);
      slot[k] = wr_ptr_r + PTR_W'(running);
      if (i_ts[k].valid) begin
        running = running + RANK_W'(1);
      end
      if (take[k]) begin
        taken = taken + RANK_W'(1);
      end
    end
    count_nxt = count_r - (PTR_W + 1)'(pop) + (PTR_W + 1)'(taken);
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int k = 0; k < LANES; k++) begin
        if (take[k] && slot[k] == PTR_W'(e)) begin
          entry_r[e] <= i_ts[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(taken);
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

  // Pointers agree with the count
  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == (PTR_W + 1)'(DEPTH)) |-> (wr_ptr_r == rd_ptr_r));

`endif

endmodule
