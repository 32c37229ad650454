// =============================================================================
// zt_qm_buf_fv.sv : free list, links and egress counts together
// =============================================================================

module zt_qm_buf_fv #(
    parameter int NB    = 3,
    parameter int CELLS = 16,
    parameter int CW    = $clog2(CELLS),
    parameter int PRE   = 3 * NB,
    parameter int MAXC  = 4,
    parameter int JOBS  = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [        NB-1:0] i_alloc_req,
    input logic [        NB-1:0] i_alloc_pair,
    input logic [        NB-1:0] i_link_rd_req,
    input logic [NB-1:0][CW-1:0] i_link_rd_addr,
    input logic [           2:0] i_act,
    input logic [           1:0] i_port,
    input logic [        CW-1:0] i_a,
    input logic [        CW-1:0] i_b,
    input logic [           2:0] i_n,
    input logic [        NB-1:0] i_mask,
    input logic [           2:0] i_tc
);

  import zt_qm_pkg::job_t;
  import zt_qm_pkg::walk_rel_t;

  localparam int NREQ = 2 * NB;
  localparam int NRET = NB + 1;
  localparam int WORDS = CELLS / 4;
  localparam int PTR_W = $clog2(WORDS);

  typedef enum logic [2:0] {
    S_FREE  = 3'd0,
    S_POOL  = 3'd1,
    S_FRAME = 3'd2,
    S_WALK  = 3'd3,
    S_RET   = 3'd4
  } cell_state_e;

  typedef enum logic [2:0] {
    A_NONE = 3'd0,
    A_LINK = 3'd1,
    A_RET  = 3'd2,
    A_JOB  = 3'd3,
    A_SET  = 3'd4,
    A_COPY = 3'd5
  } act_e;

  // Steps of one cell's round, for the cover
  typedef enum logic [2:0] {
    R_NONE   = 3'd0,
    R_ALLOC  = 3'd1,
    R_LINKED = 3'd2,
    R_COPIED = 3'd3,
    R_BACK   = 3'd4
  } round_e;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic [NB-1:0]           alloc_gnt;
  logic [CW-1:0]           alloc_id;
  logic [CW-1:0]           alloc_id2;
  logic                    alloc_two;
  logic                    take_two;
  logic [CW:0]             free_count;
  logic                    ready;
  logic [NRET-1:0]         ret_req;
  logic [NRET-1:0][CW-1:0] ret_id;
  logic [NRET-1:0]         ret_gnt;
  logic [NB-1:0]           ret_req_r;
  logic [NB-1:0][CW-1:0]   ret_id_r;

  logic [NB-1:0]           link_wr_req_r;
  logic [NB-1:0][CW-1:0]   link_wr_addr_r;
  logic [NB-1:0][CW-1:0]   link_wr_data_r;
  logic [NB-1:0]           link_wr_req;
  logic [NB-1:0][CW-1:0]   link_wr_addr;
  logic [NB-1:0][CW-1:0]   link_wr_data;
  logic [NB-1:0]           link_wr_gnt;
  job_t [NREQ-1:0]         job_r;
  job_t [NREQ-1:0]         job;
  logic [NREQ-1:0][2:0]    job_tc_r;
  logic [NREQ-1:0][2:0]    job_tc;
  logic [NREQ-1:0]         job_gnt;
  walk_rel_t               walk_rel;
  logic                    walk_req;
  logic [CW-1:0]           walk_id;
  logic                    walk_ret;

  logic                    set;
  logic [NB-1:0]           copy_req_r;
  logic [NB-1:0][CW-1:0]   copy_id_r;
  logic [NB-1:0]           copy_gnt;
  logic [NB-1:0]           copy_done;
  logic                    copy_last;

  assign take_two = |(alloc_gnt & i_alloc_pair) && alloc_two;
  assign ret_req  = {walk_req, ret_req_r};
  assign ret_id   = {walk_id, ret_id_r};
  assign walk_ret = ret_gnt[NB];

  zt_qm_free #(
      .NUM_BPORTS(NB),
      .NUM_CELLS (CELLS),
      .CELL_W    (CW),
      .PRE_CELLS (PRE),
      .FREE_WORDS(WORDS),
      .FREE_PTR_W(PTR_W),
      .NUM_RET   (NRET)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_ready     (ready),
      .i_alloc_req (i_alloc_req),
      .i_alloc_pair(i_alloc_pair),
      .o_alloc_gnt (alloc_gnt),
      .o_alloc_id  (alloc_id),
      .o_alloc_id2 (alloc_id2),
      .o_alloc_two (alloc_two),
      .i_ret_req   (ret_req),
      .i_ret_id    (ret_id),
      .o_ret_gnt   (ret_gnt),
      .o_free_count(free_count)
  );

  zt_qm_link #(
      .NUM_BPORTS(NB),
      .NUM_CELLS (CELLS),
      .CELL_W    (CW),
      .NUM_REQ   (NREQ),
      .NUM_JOB   (NREQ),
      .JOB_DEPTH (JOBS)
  ) u_link (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_req   (link_wr_req),
      .i_wr_addr  (link_wr_addr),
      .i_wr_data  (link_wr_data),
      .o_wr_gnt   (link_wr_gnt),
      .i_rd_req   (i_link_rd_req),
      .i_rd_addr  (i_link_rd_addr),
      .o_rd_gnt   (),
      .o_rd_data  (),
      .i_job      (job),
      .i_job_tc   (job_tc),
      .o_job_gnt  (job_gnt),
      .o_walk_rel (walk_rel),
      .o_ret_req  (walk_req),
      .o_ret_id   (walk_id),
      .i_ret_gnt  (walk_ret)
  );

  zt_qm_ecnt #(
      .NUM_BPORTS(NB),
      .NUM_CELLS (CELLS),
      .CELL_W    (CW)
  ) u_ecnt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_set     (set),
      .i_set_id  (i_a),
      .i_set_mask(i_mask),
      .i_req     (copy_req_r),
      .i_id      (copy_id_r),
      .o_gnt     (copy_gnt),
      .o_done    (copy_done),
      .o_last    (copy_last)
  );

  // ===========================================================================
  // Cell owners
  // ===========================================================================

  // A cell is in the free list, held by a port (pool), in a frame whose links
  // are final, in a chain handed to the walker, or on its way back from a
  // port. A pool cell with a link write outstanding is locked, so no frame
  // takes it and no port returns it before its link is written.
  cell_state_e [CELLS-1:0]         state_r;
  round_e      [CELLS-1:0]         round_r;
  logic        [CELLS-1:0][CW-1:0] link_r;
  logic        [CELLS-1:0]         linked_r;
  logic        [CELLS-1:0][NB-1:0] copies_r;
  logic        [CELLS-1:0][   1:0] remain_r;
  logic        [CELLS-1:0][   2:0] frame_len_r;
  logic        [CELLS-1:0][   2:0] frame_tc_r;
  logic        [NB-1:0]            copy_busy_r;
  logic        [CELLS-1:0]         locked;

  always_comb begin
    locked = '0;
    for (int p = 0; p < NB; p++) begin
      if (link_wr_req_r[p]) begin
        locked[link_wr_addr_r[p]] = 1'b1;
      end
    end
  end

  function automatic logic [MAXC-1:0][CW-1:0] chain_of(input logic [CW-1:0] head);
    logic [MAXC-1:0][CW-1:0] ids;
    ids[0] = head;
    for (int i = 1; i < MAXC; i++) begin
      ids[i] = link_r[ids[i-1]];
    end
    return ids;
  endfunction

  function automatic logic chain_ok(input logic [CW-1:0] head, input logic [2:0] n);
    logic [MAXC-1:0][CW-1:0] ids;
    logic ok;
    ids = chain_of(head);
    ok  = (n != '0) && (n <= 3'(MAXC));
    for (int i = 0; i < MAXC; i++) begin
      if (i < int'(n)) begin
        ok = ok && (state_r[ids[i]] == S_POOL) && !locked[ids[i]];
        if (i < int'(n) - 1) begin
          ok = ok && linked_r[ids[i]];
        end
        for (int j = 0; j < i; j++) begin
          ok = ok && (ids[i] != ids[j]);
        end
      end
    end
    return ok;
  endfunction

  function automatic logic [CELLS-1:0] members(input logic [CW-1:0] head, input logic [2:0] n);
    logic [MAXC-1:0][CW-1:0] ids;
    logic [CELLS-1:0] m;
    ids = chain_of(head);
    m   = '0;
    for (int i = 0; i < MAXC; i++) begin
      if (i < int'(n)) begin
        m[ids[i]] = 1'b1;
      end
    end
    return m;
  endfunction

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Writers ask for cells from free inputs. Beside that, one request a
  // cycle, and a request that breaks the ownership rules is dropped here, so
  // every input sequence is legal. A new link write or job is shown in the
  // cycle it is made and held until its grant.
  act_e             act;
  logic             port_ok;
  logic             do_link;
  logic             do_ret;
  logic             do_job;
  logic             do_copy;
  logic [CELLS-1:0] new_frame;
  logic [CELLS-1:0] to_walk;

  assign act     = act_e'(i_act);
  assign port_ok = (int'(i_port) < NB);

  always_comb begin
    do_link = (act == A_LINK) && port_ok && !link_wr_req_r[i_port] &&
              (state_r[i_a] == S_POOL) && !locked[i_a];
    do_ret  = (act == A_RET) && port_ok && !ret_req_r[i_port] &&
              (state_r[i_a] == S_POOL) && !locked[i_a];
    do_job  = (act == A_JOB) && port_ok && !job_r[i_port].valid && chain_ok(i_a, i_n);
    set     = (act == A_SET) && ($countones(i_mask) > 1) && chain_ok(i_a, i_n);
    do_copy = (act == A_COPY) && port_ok && !copy_req_r[i_port] && !copy_busy_r[i_port] &&
              !job_r[NB+int'(i_port)].valid && copies_r[i_a][i_port];

    link_wr_req  = link_wr_req_r;
    link_wr_addr = link_wr_addr_r;
    link_wr_data = link_wr_data_r;
    job          = job_r;
    job_tc       = job_tc_r;
    for (int p = 0; p < NB; p++) begin
      if (do_link && int'(i_port) == p) begin
        link_wr_req[p]  = 1'b1;
        link_wr_addr[p] = i_a;
        link_wr_data[p] = i_b;
      end
      if (do_job && int'(i_port) == p) begin
        job[p]    = '{valid: 1'b1, head: $bits(job_r[0].head)'(i_a), cells: $bits(job_r[0].cells)'(i_n)};
        job_tc[p] = i_tc;
      end
    end

    new_frame = members(i_a, i_n);
    to_walk   = '0;
    for (int r = 0; r < NREQ; r++) begin
      if (job_gnt[r]) begin
        to_walk = to_walk | members(CW'(job[r].head), 3'(job[r].cells));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CELLS; c++) begin
        state_r[c] <= (c < PRE) ? S_POOL : S_FREE;
      end
      round_r        <= '0;
      linked_r       <= '0;
      copies_r       <= '0;
      remain_r       <= '0;
      frame_len_r    <= '0;
      frame_tc_r     <= '0;
      job_tc_r       <= '0;
      copy_busy_r    <= '0;
      copy_req_r     <= '0;
      copy_id_r      <= '0;
      link_wr_req_r  <= '0;
      link_wr_addr_r <= '0;
      link_wr_data_r <= '0;
      job_r          <= '0;
      ret_req_r      <= '0;
      ret_id_r       <= '0;
    end else begin

      // Allocation
      if (|alloc_gnt) begin
        state_r[alloc_id]  <= S_POOL;
        linked_r[alloc_id] <= 1'b0;
        round_r[alloc_id]  <= R_ALLOC;
        if (take_two) begin
          state_r[alloc_id2]  <= S_POOL;
          linked_r[alloc_id2] <= 1'b0;
          round_r[alloc_id2]  <= R_ALLOC;
        end
      end

      // New requests
      if (do_ret) begin
        state_r[i_a]         <= S_RET;
        ret_req_r[i_port]    <= 1'b1;
        ret_id_r[i_port]     <= i_a;
      end
      if (do_job || set) begin
        for (int c = 0; c < CELLS; c++) begin
          if (new_frame[c]) begin
            state_r[c] <= S_FRAME;
            if (set && round_r[c] == R_LINKED) begin
              round_r[c] <= R_COPIED;
            end
          end
        end
      end
      if (set) begin
        copies_r[i_a]    <= i_mask;
        remain_r[i_a]    <= 2'($countones(i_mask));
        frame_len_r[i_a] <= i_n;
        frame_tc_r[i_a]  <= i_tc;
      end
      if (do_copy) begin
        copy_req_r[i_port] <= 1'b1;
        copy_id_r[i_port]  <= i_a;
      end

      // Grants
      link_wr_req_r  <= link_wr_req & ~link_wr_gnt;
      link_wr_addr_r <= link_wr_addr;
      link_wr_data_r <= link_wr_data;
      for (int r = 0; r < NREQ; r++) begin
        job_r[r]    <= job[r];
        job_tc_r[r] <= job_tc[r];
        if (job_gnt[r]) begin
          job_r[r].valid <= 1'b0;
        end
      end
      for (int p = 0; p < NB; p++) begin
        if (ret_gnt[p]) begin
          ret_req_r[p]          <= 1'b0;
          state_r[ret_id_r[p]]  <= S_FREE;
        end
        if (link_wr_gnt[p]) begin
          link_r[link_wr_addr[p]]   <= link_wr_data[p];
          linked_r[link_wr_addr[p]] <= 1'b1;
          if (round_r[link_wr_addr[p]] == R_ALLOC) begin
            round_r[link_wr_addr[p]] <= R_LINKED;
          end
        end
        if (copy_gnt[p]) begin
          copy_req_r[p]             <= 1'b0;
          copy_busy_r[p]            <= 1'b1;
          copies_r[copy_id_r[p]][p] <= 1'b0;
        end
        if (copy_done[p]) begin
          copy_busy_r[p]         <= 1'b0;
          remain_r[copy_id_r[p]] <= remain_r[copy_id_r[p]] - 2'd1;
          if (copy_last) begin
            job_r[NB+p] <= '{valid: 1'b1, head: $bits(job_r[0].head)'(copy_id_r[p]),
                             cells: $bits(job_r[0].cells)'(frame_len_r[copy_id_r[p]])};
            job_tc_r[NB+p] <= frame_tc_r[copy_id_r[p]];
          end
        end
      end
      for (int c = 0; c < CELLS; c++) begin
        if (to_walk[c]) begin
          state_r[c] <= S_WALK;
        end
      end
      if (walk_ret) begin
        state_r[walk_id] <= S_FREE;
        if (round_r[walk_id] == R_COPIED) begin
          round_r[walk_id] <= R_BACK;
        end
      end
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic [CW:0]              free_cells;
  logic [CELLS-1:0]         walking;
  logic                     walk_more_r;
  logic [CW-1:0]            walk_next_r;
  logic [CELLS-1:0]         head_r;
  logic [CELLS-1:0][   2:0] head_len_r;
  logic [CELLS-1:0][   2:0] head_src_r;
  logic [CELLS-1:0][   2:0] head_tc_r;
  logic [2:0]               cur_len_r;
  logic [2:0]               cur_count_r;
  logic [2:0]               cur_src_r;
  logic [2:0]               cur_tc_r;
  logic [2:0]               walk_len;
  logic [2:0]               walk_count;
  logic [2:0]               walk_src;
  logic [2:0]               walk_tc;

  // Each chain handed to the walker is recorded at its head with its length,
  // requester and class, and the record of the chain being walked is carried
  // along until its last cell is back. Whether the walker owes a next cell is
  // taken from its own count, which keeps the bounded run as fast as before.
  always_comb begin
    walk_len   = walk_more_r ? cur_len_r : head_len_r[walk_id];
    walk_count = walk_more_r ? cur_count_r + 3'd1 : 3'd1;
    walk_src   = walk_more_r ? cur_src_r : head_src_r[walk_id];
    walk_tc    = walk_more_r ? cur_tc_r : head_tc_r[walk_id];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_more_r <= 1'b0;
      walk_next_r <= '0;
      head_r      <= '0;
      head_len_r  <= '0;
      head_src_r  <= '0;
      head_tc_r   <= '0;
      cur_len_r   <= '0;
      cur_count_r <= '0;
      cur_src_r   <= '0;
      cur_tc_r    <= '0;
    end else begin
      for (int r = 0; r < NREQ; r++) begin
        if (job_gnt[r]) begin
          head_r[CW'(job[r].head)]     <= 1'b1;
          head_len_r[CW'(job[r].head)] <= 3'(job[r].cells);
          head_src_r[CW'(job[r].head)] <= 3'(r);
          head_tc_r[CW'(job[r].head)]  <= job_tc[r];
        end
      end
      if (walk_ret) begin
        head_r[walk_id] <= 1'b0;
        walk_more_r     <= u_link.left_r > zt_qm_pkg::NCELL_W'(1);
        walk_next_r     <= link_r[walk_id];
        cur_len_r       <= walk_len;
        cur_count_r     <= walk_count;
        cur_src_r       <= walk_src;
        cur_tc_r        <= walk_tc;
      end
    end
  end

  always_comb begin
    free_cells = '0;
    for (int c = 0; c < CELLS; c++) begin
      free_cells = free_cells + (CW + 1)'(state_r[c] == S_FREE);
      walking[c] = (state_r[c] == S_WALK);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Free list: a cell is handed out only from the free state and only once,
  // and the count of free cells matches the record, so none is lost
  a_alloc_free :
  assert property (@(posedge i_clk) !i_rst_n || alloc_gnt == '0 || state_r[alloc_id] == S_FREE);

  a_alloc_pair :
  assert property (@(posedge i_clk) !i_rst_n || !take_two || (state_r[alloc_id2] == S_FREE && alloc_id2 != alloc_id));

  a_alloc_ready :
  assert property (@(posedge i_clk) !i_rst_n || alloc_gnt == '0 || ready);

  a_free_count :
  assert property (@(posedge i_clk) !i_rst_n || !ready || free_count == free_cells);

  // Walker and egress counts: only handed chains come back, each cell once,
  // in order, and a multicast chain only after its last copy
  a_walk_ret :
  assert property (@(posedge i_clk) !i_rst_n || !walk_req || state_r[walk_id] == S_WALK);

  a_walk_order :
  assert property (@(posedge i_clk) !i_rst_n || !walk_req || !walk_more_r || walk_id == walk_next_r);

  a_walk_drained :
  assert property (@(posedge i_clk) !i_rst_n || u_link.act_r || u_link.count_r != '0 || walking == '0);

  for (genvar p = 0; p < NB; p++) begin : g_copy
    a_done_owner :
    assert property (@(posedge i_clk) !i_rst_n || !copy_done[p] || copy_busy_r[p]);

    a_last_copy :
    assert property (@(posedge i_clk) !i_rst_n || !copy_done[p] || copy_last == (remain_r[copy_id_r[p]] == 2'd1));
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Every unit state tied to the record, for the induction. The simulator
  // checks them at the harness defaults as well.
`ifndef FORMAL
`define ZT_QM_BUF_INV
`endif
`ifdef FORMAL_INV
`define ZT_QM_BUF_INV
`endif

`ifdef ZT_QM_BUF_INV
  // Slots of the free list's accumulator, pop buffer and RAM. The words from
  // the read pointer on, with a word still on its way out, hold free cells.
  localparam int SLOTS = 4 + 8 + 4 * WORDS;

  logic [PTR_W-1:0]         first_word;
  logic [PTR_W+1:0]         live_words;
  logic [PTR_W-1:0]         pend_word;
  logic                     pend_ok;
  logic [SLOTS-1:0]         slot_live;
  logic [SLOTS-1:0][CW-1:0] slot_id;
  logic                     slot_free;
  logic                     slot_apart;
  logic [CELLS-1:0]         free_state;
  logic [CELLS-1:0]         init_free;

  always_comb begin
    first_word = u_free.rd_ptr_r - PTR_W'(u_free.rd_pend_r);
    live_words = (PTR_W + 2)'(u_free.words_r) + (PTR_W + 2)'(u_free.rd_pend_r);
    pend_word  = u_free.rd_ptr_r - PTR_W'(1);
    for (int k = 0; k < 4; k++) begin
      slot_live[k] = (k < int'(u_free.acc_cnt_r));
      slot_id[k]   = u_free.acc_r[k];
    end
    for (int k = 0; k < 8; k++) begin
      slot_live[4+k] = (k < int'(u_free.pop_cnt_r));
      slot_id[4+k]   = u_free.pop_r[k];
    end
    pend_ok = 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      if (PTR_W'(w) == pend_word && u_free.ram_rdata != u_free.u_ram.g_flops.mem[w]) begin
        pend_ok = 1'b0;
      end
      for (int k = 0; k < 4; k++) begin
        slot_live[12+4*w+k] = ({1'b0, PTR_W'(PTR_W'(w) - first_word)} < live_words);
        slot_id[12+4*w+k]   = u_free.u_ram.g_flops.mem[w][k*CW+:CW];
      end
    end
    slot_free  = 1'b1;
    slot_apart = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      slot_free = slot_free && (!slot_live[i] || state_r[slot_id[i]] == S_FREE);
      for (int j = i + 1; j < SLOTS; j++) begin
        slot_apart = slot_apart && !(slot_live[i] && slot_live[j] && slot_id[i] == slot_id[j]);
      end
    end
    for (int c = 0; c < CELLS; c++) begin
      free_state[c] = (state_r[c] == S_FREE);
      init_free[c]  = (c >= PRE);
    end
  end

  // Counts in range, and the free list's own state while it fills: the
  // words written so far hold the cells after the pre-allocated ones, and
  // nothing else is live
  localparam int INIT_FULL = (CELLS - PRE) / 4;

  logic count_ok;
  logic fill_ok;

  always_comb begin
    count_ok = (u_free.acc_cnt_r <= 3'd4) && (u_free.pop_cnt_r <= 4'd8) &&
               (!u_free.rd_pend_r || u_free.pop_cnt_r <= 4'd4);
    fill_ok  = (int'(u_free.init_cnt_r) < INIT_FULL) && (u_free.rd_ptr_r == '0) && !u_free.rd_pend_r &&
               (u_free.pop_cnt_r == '0) && (u_free.acc_cnt_r == '0) && (u_free.words_r == '0);
    for (int w = 0; w < WORDS; w++) begin
      for (int k = 0; k < 4; k++) begin
        if (PTR_W'(w) < u_free.init_cnt_r && u_free.u_ram.g_flops.mem[w][k*CW+:CW] != CW'(PRE + 4 * w + k)) begin
          fill_ok = 1'b0;
        end
      end
    end
  end

  // Chains held by the walker, by pending jobs and by undecided multicast
  // frames. Every cell of a chain is in the state of its holder, the links
  // between them are written, and no cell is in two chains.
  function automatic logic chain_in(input logic [CW-1:0] head, input logic [2:0] n, input cell_state_e st);
    logic [MAXC-1:0][CW-1:0] ids;
    logic ok;
    ids = chain_of(head);
    ok  = (n != '0) && (n <= 3'(MAXC));
    for (int i = 0; i < MAXC; i++) begin
      if (i < int'(n)) begin
        ok = ok && (state_r[ids[i]] == st);
        if (i < int'(n) - 1) begin
          ok = ok && linked_r[ids[i]];
        end
        for (int j = 0; j < i; j++) begin
          ok = ok && (ids[i] != ids[j]);
        end
      end
    end
    return ok;
  endfunction

  localparam int JOB_PTR_W = $clog2(JOBS);

  logic [JOBS-1:0]      fifo_live;
  logic                 fifo_ok;
  logic                 active_ok;
  logic                 jobs_ok;
  logic                 frames_ok;
  logic [CELLS-1:0]     walk_cov;
  logic [CELLS-1:0]     walk_twice;
  logic [CELLS-1:0]     frame_cov;
  logic [CELLS-1:0]     frame_twice;
  logic [CELLS-1:0]     ret_cov;
  logic                 ret_ok;
  logic                 lock_ok;
  logic                 link_ok;
  logic [CELLS-1:0]     walk_state;
  logic [CELLS-1:0]     frame_state;
  logic [CELLS-1:0]     ret_state;

  always_comb begin
    fifo_ok    = (u_link.count_r <= (JOB_PTR_W + 1)'(JOBS)) &&
                 (JOB_PTR_W'(u_link.wr_ptr_r - u_link.rd_ptr_r) == JOB_PTR_W'(u_link.count_r));
    walk_cov   = '0;
    walk_twice = '0;
    for (int i = 0; i < JOBS; i++) begin
      logic [CW-1:0] h;
      fifo_live[i] = ({1'b0, JOB_PTR_W'(JOB_PTR_W'(i) - u_link.rd_ptr_r)} < u_link.count_r);
      h = CW'(u_link.fifo_r[i].head);
      if (fifo_live[i]) begin
        fifo_ok = fifo_ok && (u_link.fifo_r[i].head == $bits(job_r[0].head)'(h)) &&
                  (u_link.fifo_r[i].cells <= zt_qm_pkg::NCELL_W'(MAXC)) &&
                  chain_in(h, 3'(u_link.fifo_r[i].cells), S_WALK) &&
                  head_r[h] && (head_len_r[h] == 3'(u_link.fifo_r[i].cells)) &&
                  (head_src_r[h] == 3'(u_link.fifo_src_r[i])) && (head_tc_r[h] == u_link.fifo_tc_r[i]) &&
                  (u_link.fifo_src_r[i] < 3'(NREQ));
        walk_twice = walk_twice | (walk_cov & members(h, 3'(u_link.fifo_r[i].cells)));
        walk_cov   = walk_cov | members(h, 3'(u_link.fifo_r[i].cells));
      end
    end

    // The chain being walked, from its next cell on
    active_ok = 1'b1;
    if (u_link.act_r) begin
      active_ok = (u_link.left_r <= zt_qm_pkg::NCELL_W'(MAXC)) &&
                  chain_in(u_link.cell_r, 3'(u_link.left_r), S_WALK) &&
                  (!u_link.fetched_r || (u_link.left_r > 6'd1 && u_link.next_r == link_r[u_link.cell_r])) &&
                  (!u_link.walk_pend_r || (u_link.left_r > 6'd1 && !u_link.fetched_r &&
                                           u_link.ram_rdata == link_r[u_link.cell_r]));
      if (walk_more_r) begin
        active_ok = active_ok && (u_link.cell_r == walk_next_r) && (3'(u_link.cells_r) == cur_len_r) &&
                    (u_link.cells_r <= 6'(MAXC)) && (3'(u_link.src_r) == cur_src_r) &&
                    (u_link.src_r < 3'(NREQ)) && (u_link.tc_r == cur_tc_r) &&
                    (cur_count_r < cur_len_r) && (3'(u_link.left_r) == cur_len_r - cur_count_r);
      end else begin
        active_ok = active_ok && head_r[u_link.cell_r] && (u_link.left_r == u_link.cells_r) &&
                    (u_link.src_r < 3'(NREQ)) &&
                    (head_len_r[u_link.cell_r] == 3'(u_link.cells_r)) &&
                    (head_src_r[u_link.cell_r] == 3'(u_link.src_r)) && (head_tc_r[u_link.cell_r] == u_link.tc_r);
      end
      walk_twice = walk_twice | (walk_cov & members(u_link.cell_r, 3'(u_link.left_r)));
      walk_cov   = walk_cov | members(u_link.cell_r, 3'(u_link.left_r));
    end else begin
      active_ok = !walk_more_r && !u_link.fetched_r && !u_link.walk_pend_r;
    end

    // Pending jobs and undecided multicast frames
    jobs_ok     = 1'b1;
    frame_cov   = '0;
    frame_twice = '0;
    for (int r = 0; r < NREQ; r++) begin
      if (job_r[r].valid) begin
        jobs_ok = jobs_ok && (job_r[r].head == $bits(job_r[r].head)'(CW'(job_r[r].head))) &&
                  (job_r[r].cells <= zt_qm_pkg::NCELL_W'(MAXC)) &&
                  chain_in(CW'(job_r[r].head), 3'(job_r[r].cells), S_FRAME);
        frame_twice = frame_twice | (frame_cov & members(CW'(job_r[r].head), 3'(job_r[r].cells)));
        frame_cov   = frame_cov | members(CW'(job_r[r].head), 3'(job_r[r].cells));
      end
    end
    frames_ok = 1'b1;
    for (int h = 0; h < CELLS; h++) begin
      logic [2:0] held;
      held = 3'($countones(copies_r[h]));
      for (int p = 0; p < NB; p++) begin
        held = held + 3'(copy_busy_r[p] && copy_id_r[p] == CW'(h));
      end
      frames_ok = frames_ok && (held == 3'(remain_r[h]));
      if (remain_r[h] != '0) begin
        frames_ok   = frames_ok && chain_in(CW'(h), frame_len_r[h], S_FRAME);
        frame_twice = frame_twice | (frame_cov & members(CW'(h), frame_len_r[h]));
        frame_cov   = frame_cov | members(CW'(h), frame_len_r[h]);
      end
    end

    // Cells on their way back from a port, and pending link writes
    ret_cov = '0;
    ret_ok  = 1'b1;
    for (int p = 0; p < NB; p++) begin
      if (ret_req_r[p]) begin
        ret_ok     = ret_ok && !ret_cov[ret_id_r[p]];
        ret_cov[ret_id_r[p]] = 1'b1;
      end
    end
    lock_ok = 1'b1;
    for (int p = 0; p < NB; p++) begin
      lock_ok = lock_ok && (!link_wr_req_r[p] || state_r[link_wr_addr_r[p]] == S_POOL);
    end
    link_ok = 1'b1;
    for (int c = 0; c < CELLS; c++) begin
      link_ok = link_ok && (!linked_r[c] || u_link.u_ram.g_flops.mem[c] == link_r[c]);
      walk_state[c]  = (state_r[c] == S_WALK);
      frame_state[c] = (state_r[c] == S_FRAME);
      ret_state[c]   = (state_r[c] == S_RET);
    end
  end

  // Egress count engine: the count of a frame in the RAM is its copies left,
  // less one while a done report of a copy that was not the last is on its
  // way to the reader
  logic ecnt_ok;
  logic copy_ok;

  always_comb begin
    ecnt_ok = (u_ecnt.es_r != 2'd3) && ($countones(copy_done) <= 1) && (!copy_last || copy_done != '0) &&
              (copy_done == '0 || u_ecnt.es_r == '0);
    for (int h = 0; h < CELLS; h++) begin
      logic [3:0] want;
      want = 4'(remain_r[h]);
      for (int p = 0; p < NB; p++) begin
        if (copy_done[p] && !copy_last && copy_id_r[p] == CW'(h)) begin
          want = want - 4'd1;
        end
      end
      if (remain_r[h] != '0) begin
        ecnt_ok = ecnt_ok && (u_ecnt.u_ram.g_flops.mem[h] == want);
      end
    end
    if (u_ecnt.es_r != '0) begin
      ecnt_ok = ecnt_ok && ($countones(u_ecnt.owner_r) == 1) && ((u_ecnt.owner_r & copy_done) == '0) &&
                (remain_r[u_ecnt.id_r] != '0);
      for (int p = 0; p < NB; p++) begin
        if (u_ecnt.owner_r[p]) begin
          ecnt_ok = ecnt_ok && (u_ecnt.id_r == copy_id_r[p]);
        end
      end
    end
    if (u_ecnt.es_r == 2'd1) begin
      ecnt_ok = ecnt_ok && (u_ecnt.ram_q == 4'(remain_r[u_ecnt.id_r]));
    end
    if (u_ecnt.es_r == 2'd2) begin
      ecnt_ok = ecnt_ok && (remain_r[u_ecnt.id_r] > 2'd1) &&
                (u_ecnt.value_r == 4'(remain_r[u_ecnt.id_r]) - 4'd1);
    end
    copy_ok = 1'b1;
    for (int p = 0; p < NB; p++) begin
      copy_ok = copy_ok &&
                (copy_busy_r[p] == ((u_ecnt.es_r != '0 && u_ecnt.owner_r[p]) || copy_done[p])) &&
                (!copy_req_r[p] || (!copy_busy_r[p] && copies_r[copy_id_r[p]][p])) &&
                (!job_r[NB+p].valid || (!copy_req_r[p] && !copy_busy_r[p]));
    end
  end

  // The invariants as assertions of one expression, for the induction
`ifdef FORMAL_INV
  a_inv_free :
  assert property (@(posedge i_clk)
    !i_rst_n || u_free.init_r ||
    (slot_free && slot_apart && count_ok && live_words <= (PTR_W + 2)'(WORDS) &&
     PTR_W'(u_free.wr_ptr_r - u_free.rd_ptr_r) == PTR_W'(u_free.words_r) && (!u_free.rd_pend_r || pend_ok)));

  a_inv_init :
  assert property (@(posedge i_clk) !i_rst_n || !u_free.init_r || (free_state == init_free && fill_ok));

  a_inv_walk :
  assert property (@(posedge i_clk) !i_rst_n || (fifo_ok && active_ok && walk_twice == '0 && walk_cov == walk_state));

  a_inv_frame :
  assert property (@(posedge i_clk) !i_rst_n || (jobs_ok && frames_ok && frame_twice == '0 && frame_cov == frame_state));

  a_inv_port :
  assert property (@(posedge i_clk) !i_rst_n || (ret_ok && ret_cov == ret_state && lock_ok && link_ok));

  a_inv_ecnt :
  assert property (@(posedge i_clk) !i_rst_n || (ecnt_ok && copy_ok));

  // Walk start and release of a chain's charge, here for multicast chains as
  // well
  a_walk_head :
  assert property (@(posedge i_clk) !i_rst_n || !walk_req || walk_more_r || head_r[walk_id]);

  a_release_when :
  assert property (@(posedge i_clk) !i_rst_n || walk_rel.valid == (walk_ret && walk_count == walk_len));

  a_release_cells :
  assert property (@(posedge i_clk)
    !i_rst_n || !walk_rel.valid ||
    (walk_rel.cells == zt_qm_pkg::NCELL_W'(walk_len) && walk_rel.port == 4'(walk_src) && walk_rel.tc == walk_tc));
`endif
`endif

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (alloc_gnt != '0) |-> ready && state_r[alloc_id] == S_FREE);

  s_alloc_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_two |-> state_r[alloc_id2] == S_FREE && alloc_id2 != alloc_id);

  s_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready |-> free_count == free_cells);

  s_walk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (walk_req && walk_more_r) |-> walk_id == walk_next_r);

  s_walk_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_req |-> state_r[walk_id] == S_WALK);

  s_walk_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!u_link.act_r && u_link.count_r == '0) |-> walking == '0);

  s_walk_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (walk_req && !walk_more_r) |-> head_r[walk_id]);

  // Release of a chain's charge
  s_release_when :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_rel.valid == (walk_ret && walk_count == walk_len));

  s_release_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_rel.valid |-> walk_rel.cells == zt_qm_pkg::NCELL_W'(walk_len) && walk_rel.port == 4'(walk_src) &&
                       walk_rel.tc == walk_tc);

  s_inv_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_free.init_r |-> slot_free && slot_apart && count_ok && live_words <= (PTR_W + 2)'(WORDS) &&
                       PTR_W'(u_free.wr_ptr_r - u_free.rd_ptr_r) == PTR_W'(u_free.words_r) &&
                       (!u_free.rd_pend_r || pend_ok));

  s_inv_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_free.init_r |-> free_state == init_free && fill_ok);

  s_inv_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_ok && active_ok && walk_twice == '0 && walk_cov == walk_state);

  s_inv_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jobs_ok && frames_ok && frame_twice == '0 && frame_cov == frame_state);

  s_inv_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_ok && ret_cov == ret_state && lock_ok && link_ok);

  s_inv_ecnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ecnt_ok && copy_ok);

  for (genvar p = 0; p < NB; p++) begin : g_copy_sim
    s_done_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_done[p] |-> copy_busy_r[p]);

    s_last_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_done[p] |-> copy_last == (remain_r[copy_id_r[p]] == 2'd1));
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A copy done of a cell in its round
  logic round_copy;

  always_comb begin
    round_copy = 1'b0;
    for (int p = 0; p < NB; p++) begin
      round_copy = round_copy || (copy_done[p] && round_r[copy_id_r[p]] == R_COPIED);
    end
  end

  // A cell allocated since reset, linked, decided as a multicast frame,
  // copied to two or three ports, walked back after its last copy and
  // allocated again, one cover for each step. The proof searches the round
  // under the guide below, and the port return without it.
`ifdef FORMAL
`ifdef FORMAL_GUIDE
`define ZT_QM_BUF_ROUND
`endif
`else
`define ZT_QM_BUF_ROUND
`endif

  c_linked :
  cover property (@(posedge i_clk) i_rst_n && link_wr_gnt[0] && round_r[link_wr_addr[0]] == R_ALLOC);

`ifdef ZT_QM_BUF_ROUND
  c_round_copy :
  cover property (@(posedge i_clk) i_rst_n && copy_done != '0 && !copy_last && round_copy);

  c_round_last :
  cover property (@(posedge i_clk) i_rst_n && copy_done != '0 && copy_last && round_copy);

  c_round_back :
  cover property (@(posedge i_clk) i_rst_n && walk_ret && round_r[walk_id] == R_COPIED);

  c_round :
  cover property (@(posedge i_clk) i_rst_n && alloc_gnt != '0 && round_r[alloc_id] == R_BACK);

  // Charge of a multicast chain released, handed over by a reader
  c_release_multi :
  cover property (@(posedge i_clk) i_rst_n && walk_rel.valid && walk_src >= 3'(NB));
`endif

  // A port return beside an allocation
`ifndef FORMAL_GUIDE
  c_port_return :
  cover property (@(posedge i_clk) i_rst_n && ret_gnt[NB-1:0] != '0 && alloc_gnt != '0);
`endif

  // The round search follows one cell: writer 0 takes one cell at a time,
  // the first cell handed out (PRE) is linked to cell 0, decided as a
  // two-cell multicast frame to ports 0 and 1, and copied. Every trace found
  // under these assumptions is also a trace of the free inputs.
`ifdef FORMAL_GUIDE
  always_comb begin
    assume (i_alloc_req == NB'(1));
    assume (i_alloc_pair == '0);
    assume (i_link_rd_req == '0);
    assume (i_a == CW'(PRE));
    assume (i_b == '0);
    assume (i_n == 3'd2);
    assume (i_mask == NB'(3));
    assume (i_port <= 2'd1);
    assume (act == A_LINK || act == A_SET || act == A_COPY);
  end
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
