// =============================================================================
// zt_qm_order_fv.sv : frames leave an egress queue in order
// =============================================================================

module zt_qm_order_fv
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int CELLS   = 16,
    parameter int CW      = $clog2(CELLS),
    parameter int PRE     = 9,
    parameter int NP      = 2,
    parameter int NT      = 2,
    parameter int GAP     = 3,
    parameter int GAP_W   = $clog2(GAP)
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_commit,
    input logic      [          NP-1:0]      i_copy,
    input logic      [          CW-1:0]      i_id,
    input logic      [          NT-1:0]      i_tc_sel,
    input logic      [          NP-1:0]      i_pop,
    input logic      [          NP-1:0]      i_pop_tc,
    input logic      [          CW-1:0]      i_tag_a,
    input logic      [          CW-1:0]      i_tag_b,
    input logic      [              0:0]     i_tag_port,
    input logic      [              0:0]     i_tag_tc
);

  logic [NP-1:0][CELLS-1:0] queued_r;
  logic [NP-1:0][CELLS-1:0] sent_r;
  logic [NP-1:0][GAP_W-1:0] pop_gap_r;
  logic [ GAP_W-1:0]        commit_gap_r;
  logic                     commit;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  // Admission's commit is forced from the harness, so every queue update
  // comes from the record's side. No writer is active and no status is written, so every new head
  // waits for its status read, the slowest way to become valid.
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
      .PRE_CELLS(PRE)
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
  // Environment
  // ===========================================================================

  // Admission commits a decision at most once in three cycles, with or
  // without copies. A copy goes to queues of ports 0 and 1 and classes 0 and
  // 1 only, and only while no queue of its port holds its id. A frame just
  // popped keeps its id until the next-frame read of its port is done,
  // because its head cell is freed only after it is sent, far later than
  // that read. A reader pops a valid head, at most once in three cycles per
  // port, as the selection grants it.
  assign commit = i_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r     <= '0;
      sent_r       <= '0;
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
          sent_r[p] <= '0;
        end
        if (pop[p]) begin
          queued_r[p][CW'(head[p][i_pop_tc[p]].id)] <= 1'b0;
          sent_r[p][CW'(head[p][i_pop_tc[p]].id)]   <= 1'b1;
          pop_gap_r[p] <= GAP_W'(GAP - 1);
        end else if (pop_gap_r[p] != '0) begin
          pop_gap_r[p] <= pop_gap_r[p] - GAP_W'(1);
        end
        if (commit && i_copy[p]) begin
          queued_r[p][i_id] <= 1'b1;
        end
      end
    end
  end

  m_commit_gap :
  assume property (@(posedge i_clk) !i_rst_n || !i_commit || commit_gap_r == '0);

  for (genvar p = 0; p < NP; p++) begin : g_input
    m_commit_id :
    assume property (@(posedge i_clk) !i_rst_n || !(i_commit && i_copy[p]) ||
                     !(queued_r[p][i_id] || sent_r[p][i_id]));

    m_pop_gap :
    assume property (@(posedge i_clk) !i_rst_n || !i_pop[p] || pop_gap_r[p] == '0);

    m_pop_valid :
    assume property (@(posedge i_clk) !i_rst_n || !i_pop[p] || head[p][i_pop_tc[p]].valid);
  end

  // Commit in place of admission, forced onto its nets
  logic [NUM_BPORTS-1:0] copy;

  assign copy = NUM_BPORTS'(commit ? i_copy : '0);

  initial begin
    force u_adm.commit = commit;
    force u_adm.copy = copy;
    force u_adm.commit_id = CELL_W'(i_id);
    force u_adm.commit_port = PORT_W'(2);
    force u_adm.commit_tc = TC_W'(i_tc_sel[0]);
    force u_adm.commit_cells = '0;
  end

  // ===========================================================================
  // Record
  // ===========================================================================

  // Frames A and B, picked at reset, in one queue picked at reset. A is
  // ahead of B when B was committed to the queue while A was in it.
  logic [CW-1:0]                      tag_a_r;
  logic [CW-1:0]                      tag_b_r;
  logic                               tag_port_r;
  logic                               tag_tc_r;
  logic                               a_in_r;
  logic                               b_behind_r;
  logic                               b_next_r;
  logic [NP-1:0][NT-1:0][CELLS-1:0]   in_q_r;
  logic [NP-1:0][NT-1:0][CW:0]        count;
  logic                               pop_tag;
  logic [CW-1:0]                      pop_id;
  logic                               enq_tag;

  always_comb begin
    pop_tag = pop[tag_port_r] && (i_pop_tc[tag_port_r] == tag_tc_r);
    pop_id  = CW'(head[tag_port_r][i_pop_tc[tag_port_r]].id);
    enq_tag = commit && i_copy[tag_port_r] && (i_tc_sel[0] == tag_tc_r);
    for (int p = 0; p < NP; p++) begin
      for (int t = 0; t < NT; t++) begin
        count[p][t] = (CW + 1)'($countones(in_q_r[p][t]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_a_r    <= i_tag_a;
      tag_b_r    <= i_tag_b;
      tag_port_r <= i_tag_port;
      tag_tc_r   <= i_tag_tc;
      a_in_r     <= 1'b0;
      b_behind_r <= 1'b0;
      b_next_r   <= 1'b0;
      in_q_r     <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        if (pop[p]) begin
          in_q_r[p][i_pop_tc[p]][CW'(head[p][i_pop_tc[p]].id)] <= 1'b0;
        end
        if (commit && i_copy[p]) begin
          in_q_r[p][i_tc_sel[0]][i_id] <= 1'b1;
        end
      end
      if (pop_tag && pop_id == tag_a_r) begin
        a_in_r     <= 1'b0;
        b_behind_r <= 1'b0;
        b_next_r   <= b_behind_r;
      end
      if (pop_tag && pop_id == tag_b_r) begin
        b_behind_r <= 1'b0;
        b_next_r   <= 1'b0;
      end
      if (enq_tag && i_id == tag_a_r) begin
        a_in_r <= 1'b1;
      end
      if (enq_tag && i_id == tag_b_r && a_in_r && !(pop_tag && pop_id == tag_a_r)) begin
        b_behind_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // B never leaves while A, committed before it, is still queued, and every
  // frame that leaves a queue was committed to it and is counted there
  s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_tag && b_behind_r |-> pop_id != tag_b_r);

  for (genvar p = 0; p < NP; p++) begin : g_port
    s_pop_member :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop[p] |-> in_q_r[p][i_pop_tc[p]][CW'(head[p][i_pop_tc[p]].id)]);
    for (genvar t = 0; t < NT; t++) begin : g_class
      s_count :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) u_adm.cnt_r[p*NUM_TC+t] == (CELL_W + 1)'(count[p][t]));
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  // B leaves right after A, and a queue holds three frames
  c_order :
  cover property (@(posedge i_clk) i_rst_n && pop_tag && pop_id == tag_b_r && b_next_r);

  c_three :
  cover property (@(posedge i_clk) i_rst_n && count[tag_port_r][tag_tc_r] == (CW + 1)'(3));

endmodule
