// =============================================================================
// zt_qm_buf_fv.sv : free list, links and egress counts together
// =============================================================================

module zt_qm_buf_fv #(
    parameter int NB    = 3,
    parameter int CELLS = 16,
    parameter int CW    = $clog2(CELLS),
    parameter int PRE   = 3 * NB,
    parameter int MAXC  = 4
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
    input logic [        NB-1:0] i_mask
);

  import zt_qm_pkg::job_t;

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
  logic [NREQ-1:0]         job_gnt;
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
      .NUM_JOB   (NREQ)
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
      .i_job_tc   ('0),
      .o_job_gnt  (job_gnt),
      .o_walk_rel (),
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
    for (int p = 0; p < NB; p++) begin
      if (do_link && int'(i_port) == p) begin
        link_wr_req[p]  = 1'b1;
        link_wr_addr[p] = i_a;
        link_wr_data[p] = i_b;
      end
      if (do_job && int'(i_port) == p) begin
        job[p] = '{valid: 1'b1, head: $bits(job_r[0].head)'(i_a), cells: $bits(job_r[0].cells)'(i_n)};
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
        job_r[r] <= job[r];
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

  logic [CW:0]      free_cells;
  logic [CELLS-1:0] walking;
  logic             walk_more_r;
  logic [CW-1:0]    walk_next_r;

  // Cell the walker owes next within a chain, taken from the record when the
  // cell before it went back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_more_r <= 1'b0;
      walk_next_r <= '0;
    end else if (walk_ret) begin
      walk_more_r <= u_link.left_r > zt_qm_pkg::NCELL_W'(1);
      walk_next_r <= link_r[walk_id];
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
  // and a multicast chain only after its last copy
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

  // A cell allocated, linked, copied to two or three ports, walked back after
  // its last copy and allocated again
`ifndef FORMAL
  c_round :
  cover property (@(posedge i_clk) i_rst_n && alloc_gnt != '0 && round_r[alloc_id] == R_BACK);
`endif

  // The first step of that round, and a port return beside an allocation
  c_linked :
  cover property (@(posedge i_clk) i_rst_n && link_wr_gnt[0] && round_r[link_wr_addr[0]] == R_ALLOC);

  c_port_return :
  cover property (@(posedge i_clk) i_rst_n && ret_gnt[NB-1:0] != '0 && alloc_gnt != '0);

  // The deepest cover is also written as an assertion that must fail, because
  // abc bmc3 finds such a trace far sooner than the cover search does
`ifdef FORMAL_WITNESS
  w_round :
  assert property (@(posedge i_clk) !(i_rst_n && alloc_gnt != '0 && round_r[alloc_id] == R_BACK));
`endif

  // The witness search follows one cell through its round: writer 0 takes one
  // cell at a time, cell 9 (the first one handed out) is linked to cell 0,
  // decided as a two-cell multicast frame to ports 0 and 1, and copied. Every
  // trace found under these assumptions is also a trace of the free inputs.
`ifdef FORMAL_GUIDE
  always_comb begin
    assume (i_alloc_req == 3'b001);
    assume (i_alloc_pair == '0);
    assume (i_link_rd_req == '0);
    assume (i_a == CW'(PRE));
    assume (i_b == '0);
    assume (i_n == 3'd2);
    assume (i_mask == 3'b011);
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
