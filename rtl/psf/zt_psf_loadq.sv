// =============================================================================
// zt_psf_loadq.sv : order of the meter fetches of loading slots
// =============================================================================

module zt_psf_loadq
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slots whose filter read returned, and copies still waiting for a fetch
    input logic [NUM_SLOTS-1:0] i_target,
    input logic [NUM_SLOTS-1:0] i_target_en,
    input logic [   COPIES-1:0] i_waiting,

    // Oldest load that still waits, and its fetch
    input  logic              i_take,
    output logic              o_wants,
    output logic [COPY_W-1:0] o_head
);

  // Loads leave in the order of their targets, at most one a cycle, so that
  // a load waits only for the loads ahead of it. A target joins the queue
  // unless it leaves at once. Entries whose copies no longer wait for a
  // fetch, such as the copy of a runt's slot given up at its end, are passed
  // over in the same cycle, so that they delay no later load.
  localparam int DEPTH = 8;
  localparam int ADDR_W = $clog2(DEPTH);

  logic [ DEPTH-1:0][COPY_W-1:0] queue_r;
  logic [ADDR_W-1:0]             rd_r;
  logic [ADDR_W-1:0]             wr_r;
  logic [  ADDR_W:0]             count_r;
  logic                          target_any;
  logic [COPY_W-1:0]             target_idx;
  logic [ DEPTH-1:0]             entry_live;
  logic [  ADDR_W:0]             dead_ahead;
  logic                          queued_live;
  logic                          push;
  logic [  ADDR_W:0]             pop;

  always_comb begin
    target_any = 1'b0;
    target_idx = '0;
    for (int c = 0; c < NUM_SLOTS; c++) begin
      if (i_target[c] && i_target_en[c]) begin
        target_any = 1'b1;
        target_idx = COPY_W'(c);
      end
    end

    // First queued entry whose copy still waits
    queued_live = 1'b0;
    dead_ahead  = count_r;
    o_head      = target_idx;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      logic [ADDR_W-1:0] at;
      at            = rd_r + ADDR_W'(k);
      entry_live[k] = 1'b0;
      for (int c = 0; c < COPIES; c++) begin
        if (queue_r[at] == COPY_W'(c)) begin
          entry_live[k] = ((ADDR_W + 1)'(k) < count_r) && i_waiting[c];
        end
      end
      if (entry_live[k]) begin
        queued_live = 1'b1;
        dead_ahead  = (ADDR_W + 1)'(k);
        o_head      = queue_r[at];
      end
    end

    o_wants = 1'b0;
    for (int c = 0; c < COPIES; c++) begin
      if (o_head == COPY_W'(c)) begin
        o_wants = (queued_live || target_any) && i_waiting[c];
      end
    end
  end

  assign pop  = dead_ahead + (ADDR_W + 1)'(queued_live && i_take);
  assign push = target_any && !(!queued_live && i_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      rd_r    <= '0;
      wr_r    <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        queue_r[wr_r] <= target_idx;
        wr_r          <= wr_r + ADDR_W'(1);
      end
      rd_r    <= rd_r + ADDR_W'(pop);
      count_r <= count_r + (ADDR_W + 1)'(push) - pop;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_loadq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> (count_r < (ADDR_W + 1)'(DEPTH)) || (pop != '0));

  a_take_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_wants);

  a_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_target & i_target_en));
`endif

endmodule
