// =============================================================================
// zt_tod_counter.sv : seconds and nanoseconds counter with carry select
// =============================================================================

module zt_tod_counter
  import zt_pkg::*;
#(
  parameter int CANDIDATES = 2
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,

  // Increment candidates, each already minus k seconds
  input  logic [CANDIDATES-1:0][63:0]  i_inc,
  input  logic [CANDIDATES-1:0][SEC_W-1:0] i_sec_inc,

  // Load
  input  logic                         i_load,
  input  logic [SEC_W-1:0]             i_load_sec,
  input  logic [NS_W-1:0]              i_load_ns,

  output tod_t                         o_count,
  output logic                         o_rollover
);

  // ===========================================================================
  // Candidates
  // ===========================================================================

  localparam int NF_W = NS_W + FRAC_W;

  tod_t                                count_r;
  tod_t                                count_nxt;
  logic                                rollover_r;
  logic                                rollover_nxt;
  logic [CANDIDATES-1:0][63:0]         sum;
  logic [CANDIDATES-1:0][SEC_W-1:0]    sec_sum;
  logic [CANDIDATES-1:0]               fits;

  // Every candidate is a plain two-operand add from registers, and the
  // seconds adders run beside the fraction adders, so only the final select
  // waits for a carry.
  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      sum[k]     = {{(64 - NF_W) {1'b0}}, count_r.ns, count_r.frac} + i_inc[k];
      sec_sum[k] = count_r.sec + i_sec_inc[k];
      fits[k]    = !sum[k][63];
    end
  end

  // ===========================================================================
  // Select
  // ===========================================================================

  always_comb begin
    count_nxt.sec  = sec_sum[0];
    count_nxt.ns   = sum[0][NF_W-1:FRAC_W];
    count_nxt.frac = sum[0][FRAC_W-1:0];
    rollover_nxt   = 1'b0;
    for (int k = 1; k < CANDIDATES; k++) begin
      if (fits[k]) begin
        count_nxt.sec  = sec_sum[k];
        count_nxt.ns   = sum[k][NF_W-1:FRAC_W];
        count_nxt.frac = sum[k][FRAC_W-1:0];
        rollover_nxt   = 1'b1;
      end
    end

    if (i_load) begin
      count_nxt.sec  = i_load_sec;
      count_nxt.ns   = i_load_ns;
      count_nxt.frac = '0;
      rollover_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      rollover_r <= 1'b0;
    end else begin
      count_r    <= count_nxt;
      rollover_r <= rollover_nxt;
    end
  end

  assign o_count    = count_r;
  assign o_rollover = rollover_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r.ns < NS_W'(NS_PER_SEC))
  else $error("counter nanoseconds out of range");

  a_first_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load || fits[0])
  else $error("counter increment is negative");
`endif

endmodule
