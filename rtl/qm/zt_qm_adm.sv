// =============================================================================
// zt_qm_adm.sv : admission, queues, charges and frame status
// =============================================================================

module zt_qm_adm
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int NUM_CELLS = zt_pkg::NUM_CELLS,
    parameter int PRE_CELLS = zt_qm_pkg::PRE_CELLS
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_ready,
    input qcfg_t     [  NUM_QUEUES:0] i_qcfg,
    input port_cfg_t [NUM_BPORTS-1:0] i_port_cfg,

    // Decisions
    input  dec_t                       i_dec,
    output logic                       o_dec_ready,
    output dec_note_t [NUM_BPORTS-1:0] o_note,
    output logic                       o_dec_we,
    output logic      [    CELL_W-1:0] o_dec_id,
    output desc_dec_t                  o_dec_data,
    output logic      [NUM_BPORTS-1:0] o_drop_no_cell,
    output logic      [      TC_W-1:0] o_drop_tc,

    // Writers
    input  rel_t       [NUM_BPORTS-1:0]             i_rel,
    output logic       [NUM_BPORTS-1:0]             o_rel_gnt,
    input  wr_prog_t   [NUM_BPORTS-1:0]             i_prog,
    input  wr_prog_t   [NUM_BPORTS-1:0]             i_prog_end,
    input  wr_fin_t    [NUM_BPORTS-1:0]             i_fin,
    input  logic       [NUM_BPORTS-1:0]             i_stat_req,
    input  logic       [NUM_BPORTS-1:0][CELL_W-1:0] i_stat_id,
    input  desc_stat_t [NUM_BPORTS-1:0]             i_stat_data,
    output logic       [NUM_BPORTS-1:0]             o_stat_gnt,

    // Chains returned by the walker
    input walk_rel_t i_walk_rel,

    // Free list and writers' stores, for the spare invariant only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      CELL_W:0]              i_free_count,
    input logic [NUM_BPORTS-1:0][STORE_W-1:0] i_owed,
    /* verilator lint_on UNUSEDSIGNAL */

    // Readers
    input  logic       [NUM_BPORTS-1:0]             i_pop,
    input  logic       [NUM_BPORTS-1:0][  TC_W-1:0] i_pop_tc,
    output head_info_t [NUM_BPORTS-1:0][NUM_TC-1:0] o_head,
    input  rd_rel_t    [NUM_BPORTS-1:0]             i_rel_cur,
    input  rd_rel_t    [NUM_BPORTS-1:0]             i_rel_fin,
    input  logic       [NUM_BPORTS-1:0]             i_ecnt_req,
    input  logic       [NUM_BPORTS-1:0][CELL_W-1:0] i_ecnt_id,
    output logic       [NUM_BPORTS-1:0]             o_ecnt_gnt,
    output logic       [NUM_BPORTS-1:0]             o_ecnt_done,
    output logic                                    o_ecnt_last,

    output qhead_t [NUM_PORTS-1:0][NUM_TC-1:0] o_qhead,

    output qm_stat_t o_stat
);

  localparam int NQ = NUM_QUEUES + 1;

  typedef enum logic [2:0] {
    H_READY     = 3'd0,
    H_WAIT      = 3'd1,
    H_STAT      = 3'd2,
    H_STAT_WAIT = 3'd3
  } head_state_e;

  // ===========================================================================
  // Queue state
  // ===========================================================================

  logic        [        NQ-1:0][    CELL_W:0] cnt_r;
  logic        [        NQ-1:0][  CELL_W-1:0] head_r;
  logic        [        NQ-1:0][  CELL_W-1:0] tail_r;
  logic        [        NQ-1:0][  PORT_W-1:0] hport_r;
  head_state_e [        NQ-1:0]               hst_r;
  logic        [        NQ-1:0]               hknown_r;
  logic        [        NQ-1:0][   LEN_W-1:0] hlen_r;
  ferr_e       [        NQ-1:0]               herr_r;
  logic        [        NQ-1:0][CHARGE_W-1:0] charge_r;

  // Commit of admission
  logic                                       commit;
  logic        [NUM_BPORTS-1:0]               copy;
  logic        [    CELL_W-1:0]               commit_id;
  logic        [    PORT_W-1:0]               commit_port;
  logic        [      TC_W-1:0]               commit_tc;
  logic        [   NCELL_W-1:0]               commit_cells;
  logic                                       next_valid;
  logic        [    CELL_W-1:0]               next_id;
  logic        [    PORT_W-1:0]               next_port;
  logic                                       commit_live_r;
  logic                                       commit_known_r;
  logic        [     LEN_W-1:0]               commit_len_r;
  ferr_e                                      commit_err_r;

  // ===========================================================================
  // Head view
  // ===========================================================================

  logic        [        NQ-1:0]               hvalid;
  logic        [        NQ-1:0]               bypass;

  // A copy committed to an empty queue of a MAC port is shown as its head in
  // the cycle of its commit, one cycle before the head registers are written.
  // Only a frame that its writer held in stage 2 is shown, because its head
  // state in the next cycle is then known a cycle ahead, exactly as the
  // registers will hold it. A reader granted in that cycle pops the frame
  // straight through, and the queue stays empty.
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      hvalid[q] = (cnt_r[q] != '0) && (hst_r[q] == H_READY) &&
                  ((hport_r[q] != PORT_W'(HOST_PORT)) || hknown_r[q]);
    end
    bypass = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int t = 0; t < NUM_TC; t++) begin
        bypass[p*NUM_TC+t] = commit_live_r && copy[p] && (commit_tc == TC_W'(t)) &&
                             (cnt_r[p*NUM_TC+t] == '0);
      end
    end
    o_head = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      for (int t = 0; t < NUM_TC; t++) begin
        logic [QIDX_W-1:0] q;
        q = qidx(p, TC_W'(t));
        if (bypass[q]) begin
          o_head[p][t].valid = 1'b1;
          o_head[p][t].id    = commit_id;
          o_head[p][t].port  = commit_port;
          o_head[p][t].known = commit_known_r;
          o_head[p][t].len   = commit_len_r;
          o_head[p][t].err   = commit_err_r;
        end else if ((p != HOST_PORT) || (t == 0)) begin
          o_head[p][t].valid = hvalid[q];
          o_head[p][t].id    = head_r[q];
          o_head[p][t].port  = hport_r[q];
          o_head[p][t].known = hknown_r[q];
          o_head[p][t].len   = hlen_r[q];
          o_head[p][t].err   = herr_r[q];
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int t = 0; t < NUM_TC; t++) begin
        o_qhead[p][t].valid = hvalid[p*NUM_TC+t] || bypass[p*NUM_TC+t];
        if (bypass[p*NUM_TC+t]) begin
          o_qhead[p][t].len_known = commit_known_r;
          o_qhead[p][t].len       = commit_len_r;
        end else begin
          o_qhead[p][t].len_known = hknown_r[p*NUM_TC+t];
          o_qhead[p][t].len       = hlen_r[p*NUM_TC+t];
        end
      end
    end
  end

  // ===========================================================================
  // Admission and pool
  // ===========================================================================

  logic signed [POOL_W-1:0]                avail;

  // Reserves in force
  logic        [    NQ-1:0][RESERVE_W-1:0] reserve;
  logic                                    step_hold;
  logic        [POOL_W-1:0]                step_room;
  logic        [DRAW_W-1:0]                step_cells;

  zt_qm_rsv u_rsv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_qcfg      (i_qcfg),
      .i_charge    (charge_r),
      .i_hold      (step_hold),
      .i_room      (step_room),
      .o_reserve   (reserve),
      .o_step_cells(step_cells)
  );

  zt_qm_pool #(
      .NUM_CELLS(NUM_CELLS),
      .PRE_CELLS(PRE_CELLS)
  ) u_pool (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_reserve(reserve),
      .i_charge (charge_r),
      .o_avail  (avail)
  );

  zt_qm_admit u_admit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ready       (i_ready),
      .i_qcfg        (i_qcfg),
      .i_port_cfg    (i_port_cfg),
      .i_charge      (charge_r),
      .i_avail       (avail),
      .i_reserve     (reserve),
      .o_step_hold   (step_hold),
      .o_step_room   (step_room),
      .i_step_cells  (step_cells),
      .i_dec         (i_dec),
      .o_dec_ready   (o_dec_ready),
      .o_note        (o_note),
      .o_dec_we      (o_dec_we),
      .o_dec_id      (o_dec_id),
      .o_dec_data    (o_dec_data),
      .o_drop_no_cell(o_drop_no_cell),
      .o_drop_tc     (o_drop_tc),
      .o_next_valid  (next_valid),
      .o_next_id     (next_id),
      .o_next_port   (next_port),
      .o_commit      (commit),
      .o_copy        (copy),
      .o_commit_id   (commit_id),
      .o_commit_port (commit_port),
      .o_commit_tc   (commit_tc),
      .o_commit_cells(commit_cells)
  );

  // ===========================================================================
  // Frame status RAM
  // ===========================================================================

  logic       [        NQ-1:0] stat_need;
  logic       [NUM_BPORTS-1:0] stat_port_req;
  logic       [NUM_BPORTS-1:0] stat_port_gnt;
  logic                        stat_we;
  logic       [    CELL_W-1:0] stat_waddr;
  desc_stat_t                  stat_wdata;
  logic                        stat_rd;
  logic       [    QIDX_W-1:0] stat_rd_q;
  logic                        stat_rd_sent_r;
  logic       [    QIDX_W-1:0] stat_rd_sent_q_r;
  logic                        stat_rd_pend_r;
  logic       [    QIDX_W-1:0] stat_rd_q_r;
  desc_stat_t                  stat_q;

  zt_qm_rr #(
      .N(NUM_BPORTS)
  ) u_stat_wr_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_req  (i_stat_req),
      .o_gnt  (o_stat_gnt)
  );

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      stat_need[q] = (cnt_r[q] != '0) && (hst_r[q] == H_STAT);
    end
    for (int p = 0; p < NUM_BPORTS; p++) begin
      stat_port_req[p] = (p == HOST_PORT) ? stat_need[HOST_QUEUE] : |stat_need[p*NUM_TC+:NUM_TC];
    end
  end

  zt_qm_rr #(
      .N(NUM_BPORTS)
  ) u_stat_rd_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (!(|i_stat_req)),
      .i_req  (stat_port_req),
      .o_gnt  (stat_port_gnt)
  );

  always_comb begin
    stat_we    = |o_stat_gnt;
    stat_waddr = '0;
    stat_wdata = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (o_stat_gnt[p]) begin
        stat_waddr = stat_waddr | i_stat_id[p];
        stat_wdata = stat_wdata | i_stat_data[p];
      end
    end
    stat_rd   = |stat_port_gnt;
    stat_rd_q = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (stat_port_gnt[p]) begin
        if (p == HOST_PORT) begin
          stat_rd_q = QIDX_W'(HOST_QUEUE);
        end else begin
          for (int t = 0; t < NUM_TC; t++) begin
            if (stat_need[p*NUM_TC+t]) begin
              stat_rd_q = QIDX_W'(p * NUM_TC + t);
            end
          end
        end
      end
    end
  end

  // Queue heads by queue index, the indices past the last queue at 0
  logic [QIDX_SLOTS-1:0][CELL_W-1:0] head_of;

  always_comb begin
    head_of = '0;
    for (int q = 0; q < NQ; q++) begin
      head_of[q] = head_r[q];
    end
  end

  // The RAM's inputs are registered, because hold repair at the macro pins
  // adds more than a nanosecond to every path into them. Accesses keep their
  // order, and the data of a read returns two cycles after its grant.
  logic                        ram_en_r;
  logic                        ram_we_r;
  logic       [    CELL_W-1:0] ram_addr_r;
  desc_stat_t                  ram_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r    <= 1'b0;
      ram_we_r    <= 1'b0;
      ram_addr_r  <= '0;
      ram_wdata_r <= '0;
    end else begin
      ram_en_r <= stat_we || stat_rd;
      ram_we_r <= stat_we;
      if (stat_we || stat_rd) begin
        ram_addr_r  <= stat_we ? stat_waddr : head_of[stat_rd_q];
        ram_wdata_r <= stat_wdata;
      end
    end
  end

  zt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(STAT_W)
  ) u_stat_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en_r),
      .i_we   (ram_we_r),
      .i_addr (ram_addr_r),
      .i_wdata(ram_wdata_r),
      .i_wmask({STAT_W{1'b1}}),
      .o_rdata(stat_q)
  );

  // ===========================================================================
  // Next-frame RAMs, one per egress port
  // ===========================================================================

  logic  [NUM_BPORTS-1:0]             nx_pend_r;
  logic  [NUM_BPORTS-1:0][  TC_W-1:0] nx_tc_r;
  logic  [NUM_BPORTS-1:0][CELL_W-1:0] nx_addr_r;
  logic  [NUM_BPORTS-1:0]             nx_wait_r;
  logic  [NUM_BPORTS-1:0][  TC_W-1:0] nx_rtc_r;
  logic  [NUM_BPORTS-1:0]             nx_we;
  logic  [NUM_BPORTS-1:0]             nx_rd;
  logic  [NUM_BPORTS-1:0][CELL_W-1:0] nx_waddr;
  next_t [NUM_BPORTS-1:0]             nx_q;

  for (genvar p = 0; p < NUM_BPORTS; p++) begin : g_next
    logic [QIDX_W-1:0] q_enq;

    always_comb begin
      q_enq = qidx(p, commit_tc);
      nx_we[p]  = copy[p] && (cnt_r[q_enq] != '0) &&
                  !((cnt_r[q_enq] == (CELL_W+1)'(1)) && i_pop[p] && (i_pop_tc[p] == commit_tc || p == HOST_PORT));
      nx_waddr[p] = tail_r[q_enq];
      nx_rd[p] = nx_pend_r[p] && !nx_we[p];
    end

    zt_ram_sp #(
        .DEPTH(NUM_CELLS),
        .WIDTH(NEXT_W)
    ) u_next_ram (
        .i_clk  (i_clk),
        .i_en   (nx_we[p] || nx_rd[p]),
        .i_we   (nx_we[p]),
        .i_addr (nx_we[p] ? nx_waddr[p] : nx_addr_r[p]),
        .i_wdata({commit_port, commit_id}),
        .i_wmask({NEXT_W{1'b1}}),
        .o_rdata(nx_q[p])
    );
  end

  // ===========================================================================
  // Egress count RAM
  // ===========================================================================

  zt_qm_ecnt #(
      .NUM_CELLS(NUM_CELLS)
  ) u_ecnt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_set     (commit && ($countones(copy) > 1)),
      .i_set_id  (commit_id),
      .i_set_mask(copy),
      .i_req     (i_ecnt_req),
      .i_id      (i_ecnt_id),
      .o_gnt     (o_ecnt_gnt),
      .o_done    (o_ecnt_done),
      .o_last    (o_ecnt_last)
  );

  // ===========================================================================
  // Charge releases from the writers
  // ===========================================================================

  zt_qm_rr #(
      .N(NUM_BPORTS)
  ) u_rel_rr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(1'b1),
      .i_req({
        i_rel[8].valid,
        i_rel[7].valid,
        i_rel[6].valid,
        i_rel[5].valid,
        i_rel[4].valid,
        i_rel[3].valid,
        i_rel[2].valid,
        i_rel[1].valid,
        i_rel[0].valid
      }),
      .o_gnt(o_rel_gnt)
  );

  // The granted record is registered before it reaches the charges, which
  // only delays a release by a cycle.
  rel_t rel_pick;
  rel_t rel;

  always_comb begin
    rel_pick = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (o_rel_gnt[p]) begin
        rel_pick = rel_pick | i_rel[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel <= '0;
    end else begin
      rel <= rel_pick;
    end
  end

  // ===========================================================================
  // Queue and charge update
  // ===========================================================================

  // Last final status of each writer. A frame that ended just before its
  // decision finds its status here, which saves the status RAM read at the
  // head of an empty queue. The entry is only trusted for a frame that its
  // writer no longer holds, because a reused id can match a stale entry while
  // the new frame is still stored.
  wr_fin_t [NUM_BPORTS-1:0] last_fin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_fin_r <= '0;
    end else begin
      for (int p = 0; p < NUM_BPORTS; p++) begin
        if (i_fin[p].valid) begin
          last_fin_r[p] <= i_fin[p];
        end
      end
    end
  end

  // Writer state by port number, the numbers past the last port empty
  wr_fin_t  [PORT_SLOTS-1:0] fin_of;
  wr_fin_t  [PORT_SLOTS-1:0] last_fin_of;
  wr_prog_t [PORT_SLOTS-1:0] prog_of;
  wr_prog_t [PORT_SLOTS-1:0] prog_end_of;

  always_comb begin
    fin_of      = '0;
    last_fin_of = '0;
    prog_of     = '0;
    prog_end_of = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      fin_of[p]      = i_fin[p];
      last_fin_of[p] = last_fin_r[p];
      prog_of[p]     = i_prog[p];
      prog_end_of[p] = i_prog_end[p];
    end
  end

  // Head state of the frame of stage 2 in the commit cycle, for the bypass.
  // It follows the rule of a new head below, one cycle ahead. A frame in its
  // writer's current slot moves to the ending slot, never straight out of
  // the writer, so its length is still unknown then. A frame in the ending
  // slot stays there until its status write is granted, and a grant in
  // stage 2 gives its final status in the commit cycle. A frame already out
  // of its writer is known if it is the last final status of its writer in
  // the commit cycle.
  logic       [PORT_SLOTS-1:0] stat_gnt_of;
  desc_stat_t [PORT_SLOTS-1:0] stat_data_of;
  wr_fin_t                     next_last_fin;
  logic                        next_cur;
  logic                        next_end;
  logic                        next_last;
  logic                        next_known;

  always_comb begin
    stat_gnt_of  = '0;
    stat_data_of = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      stat_gnt_of[p]  = o_stat_gnt[p];
      stat_data_of[p] = i_stat_data[p];
    end
    next_last_fin = fin_of[next_port].valid ? fin_of[next_port] : last_fin_of[next_port];
    next_cur = prog_of[next_port].active && (prog_of[next_port].id == next_id);
    next_end = prog_end_of[next_port].active && (prog_end_of[next_port].id == next_id);
    next_last = next_last_fin.valid && (next_last_fin.id == next_id);
    next_known = !next_cur && (next_end ? stat_gnt_of[next_port] : next_last);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_live_r  <= 1'b0;
      commit_known_r <= 1'b0;
      commit_len_r   <= '0;
      commit_err_r   <= FERR_NONE;
    end else begin
      commit_live_r  <= next_valid && (next_cur || next_end || next_last) &&
                        ((next_port != PORT_W'(HOST_PORT)) || next_known);
      commit_known_r <= next_known;
      commit_len_r <= next_end ? stat_data_of[next_port].len : next_last_fin.len;
      commit_err_r <= next_end ? stat_data_of[next_port].err : next_last_fin.err;
    end
  end

  // Head of a queue changes to frame (id, port). Its length is unknown while
  // the writer still stores it, is taken from the final status if the writer
  // has recorded it, and is read from the status RAM otherwise.
  function automatic logic in_writer(input logic [CELL_W-1:0] id, input logic [PORT_W-1:0] port,
                                     input wr_prog_t [PORT_SLOTS-1:0] prog,
                                     input wr_prog_t [PORT_SLOTS-1:0] prog_end);
    return (prog[port].active && (prog[port].id == id)) ||
           (prog_end[port].active && (prog_end[port].id == id));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r          <= '0;
      head_r         <= '0;
      tail_r         <= '0;
      hport_r        <= '0;
      hst_r          <= {NQ{H_READY}};
      hknown_r       <= '0;
      hlen_r         <= '0;
      herr_r         <= {NQ{FERR_NONE}};
      charge_r       <= '0;
      nx_pend_r      <= '0;
      nx_tc_r        <= '0;
      nx_addr_r      <= '0;
      nx_wait_r      <= '0;
      nx_rtc_r       <= '0;
      stat_rd_sent_r   <= 1'b0;
      stat_rd_sent_q_r <= '0;
      stat_rd_pend_r   <= 1'b0;
      stat_rd_q_r      <= '0;
    end else begin
      stat_rd_sent_r   <= stat_rd;
      stat_rd_sent_q_r <= stat_rd_q;
      stat_rd_pend_r   <= stat_rd_sent_r;
      stat_rd_q_r      <= stat_rd_sent_q_r;

      // The class of an issued read is kept apart from nx_tc_r, so a pop of
      // another class in the read cycle cannot take the returning word.
      for (int p = 0; p < NUM_BPORTS; p++) begin
        nx_wait_r[p] <= nx_rd[p];
        if (nx_rd[p]) begin
          nx_pend_r[p] <= 1'b0;
          nx_rtc_r[p]  <= nx_tc_r[p];
        end
      end

      for (int q = 0; q < NQ; q++) begin
        logic [  QIDX_W-1:0] qsel;
        int                  p;
        logic [    TC_W-1:0] t;
        logic                pop;
        logic                enq;
        logic                through;
        logic [    CELL_W:0] cnt;
        logic [CHARGE_W-1:0] charge;
        logic                new_head;
        logic [  CELL_W-1:0] nh_id;
        logic [  PORT_W-1:0] nh_port;

        qsel     = QIDX_W'(q);
        p        = (q == HOST_QUEUE) ? HOST_PORT : int'(qsel[QIDX_W-1:TC_W]);
        t        = (q == HOST_QUEUE) ? '0 : qsel[TC_W-1:0];
        pop      = i_pop[p] && ((q == HOST_QUEUE) || (i_pop_tc[p] == t));
        enq      = copy[p] && ((q == HOST_QUEUE) || (commit_tc == t));
        through  = pop && bypass[q];
        cnt      = cnt_r[q];
        new_head = 1'b0;
        nh_id    = commit_id;
        nh_port  = commit_port;

        // Charge
        charge   = charge_r[q];
        if (enq) begin
          charge = charge + CHARGE_W'(commit_cells);
        end
        if (rel.valid && rel.mask[p] && ((q == HOST_QUEUE) || (rel.tc == t))) begin
          charge = charge - CHARGE_W'(rel.excess);
        end
        if ((q == HOST_QUEUE) || (i_rel_cur[p].tc == t)) begin
          charge = charge - CHARGE_W'(i_rel_cur[p].amount);
        end
        if ((q == HOST_QUEUE) || (i_rel_fin[p].tc == t)) begin
          charge = charge - CHARGE_W'(i_rel_fin[p].amount);
        end
        if (i_walk_rel.valid && (i_walk_rel.port == PORT_W'(p)) &&
            ((q == HOST_QUEUE) || (i_walk_rel.tc == t))) begin
          charge = charge - CHARGE_W'(i_walk_rel.cells);
        end
        charge_r[q] <= charge;

        // Snoop the final status of the head frame
        if ((cnt_r[q] != '0) && fin_of[hport_r[q]].valid && (fin_of[hport_r[q]].id == head_r[q]) &&
            (hst_r[q] != H_WAIT)) begin
          hknown_r[q] <= 1'b1;
          hlen_r[q]   <= fin_of[hport_r[q]].len;
          herr_r[q]   <= fin_of[hport_r[q]].err;
          hst_r[q]    <= H_READY;
        end else if (stat_rd_pend_r && (stat_rd_q_r == QIDX_W'(q)) && (hst_r[q] == H_STAT_WAIT)) begin
          hknown_r[q] <= 1'b1;
          hlen_r[q]   <= stat_q.len;
          herr_r[q]   <= stat_q.err;
          hst_r[q]    <= H_READY;
        end else if (stat_rd && (stat_rd_q == QIDX_W'(q))) begin
          hst_r[q] <= H_STAT_WAIT;
        end

        // Next head fetched after a pop
        if (nx_wait_r[p] && (hst_r[q] == H_WAIT) && ((q == HOST_QUEUE) || (nx_rtc_r[p] == t))) begin
          new_head = 1'b1;
          nh_id    = nx_q[p].id;
          nh_port  = nx_q[p].port;
        end

        // Pop and enqueue, the charge of a frame popped straight through
        // stays
        if (pop && !through) begin
          cnt = cnt - (CELL_W + 1)'(1);
          if (cnt != '0) begin
            hst_r[q]     <= H_WAIT;
            nx_pend_r[p] <= 1'b1;
            nx_tc_r[p]   <= t;
            nx_addr_r[p] <= head_r[q];
          end
        end
        if (enq && !through) begin
          if (cnt == '0) begin
            new_head = 1'b1;
            nh_id    = commit_id;
            nh_port  = commit_port;
          end
          tail_r[q] <= commit_id;
          cnt = cnt + (CELL_W + 1)'(1);
        end
        cnt_r[q] <= cnt;

        if (new_head) begin
          logic stored;
          logic fin_now;
          logic fin_hit;
          stored = in_writer(nh_id, nh_port, prog_of, prog_end_of);
          fin_now = fin_of[nh_port].valid && (fin_of[nh_port].id == nh_id);
          fin_hit = !stored && (fin_now ||
                                (last_fin_of[nh_port].valid && (last_fin_of[nh_port].id == nh_id)));
          head_r[q]   <= nh_id;
          hport_r[q]  <= nh_port;
          hst_r[q]    <= (stored || fin_hit) ? H_READY : H_STAT;
          hknown_r[q] <= fin_hit;
          hlen_r[q]   <= fin_now ? fin_of[nh_port].len : last_fin_of[nh_port].len;
          herr_r[q]   <= fin_now ? fin_of[nh_port].err : last_fin_of[nh_port].err;
        end
      end
    end
  end

  // ===========================================================================
  // Status export
  // ===========================================================================

  qm_stat_t stat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r.free  <= (CELL_W + 1)'(avail);
      stat_r.depth <= charge_r;
    end
  end

  assign o_stat = stat_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // One next-frame read per port. A pop sets it pending for the next cycle,
  // and an enqueue write defers it by at most one cycle, because admission
  // commits at most one decision in three cycles. The selection grants a port
  // at most once in three cycles, so the next pop finds the read issued.
  a_one_pop_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(i_pop & nx_pend_r & ~nx_rd)) == 1'b0);

  for (genvar p = 0; p < NUM_BPORTS; p++) begin : g_next_gap
    a_next_write_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) nx_we[p] |=> !nx_we[p]);

    a_next_read_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) nx_pend_r[p] && !nx_rd[p] |=> nx_rd[p]);

    a_pop_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[p] |=> !i_pop[p] ##1 !i_pop[p]);
  end

  // Charges beyond the reserves in force never exceed the shared pool
  logic [SUM_W-1:0] over_total;
  logic [SUM_W-1:0] reserve_total;

  always_comb begin
    over_total    = '0;
    reserve_total = '0;
    for (int q = 0; q < NQ; q++) begin
      reserve_total = reserve_total + SUM_W'(reserve[q]);
      if (charge_r[q] > CHARGE_W'(reserve[q])) begin
        over_total = over_total + SUM_W'(charge_r[q] - CHARGE_W'(reserve[q]));
      end
    end
  end

  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (over_total == '0) || (over_total + reserve_total <= SUM_W'(NUM_CELLS - PRE_CELLS)));

  // Spare invariant: the free list always holds every unused reserve and
  // every cell owed to the writers' stores, so neither a scheduled queue
  // within its reserve nor a store ever finds it short. It holds for any
  // reserves that fit beside the stores.
  logic [SUM_W-1:0] unused_total;
  logic [SUM_W-1:0] owed_total;

  always_comb begin
    unused_total = '0;
    owed_total   = '0;
    for (int q = 0; q < NQ; q++) begin
      if (charge_r[q] < CHARGE_W'(reserve[q])) begin
        unused_total = unused_total + SUM_W'(CHARGE_W'(reserve[q]) - charge_r[q]);
      end
    end
    for (int p = 0; p < NUM_BPORTS; p++) begin
      owed_total = owed_total + SUM_W'(i_owed[p]);
    end
  end

  a_spare_cover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ready && (reserve_total <= SUM_W'(NUM_CELLS - PRE_CELLS))) |->
    (SUM_W'(i_free_count) >= unused_total + owed_total));

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r[q] <= (CELL_W + 1)'(NUM_CELLS));

    a_charge_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_r[q] <= CHARGE_W'(NUM_CELLS * 2));
  end

  // A head shown by the bypass is valid from the next cycle with the status
  // that the bypass showed, unless it was popped straight through
  for (genvar q = 0; q < NUM_PORTS * NUM_TC; q++) begin : g_bypass
    localparam int P = q / NUM_TC;
    localparam int T = q % NUM_TC;

    a_bypass_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass[q] && !(i_pop[P] && (i_pop_tc[P] == TC_W'(T))) |=>
      hvalid[q] && (hknown_r[q] == $past(
        commit_known_r
    )) && (!hknown_r[q] || ((hlen_r[q] == $past(
        commit_len_r
    )) && (herr_r[q] == $past(
        commit_err_r
    )))));

    a_bypass_through :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass[q] && i_pop[P] && (i_pop_tc[P] == TC_W'(T)) |=> (cnt_r[q] == '0));
  end

  for (genvar p = 0; p < NUM_BPORTS; p++) begin : g_port
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop[p] |-> o_head[p][(p == HOST_PORT) ? 0 : i_pop_tc[p]].valid);
  end
`endif

endmodule
