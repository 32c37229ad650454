// =============================================================================
// zt_qm_store.sv : ingress writer's store of spare cells
// =============================================================================

module zt_qm_store
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int PORT    = 0,
    parameter int SPARES  = zt_qm_pkg::STORE_CELLS,
    parameter int RETURNS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Refill from the free list
    output logic              o_alloc_req,
    output logic              o_alloc_pair,
    input  logic              i_alloc_gnt,
    input  logic [CELL_W-1:0] i_alloc_id,
    input  logic [CELL_W-1:0] i_alloc_id2,
    input  logic              i_alloc_two,

    // Cells that left the partition this cycle
    input  logic [STORE_W-1:0] i_owe,
    output logic [STORE_W-1:0] o_owed,

    // First spare, as registered and after this cycle's refill
    output logic              o_spare_ok,
    output logic [CELL_W-1:0] o_spare_id,
    output logic              o_head_ok,
    output logic [CELL_W-1:0] o_head_id,
    input  logic              i_take,

    // Cells given back, placed in this order
    input logic [RETURNS-1:0]             i_ret_valid,
    input logic [RETURNS-1:0][CELL_W-1:0] i_ret_id,

    output logic [STORE_W-1:0] o_spares
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic [ SPARES-1:0][CELL_W-1:0] spare_r;
  logic [ SPARES-1:0]             spare_ok_r;
  logic [STORE_W-1:0]             owed_r;

  logic [ SPARES-1:0][CELL_W-1:0] fill_id;
  logic [ SPARES-1:0]             fill_ok;
  logic [ SPARES-1:0][CELL_W-1:0] spare_nxt;
  logic [ SPARES-1:0]             spare_ok_nxt;
  logic [STORE_W-1:0]             owed_nxt;
  logic                           two;

  // The store is refilled only for cells that have left it. Spares are taken
  // from index 0 and refilled at the first missing place.
  assign o_alloc_req  = (owed_r != '0);
  assign o_alloc_pair = (owed_r > STORE_W'(1));
  assign o_owed       = owed_r;
  assign o_spare_ok   = spare_ok_r[0];
  assign o_spare_id   = spare_r[0];
  assign o_head_ok    = fill_ok[0];
  assign o_head_id    = fill_id[0];
  assign o_spares     = STORE_W'($countones(spare_ok_r));

  assign two          = i_alloc_two && o_alloc_pair;

  // ===========================================================================
  // Refill, take and return
  // ===========================================================================

  typedef struct packed {
    logic [SPARES-1:0]             ok;
    logic [SPARES-1:0][CELL_W-1:0] id;
  } store_t;

  // One cell back into the first missing spare
  function automatic store_t store_back(input store_t store, input logic [CELL_W-1:0] id);
    store_t next;
    logic   done;
    next = store;
    done = 1'b0;
    for (int k = 0; k < SPARES; k++) begin
      if (!store.ok[k] && !done) begin
        done       = 1'b1;
        next.id[k] = id;
        next.ok[k] = 1'b1;
      end
    end
    return next;
  endfunction

  // Refill, first missing spare first
  always_comb begin
    logic filled;
    fill_id = spare_r;
    fill_ok = spare_ok_r;
    filled  = 1'b0;
    for (int k = 0; k < SPARES; k++) begin
      if (i_alloc_gnt && !spare_ok_r[k] && !filled) begin
        filled     = 1'b1;
        fill_id[k] = i_alloc_id;
        fill_ok[k] = 1'b1;
        if (two && (k + 1 < SPARES)) begin
          fill_id[k+1] = i_alloc_id2;
          fill_ok[k+1] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    spare_nxt    = fill_id;
    spare_ok_nxt = fill_ok;
    if (i_take) begin
      spare_nxt    = spare_nxt >> CELL_W;
      spare_ok_nxt = spare_ok_nxt >> 1;
    end
    for (int r = 0; r < RETURNS; r++) begin
      if (i_ret_valid[r]) begin
        {spare_ok_nxt, spare_nxt} = store_back({spare_ok_nxt, spare_nxt}, i_ret_id[r]);
      end
    end

    owed_nxt = owed_r + i_owe;
    if (i_alloc_gnt) begin
      owed_nxt = owed_nxt - (two ? STORE_W'(2) : STORE_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SPARES; k++) begin
        spare_r[k] <= CELL_W'(SPARES * PORT + k);
      end
      spare_ok_r <= '1;
      owed_r     <= '0;
    end else begin
      spare_r    <= spare_nxt;
      spare_ok_r <= spare_ok_nxt;
      owed_r     <= owed_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Spares are used and refilled in order
  a_spares_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (spare_ok_r & (spare_ok_r + 1'b1)) == '0);

  // Two cells at once only where two are missing
  a_pair_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_gnt && two) |-> !spare_ok_r[SPARES-2] && !spare_ok_r[SPARES-1]);

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> fill_ok[0]);

  // A returned cell always finds a free place
  a_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'($countones(
      fill_ok
  )) - int'(i_take) + int'($countones(
      i_ret_valid
  )) <= SPARES);

  a_grant_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_gnt |-> o_alloc_req);
`endif

endmodule
