// =============================================================================
// zt_qm_pool_fv.sv : charges beyond the reserves fit the shared pool
// =============================================================================

module zt_qm_pool_fv
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int CELLS = 16,
    parameter int CW    = $clog2(CELLS),
    parameter int PRE   = 4,
    parameter int RW    = 4,
    parameter int LW    = 8
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_dec_valid,
    input logic [CW-1:0]              i_dec_id,
    input logic                       i_dec_port,
    input logic [   1:0]              i_dec_dest,
    input logic                       i_dec_tc,
    input logic                       i_dec_drop,
    input logic [   3:0][     RW-1:0] i_reserve,
    input logic [   3:0][     RW-1:0] i_limit,
    input logic [   1:0][     LW-1:0] i_max_len,
    input logic [   1:0]              i_rel,
    input logic [   1:0]              i_rel_tc,
    input logic [   1:0][NCELL_W-1:0] i_rel_amount
);

  localparam int NQ = NUM_QUEUES + 1;
  localparam int POOL = CELLS - PRE;

  // Queues of ports 0 and 1 and classes 0 and 1
  function automatic int queue_of(input int port, input int tc);
    return port * NUM_TC + tc;
  endfunction

  function automatic logic in_use(input int q);
    return (q / NUM_TC < 2) && (q % NUM_TC < 2);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  // Decisions, reserves, limits and frame lengths are free on ports 0 and 1
  // and classes 0 and 1, and may change in any cycle. Every other queue keeps
  // RESERVE and LIMIT at 0, so no copy reaches it.
  qcfg_t     [  NUM_QUEUES:0] qcfg;
  port_cfg_t [NUM_BPORTS-1:0] port_cfg;
  dec_t                       dec;

  always_comb begin
    qcfg = '0;
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < 2; t++) begin
        qcfg[queue_of(p, t)].reserve = 12'(i_reserve[2*p+t]);
        qcfg[queue_of(p, t)].limit   = 12'(i_limit[2*p+t]);
      end
    end
    port_cfg = '0;
    for (int p = 0; p < 2; p++) begin
      port_cfg[p].max_len = LEN_W'(i_max_len[p]);
    end
    dec         = '0;
    dec.valid   = i_dec_valid;
    dec.id      = CELL_W'(i_dec_id);
    dec.in_port = PORT_W'(i_dec_port);
    dec.dest    = NUM_BPORTS'(i_dec_dest);
    dec.tc      = TC_W'(i_dec_tc);
    dec.drop    = i_dec_drop ? DROP_SGATE : DROP_NONE;
  end

  // Every release of a charge, by a writer at a frame's end, by a reader or
  // by the link walker, only lowers it. The readers' release takes any amount
  // up to the charge, so it stands for all of them, and the other inputs stay
  // at 0.
  rd_rel_t [NUM_BPORTS-1:0] rel_cur;

  always_comb begin
    rel_cur = '0;
    for (int p = 0; p < 2; p++) begin
      rel_cur[p].tc     = TC_W'(i_rel_tc[p]);
      rel_cur[p].amount = i_rel[p] ? i_rel_amount[p] : '0;
    end
  end

  zt_qm_adm #(
      .NUM_CELLS(CELLS),
      .PRE_CELLS(PRE)
  ) u_adm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ready       (1'b1),
      .i_qcfg        (qcfg),
      .i_port_cfg    (port_cfg),
      .i_dec         (dec),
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
      .i_pop         ('0),
      .i_pop_tc      ('0),
      .o_head        (),
      .i_rel_cur     (rel_cur),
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
  // Totals
  // ===========================================================================

  logic [   NQ-1:0][CHARGE_W-1:0] charge;
  logic [   NQ-1:0][CHARGE_W-1:0] reserve;
  logic [SUM_W-1:0]               over_total;
  logic [SUM_W-1:0]               reserve_total;
  logic [SUM_W-1:0]               use_total;
  logic                           idle_ok;
  logic [      1:0]               rel_ok;

  always_comb begin
    over_total    = '0;
    reserve_total = '0;
    idle_ok       = 1'b1;
    for (int q = 0; q < NQ; q++) begin
      charge[q]     = u_adm.charge_r[q];
      reserve[q]    = CHARGE_W'(u_adm.reserve[q]);
      reserve_total = reserve_total + SUM_W'(reserve[q]);
      if (charge[q] > reserve[q]) begin
        over_total = over_total + SUM_W'(charge[q] - reserve[q]);
      end
      if (!in_use(q) && (charge[q] != '0)) begin
        idle_ok = 1'b0;
      end
    end
    use_total = over_total + reserve_total;
    for (int p = 0; p < 2; p++) begin
      rel_ok[p] = !i_rel[p] ||
          (CHARGE_W'(i_rel_amount[p]) <= charge[queue_of(p, int'(i_rel_tc[p]))]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (rel_ok == '1);
  end
`endif

  // Pool bound
  a_pool_bound :
  assert property (@(posedge i_clk) !i_rst_n || (over_total == '0) || (use_total <= SUM_W'(POOL)));

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Each stage of the pool's adder tree and of admission holds a total that
  // the charges and reserves of now exceed by no more than the draws taken
  // since. A draw is taken with the charge and reserve of stage 1 and must
  // cover the copy's real growth at its commit.
  localparam int GROUPS = ((NQ + 3) / 4);
  localparam int GROUPS2 = ((GROUPS + 3) / 4);

  int   use_now;
  int   hist_sum [4];
  int   tree1;
  int   tree2;
  int   base;
  int   avail;
  int   fresh;
  int   growth;
  logic bound_ok;
  logic s2_ok;
  logic s3_ok;

  function automatic int gain(input int charge_now, input int reserve_now, input int cells);
    int use_old;
    int use_new;
    use_old = (charge_now > reserve_now) ? charge_now : reserve_now;
    use_new = (charge_now + cells > reserve_now) ? charge_now + cells : reserve_now;
    return use_new - use_old;
  endfunction

  always_comb begin
    use_now  = int'(use_total);
    bound_ok = 1'b1;
    for (int q = 0; q < NQ; q++) begin
      if ((int'(charge[q]) > POOL) || (int'(reserve[q]) > POOL) || (!in_use(
              q
          ) && (reserve[q] != '0))) begin
        bound_ok = 1'b0;
      end
    end
    hist_sum[0] = int'(u_adm.u_admit.hist_r[0]);
    for (int i = 1; i < 4; i++) begin
      hist_sum[i] = hist_sum[i-1] + int'(u_adm.u_admit.hist_r[i]);
    end
    tree1 = 0;
    for (int g = 0; g < GROUPS; g++) begin
      tree1 = tree1 + int'(u_adm.u_pool.use_grp_r[g]);
    end
    tree2 = 0;
    for (int g = 0; g < GROUPS2; g++) begin
      tree2 = tree2 + int'(u_adm.u_pool.use_grp2_r[g]);
    end
    base  = int'(u_adm.u_pool.base_r);
    avail = int'(u_adm.u_pool.avail_r);
    fresh = int'(u_adm.u_admit.fresh_r);

    // Stage 2 holds its room, the draws of its copies and their multiples
    s2_ok = (use_now + int'(u_adm.u_admit.s2_avail_r) <= POOL);
    for (int k = 0; k <= 2; k++) begin
      if (int'(u_adm.u_admit.s2_mult_r[k]) != k * int'(u_adm.u_admit.s2_nmax_r)) begin
        s2_ok = 1'b0;
      end
    end
    for (int p = 0; p < 2; p++) begin
      int q;
      int cells;
      q = queue_of(p, int'(u_adm.u_admit.s2_r.tc[0]));
      cells = int'(u_adm.u_admit.s2_nmax_r);
      if (int'(u_adm.u_admit.s2_draw_r[p]) > cells) begin
        s2_ok = 1'b0;
      end
      if (u_adm.u_admit.s2_lim_r[p] && (int'(u_adm.u_admit.s2_draw_r[p]) < gain(
              int'(charge[q]), int'(reserve[q]), cells
          ))) begin
        s2_ok = 1'b0;
      end
      if (u_adm.u_admit.s2_lim_r[p] && !u_adm.u_admit.s2_need_r[p] && (gain(
              int'(charge[q]), int'(reserve[q]), cells
          ) != 0)) begin
        s2_ok = 1'b0;
      end
    end
    if ((u_adm.u_admit.s2_r.tc[TC_W-1:1] != '0) ||
        (u_adm.u_admit.s2_r.dest[NUM_BPORTS-1:2] != '0)) begin
      s2_ok = 1'b0;
    end

    // Stage 3 holds the draw of its admitted copies
    growth = 0;
    for (int p = 0; p < 2; p++) begin
      int q;
      q = queue_of(p, int'(u_adm.u_admit.s3_r.tc[0]));
      if (u_adm.u_admit.s3_admit_r[p]) begin
        growth = growth + gain(int'(charge[q]), int'(reserve[q]), int'(u_adm.u_admit.s3_nmax_r));
      end
    end
    s3_ok = (int'(u_adm.u_admit.s3_draw_r) >= growth) &&
            (use_now + int'(u_adm.u_admit.s3_draw_r) <= POOL) &&
            (u_adm.u_admit.s3_r.tc[TC_W-1:1] == '0) &&
            (u_adm.u_admit.s3_admit_r[NUM_BPORTS-1:2] == '0);
  end

  a_inv_use :
  assert property (@(posedge i_clk) !i_rst_n || (use_total <= SUM_W'(POOL)));

  a_inv_bound :
  assert property (@(posedge i_clk) !i_rst_n || bound_ok);

  a_inv_flight :
  assert property (@(posedge i_clk) !i_rst_n ||
                                    (2'(u_adm.u_admit.s1_v_r) + 2'(u_adm.u_admit.s2_v_r) +
                                     2'(u_adm.u_admit.s3_v_r) <= 2'd1));

  a_inv_idle :
  assert property (@(posedge i_clk) !i_rst_n || idle_ok);

  a_inv_tree :
  assert property (@(posedge i_clk) !i_rst_n ||
                                    ((use_now <= tree1 + hist_sum[0]) &&
                                     (use_now <= tree2 + hist_sum[1]) &&
                                     (use_now <= int'(u_adm.u_pool.use_sum_r) + hist_sum[2])));

  a_inv_base :
  assert property (@(posedge i_clk) !i_rst_n || (use_now + base <= POOL + hist_sum[3]));

  a_inv_avail :
  assert property (@(posedge i_clk) !i_rst_n ||
                                    ((use_now + avail <= POOL + fresh) && (fresh >= hist_sum[3])));

  a_inv_stage2 :
  assert property (@(posedge i_clk) !i_rst_n || !u_adm.u_admit.s2_v_r || s2_ok);

  a_inv_stage3 :
  assert property (@(posedge i_clk) !i_rst_n || !u_adm.u_admit.s3_v_r || s3_ok);

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (over_total != '0) |-> (use_total <= SUM_W'(POOL)));

  s_inv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (use_total <= SUM_W'(POOL)) && bound_ok && idle_ok &&
    (use_now + avail <= POOL + fresh) && (!u_adm.u_admit.s2_v_r || s2_ok) &&
    (!u_adm.u_admit.s3_v_r || s3_ok));
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A scheduled queue charged up to a reserve of two or more while another
  // queue holds pool cells, and the pool drawn to zero
  logic reserve_full;

  always_comb begin
    reserve_full = 1'b0;
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < 2; t++) begin
        if ((reserve[queue_of(
                p, t
            )] >= CHARGE_W'(2)) && (charge[queue_of(
                p, t
            )] == reserve[queue_of(
                p, t
            )])) begin
          reserve_full = 1'b1;
        end
      end
    end
  end

  c_reserve_full :
  cover property (@(posedge i_clk) i_rst_n && reserve_full && (over_total != '0));

  c_pool_empty :
  cover property (@(posedge i_clk) i_rst_n && (over_total != '0) && (use_total == SUM_W'(POOL)));

endmodule
