// =============================================================================
// zt_qm_rsv.sv : reserves in force, raised in steps
// =============================================================================

module zt_qm_rsv
  import zt_pkg::*;
  import zt_qm_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  qcfg_t [NUM_QUEUES:0]                i_qcfg,
    input  logic  [NUM_QUEUES:0][ CHARGE_W-1:0] i_charge,
    input  logic                                i_hold,
    input  logic  [  POOL_W-1:0]                i_room,
    output logic  [NUM_QUEUES:0][RESERVE_W-1:0] o_reserve,
    output logic  [  DRAW_W-1:0]                o_step_cells
);

  localparam int NQ = NUM_QUEUES + 1;

  logic [        NQ-1:0][RESERVE_W-1:0] rsv_r;
  logic [    QIDX_W-1:0]                idx_r;

  // ===========================================================================
  // Queue under the pointer
  // ===========================================================================

  logic [QIDX_SLOTS-1:0][RESERVE_W-1:0] written_of;
  logic [QIDX_SLOTS-1:0][RESERVE_W-1:0] force_of;
  logic [QIDX_SLOTS-1:0][ CHARGE_W-1:0] charge_of;

  always_comb begin
    written_of = '0;
    force_of   = '0;
    charge_of  = '0;
    for (int q = 0; q < NQ; q++) begin
      written_of[q] = i_qcfg[q].reserve;
      force_of[q]   = rsv_r[q];
      charge_of[q]  = i_charge[q];
    end
  end

  // ===========================================================================
  // Raise step
  // ===========================================================================

  // A step may use the pool's uncommitted cells and the cells the queue
  // already holds beyond its reserve, since raising the reserve over those
  // takes nothing from the pool. Its pool cost goes into admission's draw
  // history like a decision's draw.
  logic [RESERVE_W-1:0] want;
  logic [ CHARGE_W-1:0] over;
  logic [     POOL_W:0] limit;
  logic [RESERVE_W-1:0] step;
  logic                 take;

  always_comb begin
    want = (written_of[idx_r] > force_of[idx_r]) ? written_of[idx_r] - force_of[idx_r] : '0;
    over = (charge_of[idx_r] > CHARGE_W'(force_of[idx_r])) ?
           charge_of[idx_r] - CHARGE_W'(force_of[idx_r]) : '0;
    limit = (POOL_W + 1)'(i_room) + (POOL_W + 1)'(over);
    step = ((POOL_W + 1)'(want) <= limit) ? want : RESERVE_W'(limit);
    take = !i_hold && (want != '0);
    o_step_cells = '0;
    if (take && (CHARGE_W'(step) > over)) begin
      o_step_cells = DRAW_W'(CHARGE_W'(step) - over);
    end
  end

  // ===========================================================================
  // Reserves in force
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_r <= '0;
      idx_r <= '0;
    end else begin
      // A lower reserve waits while a decision is in stages 1 and 2, which
      // took their draws against the reserve in force and would overdraw the
      // pool if it fell under them.
      for (int q = 0; q < NQ; q++) begin
        if (!i_hold && (i_qcfg[q].reserve < rsv_r[q])) begin
          rsv_r[q] <= i_qcfg[q].reserve;
        end else if (take && (idx_r == QIDX_W'(q))) begin
          rsv_r[q] <= rsv_r[q] + step;
        end
      end

      // Stay on a queue whose step waits for admission, never on a full pool
      if (!(i_hold && (want != '0))) begin
        idx_r <= (int'(idx_r) == NQ - 1) ? '0 : idx_r + QIDX_W'(1);
      end
    end
  end

  assign o_reserve = rsv_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar q = 0; q < NQ; q++) begin : g_queue
    a_force_le_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        i_rst_n
    ) && !$past(
        i_hold
    )) |-> (rsv_r[q] <= $past(
        i_qcfg[q].reserve
    )));
  end

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |=> $stable(rsv_r));

  a_step_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) POOL_W'(o_step_cells) <= i_room);
`endif

endmodule
