// =============================================================================
// zt_tb_link.sv : one direction of a delayed GMII link
// =============================================================================

module zt_tb_link
  import zt_tb_pkg::*;
#(
  parameter realtime DELAY_PS = 95000.0
) (
  input  logic        i_clk,
  input  logic [15:0] i_tx_data,
  input  logic [1:0]  i_tx_en,
  input  logic [1:0]  i_tx_er,
  output logic        o_rx_clk,
  output logic [15:0] o_rx_data,
  output logic [1:0]  o_rx_dv,
  output logic [1:0]  o_rx_er
);

  timeunit 1ps;
  timeprecision 1fs;

  // Data arrive DELAY_PS after their launching edge and the clock half a
  // period later, so the receiving edge is mid-beat.
  localparam realtime CLOCK_DELAY_PS = DELAY_PS + CYCLE_PS / 2.0;

  // ===========================================================================
  // Changes queued with their arrival times
  // ===========================================================================

  // Each change is replayed by one process from a queue. A delayed assignment
  // per change (x <= #DELAY_PS y) is not used, because Verilator keeps one
  // value per statement, so an assignment still pending when the statement
  // runs again takes the newer value and the first beats of a frame are lost.
  realtime     clock_due [$];
  logic        clock_value [$];
  realtime     beat_due [$];
  logic [19:0] beat_value [$];

  always @(i_clk) begin
    clock_due.push_back($realtime + CLOCK_DELAY_PS);
    clock_value.push_back(i_clk);
  end

  always @(i_tx_data or i_tx_en or i_tx_er) begin
    beat_due.push_back($realtime + DELAY_PS);
    beat_value.push_back({i_tx_er, i_tx_en, i_tx_data});
  end

  // ===========================================================================
  // Replay
  // ===========================================================================

  initial begin
    o_rx_clk = 1'b0;
    forever begin
      wait (clock_due.size() != 0);
      if (clock_due[0] > $realtime)
        #(clock_due[0] - $realtime);
      o_rx_clk = clock_value.pop_front();
      void'(clock_due.pop_front());
    end
  end

  initial begin
    {o_rx_er, o_rx_dv, o_rx_data} = '0;
    forever begin
      wait (beat_due.size() != 0);
      if (beat_due[0] > $realtime)
        #(beat_due[0] - $realtime);
      {o_rx_er, o_rx_dv, o_rx_data} = beat_value.pop_front();
      void'(beat_due.pop_front());
    end
  end

endmodule
