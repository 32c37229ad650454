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
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [NUM_QUEUES:0][RESERVE_W-1:0] i_reserve,
    input  logic        [NUM_QUEUES:0][ CHARGE_W-1:0] i_charge,
    output logic signed [  POOL_W-1:0]                o_avail
);

  localparam int NQ = NUM_QUEUES + 1;
  localparam int GROUP = 4;
  localparam int GROUPS = (NQ + GROUP - 1) / GROUP;
  localparam int GROUPS2 = (GROUPS + GROUP - 1) / GROUP;

  // ===========================================================================
  // Free count
  // ===========================================================================

  // Each queue takes the larger of its charge and its reserve in force from
  // the pool. The 65 amounts are summed by a three-stage tree of four-input
  // adders, so a commit or a raise step reaches avail_r six cycles later.
  // Admission takes off the draws of those six cycles, and no others, so that
  // no draw is counted twice.
  logic        [ GROUPS-1:0][SUM_W-1:0] use_grp_r;
  logic        [GROUPS2-1:0][SUM_W-1:0] use_grp2_r;
  logic        [  SUM_W-1:0]            use_sum_r;
  logic signed [ POOL_W+1:0]            base_r;
  logic signed [ POOL_W-1:0]            avail_r;

  function automatic logic [SUM_W-1:0] sum4(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                            input logic [SUM_W-1:0] c, input logic [SUM_W-1:0] d);
    return (a + b) + (c + d);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_grp_r  <= '0;
      use_grp2_r <= '0;
      use_sum_r  <= '0;
      base_r     <= '0;
      avail_r    <= '0;
    end else begin
      logic [3:0][SUM_W-1:0] part;

      for (int g = 0; g < GROUPS; g++) begin
        part = '0;
        for (int i = 0; i < GROUP; i++) begin
          if (g * GROUP + i < NQ) begin
            if (i_charge[g*GROUP+i] > CHARGE_W'(i_reserve[g*GROUP+i])) begin
              part[i] = SUM_W'(i_charge[g*GROUP+i]);
            end else begin
              part[i] = SUM_W'(i_reserve[g*GROUP+i]);
            end
          end
        end
        use_grp_r[g] <= sum4(part[0], part[1], part[2], part[3]);
      end
      for (int g = 0; g < GROUPS2; g++) begin
        part = '0;
        for (int i = 0; i < GROUP; i++) begin
          if (g * GROUP + i < GROUPS) begin
            part[i] = use_grp_r[g*GROUP+i];
          end
        end
        use_grp2_r[g] <= sum4(part[0], part[1], part[2], part[3]);
      end
      part = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (i < GROUPS2) begin
          part[i] = use_grp2_r[i];
        end
      end
      use_sum_r <= sum4(
          part[0], part[1], part[2], part[3]
      ) + ((GROUPS2 > GROUP) ? use_grp2_r[GROUPS2-1] : '0);

      base_r <= (POOL_W + 2)'(NUM_CELLS - PRE_CELLS) - (POOL_W + 2)'(use_sum_r);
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
