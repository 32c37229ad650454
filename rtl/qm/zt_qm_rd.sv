// =============================================================================
// zt_qm_rd.sv : egress reader, cells to egress words
// =============================================================================

module zt_qm_rd
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

    // Grant and queue heads of this port
    /* verilator lint_off UNUSEDSIGNAL */
    // queueMaxSDU is enforced by the egress editor, not by the reader
    input  eg_grant_t               i_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  head_info_t [NUM_TC-1:0] i_head,
    output logic                    o_pop,
    output logic       [  TC_W-1:0] o_pop_tc,

    // Writer progress
    input wr_prog_t [NUM_BPORTS-1:0] i_prog,
    input wr_prog_t [NUM_BPORTS-1:0] i_prog_end,
    input wr_fin_t  [NUM_BPORTS-1:0] i_fin,

    // Descriptor read
    output logic                   o_start_req,
    output logic      [CELL_W-1:0] o_start_id,
    input  logic                   i_start_gnt,
    input  desc_sof_t              i_sof_q,
    input  desc_dec_t              i_dec_q,

    // Bank read
    output bank_req_t                             o_bank_req,
    input  logic                                  i_bank_gnt,
    input  logic      [NUM_BANKS-1:0][WORD_W-1:0] i_bank_rdata,

    // Link read
    output logic              o_link_req,
    output logic [CELL_W-1:0] o_link_addr,
    input  logic              i_link_gnt,
    input  logic [CELL_W-1:0] i_link_data,

    // Cell return and charge release
    output logic                 o_ret_req,
    output logic    [CELL_W-1:0] o_ret_id,
    input  logic                 i_ret_gnt,
    output rd_rel_t              o_rel_cur,
    output rd_rel_t              o_rel_fin,

    // Egress count of a multicast frame
    output logic              o_ecnt_req,
    output logic [CELL_W-1:0] o_ecnt_id,
    input  logic              i_ecnt_gnt,
    input  logic              i_ecnt_done,
    input  logic              i_ecnt_last,

    // Chain to free, charged to this port's queue of class o_job_tc until
    // the walker has returned it
    output job_t              o_job,
    output logic [  TC_W-1:0] o_job_tc,
    input  logic              i_job_gnt,

    // Egress words
    output eg_word_t o_word,
    output desc_t    o_desc,
    input  logic     i_word_ready
);

  localparam bit HOST = (PORT == HOST_PORT);
  localparam int DEPTH = 3;

  typedef enum logic [2:0] {
    FS_IDLE      = 3'd0,
    FS_RET_LAST  = 3'd1,
    FS_RET_HEAD  = 3'd2,
    FS_ECNT      = 3'd3,
    FS_ECNT_WAIT = 3'd4,
    FS_JOB       = 3'd5
  } fin_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  logic                     run_r;
  logic       [ CELL_W-1:0] fx_r;
  logic       [ PORT_W-1:0] fport_r;
  logic       [   TC_W-1:0] ftc_r;
  logic                     known_r;
  logic       [  LEN_W-1:0] len_r;
  ferr_e                    err_r;
  logic                     skip_r;
  logic                     start_pend_r;
  logic                     start_wait_r;
  logic                     start_done_r;
  logic                     early_r;
  logic                     mcast_r;
  desc_t                    desc_r;

  logic       [ WIDX_W-1:0] k_r;
  logic       [ CELL_W-1:0] cell_r;
  logic       [NCELL_W-1:0] cidx_r;
  logic       [ CELL_W-1:0] nlink_r;
  logic                     nlink_ok_r;
  logic                     link_pend_r;
  logic                     link_wait_r;

  bank_req_t                req_r;
  eg_word_t                 req_meta_r;
  logic                     infl_r;
  logic       [ BANK_W-1:0] infl_bank_r;
  eg_word_t                 infl_meta_r;

  eg_word_t   [  DEPTH-1:0] fifo_r;
  logic       [        1:0] cnt_r;
  logic       [        1:0] sof_cnt_r;

  logic                     mret_r;
  logic       [ CELL_W-1:0] mret_id_r;
  logic       [   TC_W-1:0] mret_tc_r;

  fin_state_e               fs_r;
  logic       [ CELL_W-1:0] fz_id_r;
  logic       [ CELL_W-1:0] fz_last_r;
  logic       [NCELL_W-1:0] fz_cells_r;
  logic       [   TC_W-1:0] fz_tc_r;
  logic                     fz_rel_r;
  logic                     hold_v_r;
  logic       [ CELL_W-1:0] hold_id_r;
  logic       [ CELL_W-1:0] hold_last_r;
  logic       [NCELL_W-1:0] hold_cells_r;
  logic       [   TC_W-1:0] hold_tc_r;
  logic                     hold_mcast_r;
  logic                     hold_skip_r;
  job_t                     job_r;

  // ===========================================================================
  // Frame start
  // ===========================================================================

  head_info_t               head;
  logic                     start;
  logic                     head_fin;

  // Writer state by port number, the numbers past the last port empty
  wr_fin_t    [PORT_SLOTS-1:0] fin_of;
  wr_prog_t   [PORT_SLOTS-1:0] prog_of;
  wr_prog_t   [PORT_SLOTS-1:0] prog_end_of;

  always_comb begin
    fin_of      = '0;
    prog_of     = '0;
    prog_end_of = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      fin_of[p]      = i_fin[p];
      prog_of[p]     = i_prog[p];
      prog_end_of[p] = i_prog_end[p];
    end
  end

  always_comb begin
    head     = HOST ? i_head[0] : i_head[i_grant.tc];
    head_fin = fin_of[head.port].valid && (fin_of[head.port].id == head.id);
    if (HOST) begin
      start = i_ready && !run_r && !hold_v_r && head.valid && (head.known || head_fin);
    end else begin
      start = i_grant.valid && !i_grant.local_src;
    end
  end

  assign o_pop    = start;
  assign o_pop_tc = HOST ? '0 : i_grant.tc;

  // ===========================================================================
  // Writer progress of the frame
  // ===========================================================================

  logic               live_cur;
  logic               live_end;
  logic               live;
  logic [ WIDX_W-1:0] wcount;
  logic               fin_hit;
  logic [ WIDX_W-1:0] nwords;
  logic [NCELL_W-1:0] ncells;

  always_comb begin
    live_cur = prog_of[fport_r].active && (prog_of[fport_r].id == fx_r);
    live_end = prog_end_of[fport_r].active && (prog_end_of[fport_r].id == fx_r);
    live     = live_cur || live_end;
    wcount   = live_cur ? prog_of[fport_r].words : prog_end_of[fport_r].words;
    fin_hit  = fin_of[fport_r].valid && (fin_of[fport_r].id == fx_r);
    nwords   = words_of(len_r);
    ncells   = cells_of(len_r);
  end

  // ===========================================================================
  // Word issue
  // ===========================================================================

  logic              room;
  logic              word_ok;
  logic              new_cell;
  logic              cell_ok;
  logic              last_word;
  logic              issue;
  logic              skip_push;
  logic              handoff;
  logic [CELL_W-1:0] issue_cell;
  logic              need_link;
  logic              fin_free;
  logic              ret_fin;
  logic              mid_ret_ok;

  always_comb begin
    room = (32'(cnt_r) + 32'(infl_r) + 32'(req_r.valid)) < DEPTH;
    fin_free = !hold_v_r;
    word_ok = known_r ? (k_r < nwords) : (live && ((k_r + WIDX_W'(1)) < wcount));
    new_cell = (k_r[1:0] == 2'd0) && (k_r != '0);
    cell_ok = !new_cell || nlink_ok_r;
    last_word = known_r && (k_r == nwords - WIDX_W'(1));
    // A passed cell of a unicast frame goes back before the reader moves on
    mid_ret_ok = !new_cell || mcast_r || (cidx_r == '0) || !mret_r;
    issue_cell = new_cell ? nlink_r : cell_r;
    // The first read may go out with the descriptor read, because its data
    // reaches the output FIFO no earlier than the descriptor
    issue     = run_r && !skip_r && (start_done_r || start_wait_r || (o_start_req && i_start_gnt)) &&
                (!req_r.valid || i_bank_gnt) && room && word_ok &&
                cell_ok && mid_ret_ok && (!last_word || fin_free);
    skip_push = run_r && skip_r && start_done_r && (cnt_r < 2'(DEPTH)) && !infl_r &&
                !req_r.valid && fin_free;
    handoff = skip_push || (issue && last_word);
    need_link = known_r ? (cidx_r < (ncells - NCELL_W'(1))) :
                          (live && (32'(wcount) >= 4 * 32'(cidx_r) + 5));
  end

  // A MAC port's first bank read is loaded with the grant instead of a cycle
  // later, when no word of an earlier frame could still need the descriptor
  // register. Its word then waits at the FIFO head until the descriptor is
  // read.
  logic              head_cur;
  logic              head_end;
  logic [WIDX_W-1:0] head_words;
  logic              head_known;
  logic [ LEN_W-1:0] head_len;
  logic              head_skip;
  logic              early;

  always_comb begin
    head_cur   = prog_of[head.port].active && (prog_of[head.port].id == head.id);
    head_end   = prog_end_of[head.port].active && (prog_end_of[head.port].id == head.id);
    head_words = head_cur ? prog_of[head.port].words : prog_end_of[head.port].words;
    head_known = head.known || head_fin;
    head_len   = head_fin ? fin_of[head.port].len : head.len;
    head_skip  = (head.known && (head.err != FERR_NONE)) ||
                 (head_fin && (fin_of[head.port].err != FERR_NONE));
    early      = !HOST && start && !head_skip &&
                 (head_known ? (words_of(head_len) > WIDX_W'(1)) :
                               ((head_cur || head_end) && (head_words > WIDX_W'(1)))) &&
                 (!req_r.valid || i_bank_gnt) && room && (sof_cnt_r == '0) &&
                 !(infl_r && infl_meta_r.sof) && !(req_r.valid && req_meta_r.sof);
  end

  assign o_bank_req = req_r;
  assign o_link_req = link_pend_r;
  assign o_link_addr = cell_r;
  // The descriptor register is shared, so a start read waits until the sof
  // word of the previous frame has left.
  assign o_start_req = start_pend_r &&
                       (early_r || ((sof_cnt_r == '0) && !(infl_r && infl_meta_r.sof) &&
                                    !(req_r.valid && req_meta_r.sof)));
  assign o_start_id = fx_r;

  // ===========================================================================
  // Cell returns
  // ===========================================================================

  assign ret_fin = (fs_r == FS_RET_LAST) || (fs_r == FS_RET_HEAD);
  assign o_ret_req = ret_fin || mret_r;
  assign o_ret_id = ret_fin ? ((fs_r == FS_RET_LAST) ? fz_last_r : fz_id_r) : mret_id_r;

  always_comb begin
    o_rel_cur.tc     = mret_tc_r;
    o_rel_cur.amount = (i_ret_gnt && !ret_fin) ? NCELL_W'(1) : '0;
    o_rel_fin.tc     = fz_tc_r;
    o_rel_fin.amount = fz_rel_r ? fz_cells_r : ((i_ret_gnt && ret_fin) ? NCELL_W'(1) : '0);
  end

  assign o_ecnt_req = (fs_r == FS_ECNT);
  assign o_ecnt_id  = fz_id_r;
  assign o_job      = job_r;
  assign o_job_tc   = fz_tc_r;

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  logic     pop_word;
  logic     push_word;
  eg_word_t push_data;
  logic     head_out;

  assign head_out = (cnt_r != '0) &&
                    !(early_r && fifo_r[0].sof && (start_pend_r || start_wait_r));
  assign o_word   = head_out ? fifo_r[0] : '0;
  assign o_desc   = desc_r;
  assign pop_word = head_out && i_word_ready;

  always_comb begin
    push_word = infl_r || skip_push;
    push_data = infl_meta_r;
    if (infl_r) begin
      push_data.data = i_bank_rdata[infl_bank_r];
    end else begin
      push_data = '0;
      push_data.valid  = 1'b1;
      push_data.sof    = 1'b1;
      push_data.eof    = 1'b1;
      push_data.skip   = 1'b1;
      push_data.nbytes = 5'd1;
      push_data.err    = err_r;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      fx_r         <= '0;
      fport_r      <= '0;
      ftc_r        <= '0;
      known_r      <= 1'b0;
      len_r        <= '0;
      err_r        <= FERR_NONE;
      skip_r       <= 1'b0;
      start_pend_r <= 1'b0;
      start_wait_r <= 1'b0;
      start_done_r <= 1'b0;
      early_r      <= 1'b0;
      mcast_r      <= 1'b0;
      desc_r       <= '0;
      k_r          <= '0;
      cell_r       <= '0;
      cidx_r       <= '0;
      nlink_r      <= '0;
      nlink_ok_r   <= 1'b0;
      link_pend_r  <= 1'b0;
      link_wait_r  <= 1'b0;
      req_r        <= '0;
      req_meta_r   <= '0;
      infl_r       <= 1'b0;
      infl_bank_r  <= '0;
      infl_meta_r  <= '0;
      fifo_r       <= '0;
      cnt_r        <= '0;
      sof_cnt_r    <= '0;
      mret_r       <= 1'b0;
      mret_id_r    <= '0;
      mret_tc_r    <= '0;
      fs_r         <= FS_IDLE;
      fz_id_r      <= '0;
      fz_last_r    <= '0;
      fz_cells_r   <= '0;
      fz_tc_r      <= '0;
      fz_rel_r     <= 1'b0;
      job_r        <= '0;
      hold_v_r     <= 1'b0;
      hold_id_r    <= '0;
      hold_last_r  <= '0;
      hold_cells_r <= '0;
      hold_tc_r    <= '0;
      hold_mcast_r <= 1'b0;
      hold_skip_r  <= 1'b0;
    end else begin
      logic     [      1:0] cnt;
      logic     [      1:0] sof_cnt;
      eg_word_t [DEPTH-1:0] fifo;

      // Start of a frame
      if (start) begin
        run_r <= 1'b1;
        fx_r <= head.id;
        fport_r <= head.port;
        ftc_r <= HOST ? '0 : i_grant.tc;
        known_r <= head.known || head_fin;
        len_r <= head_fin ? fin_of[head.port].len : head.len;
        err_r <= head_fin ? fin_of[head.port].err : head.err;
        skip_r       <= (head.known && (head.err != FERR_NONE)) ||
                        (head_fin && (fin_of[head.port].err != FERR_NONE));
        start_pend_r <= 1'b1;
        start_done_r <= 1'b0;
        k_r <= '0;
        cell_r <= head.id;
        cidx_r <= '0;
        nlink_ok_r <= 1'b0;
      end else if (run_r && fin_hit) begin
        known_r <= 1'b1;
        len_r   <= fin_of[fport_r].len;
        err_r   <= fin_of[fport_r].err;
      end

      // Descriptor, read once no earlier start word is waiting
      if (o_start_req && i_start_gnt) begin
        start_pend_r <= 1'b0;
        start_wait_r <= 1'b1;
      end
      if (start) begin
        early_r <= early;
      end else if (start_wait_r) begin
        early_r <= 1'b0;
      end
      if (start_wait_r) begin
        start_wait_r <= 1'b0;
        start_done_r <= 1'b1;
        mcast_r <= i_dec_q.mcast;
        desc_r <= '{
            in_port: i_sof_q.in_port,
            tc: i_dec_q.tc,
            reason: i_dec_q.reason,
            ts_req: i_dec_q.ts_req,
            tag: i_dec_q.tag,
            rc_sec: i_sof_q.rc_sec,
            rc_ns: i_sof_q.rc_ns,
            rc_sub: i_sof_q.rc_sub,
            rr_acc: i_sof_q.rr_acc,
            tod_sec: i_sof_q.tod_sec,
            tod_ns: i_sof_q.tod_ns,
            ptp: i_dec_q.ptp,
            key: i_dec_q.key,
            ts_hit: i_dec_q.ts_hit,
            ts_corr: i_dec_q.ts_corr
        };
      end

      // Link of the current cell
      if (run_r && !start && !skip_r && need_link && !nlink_ok_r && !link_pend_r && !link_wait_r) begin
        link_pend_r <= 1'b1;
      end
      if (link_pend_r && i_link_gnt) begin
        link_pend_r <= 1'b0;
        link_wait_r <= 1'b1;
      end
      if (link_wait_r) begin
        link_wait_r <= 1'b0;
        nlink_r     <= i_link_data;
        nlink_ok_r  <= 1'b1;
      end

      // Issue one word
      if (issue) begin
        req_r.valid       <= 1'b1;
        req_r.first       <= (k_r == '0);
        req_r.we          <= 1'b0;
        req_r.bank        <= bank_of(fport_r, (LEN_W - 4)'(k_r));
        req_r.addr        <= issue_cell;
        req_meta_r        <= '0;
        req_meta_r.valid  <= 1'b1;
        req_meta_r.sof    <= (k_r == '0);
        req_meta_r.eof    <= last_word;
        req_meta_r.nbytes <= last_word ? 5'(len_r - {k_r[LEN_W-5:0], 4'b0000}) : 5'd16;
        req_meta_r.err    <= last_word ? err_r : FERR_NONE;
        k_r               <= k_r + WIDX_W'(1);
        if (new_cell) begin
          cell_r     <= nlink_r;
          cidx_r     <= cidx_r + NCELL_W'(1);
          nlink_ok_r <= 1'b0;
          if (!mcast_r && (cidx_r != '0)) begin
            mret_r    <= 1'b1;
            mret_id_r <= cell_r;
            mret_tc_r <= ftc_r;
          end
        end
      end else if (req_r.valid && i_bank_gnt) begin
        req_r.valid <= 1'b0;
      end
      if (early) begin
        req_r.valid       <= 1'b1;
        req_r.first       <= 1'b1;
        req_r.we          <= 1'b0;
        req_r.bank        <= bank_of(head.port, '0);
        req_r.addr        <= head.id;
        req_meta_r        <= '0;
        req_meta_r.valid  <= 1'b1;
        req_meta_r.sof    <= 1'b1;
        req_meta_r.nbytes <= 5'd16;
        k_r               <= WIDX_W'(1);
      end

      if (handoff) begin
        run_r <= 1'b0;
      end

      infl_r      <= req_r.valid && i_bank_gnt;
      infl_bank_r <= req_r.bank;
      infl_meta_r <= req_meta_r;

      if (mret_r && i_ret_gnt && !ret_fin) begin
        mret_r <= 1'b0;
      end

      // Output FIFO
      cnt     = cnt_r;
      sof_cnt = sof_cnt_r;
      fifo    = fifo_r;
      if (pop_word) begin
        if (fifo[0].sof) begin
          sof_cnt = sof_cnt - 2'd1;
        end
        for (int i = 0; i < DEPTH - 1; i++) begin
          fifo[i] = fifo[i+1];
        end
        cnt = cnt - 2'd1;
      end
      if (push_word) begin
        fifo[cnt] = push_data;
        cnt = cnt + 2'd1;
        if (push_data.sof) begin
          sof_cnt = sof_cnt + 2'd1;
        end
      end
      fifo_r    <= fifo;
      cnt_r     <= cnt;
      sof_cnt_r <= sof_cnt;

      // Finish of the frame
      fz_rel_r  <= 1'b0;
      // A finished frame waits in a holding slot while the previous one is
      // still returning cells or updating its egress count, so the next
      // frame is read at full speed meanwhile.
      if (handoff) begin
        hold_v_r     <= 1'b1;
        hold_id_r    <= fx_r;
        hold_last_r  <= issue ? issue_cell : cell_r;
        hold_cells_r <= ncells;
        hold_tc_r    <= ftc_r;
        hold_mcast_r <= mcast_r;
        hold_skip_r  <= skip_r;
      end
      if (hold_v_r && (fs_r == FS_IDLE) && !fz_rel_r) begin
        hold_v_r   <= 1'b0;
        fz_id_r    <= hold_id_r;
        fz_last_r  <= hold_last_r;
        fz_cells_r <= hold_cells_r;
        fz_tc_r    <= hold_tc_r;
        if (!hold_mcast_r && !hold_skip_r) begin
          fs_r <= (hold_last_r != hold_id_r) ? FS_RET_LAST : FS_RET_HEAD;
        end else begin
          fs_r <= hold_mcast_r ? FS_ECNT : FS_JOB;
        end
      end else begin
        case (fs_r)
          FS_RET_LAST: begin
            if (i_ret_gnt) begin
              fs_r <= FS_RET_HEAD;
            end
          end
          FS_RET_HEAD: begin
            if (i_ret_gnt) begin
              fs_r <= FS_IDLE;
            end
          end
          FS_ECNT: begin
            if (i_ecnt_gnt) begin
              fs_r <= FS_ECNT_WAIT;
            end
          end
          // Another copy still holds the cells, so only the last copy's
          // charge waits for the walker
          FS_ECNT_WAIT: begin
            if (i_ecnt_done) begin
              fs_r     <= i_ecnt_last ? FS_JOB : FS_IDLE;
              fz_rel_r <= !i_ecnt_last;
            end
          end
          FS_JOB: begin
            if (!job_r.valid) begin
              job_r <= '{valid: 1'b1, head: fz_id_r, cells: fz_cells_r};
            end else if (i_job_gnt) begin
              job_r <= '0;
              fs_r  <= FS_IDLE;
            end
          end
          default: begin
            fs_r <= FS_IDLE;
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (!HOST) begin : g_grant
    a_grant_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> head.valid);

    a_grant_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !run_r);
  end

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_word |-> ((cnt_r < 2'(DEPTH)) || pop_word));

  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_word.valid && !i_word_ready) |=> (o_word.valid && $stable(
      o_word
  )));

  a_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && !known_r) |-> (live && (k_r < wcount)));

  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_wait_r |-> (early_r || (sof_cnt_r == '0)));

  a_early_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) early_r |-> (sof_cnt_r <= 2'd1));

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_r.valid && !i_bank_gnt) |=> $stable(
      req_r
  ));

  // A frame of unknown length is held by its writer until its status comes,
  // or the reader waits for a word that is never counted
  a_followed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (run_r && !known_r) |-> (live || fin_hit));
`endif

endmodule
