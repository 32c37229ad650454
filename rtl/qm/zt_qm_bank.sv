// =============================================================================
// zt_qm_bank.sv : one cell buffer bank with oldest-first arbiter
// =============================================================================

// Wait bound. Every requester holds at most one request at a time, and holds it
// until it is granted. A request R at this bank is served after the requests
// that were already waiting when it arrived (at most NUM_REQ - 1 = 17, one per
// other requester) and after first reads that arrived later and passed it. A
// first read passes only while no request here has waited AGE_LIMIT cycles, so
// passing stops once R itself has waited AGE_LIMIT cycles. The bank serves one
// request in every cycle in which any is waiting, so R waits at most
// AGE_LIMIT + 17 = 23 cycles. The bound holds for any traffic, including nine
// writers in lock step on one bank and a broadcast read by every reader at once,
// and it is below the 32-cycle lag of a cut-through reader. The bound is per
// access. That three staged words are enough for a writer, which completes a
// word every 8 cycles, does not follow from it alone and is checked by an
// assertion in the writer.

module zt_qm_bank
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int BANK = 0
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  bank_req_t [   NUM_REQ-1:0]             i_req,
    input  logic      [NUM_BPORTS-1:0][WORD_W-1:0] i_wdata,
    output logic      [   NUM_REQ-1:0]             o_gnt,
    output logic      [    WORD_W-1:0]             o_rdata
);

  // ===========================================================================
  // Requests at this bank
  // ===========================================================================

  logic [NUM_REQ-1:0]              req;
  logic [NUM_REQ-1:0]              first;
  logic [NUM_REQ-1:0]              waiting_r;
  logic [NUM_REQ-1:0]              arrive;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] older_r;
  logic [NUM_REQ-1:0][ WAIT_W-1:0] wait_r;
  logic [NUM_REQ-1:0]              aged;
  logic                            pass_ok;
  logic [NUM_REQ-1:0]              cand;
  logic [NUM_REQ-1:0]              gnt;

  always_comb begin
    for (int i = 0; i < NUM_REQ; i++) begin
      req[i]    = i_req[i].valid && (i_req[i].bank == BANK_W'(BANK));
      first[i]  = req[i] && i_req[i].first;
      arrive[i] = req[i] && !waiting_r[i];
      aged[i]   = waiting_r[i] && (wait_r[i] >= WAIT_W'(AGE_LIMIT));
    end
  end

  // ===========================================================================
  // Grant
  // ===========================================================================

  // A request that arrives this cycle is younger than every waiting one and,
  // among arrivals, the lower index counts as older.
  function automatic logic is_older(input int a, input int b, input logic [NUM_REQ-1:0] wait_v,
                                    input logic [NUM_REQ-1:0][NUM_REQ-1:0] older);
    if (wait_v[a] && wait_v[b]) begin
      return older[a][b];
    end else if (wait_v[a]) begin
      return 1'b1;
    end else if (wait_v[b]) begin
      return 1'b0;
    end else begin
      return a < b;
    end
  endfunction

  always_comb begin
    pass_ok = ~|aged;
    cand    = (pass_ok && |first) ? first : req;
    for (int i = 0; i < NUM_REQ; i++) begin
      gnt[i] = cand[i];
      for (int j = 0; j < NUM_REQ; j++) begin
        if (j != i && cand[j] && is_older(j, i, waiting_r, older_r)) begin
          gnt[i] = 1'b0;
        end
      end
    end
  end

  assign o_gnt = gnt;

  // ===========================================================================
  // Age matrix and wait counters
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      older_r   <= '0;
      wait_r    <= '0;
    end else begin
      for (int i = 0; i < NUM_REQ; i++) begin
        waiting_r[i] <= req[i] && !gnt[i];
        wait_r[i]    <= (req[i] && !gnt[i]) ? wait_r[i] + WAIT_W'(1) : '0;
        for (int j = 0; j < NUM_REQ; j++) begin
          if (arrive[i] || arrive[j]) begin
            older_r[i][j] <= (i != j) && is_older(i, j, waiting_r, older_r);
          end
        end
      end
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  logic              ram_en;
  logic              ram_we;
  logic [CELL_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;

  always_comb begin
    ram_en    = |gnt;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int i = 0; i < NUM_REQ; i++) begin
      if (gnt[i]) begin
        ram_we   = ram_we | i_req[i].we;
        ram_addr = ram_addr | i_req[i].addr;
      end
    end
    for (int i = 0; i < NUM_BPORTS; i++) begin
      if (gnt[i]) begin
        ram_wdata = ram_wdata | i_wdata[i];
      end
    end
  end

  zt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask({WORD_W{1'b1}}),
      .o_rdata(o_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt));

  a_grant_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |req |-> |gnt);

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_check
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req[i] |-> (wait_r[i] <= WAIT_W'(WAIT_BOUND)));

    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req[i] && !gnt[i]) |=> (req[i] && $stable(
        i_req[i]
    )));

  end

  for (genvar i = NUM_BPORTS; i < NUM_REQ; i++) begin : g_reader
    a_reader_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req[i] |-> !i_req[i].we);
  end
`endif

endmodule
