// =============================================================================
// tb_formal.sv : random simulation of the formal property harnesses
// =============================================================================

module tb_formal;

  timeunit 1ps; timeprecision 1ps;

  localparam int CYCLES = 200_000;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  // Every half period is drawn anew between 4.5 and 8 ns, so the phase and
  // the ratio of the clocks wander within the factor of two the proof allows
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;

  always #($urandom_range(4500, 8000)) wr_clk = ~wr_clk;
  always #($urandom_range(4500, 8000)) rd_clk = ~rd_clk;

  // ===========================================================================
  // Harnesses
  // ===========================================================================

  logic       wr_rst_n = 1'b0;
  logic       rd_rst_n = 1'b0;
  logic       wr_en = 1'b0;
  logic       rd_en = 1'b0;
  logic       rr_rst_n = 1'b0;
  logic [8:0] rr_req = '0;
  logic [8:0] rr_urgent = '0;
  logic       rr_take = 1'b0;

  zt_cdc_fifo_fv u_fifo (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_en   (wr_en),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .i_rd_en   (rd_en)
  );

  zt_fdb_rr_fv u_rr (
      .i_clk   (wr_clk),
      .i_rst_n (rr_rst_n),
      .i_req   (rr_req),
      .i_urgent(rr_urgent),
      .i_take  (rr_take)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Either side is reset alone now and then, for 4 to 11 of its own cycles.
  // A side is also reset often in the cycles just after its last restart
  // ended, while the previous acknowledge may still be in flight.
  int wr_reset_left = 0;
  int rd_reset_left = 0;
  int wr_since_busy = 0;
  int rd_since_busy = 0;
  bit wr_start;
  bit rd_start;

  always @(posedge wr_clk) begin
    wr_en         <= ($urandom_range(0, 3) != 0);
    wr_since_busy <= u_fifo.wr_busy ? 0 : wr_since_busy + 1;
    wr_start = ($urandom_range(0, 999) == 0) || (wr_since_busy < 8 && $urandom_range(0, 15) == 0);
    if (wr_reset_left > 0) begin
      wr_reset_left <= wr_reset_left - 1;
      wr_rst_n      <= 1'b0;
    end else if (wr_rst_n && wr_start) begin
      wr_reset_left <= $urandom_range(3, 10);
      wr_rst_n      <= 1'b0;
    end else begin
      wr_rst_n <= 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    rd_en         <= ($urandom_range(0, 3) != 0);
    rd_since_busy <= u_fifo.rd_busy ? 0 : rd_since_busy + 1;
    rd_start = ($urandom_range(0, 999) == 0) || (rd_since_busy < 8 && $urandom_range(0, 15) == 0);
    if (rd_reset_left > 0) begin
      rd_reset_left <= rd_reset_left - 1;
      rd_rst_n      <= 1'b0;
    end else if (rd_rst_n && rd_start) begin
      rd_reset_left <= $urandom_range(3, 10);
      rd_rst_n      <= 1'b0;
    end else begin
      rd_rst_n <= 1'b1;
    end
  end

  always @(posedge wr_clk) begin
    rr_req    <= 9'($urandom());
    rr_urgent <= ($urandom_range(0, 3) == 0) ? 9'($urandom()) : '0;
    rr_take   <= ($urandom_range(0, 4) != 0);
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  longint pops = 0;
  int     wr_resets = 0;
  int     rd_resets = 0;

  always @(posedge rd_clk) begin
    if (u_fifo.rd_pop) begin
      pops <= pops + 1;
    end
  end

  always @(negedge wr_rst_n) wr_resets++;
  always @(negedge rd_rst_n) rd_resets++;

  // No unknown handshake state once power-up is over
  logic [13:0] handshake;
  bit          powered_up = 1'b0;

  assign handshake = {
    u_fifo.u_fifo.wr_pend_r,
    u_fifo.u_fifo.wr_req_r,
    u_fifo.u_fifo.wr_ack_r,
    u_fifo.u_fifo.rd_pend_r,
    u_fifo.u_fifo.rd_req_r,
    u_fifo.u_fifo.rd_ack_r,
    u_fifo.u_fifo.wr_drain_r,
    u_fifo.u_fifo.rd_drain_r
  };

  always @(posedge wr_clk) begin
    if (powered_up && $isunknown(handshake)) begin
      $error("unknown handshake state %b", handshake);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    // Power-up: both resets overlap long enough for each side's flags
    wr_reset_left = 12;
    rd_reset_left = 12;
    repeat (4) @(posedge wr_clk);
    rr_rst_n <= 1'b1;
    repeat (40) @(posedge wr_clk);
    powered_up = 1'b1;
    repeat (CYCLES) @(posedge wr_clk);

    if (pops < CYCLES / 4) begin
      $error("only %0d words passed the FIFO", pops);
      $display("SUMMARY formal harnesses seed %0d cycles %0d words %0d resets %0d/%0d : FAIL",
               seed, CYCLES, pops, wr_resets, rd_resets);
      $fatal(1);
    end
    $display("SUMMARY formal harnesses seed %0d cycles %0d words %0d resets %0d/%0d : PASS", seed,
             CYCLES, pops, wr_resets, rd_resets);
    $finish;
  end

endmodule
