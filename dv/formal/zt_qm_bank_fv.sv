// =============================================================================
// zt_qm_bank_fv.sv : wait bound of one cell buffer bank
// =============================================================================

module zt_qm_bank_fv
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int BANK    = 0,
    parameter int WATCH_W = $clog2(NUM_REQ)
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input bank_req_t [   NUM_REQ-1:0]             i_req,
    input logic      [NUM_BPORTS-1:0][WORD_W-1:0] i_wdata,
    input logic      [   WATCH_W-1:0]             i_watch
);

  localparam int AHEAD_W = $clog2(NUM_REQ);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic [NUM_REQ-1:0] gnt;
  logic [ WORD_W-1:0] rdata;

  zt_qm_bank #(
      .BANK(BANK)
  ) u_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req),
      .i_wdata(i_wdata),
      .o_gnt  (gnt),
      .o_rdata(rdata)
  );

  // ===========================================================================
  // Record
  // ===========================================================================

  // Requests at this bank not yet granted, and the cycles each has waited
  logic      [NUM_REQ-1:0]             req;
  logic      [NUM_REQ-1:0]             pend_r;
  bank_req_t [NUM_REQ-1:0]             held_r;
  logic      [NUM_REQ-1:0][WAIT_W-1:0] waited_r;
  logic      [WATCH_W-1:0]             watch_r;

  always_comb begin
    for (int i = 0; i < NUM_REQ; i++) begin
      req[i] = i_req[i].valid && (i_req[i].bank == BANK_W'(BANK));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r   <= '0;
      held_r   <= '0;
      waited_r <= '0;
      watch_r  <= i_watch;
    end else begin
      for (int i = 0; i < NUM_REQ; i++) begin
        pend_r[i]   <= req[i] && !gnt[i];
        held_r[i]   <= i_req[i];
        waited_r[i] <= (req[i] && !gnt[i]) ? waited_r[i] + WAIT_W'(1) : '0;
      end
    end
  end

  // ===========================================================================
  // Requesters
  // ===========================================================================

  // Every requester holds its request unchanged until it is granted, and
  // the readers (the requesters after the writers) only read. The requester
  // followed is one of them.
`ifdef FORMAL
  m_watch :
  assume property (@(posedge i_clk) watch_r < WATCH_W'(NUM_REQ));

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_input
    m_req_stable :
    assume property (@(posedge i_clk) !i_rst_n || !pend_r[i] || i_req[i] == held_r[i]);

    if (i >= NUM_BPORTS) begin : g_reader
      m_reader_reads :
      assume property (@(posedge i_clk) !i_rst_n || !req[i] || !i_req[i].we);
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_one_grant :
  assert property (@(posedge i_clk) !i_rst_n || (gnt & (gnt - NUM_REQ'(1))) == '0);

  a_grant_req :
  assert property (@(posedge i_clk) !i_rst_n || (gnt & ~req) == '0);

  a_grant_served :
  assert property (@(posedge i_clk) !i_rst_n || req == '0 || gnt != '0);

  a_wait_bound :
  assert property (@(posedge i_clk) !i_rst_n || !req[watch_r] || waited_r[watch_r] <= WAIT_W'(WAIT_BOUND));

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // The age matrix orders the waiting requests strictly and totally. The
  // requester followed, picked at reset, can no longer be passed once it has
  // waited AGE_LIMIT cycles, so from then on every grant goes to a request
  // ahead of it, and its wait and the requests ahead of it add up to at most
  // WAIT_BOUND. The waits of the other requesters do not matter then.
  logic [NUM_REQ-1:0] order_ok;
  logic [AHEAD_W-1:0] ahead;
  logic               state_ok;
  logic               ahead_ok;

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_inv
    always_comb begin
      order_ok[i] = (u_bank.waiting_r[i] == pend_r[i]);
      for (int j = 0; j < NUM_REQ; j++) begin
        if (j != i && pend_r[i] && pend_r[j]) begin
          order_ok[i] = order_ok[i] && (u_bank.older_r[i][j] != u_bank.older_r[j][i]);
          for (int k = 0; k < NUM_REQ; k++) begin
            if (k != i && k != j && pend_r[k] && u_bank.older_r[i][j] && u_bank.older_r[j][k]) begin
              order_ok[i] = order_ok[i] && u_bank.older_r[i][k];
            end
          end
        end
      end
    end
  end

  always_comb begin
    state_ok = (u_bank.wait_r[watch_r] == waited_r[watch_r]) && (pend_r[watch_r] == (waited_r[watch_r] != '0)) &&
               (waited_r[watch_r] <= WAIT_W'(WAIT_BOUND));
    ahead = '0;
    for (int j = 0; j < NUM_REQ; j++) begin
      if (WATCH_W'(j) != watch_r && pend_r[j] && u_bank.older_r[j][watch_r]) begin
        ahead = ahead + AHEAD_W'(1);
      end
    end
    ahead_ok = !pend_r[watch_r] || (waited_r[watch_r] < WAIT_W'(AGE_LIMIT)) ||
               (waited_r[watch_r] + WAIT_W'(ahead) <= WAIT_W'(WAIT_BOUND));
  end

  a_inv_state :
  assert property (@(posedge i_clk) !i_rst_n || state_ok);

  a_inv_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok == '1);

  a_inv_ahead :
  assert property (@(posedge i_clk) !i_rst_n || ahead_ok);

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt) && (gnt & ~req) == '0);

  s_grant_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req != '0 |-> gnt != '0);

  s_inv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_ok && order_ok == '1 && ahead_ok);

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_bound_sim
    s_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req[i] |-> waited_r[i] <= WAIT_W'(WAIT_BOUND));

    s_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r[i] |-> i_req[i] == held_r[i]);
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A first read that passes a waiting request, and a request served after
  // 22 cycles. The requester that passes is not waiting itself, so at most
  // 16 requests are ahead of one that is passed, and 22 cycles is sought
  // rather than WAIT_BOUND.
  localparam int LONG_WAIT = AGE_LIMIT + NUM_REQ - 2;

  logic [NUM_REQ-1:0] first;
  logic [NUM_REQ-1:0] long_wait;

  always_comb begin
    for (int i = 0; i < NUM_REQ; i++) begin
      first[i]     = req[i] && i_req[i].first;
      long_wait[i] = gnt[i] && (waited_r[i] == WAIT_W'(LONG_WAIT));
    end
  end

`ifndef FORMAL_WITNESS
  c_first_passes :
  cover property (@(posedge i_clk) i_rst_n && (gnt & first & ~pend_r) != '0 && pend_r != '0);

  c_aged :
  cover property (@(posedge i_clk) i_rst_n && (gnt & pend_r & ~first) != '0 && (first & ~pend_r) != '0 &&
                  u_bank.aged != '0);
`endif

  // The long wait is searched by abc as an assertion that must fail, far
  // sooner than by the cover search
`ifdef FORMAL_WITNESS
  w_long_wait :
  assert property (@(posedge i_clk) !i_rst_n || long_wait == '0);
`endif

  // The witness search follows every requester asking for this bank in
  // every cycle, with first reads from requester 0 alone, which pass the
  // others until they have waited AGE_LIMIT cycles. Every trace found under
  // this guide is also a trace of the free inputs.
`ifdef FORMAL_GUIDE
  always_comb begin
    for (int i = 0; i < NUM_REQ; i++) begin
      assume (req[i] && (i_req[i].first == (i == 0)));
    end
  end
`endif

`ifndef FORMAL
  c_long_wait :
  cover property (@(posedge i_clk) i_rst_n && long_wait != '0);
`endif

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
