// =============================================================================
// zt_qm_pool.sv : free count of the shared pool
// =============================================================================

module zt_qm_pool
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int NUM_CELLS = zt_pkg::NUM_CELLS,
    parameter int PRE_CELLS = zt_qm_pkg::PRE_CELLS
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  qcfg_t       [NUM_QUEUES:0]               i_qcfg,
    input  logic        [NUM_QUEUES:0][CHARGE_W-1:0] i_charge,
    output logic signed [  POOL_W-1:0]               o_avail
);

  localparam int NQ = NUM_QUEUES + 1;
  localparam int GROUP = 4;
  localparam int GROUPS = (NQ + GROUP - 1) / GROUP;
  localparam int GROUPS2 = (GROUPS + GROUP - 1) / GROUP;

  // ===========================================================================
  // Free count
  // ===========================================================================

  // Reserves change only by software, so their sum is refreshed one queue per
  // cycle instead of through a 65-input adder. The cells drawn from the pool
  // are summed by a three-stage tree of four-input adders, so a commit reaches
  // avail_r six cycles later. Admission takes off the draws of those six
  // cycles, and no others, so that no draw is counted twice.
  logic        [ QIDX_W-1:0]            rsv_idx_r;
  logic        [  SUM_W-1:0]            rsv_acc_r;
  logic        [  SUM_W-1:0]            rsv_sum_r;
  logic        [ GROUPS-1:0][SUM_W-1:0] over_grp_r;
  logic        [GROUPS2-1:0][SUM_W-1:0] over_grp2_r;
  logic        [  SUM_W-1:0]            over_sum_r;
  logic signed [ POOL_W+1:0]            base_r;
  logic signed [ POOL_W-1:0]            avail_r;

  // Reserves by queue index, the indices past the last queue at 0
  logic [QIDX_SLOTS-1:0][SUM_W-1:0] reserve_of;

  always_comb begin
    reserve_of = '0;
    for (int q = 0; q < NQ; q++) begin
      reserve_of[q] = SUM_W'(i_qcfg[q].reserve);
    end
  end

  function automatic logic [SUM_W-1:0] sum4(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                            input logic [SUM_W-1:0] c, input logic [SUM_W-1:0] d);
    return (a + b) + (c + d);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_idx_r   <= '0;
      rsv_acc_r   <= '0;
      rsv_sum_r   <= '0;
      over_grp_r  <= '0;
      over_grp2_r <= '0;
      over_sum_r  <= '0;
      base_r      <= '0;
      avail_r     <= '0;
    end else begin
      logic [3:0][SUM_W-1:0] part;

      if (int'(rsv_idx_r) == NQ - 1) begin
        rsv_idx_r <= '0;
        rsv_acc_r <= '0;
        rsv_sum_r <= rsv_acc_r + reserve_of[rsv_idx_r];
      end else begin
        rsv_idx_r <= rsv_idx_r + QIDX_W'(1);
        rsv_acc_r <= rsv_acc_r + reserve_of[rsv_idx_r];
      end

      for (int g = 0; g < GROUPS; g++) begin
        part = '0;
        for (int i = 0; i < GROUP; i++) begin
          if (g * GROUP + i < NQ) begin
            if (i_charge[g*GROUP+i] > CHARGE_W'(i_qcfg[g*GROUP+i].reserve)) begin
              part[i] = SUM_W'(i_charge[g*GROUP+i] - CHARGE_W'(i_qcfg[g*GROUP+i].reserve));
            end
          end
        end
        over_grp_r[g] <= sum4(part[0], part[1], part[2], part[3]);
      end
      for (int g = 0; g < GROUPS2; g++) begin
        part = '0;
        for (int i = 0; i < GROUP; i++) begin
          if (g * GROUP + i < GROUPS) begin
            part[i] = over_grp_r[g*GROUP+i];
          end
        end
        over_grp2_r[g] <= sum4(part[0], part[1], part[2], part[3]);
      end
      part = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (i < GROUPS2) begin
          part[i] = over_grp2_r[i];
        end
      end
      over_sum_r <= sum4(
          part[0], part[1], part[2], part[3]
      ) + ((GROUPS2 > GROUP) ? over_grp2_r[GROUPS2-1] : '0);

      base_r  <= (POOL_W+2)'(NUM_CELLS - PRE_CELLS) - (POOL_W+2)'(rsv_sum_r) -
                 (POOL_W+2)'(over_sum_r);
      avail_r <= (base_r < 0) ? '0 : POOL_W'(base_r);
    end
  end

  assign o_avail = avail_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_avail_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (avail_r >= 0) && (avail_r <= POOL_W'(NUM_CELLS - PRE_CELLS)));
`endif

endmodule
