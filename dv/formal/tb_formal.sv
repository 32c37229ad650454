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

  logic       qm_rst_n = 1'b0;
  logic [2:0] qm_alloc_req = '0;
  logic [2:0] qm_alloc_pair = '0;
  logic [3:0] qm_ret_go = '0;
  logic [3:0][3:0] qm_ret_id = '0;
  logic [2:0] qm_rd_req = '0;
  logic [2:0][3:0] qm_rd_addr = '0;
  logic       qm_walk_gnt = 1'b0;
  logic [2:0] qm_act = '0;
  logic [1:0] qm_port = '0;
  logic [3:0] qm_a = '0;
  logic [3:0] qm_b = '0;
  logic [2:0] qm_n = '0;
  logic [2:0] qm_mask = '0;
  logic [2:0] qm_buf_act = '0;
  logic [2:0] qm_tc = '0;

  zt_qm_free_fv u_qm_free (
      .i_clk       (wr_clk),
      .i_rst_n     (qm_rst_n),
      .i_alloc_req (qm_alloc_req),
      .i_alloc_pair(qm_alloc_pair),
      .i_ret_go    (qm_ret_go),
      .i_ret_id    (qm_ret_id)
  );

  zt_qm_walk_fv u_qm_walk (
      .i_clk         (wr_clk),
      .i_rst_n       (qm_rst_n),
      .i_link_rd_req (qm_rd_req),
      .i_link_rd_addr(qm_rd_addr),
      .i_walk_gnt    (qm_walk_gnt),
      .i_act         (qm_act),
      .i_port        (qm_port),
      .i_a           (qm_a),
      .i_b           (qm_b),
      .i_n           (qm_n),
      .i_mask        (qm_mask),
      .i_tc          (qm_tc)
  );

  zt_qm_buf_fv u_qm_buf (
      .i_clk         (wr_clk),
      .i_rst_n       (qm_rst_n),
      .i_alloc_req   (qm_alloc_req),
      .i_alloc_pair  (qm_alloc_pair),
      .i_link_rd_req (qm_rd_req),
      .i_link_rd_addr(qm_rd_addr),
      .i_act         (qm_buf_act),
      .i_port        (qm_port),
      .i_a           (qm_a),
      .i_b           (qm_b),
      .i_n           (qm_n),
      .i_mask        (qm_mask),
      .i_tc          (qm_tc)
  );

  // Egress queues: commits and pops on two ports and two classes
  logic                                       ord_rst_n = 1'b0;
  logic                                       ord_commit = 1'b0;
  logic [1:0]                                 ord_copy = '0;
  logic [2:0]                                 ord_id = '0;
  logic [3:0]                                 ord_port = '0;
  logic                                       ord_tc = 1'b0;
  logic [1:0]                                 ord_pop = '0;
  logic [1:0]                                 ord_pop_tc = '0;
  logic [2:0]                                 ord_tag_a = '0;
  logic [2:0]                                 ord_tag_b = '0;
  logic                                       ord_tag_port = 1'b0;
  logic                                       ord_tag_tc = 1'b0;

  zt_qm_order_fv u_qm_order (
      .i_clk      (wr_clk),
      .i_rst_n    (ord_rst_n),
      .i_commit   (ord_commit),
      .i_copy     (ord_copy),
      .i_id       (ord_id),
      .i_port     (ord_port),
      .i_tc       (ord_tc),
      .i_live     (1'b0),
      .i_pop      (ord_pop),
      .i_pop_tc   (ord_pop_tc),
      .i_tag_a    (ord_tag_a),
      .i_tag_b    (ord_tag_b),
      .i_tag_port (ord_tag_port),
      .i_tag_tc   (ord_tag_tc)
  );

  // Cell buffer bank: 18 requesters, each holding its request until granted
  logic                                                                bank_rst_n = 1'b0;
  zt_qm_pkg::bank_req_t [zt_qm_pkg::NUM_REQ-1:0]                       bank_req = '0;
  logic                 [zt_pkg::NUM_BPORTS-1:0][zt_pkg::WORD_W-1:0] bank_wdata = '0;
  logic                 [4:0]                                          bank_watch = '0;

  zt_qm_bank_fv u_qm_bank (
      .i_clk  (wr_clk),
      .i_rst_n(bank_rst_n),
      .i_req  (bank_req),
      .i_wdata(bank_wdata),
      .i_watch(bank_watch)
  );

  logic [7:0]        sel_gates = '0;
  logic [7:0][15:0]  sel_open_left = '0;
  logic              sel_busy = 1'b0;
  zt_gcl_pkg::sel_cfg_t sel_cfg = '0;
  bit                sel_seen = 1'b0;
  logic [2:0]        sel_ptp_tc = '0;
  logic [7:0][12:0]  sel_qhead = '0;
  logic [12:0]       sel_local_head = '0;
  logic              sel_req = 1'b0;
  zt_pkg::tx_beat_t  sel_tx_beat = '0;
  logic              sel_tx_ready = 1'b0;

  zt_gcl_sel_fv u_sel (
      .i_clk       (wr_clk),
      .i_rst_n     (rr_rst_n),
      .i_gates     (sel_gates),
      .i_open_left (sel_open_left),
      .i_busy      (sel_busy),
      .i_cfg       (sel_cfg),
      .i_ptp_tc    (sel_ptp_tc),
      .i_qhead     (sel_qhead),
      .i_local_head(sel_local_head),
      .i_sel_req   (sel_req),
      .i_tx_beat   (sel_tx_beat),
      .i_tx_ready  (sel_tx_ready)
  );

  zt_pkg::port_cfg_t [zt_pkg::NUM_BPORTS-1:0] dec_cfg = '0;
  zt_parse_pkg::pre_dec_t                     dec_pre = '0;
  zt_pkg::lkp_rsp_t                           dec_lkp = '0;
  zt_pkg::ts_lkp_rsp_t                        dec_ts = '0;
  logic                                       dec_pre_valid = 1'b0;
  logic                                       dec_pick = 1'b0;

  zt_parse_dec_fv u_dec (
      .i_clk       (wr_clk),
      .i_rst_n     (rr_rst_n),
      .i_port_cfg  (dec_cfg),
      .i_pre_valid (dec_pre_valid),
      .i_pre       (dec_pre),
      .i_lkp_rsp   (dec_lkp),
      .i_ts_lkp_rsp(dec_ts),
      .i_pick      (dec_pick)
  );

  zt_pkg::timebus_t                           psf_time = '0;
  zt_pkg::rx_beat_t  [zt_pkg::NUM_BPORTS-1:0] psf_beat = '0;
  zt_pkg::dec_t                               psf_dec = '0;
  logic                                       psf_ready = 1'b0;

  zt_psf_dec_fv u_psf (
      .i_clk      (wr_clk),
      .i_rst_n    (rr_rst_n),
      .i_timebus  (psf_time),
      .i_port_cfg (dec_cfg),
      .i_lkp_req  ('0),
      .i_lkp_rsp  ('0),
      .i_rx_beat  (psf_beat),
      .i_dec      (psf_dec),
      .i_dec_ready(psf_ready),
      .i_reg_req  ('0)
  );

  zt_fdb_rr_fv u_rr (
      .i_clk   (wr_clk),
      .i_rst_n (rr_rst_n),
      .i_req   (rr_req),
      .i_urgent(rr_urgent),
      .i_take  (rr_take)
  );

  logic [8:0] arb_offer = '0;
  logic [8:0] arb_urgent = '0;
  logic       arb_hold = 1'b0;
  logic [3:0] arb_watch = '0;

  zt_fdb_arb_fv u_arb (
      .i_clk   (wr_clk),
      .i_rst_n (rr_rst_n),
      .i_offer (arb_offer),
      .i_urgent(arb_urgent),
      .i_hold  (arb_hold),
      .i_watch (arb_watch)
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

  // Arbiter: lanes offer in bursts, most of them urgent, and admission holds
  // now and then for up to 40 cycles
  int arb_hold_left = 0;
  int arb_served = 0;
  int arb_passed_most = 0;
  int arb_wait_most = 0;

  always @(posedge wr_clk) begin
    arb_offer  <= 9'($urandom()) | (($urandom_range(0, 1) == 0) ? 9'h1ff : 9'h000);
    arb_urgent <= 9'($urandom()) & 9'($urandom()) | 9'($urandom());
    if (arb_hold_left > 0) begin
      arb_hold_left <= arb_hold_left - 1;
      arb_hold      <= 1'b1;
    end else if ($urandom_range(0, 199) == 0) begin
      arb_hold_left <= $urandom_range(1, 40);
      arb_hold      <= 1'b1;
    end else begin
      arb_hold <= 1'b0;
    end
    if (rr_rst_n && u_arb.served) begin
      arb_served++;
      if (int'(u_arb.passed_r) > arb_passed_most) arb_passed_most = int'(u_arb.passed_r);
      if (int'(u_arb.wait_r) > arb_wait_most) arb_wait_most = int'(u_arb.wait_r);
    end
  end

  // The buffer harnesses get a reset now and then, so the free list starts
  // again from its pre-allocated cells
  int qm_reset_left = 4;

  always @(posedge wr_clk) begin
    if (qm_reset_left > 0) begin
      qm_reset_left <= qm_reset_left - 1;
      qm_rst_n      <= 1'b0;
    end else if ($urandom_range(0, 19_999) == 0) begin
      qm_reset_left <= 3;
      qm_rst_n      <= 1'b0;
    end else begin
      qm_rst_n <= 1'b1;
    end
    qm_alloc_req  <= 3'($urandom());
    qm_alloc_pair <= 3'($urandom());
    qm_ret_go     <= 4'($urandom()) & 4'($urandom());
    qm_ret_id     <= 16'($urandom());
    qm_rd_req     <= ($urandom_range(0, 3) == 0) ? 3'($urandom()) : '0;
    qm_rd_addr    <= 12'($urandom());
    qm_walk_gnt   <= ($urandom_range(0, 2) != 0);
    qm_act        <= 3'($urandom());
    qm_buf_act    <= 3'($urandom_range(0, 5));
    qm_port       <= 2'($urandom());
    qm_a          <= 4'($urandom());
    qm_b          <= 4'($urandom());
    qm_n          <= 3'($urandom_range(1, 4));
    qm_mask       <= 3'($urandom());
    qm_tc         <= 3'($urandom());
  end

  // The queue harness picks a new tagged pair at each of its resets. Its
  // inputs are driven on the falling edge from its own state, so that they
  // meet its assumptions at the next rising edge. Commits come close to the
  // highest rate, and the pop rate changes in spells, so the queues both
  // fill and drain. The bypass of a commit to an empty queue is not taken,
  // because no writer holds the frame.
  int ord_reset_left = 4;
  int ord_spell = 0;
  int ord_pop_odds = 0;

  always @(posedge wr_clk) begin
    logic [2:0] tag;
    if (ord_reset_left > 0) begin
      ord_reset_left <= ord_reset_left - 1;
      ord_rst_n      <= 1'b0;
    end else if ($urandom_range(0, 1_999) == 0) begin
      ord_reset_left <= 3;
      ord_rst_n      <= 1'b0;
    end else begin
      ord_rst_n <= 1'b1;
    end
    if (ord_spell == 0) begin
      ord_spell    <= $urandom_range(50, 400);
      ord_pop_odds <= ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 12);
    end else begin
      ord_spell <= ord_spell - 1;
    end
    tag          = 3'($urandom());
    ord_tag_a    <= tag;
    ord_tag_b    <= tag + 3'($urandom_range(1, 7));
    ord_tag_port <= 1'($urandom());
    ord_tag_tc   <= 1'($urandom());
  end

  always @(negedge wr_clk) begin
    logic [2:0] id;
    logic [1:0] copy;
    logic [1:0] pop;
    logic [1:0] pop_tc;

    id     = 3'($urandom());
    copy   = 2'($urandom());
    pop_tc = 2'($urandom());
    for (int p = 0; p < 2; p++) begin
      if (u_qm_order.in_q[p][0][id] || u_qm_order.in_q[p][1][id] ||
          (u_qm_order.gone_live_r[p] && u_qm_order.gone_r[p] == id)) begin
        copy[p] = 1'b0;
      end
      pop[p] = (u_qm_order.pop_gap_r[p] == '0) && u_qm_order.head[p][pop_tc[p]].valid &&
               ($urandom_range(0, ord_pop_odds) == 0);
    end
    ord_commit <= (u_qm_order.commit_gap_r == '0) && ($urandom_range(0, 7) != 0);
    ord_copy   <= copy;
    ord_id     <= id;
    ord_port   <= 4'($urandom_range(0, 8));
    ord_tc     <= 1'($urandom());
    ord_pop    <= pop;
    ord_pop_tc <= pop_tc;
  end

  // Bank harness: requesters start new requests at random, and in bursts
  // all of them ask for bank 0 at once while one of them reads first words,
  // so the longest waits are reached
  int bank_reset_left = 4;
  int bank_burst = 0;
  int bank_passer = 0;
  int bank_grants = 0;
  int bank_wait_most = 0;
  logic [zt_qm_pkg::NUM_REQ-1:0] bank_hold = '0;

  always @(posedge wr_clk) begin
    if (bank_reset_left > 0) begin
      bank_reset_left <= bank_reset_left - 1;
      bank_rst_n      <= 1'b0;
      bank_watch      <= 5'($urandom_range(0, zt_qm_pkg::NUM_REQ - 1));
    end else if ($urandom_range(0, 9_999) == 0) begin
      bank_reset_left <= 3;
      bank_rst_n      <= 1'b0;
    end else begin
      bank_rst_n <= 1'b1;
    end
    if (bank_burst > 0) begin
      bank_burst <= bank_burst - 1;
    end else if ($urandom_range(0, 299) == 0) begin
      bank_burst  <= 8;
      bank_passer <= $urandom_range(0, zt_qm_pkg::NUM_REQ - 1);
    end
    // A request not granted at this edge is held, in reset too
    bank_hold <= u_qm_bank.req & ~u_qm_bank.gnt;
    for (int i = 0; i < zt_qm_pkg::NUM_REQ; i++) begin
      if (bank_rst_n && u_qm_bank.gnt[i]) begin
        bank_grants++;
        if (int'(u_qm_bank.waited_r[i]) > bank_wait_most) bank_wait_most = int'(u_qm_bank.waited_r[i]);
      end
    end
  end

  always @(negedge wr_clk) begin
    for (int i = 0; i < zt_qm_pkg::NUM_REQ; i++) begin
      if (!bank_hold[i]) begin
        bank_req[i].valid <= (bank_burst > 0) || ($urandom_range(0, 5) == 0);
        bank_req[i].first <= (bank_burst > 0) ? (i == bank_passer) : ($urandom_range(0, 3) == 0);
        bank_req[i].we    <= (i < zt_pkg::NUM_BPORTS) && ($urandom_range(0, 1) == 0);
        bank_req[i].bank  <= (bank_burst > 0) ? 2'd0 : 2'($urandom());
        bank_req[i].addr  <= 11'($urandom());
      end
    end
  end

  // Selection inputs change every cycle, with open times around the guard
  // band of the longest frames
  always @(posedge wr_clk) begin
    sel_gates      <= 8'($urandom());
    for (int c = 0; c < 8; c++) begin
      sel_open_left[c] <= 16'($urandom_range(1000, 20000));
      sel_qhead[c]     <= {1'($urandom_range(0, 2) != 0), 1'($urandom()), 11'($urandom_range(60, 1600))};
    end
    sel_busy       <= ($urandom_range(0, 15) == 0);
    sel_cfg        <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                       $urandom()};
    sel_ptp_tc     <= 3'($urandom());
    sel_local_head <= {1'($urandom_range(0, 7) == 0), 1'b1, 11'($urandom_range(60, 200))};
    // The lane holds its request until the grant and drops it one cycle later
    sel_seen <= u_sel.grant.valid;
    if (sel_seen) begin
      sel_req <= 1'b0;
    end else if (!sel_req) begin
      sel_req <= ($urandom_range(0, 3) == 0);
    end
    // No frame starts here, because the harness has no MAC and the start
    // assertions of selection follow the MAC's timing
    sel_tx_beat     <= zt_pkg::tx_beat_t'(21'($urandom()));
    sel_tx_beat.sof <= 1'b0;
    sel_tx_ready   <= 1'($urandom());
  end

  // Decision queue: random records, answers and back pressure
  longint dec_taken = 0;

  always @(posedge wr_clk) begin
    for (int i = 0; i < $bits(dec_pre); i += 32) begin
      dec_pre[i+:32] <= $urandom();
    end
    dec_pre_valid <= ($urandom_range(0, 2) == 0);
    dec_lkp       <= zt_pkg::lkp_rsp_t'({$urandom(), $urandom(), $urandom()});
    dec_lkp.valid <= ($urandom_range(0, 5) == 0);
    dec_ts        <= zt_pkg::ts_lkp_rsp_t'({$urandom(), $urandom(), $urandom()});
    dec_ts.valid  <= ($urandom_range(0, 5) == 0);
    dec_pick      <= ($urandom_range(0, 2) != 0);
    if (rr_rst_n && u_dec.pop) begin
      dec_taken <= dec_taken + 1;
    end
  end

  // Stream filter lane: frames of 1 to about 80 beats on lane 0, and
  // decisions without a stream handle, held back in spells so that lane 0
  // fills its queue of ended frames. A decision stays offered until it is
  // taken, and one for the frame being received is taken at once, because
  // that frame may still end too short to be kept.
  int  psf_spell = 0;
  bit  psf_hold = 1'b0;
  int  psf_pops = 0;
  int  psf_fills = 0;
  bit  psf_was_full = 1'b0;

  always @(posedge wr_clk) begin
    for (int l = 0; l < zt_pkg::NUM_BPORTS; l++) begin
      psf_beat[l]          <= '0;
      psf_beat[l].valid    <= (l == 0) && ($urandom_range(0, 3) != 0);
      psf_beat[l].sof      <= ($urandom_range(0, 39) == 0);
      psf_beat[l].eof      <= ($urandom_range(0, 39) == 0);
      psf_beat[l].hi_valid <= ($urandom_range(0, 7) != 0);
      psf_beat[l].data     <= 16'($urandom());
    end
    if (psf_spell == 0) begin
      psf_spell <= $urandom_range(50, 600);
      psf_hold  <= ($urandom_range(0, 1) == 0);
    end else begin
      psf_spell <= psf_spell - 1;
    end
    if (!(psf_dec.valid && !u_psf.dec_ready)) begin
      psf_dec          <= '0;
      psf_dec.in_port  <= 4'($urandom_range(0, 9));
      psf_dec.valid    <= !psf_hold && ($urandom_range(0, 3) == 0);
      psf_dec.tc       <= 3'($urandom());
      psf_dec.sh_valid <= 1'b0;
    end
    psf_ready <= (u_psf.count_r == '0) || ($urandom_range(0, 3) != 0);
    if (rr_rst_n && u_psf.pop) psf_pops++;
    psf_was_full <= rr_rst_n && u_psf.count_r == 2'd3;
    if (rr_rst_n && u_psf.count_r == 2'd3 && !psf_was_full) psf_fills++;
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

  int sel_grants = 0;
  int qm_walked = 0;
  int qm_lasts = 0;
  int qm_rounds = 0;
  int ord_pairs = 0;

  always @(posedge wr_clk) begin
    if (u_sel.grant.valid) sel_grants++;
    if (qm_rst_n && u_qm_walk.walk_ret) qm_walked++;
    if (qm_rst_n && u_qm_walk.copy_last) qm_lasts++;
    if (qm_rst_n && u_qm_buf.alloc_gnt != '0 && u_qm_buf.round_r[u_qm_buf.alloc_id] == u_qm_buf.R_BACK) qm_rounds++;
    if (ord_rst_n && u_qm_order.pop_tag && u_qm_order.pop_id[u_qm_order.tag_port_r] == u_qm_order.tag_b_r &&
        u_qm_order.b_next_r) ord_pairs++;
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
    arb_watch = 4'($urandom_range(0, 8));
    rr_rst_n <= 1'b1;
    repeat (40) @(posedge wr_clk);
    powered_up = 1'b1;
    repeat (CYCLES) @(posedge wr_clk);

    $display("buffer harnesses: %0d cells walked back, %0d last copies, %0d full rounds", qm_walked,
             qm_lasts, qm_rounds);
    $display("selection harness: %0d grants", sel_grants);
    $display("bank harness: %0d grants, longest wait %0d cycles", bank_grants, bank_wait_most);
    if (bank_grants < 100_000 || bank_wait_most < 20) begin
      $error("bank harness: %0d grants, longest wait %0d cycles", bank_grants, bank_wait_most);
      $fatal(1);
    end
    $display("queue harness: %0d tagged pairs left in order", ord_pairs);
    if (ord_pairs < 20) begin
      $error("queue harness: only %0d tagged pairs left in order", ord_pairs);
      $fatal(1);
    end
    if (sel_grants < 1000) begin
      $error("selection harness: only %0d grants", sel_grants);
      $fatal(1);
    end
    if (qm_walked < 1000 || qm_lasts < 100 || qm_rounds < 10) begin
      $error("buffer harnesses: %0d cells walked back, %0d last copies, %0d full rounds", qm_walked,
             qm_lasts, qm_rounds);
      $fatal(1);
    end
    $display("stream filter harness: %0d decisions of ended frames, queue full %0d times", psf_pops,
             psf_fills);
    if (psf_pops < 300 || psf_fills < 50) begin
      $error("stream filter harness: %0d decisions of ended frames, queue full %0d times", psf_pops,
             psf_fills);
      $fatal(1);
    end
    $display("arbiter harness: lane %0d served %0d times, at most %0d decisions ahead, %0d cycles waited",
             arb_watch, arb_served, arb_passed_most, arb_wait_most);
    if (arb_served < 1000) begin
      $error("arbiter harness: lane %0d served only %0d times", arb_watch, arb_served);
      $fatal(1);
    end
    if (pops < CYCLES / 4 || dec_taken < CYCLES / 20) begin
      $error("only %0d words passed the FIFO and %0d decisions left the queue", pops, dec_taken);
      $display("SUMMARY formal harnesses seed %0d cycles %0d words %0d resets %0d/%0d : FAIL",
               seed, CYCLES, pops, wr_resets, rd_resets);
      $fatal(1);
    end
    $display("SUMMARY formal harnesses seed %0d cycles %0d words %0d resets %0d/%0d : PASS", seed,
             CYCLES, pops, wr_resets, rd_resets);
    $finish;
  end

endmodule
