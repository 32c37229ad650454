// =============================================================================
// zt_corr_phy.sv : rate terms of the PHY latencies
// =============================================================================

module zt_corr_phy
  import zt_pkg::*;
  import zt_corr_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // Only the PHY latencies of the MAC ports are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  port_cfg_t [NUM_BPORTS-1:0] i_port_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [EPS_W-1:0]           i_eps,

  output phy_term_t [NUM_PORTS-1:0]  o_rx_term,
  output phy_term_t [NUM_PORTS-1:0]  o_tx_term
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int PORT_SEL_W = $clog2(NUM_PORTS);
  localparam int TERM_SEL_W = PORT_SEL_W + 1;
  localparam int TERMS = 2 * NUM_PORTS;
  localparam int MUL_STAGES = 2;
  localparam int REFRESH = TERMS + MUL_STAGES;

  // ===========================================================================
  // Operands, one term per cycle in turn
  // ===========================================================================

  logic [TERM_SEL_W-1:0]   index_r;
  logic [PORT_SEL_W-1:0]   port;
  logic [PHY_LAT_W-1:0]    lat;
  logic [TERM_SEL_W-1:0]   op_index_r;
  logic [PHY_LAT_W-1:0]    op_lat_r;
  logic signed [EPS_W-1:0] op_eps_r;

  assign port = index_r[PORT_SEL_W-1:0];
  assign lat  = index_r[PORT_SEL_W] ? i_port_cfg[port].tx_phy_lat : i_port_cfg[port].rx_phy_lat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r    <= '0;
      op_index_r <= '0;
      op_lat_r   <= '0;
      op_eps_r   <= '0;
    end else begin
      index_r    <= index_r + 1'b1;
      op_index_r <= index_r;
      op_lat_r   <= lat;
      op_eps_r   <= signed'(i_eps);
    end
  end

  // ===========================================================================
  // Product
  // ===========================================================================

  // The low product bits are dropped, which rounds toward minus infinity as
  // RR_ACC does
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PHY_PROD_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TERM_SEL_W-1:0]        prod_index_r;
  phy_term_t                    prod_term_r;

  assign product = PHY_PROD_W'(signed'({1'b0, op_lat_r})) * PHY_PROD_W'(op_eps_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_index_r <= '0;
      prod_term_r  <= '0;
    end else begin
      prod_index_r <= op_index_r;
      prod_term_r  <= product[PHY_PROD_W-1:PHY_SHIFT];
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  phy_term_t [NUM_PORTS-1:0] rx_term_r;
  phy_term_t [NUM_PORTS-1:0] tx_term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_term_r <= '0;
      tx_term_r <= '0;
    end else if (prod_index_r[PORT_SEL_W]) begin
      tx_term_r[prod_index_r[PORT_SEL_W-1:0]] <= prod_term_r;
    end else begin
      rx_term_r[prod_index_r[PORT_SEL_W-1:0]] <= prod_term_r;
    end
  end

  assign o_rx_term = rx_term_r;
  assign o_tx_term = tx_term_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (TERMS == 1 << TERM_SEL_W)
    else $error("term index does not wrap at the last term");
    assert ($bits(i_port_cfg[0].rx_phy_lat) == PHY_LAT_W &&
            $bits(i_port_cfg[0].tx_phy_lat) == PHY_LAT_W)
    else $error("PHY latency and multiplier widths differ");
  end

  // Every term is exact once its latency and RR_EPS have held for a round
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_rx_term :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ($stable(i_eps) && $stable(i_port_cfg[p].rx_phy_lat)) [*REFRESH] |->
        o_rx_term[p] == phy_term_t'((PHY_PROD_W'(signed'({1'b0, i_port_cfg[p].rx_phy_lat})) *
                                     PHY_PROD_W'(signed'(i_eps))) >>> PHY_SHIFT))
    else $error("receive term of port %0d is stale", p);

    a_tx_term :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ($stable(i_eps) && $stable(i_port_cfg[p].tx_phy_lat)) [*REFRESH] |->
        o_tx_term[p] == phy_term_t'((PHY_PROD_W'(signed'({1'b0, i_port_cfg[p].tx_phy_lat})) *
                                     PHY_PROD_W'(signed'(i_eps))) >>> PHY_SHIFT))
    else $error("transmit term of port %0d is stale", p);
  end
`endif

endmodule
