// =============================================================================
// zt_qm_late.sv : ingress writer's ended frames awaiting their decision
// =============================================================================

module zt_qm_late
  import zt_pkg::*;
  import zt_qm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decision, and whether it is for the frame being stored
    input  logic                                   i_note_v,
    input  logic [         CELL_W-1:0]             i_note_id,
    input  logic                                   i_note_cur,
    output logic                                   o_hit,
    output logic [         CELL_W-1:0]             o_hit_id,
    output logic [        NCELL_W-1:0]             o_hit_cells,
    output logic [UNDECIDED_CELLS-1:0][CELL_W-1:0] o_hit_ids,

    // Frame that ends before its decision
    input logic                                   i_put,
    input logic [         CELL_W-1:0]             i_put_id,
    input logic [        NCELL_W-1:0]             i_put_cells,
    input logic [UNDECIDED_CELLS-1:0][CELL_W-1:0] i_put_ids,

    output logic               o_open,
    output logic [STORE_W-1:0] o_cells
);

  localparam int UNDEC = UNDECIDED_CELLS;

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic [OLD_SLOTS-1:0]                          v_r;
  logic [OLD_SLOTS-1:0][ CELL_W-1:0]             id_r;
  logic [OLD_SLOTS-1:0][NCELL_W-1:0]             cells_r;
  logic [OLD_SLOTS-1:0][  UNDEC-1:0][CELL_W-1:0] ids_r;

  logic [OLD_SLOTS-1:0]                          hit;
  logic [OLD_SLOTS-1:0]                          open;
  logic [    OLD_W-1:0]                          at;
  logic [    OLD_W-1:0]                          put;

  assign o_hit       = i_note_v && !i_note_cur && (hit != '0);
  assign o_hit_id    = id_r[at];
  assign o_hit_cells = cells_r[at];
  assign o_hit_ids   = ids_r[at];
  assign o_open      = (open != '0);

  // Frames found by id. A slot freed by a decision can take a new frame in
  // the same cycle.
  always_comb begin
    at  = '0;
    put = '0;
    for (int k = 0; k < OLD_SLOTS; k++) begin
      hit[k] = v_r[k] && (id_r[k] == i_note_id);
    end
    for (int k = OLD_SLOTS - 1; k >= 0; k--) begin
      if (hit[k]) begin
        at = OLD_W'(k);
      end
    end
    open = ~v_r | (o_hit ? hit : '0);
    for (int k = OLD_SLOTS - 1; k >= 0; k--) begin
      if (open[k]) begin
        put = OLD_W'(k);
      end
    end
  end

  always_comb begin
    o_cells = '0;
    for (int k = 0; k < OLD_SLOTS; k++) begin
      if (v_r[k]) begin
        o_cells = o_cells + STORE_W'(cells_r[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_r     <= '0;
      id_r    <= '0;
      cells_r <= '0;
      ids_r   <= '0;
    end else begin
      logic [OLD_SLOTS-1:0] v;
      v = v_r;
      if (o_hit) begin
        v[at] = 1'b0;
      end
      if (i_put) begin
        v[put] = 1'b1;
        id_r[put]    <= i_put_id;
        cells_r[put] <= i_put_cells;
        ids_r[put]   <= i_put_ids;
      end
      v_r <= v;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A decision matches at most one waiting frame
  a_old_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(hit) <= 1);

  a_put_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_put |-> o_open);
`endif

endmodule
