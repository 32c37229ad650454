// =============================================================================
// zt_qm_order_fv.sv : frames leave an egress queue in order
// =============================================================================

module zt_qm_order_fv
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int CELLS = 8,
    parameter int CW    = $clog2(CELLS),
    parameter int NP    = 2,
    parameter int NT    = 2,
    parameter int GAP   = 3,
    parameter int GAP_W = $clog2(GAP)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_commit,
    input logic [    NP-1:0] i_copy,
    input logic [    CW-1:0] i_id,
    input logic [PORT_W-1:0] i_port,
    input logic              i_tc,
    input logic              i_live,
    input logic [    NP-1:0] i_pop,
    input logic [    NP-1:0] i_pop_tc,
    input logic [    CW-1:0] i_tag_a,
    input logic [    CW-1:0] i_tag_b,
    input logic [       0:0] i_tag_port,
    input logic [       0:0] i_tag_tc
);

  localparam int FW = $clog2(CELLS + 1);

  typedef enum logic [2:0] {
    H_READY     = 3'd0,
    H_WAIT      = 3'd1,
    H_STAT      = 3'd2,
    H_STAT_WAIT = 3'd3
  } head_state_e;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  // Admission's decision unit, reserves and pool are replaced by the commit
  // below. No writer is active and no status is written, so every new head
  // outside the bypass waits for its status read, the slowest way to become
  // valid.
  logic       [NUM_BPORTS-1:0]             pop;
  logic       [NUM_BPORTS-1:0][  TC_W-1:0] pop_tc;
  head_info_t [NUM_BPORTS-1:0][NUM_TC-1:0] head;

  always_comb begin
    pop    = '0;
    pop_tc = '0;
    for (int p = 0; p < NP; p++) begin
      pop[p]    = i_pop[p];
      pop_tc[p] = TC_W'(i_pop_tc[p]);
    end
  end

  zt_qm_adm #(
      .NUM_CELLS(CELLS),
      .PRE_CELLS(0)
  ) u_adm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ready       (1'b1),
      .i_qcfg        ('0),
      .i_port_cfg    ('0),
      .i_dec         ('0),
      .o_dec_ready   (),
      .o_note        (),
      .o_dec_we      (),
      .o_dec_id      (),
      .o_dec_data    (),
      .o_drop_no_cell(),
      .o_drop_tc     (),
      .i_rel         ('0),
      .o_rel_gnt     (),
      .i_prog        ('0),
      .i_prog_end    ('0),
      .i_fin         ('0),
      .i_stat_req    ('0),
      .i_stat_id     ('0),
      .i_stat_data   ('0),
      .o_stat_gnt    (),
      .i_walk_rel    ('0),
      .i_free_count  ('0),
      .i_owed        ('0),
      .i_pop         (pop),
      .i_pop_tc      (pop_tc),
      .o_head        (head),
      .i_rel_cur     ('0),
      .i_rel_fin     ('0),
      .i_ecnt_req    ('0),
      .i_ecnt_id     ('0),
      .o_ecnt_gnt    (),
      .o_ecnt_done   (),
      .o_ecnt_last   (),
      .o_qhead       (),
      .o_stat        ()
  );

  // ===========================================================================
  // Commit
  // ===========================================================================

  // A decision is committed at most once in three cycles, with or without
  // copies, to queues of ports 0 and 1 and classes 0 and 1. The bypass flag
  // of the commit cycle is free, so every commit to an empty queue may be
  // shown as its head at once.
  logic                  commit;
  logic [NUM_BPORTS-1:0] copy;
  logic [      TC_W-1:0] commit_tc;

  assign commit    = i_commit;
  assign copy      = NUM_BPORTS'(i_commit ? i_copy : '0);
  assign commit_tc = TC_W'(i_tc);

  // The proof cuts these nets of admission and ties them here, and the
  // simulation forces them
`ifdef FORMAL
  always_comb begin
    assume (u_adm.commit == commit);
    assume (u_adm.copy == copy);
    assume (u_adm.commit_id == CELL_W'(i_id));
    assume (u_adm.commit_port == i_port);
    assume (u_adm.commit_tc == commit_tc);
    assume (u_adm.commit_live_r == i_live);
  end
`else
  initial begin
    force u_adm.commit = commit;
    force u_adm.copy = copy;
    force u_adm.commit_id = CELL_W'(i_id);
    force u_adm.commit_port = i_port;
    force u_adm.commit_tc = commit_tc;
    force u_adm.commit_cells = '0;
    force u_adm.commit_live_r = i_live;
  end
`endif

  // ===========================================================================
  // Record
  // ===========================================================================

  // Each queue of ports 0 and 1 and classes 0 and 1 as a FIFO of frame ids,
  // the frame each port has popped and still reads the next frame of, and
  // the gaps that admission and the selection keep
  logic [   NP-1:0][   NT-1:0][CELLS-1:0][CW-1:0] fifo_r;
  logic [   NP-1:0][   NT-1:0][   FW-1:0]         fcnt_r;
  logic [   NP-1:0][   NT-1:0][CELLS-1:0]         in_q;
  logic [   NP-1:0][   CW-1:0]                    gone_r;
  logic [   NP-1:0]                               gone_live_r;
  logic [   NP-1:0][GAP_W-1:0]                    pop_gap_r;
  logic [GAP_W-1:0]                               commit_gap_r;
  logic [   NP-1:0][   CW-1:0]                    pop_id;
  logic [   NP-1:0][   NT-1:0]                    deq;
  logic [   NP-1:0][   NT-1:0]                    enq;
  logic [   NP-1:0][   NT-1:0]                    pop_ok;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      pop_id[p] = CW'(head[p][pop_tc[p]].id);
      for (int t = 0; t < NT; t++) begin
        deq[p][t] = i_pop[p] && (i_pop_tc[p] == 1'(t));
        enq[p][t] = commit && i_copy[p] && (i_tc == 1'(t));
        pop_ok[p][t] = (fcnt_r[p][t] != '0) ? (pop_id[p] == fifo_r[p][t][0]) : (enq[p][t] && pop_id[p] == i_id);
        in_q[p][t] = '0;
        for (int k = 0; k < CELLS; k++) begin
          if (FW'(k) < fcnt_r[p][t]) begin
            in_q[p][t][fifo_r[p][t][k]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_r       <= '0;
      fcnt_r       <= '0;
      gone_r       <= '0;
      gone_live_r  <= '0;
      pop_gap_r    <= '0;
      commit_gap_r <= '0;
    end else begin
      if (commit) begin
        commit_gap_r <= GAP_W'(GAP - 1);
      end else if (commit_gap_r != '0) begin
        commit_gap_r <= commit_gap_r - GAP_W'(1);
      end
      for (int p = 0; p < NP; p++) begin
        if (!u_adm.nx_pend_r[p] && !u_adm.nx_wait_r[p]) begin
          gone_live_r[p] <= 1'b0;
        end
        if (i_pop[p]) begin
          pop_gap_r[p] <= GAP_W'(GAP - 1);
        end else if (pop_gap_r[p] != '0) begin
          pop_gap_r[p] <= pop_gap_r[p] - GAP_W'(1);
        end
        for (int t = 0; t < NT; t++) begin
          logic [CELLS-1:0][CW-1:0] ids;
          logic [   FW-1:0]         n;
          ids = fifo_r[p][t];
          n   = fcnt_r[p][t];
          // A frame popped straight through its empty queue never enters it
          if (deq[p][t] && n != '0) begin
            for (int k = 0; k < CELLS - 1; k++) begin
              ids[k] = ids[k+1];
            end
            n = n - FW'(1);
            if (n != '0) begin
              gone_r[p]      <= pop_id[p];
              gone_live_r[p] <= 1'b1;
            end
          end
          if (enq[p][t] && !(deq[p][t] && fcnt_r[p][t] == '0)) begin
            ids[n] = i_id;
            n      = n + FW'(1);
          end
          fifo_r[p][t] <= ids;
          fcnt_r[p][t] <= n;
        end
      end
    end
  end

  // Frames A and B, picked at reset, in one queue picked at reset. A is
  // ahead of B when B was committed to the queue while A was in it.
  logic [CW-1:0] tag_a_r;
  logic [CW-1:0] tag_b_r;
  logic          tag_port_r;
  logic          tag_tc_r;
  logic          b_behind_r;
  logic          b_next_r;
  logic          pop_tag;
  logic          enq_tag;
  logic          a_in;

  always_comb begin
    pop_tag = deq[tag_port_r][tag_tc_r];
    enq_tag = enq[tag_port_r][tag_tc_r];
    a_in    = in_q[tag_port_r][tag_tc_r][tag_a_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_a_r    <= i_tag_a;
      tag_b_r    <= i_tag_b;
      tag_port_r <= i_tag_port;
      tag_tc_r   <= i_tag_tc;
      b_behind_r <= 1'b0;
      b_next_r   <= 1'b0;
    end else begin
      if (pop_tag && pop_id[tag_port_r] == tag_a_r) begin
        b_behind_r <= 1'b0;
        b_next_r   <= b_behind_r;
      end
      if (pop_tag && pop_id[tag_port_r] == tag_b_r) begin
        b_behind_r <= 1'b0;
        b_next_r   <= 1'b0;
      end
      if (enq_tag && i_id == tag_b_r && a_in && !(pop_tag && pop_id[tag_port_r] == tag_a_r)) begin
        b_behind_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // A copy goes to a port only while no queue of that port holds its id and
  // the port has not just popped it, because its head cell is freed only
  // after it is sent, far later than the next-frame read. A reader pops a
  // valid head, at most once in three cycles per port, as the selection
  // grants it. The simulator checks these assumptions.
  m_commit_gap :
  assume property (@(posedge i_clk) !i_rst_n || !i_commit || commit_gap_r == '0);

  m_tags :
  assume property (@(posedge i_clk) !i_rst_n || tag_a_r != tag_b_r);

  for (genvar p = 0; p < NP; p++) begin : g_input
    m_commit_id :
    assume property (@(posedge i_clk) !i_rst_n || !(i_commit && i_copy[p]) ||
                     !(in_q[p][0][i_id] || in_q[p][1][i_id] || (gone_live_r[p] && gone_r[p] == i_id)));

    m_pop_gap :
    assume property (@(posedge i_clk) !i_rst_n || !i_pop[p] || pop_gap_r[p] == '0);

    m_pop_valid :
    assume property (@(posedge i_clk) !i_rst_n || !i_pop[p] || head[p][pop_tc[p]].valid);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every frame leaves its queue from the head of the record, so B never
  // leaves while A, committed to the queue before it, is still in it
  a_order :
  assert property (@(posedge i_clk) !i_rst_n || !(pop_tag && b_behind_r) || pop_id[tag_port_r] != tag_b_r);

  for (genvar p = 0; p < NP; p++) begin : g_port
    for (genvar t = 0; t < NT; t++) begin : g_class
      localparam int Q = p * NUM_TC + t;

      a_pop_head :
      assert property (@(posedge i_clk) !i_rst_n || !deq[p][t] || pop_ok[p][t]);

      a_count :
      assert property (@(posedge i_clk) !i_rst_n || u_adm.cnt_r[Q] == (CELL_W + 1)'(fcnt_r[p][t]));
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Each queue's head, tail and next-frame links are those of its FIFO.
  // While a port reads the next frame of a popped head, the queue waits in
  // H_WAIT with the popped frame as its head, and the read, pending or
  // returning, carries the link to the new head.
  logic [NP-1:0][CELLS-1:0][CELL_W-1:0] link;

  for (genvar p = 0; p < NP; p++) begin : g_link
    always_comb begin
      for (int w = 0; w < CELLS; w++) begin
        link[p][w] = u_adm.g_next[p].u_next_ram.g_flops.mem[w][CELL_W-1:0];
      end
    end
  end

  logic [NP-1:0][NT-1:0] queue_ok;
  logic [NP-1:0]         port_ok;

  for (genvar p = 0; p < NP; p++) begin : g_inv
    always_comb begin
      logic [NT-1:0] waiting;
      logic [CELLS-1:0] seen;
      for (int t = 0; t < NT; t++) begin
        logic [QIDX_W-1:0] q;
        logic [    FW-1:0] n;
        q = QIDX_W'(p * NUM_TC + t);
        n = fcnt_r[p][t];
        waiting[t] = (u_adm.hst_r[q] == H_WAIT);
        queue_ok[p][t] = (n <= FW'(CELLS)) && (u_adm.hst_r[q] <= H_STAT_WAIT) &&
                         (u_adm.head_r[q] < CELL_W'(CELLS)) && (u_adm.tail_r[q] < CELL_W'(CELLS));
        seen = '0;
        for (int k = 0; k < CELLS; k++) begin
          if (FW'(k) < n) begin
            queue_ok[p][t] = queue_ok[p][t] && !seen[fifo_r[p][t][k]];
            seen[fifo_r[p][t][k]] = 1'b1;
          end
          if (FW'(k + 1) < n) begin
            queue_ok[p][t] = queue_ok[p][t] && (link[p][fifo_r[p][t][k]] == CELL_W'(fifo_r[p][t][k+1]));
          end
          if (FW'(k + 1) == n) begin
            queue_ok[p][t] = queue_ok[p][t] && (u_adm.tail_r[q] == CELL_W'(fifo_r[p][t][k]));
          end
        end
        if (n == '0) begin
          queue_ok[p][t] = queue_ok[p][t] && (u_adm.hst_r[q] != H_WAIT);
        end else if (waiting[t]) begin
          queue_ok[p][t] = queue_ok[p][t] && gone_live_r[p] && (u_adm.head_r[q] == CELL_W'(gone_r[p])) &&
                           (link[p][gone_r[p]] == CELL_W'(fifo_r[p][t][0])) &&
                           ((u_adm.nx_pend_r[p] && u_adm.nx_tc_r[p] == TC_W'(t) &&
                             u_adm.nx_addr_r[p] == CELL_W'(gone_r[p])) ||
                            (u_adm.nx_wait_r[p] && u_adm.nx_rtc_r[p] == TC_W'(t) &&
                             u_adm.nx_q[p].id == CELL_W'(fifo_r[p][t][0])));
        end else begin
          queue_ok[p][t] = queue_ok[p][t] && (u_adm.head_r[q] == CELL_W'(fifo_r[p][t][0]));
        end
      end

      // One read at a time on the port, for a queue in H_WAIT, and the
      // popped frame is in no queue of the port
      port_ok[p] = !(u_adm.nx_pend_r[p] && u_adm.nx_wait_r[p]) && !(waiting[0] && waiting[1]) &&
                   (!u_adm.nx_pend_r[p] || (u_adm.nx_tc_r[p] < TC_W'(NT) && waiting[u_adm.nx_tc_r[p][0]])) &&
                   (!u_adm.nx_wait_r[p] || (u_adm.nx_rtc_r[p] < TC_W'(NT) && waiting[u_adm.nx_rtc_r[p][0]])) &&
                   (!(u_adm.nx_pend_r[p] || u_adm.nx_wait_r[p]) || gone_live_r[p]) &&
                   (!gone_live_r[p] || !(in_q[p][0][gone_r[p]] || in_q[p][1][gone_r[p]])) &&
                   ((in_q[p][0] & in_q[p][1]) == '0) &&
                   (!u_adm.nx_pend_r[p] || pop_gap_r[p] == GAP_W'(2) ||
                    (pop_gap_r[p] == GAP_W'(1) && commit_gap_r == GAP_W'(2))) &&
                   (!u_adm.nx_wait_r[p] || pop_gap_r[p] <= GAP_W'(1));
    end
  end

  // B behind A in the record means A sits ahead of B in the tagged FIFO
  logic tag_ok;

  always_comb begin
    logic a_seen;
    a_seen = 1'b0;
    tag_ok = !b_behind_r;
    for (int k = 0; k < CELLS; k++) begin
      if (FW'(k) < fcnt_r[tag_port_r][tag_tc_r]) begin
        if (fifo_r[tag_port_r][tag_tc_r][k] == tag_b_r && a_seen) begin
          tag_ok = 1'b1;
        end
        if (fifo_r[tag_port_r][tag_tc_r][k] == tag_a_r) begin
          a_seen = 1'b1;
        end
      end
    end
  end

  a_inv_tag :
  assert property (@(posedge i_clk) !i_rst_n || tag_ok);

  a_inv_queue :
  assert property (@(posedge i_clk) !i_rst_n || queue_ok == '1);

  a_inv_port :
  assert property (@(posedge i_clk) !i_rst_n || port_ok == '1);

  a_inv_gap :
  assert property (@(posedge i_clk) !i_rst_n || (commit_gap_r < GAP_W'(GAP) && pop_gap_r[0] < GAP_W'(GAP) &&
                                                 pop_gap_r[1] < GAP_W'(GAP)));

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_tag && b_behind_r |-> pop_id[tag_port_r] != tag_b_r);

  s_inv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok == '1 && port_ok == '1 && tag_ok);

  for (genvar p = 0; p < NP; p++) begin : g_port_sim
    for (genvar t = 0; t < NT; t++) begin : g_class
      s_pop_head :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) deq[p][t] |-> pop_ok[p][t]);

      s_count :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_adm.cnt_r[p*NUM_TC+t] == (CELL_W + 1)'(fcnt_r[p][t]));
    end
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // B leaves right after A, a frame leaves through the bypass, and a queue
  // holds three frames
  c_order :
  cover property (@(posedge i_clk) i_rst_n && pop_tag && pop_id[tag_port_r] == tag_b_r && b_next_r);

  c_through :
  cover property (@(posedge i_clk) i_rst_n && pop_tag && u_adm.bypass[tag_port_r*NUM_TC+tag_tc_r]);

  c_three :
  cover property (@(posedge i_clk) i_rst_n && fcnt_r[tag_port_r][tag_tc_r] == FW'(3));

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
